// ============================================================================
// lnt_det_metric.sv : combined metric and zone peak of the restricted scan
// ============================================================================

`include "lnt_assert.svh"

module lnt_det_metric
  import lnt_prach_pkg::*;
#(
    localparam int unsigned BankWordW = SamplesPerBeat * PdpW,
    localparam int unsigned MetricW   = PdpW + 3,
    localparam int unsigned MaxTerms  = 5,
    localparam int unsigned TermW     = 3
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      kill_i,
    input  logic                      issue_valid_i,
    input  logic                      issue_prefetch_i,
    input  logic [         TermW-1:0] issue_term_i,
    input  logic                      issue_first_term_i,
    input  logic                      issue_last_term_i,
    input  logic                      issue_first_group_i,
    input  logic                      issue_last_group_i,
    input  logic [SamplesPerBeat-1:0] issue_member_i,
    input  logic [          BinW-1:0] issue_offset_i,
    input  logic [               1:0] term_shift_i       [MaxTerms],
    input  logic [     BankWordW-1:0] ram_rdata_i,
    output logic                      peak_valid_o,
    output logic [       MetricW-1:0] peak_metric_o,
    output logic [          BinW-1:0] peak_offset_o
);

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------

  // Group read: prefetch reads only fill the previous word of their term
  typedef struct packed {
    logic                      valid;
    logic                      prefetch;
    logic [TermW-1:0]          term;
    logic                      first_term;
    logic                      last_term;
    logic                      first_group;
    logic                      last_group;
    logic [SamplesPerBeat-1:0] member;
    logic [BinW-1:0]           offset;
  } group_tag_t;

  typedef struct packed {
    logic                      valid;
    logic                      first_group;
    logic                      last_group;
    logic [SamplesPerBeat-1:0] member;
    logic [BinW-1:0]           offset;
  } group_side_t;

  typedef struct packed {
    logic [MetricW-1:0] metric;
    logic [BinW-1:0]    offset;
  } candidate_t;

  // Read tag
  group_tag_t issue_tag;
  group_tag_t read_tag_q;

  // Metric pipeline
  logic [BankWordW-1:0] prev_word_q[MaxTerms];
  logic [PdpW-1:0] term_bin[SamplesPerBeat];
  logic [PdpW-1:0] term_bin_q[SamplesPerBeat];
  // The aligned term keeps the read tag, of which the sum needs only part
  /* verilator lint_off UNUSEDSIGNAL */
  group_tag_t shift_tag_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [MetricW-1:0] metric_q[SamplesPerBeat];
  group_side_t sum_side_q;
  candidate_t pair_q[2];
  logic pair_high_q;
  group_side_t pair_side_q;
  candidate_t group_best_q;
  /* verilator lint_off UNUSEDSIGNAL */
  group_side_t group_side_q;
  /* verilator lint_on UNUSEDSIGNAL */
  candidate_t zone_best_q;
  logic zone_peak_q;

  // --------------------------------------------------------------------------
  // Read tag
  // --------------------------------------------------------------------------
  always_comb begin
    issue_tag = '{
        valid: issue_valid_i,
        prefetch: issue_prefetch_i,
        term: issue_term_i,
        first_term: issue_first_term_i,
        last_term: issue_last_term_i,
        first_group: issue_first_group_i,
        last_group: issue_last_group_i,
        member: issue_member_i,
        offset: issue_offset_i
    };
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_tag_q <= '0;
    end else if (kill_i) begin
      read_tag_q <= '0;
    end else begin
      read_tag_q <= issue_tag;
    end
  end

  // --------------------------------------------------------------------------
  // Term alignment
  // --------------------------------------------------------------------------
  always_comb begin
    logic [2*BankWordW-1:0] pair;
    pair = {ram_rdata_i, prev_word_q[read_tag_q.term]};
    for (int i = 0; i < SamplesPerBeat; i++) begin
      term_bin[i] = pair[(32'(term_shift_i[read_tag_q.term])+i)*PdpW+:PdpW];
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_tag_q.valid) begin
      prev_word_q[read_tag_q.term] <= ram_rdata_i;
    end
    if (read_tag_q.valid && !read_tag_q.prefetch) begin
      term_bin_q <= term_bin;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_tag_q <= '0;
    end else if (kill_i) begin
      shift_tag_q <= '0;
    end else begin
      shift_tag_q <= read_tag_q;
      shift_tag_q.valid <= read_tag_q.valid && !read_tag_q.prefetch;
    end
  end

  // --------------------------------------------------------------------------
  // Combined metric
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (shift_tag_q.valid) begin
      for (int i = 0; i < SamplesPerBeat; i++) begin
        metric_q[i] <= (shift_tag_q.first_term ? '0 : metric_q[i]) + MetricW'(term_bin_q[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_side_q   <= '0;
      pair_side_q  <= '0;
      group_side_q <= '0;
      zone_peak_q  <= 1'b0;
    end else if (kill_i) begin
      sum_side_q   <= '0;
      pair_side_q  <= '0;
      group_side_q <= '0;
      zone_peak_q  <= 1'b0;
    end else begin
      sum_side_q <= '{
          valid: shift_tag_q.valid && shift_tag_q.last_term,
          first_group: shift_tag_q.first_group,
          last_group: shift_tag_q.last_group,
          member: shift_tag_q.member,
          offset: shift_tag_q.offset
      };
      pair_side_q <= sum_side_q;
      group_side_q <= pair_side_q;
      zone_peak_q <= group_side_q.valid && group_side_q.last_group;
    end
  end

  // --------------------------------------------------------------------------
  // Zone peak
  // --------------------------------------------------------------------------

  // The first bin of a group is always in the zone. Equal metrics keep the
  // earlier bin, which has the smaller timing.
  always_ff @(posedge clk_i) begin
    if (sum_side_q.valid) begin
      if (sum_side_q.member[1] && metric_q[1] > metric_q[0]) begin
        pair_q[0] <= '{metric: metric_q[1], offset: sum_side_q.offset + BinW'(1)};
      end else begin
        pair_q[0] <= '{metric: metric_q[0], offset: sum_side_q.offset};
      end
      if (sum_side_q.member[3] && metric_q[3] > metric_q[2]) begin
        pair_q[1] <= '{metric: metric_q[3], offset: sum_side_q.offset + BinW'(3)};
      end else begin
        pair_q[1] <= '{metric: metric_q[2], offset: sum_side_q.offset + BinW'(2)};
      end
      pair_high_q <= sum_side_q.member[2];
    end
    if (pair_side_q.valid) begin
      if (pair_high_q && pair_q[1].metric > pair_q[0].metric) begin
        group_best_q <= pair_q[1];
      end else begin
        group_best_q <= pair_q[0];
      end
    end
    if (group_side_q.valid) begin
      if (group_side_q.first_group || group_best_q.metric > zone_best_q.metric) begin
        zone_best_q <= group_best_q;
      end
    end
  end

  assign peak_valid_o  = zone_peak_q;
  assign peak_metric_o = zone_best_q.metric;
  assign peak_offset_o = zone_best_q.offset;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(TermsInOrder_A,
              read_tag_q.valid && !read_tag_q.first_term |-> read_tag_q.term == $past
              (read_tag_q.term) + TermW'(1))
  `LNT_COVER(MetricTie_C, pair_side_q.valid && pair_high_q && pair_q[1].metric == pair_q[0].metric)

endmodule
