// ============================================================================
// lnt_det_report.sv : detector report records and occasion noise figure
// ============================================================================

`include "lnt_assert.svh"

module lnt_det_report
  import lnt_prach_pkg::*;
#(
    localparam int unsigned ReportIdxW   = $clog2(MaxPreambles),
    localparam int unsigned ReportCountW = ReportIdxW + 1,
    localparam int unsigned RootNoiseW   = PdpW + BinW
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           head_clear_i,
    input  logic                           head_ready_i,
    // The job status comes in with aborts applied as head_status_i
    /* verilator lint_off UNUSEDSIGNAL */
    input  det_job_t                       head_job_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  occ_status_e                    head_status_i,
    input  logic                           head_silent_i,
    input  logic                           head_restricted_i,
    input  logic                           head_short_i,
    input  logic        [   PreambleW-1:0] head_searched_i,
    input  logic                           root_noise_valid_i,
    input  logic        [  RootNoiseW-1:0] root_noise_i,
    input  logic        [      CountW-1:0] root_count_i,
    input  logic                           det_we_i,
    input  logic        [     RecordW-1:0] det_wdata_i,
    input  logic        [ReportCountW-1:0] det_count_i,
    output logic                           idle_o,
    output logic                           busy_o,
    output logic                           header_accept_o,
    output logic                           job_pop_o,
    output logic                           rec_valid_o,
    input  logic                           rec_ready_i,
    output store_rec_t                     rec_o
);

  // --------------------------------------------------------------------------
  // Widths and types
  // --------------------------------------------------------------------------
  localparam int unsigned ReportDepth = MaxPreambles;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned OccNoiseW = RootNoiseW + RootCountW - 1;
  localparam int unsigned OccLowW = 30;
  localparam int unsigned OccHighW = OccNoiseW - OccLowW;
  localparam int unsigned OccCountW = 16;
  localparam int unsigned SatW = 13;

  typedef enum logic [1:0] {
    RptIdle,
    RptBody,
    RptHeader
  } rpt_state_e;

  typedef struct packed {
    logic [PreambleW-1:0] index;
    logic [RecordW-1:0]   data;
    logic                 last;
  } body_rec_t;

  // Occasion noise figure
  logic [OccLowW:0] occ_low_sum;
  logic [OccLowW-1:0] occ_noise_low_q;
  logic [OccHighW-1:0] occ_noise_high_q;
  logic occ_carry_q;
  logic [OccCountW-1:0] occ_count_q;
  logic occ_fold_q;
  logic occ_final_q;
  logic occ_pending_q;
  logic occ_norm_valid;
  logic occ_busy;
  logic [PowerMantW-1:0] occ_noise_mant;
  logic [PowerExpW-1:0] occ_noise_exp;

  // Report
  rpt_state_e rpt_state_q;
  logic report_ready;
  logic has_body;
  logic header_accept;
  logic rec_taken;
  logic [ReportCountW-1:0] body_count_q;
  logic [RecordW-1:0] header;
  occ_flags_t header_flags;
  logic [PreambleW-1:0] header_searched;
  logic [SatW-1:0] header_sat;
  logic [ReportCountW-1:0] read_idx_q;
  logic read_valid_q;
  logic [PreambleW-1:0] read_index_q;
  logic read_last_q;
  logic read_issue;
  logic [RecordW-1:0] report_rdata;
  logic out_in_ready;
  logic out_valid;
  logic out_ready;
  body_rec_t out_data;
  logic [OutCountW-1:0] out_count;
  logic body_accept;

  // --------------------------------------------------------------------------
  // Occasion noise figure
  // --------------------------------------------------------------------------

  // A scan killed in its noise strobe cycle still raises the strobe. The kill
  // always comes from an abort of the head job, whose clear takes priority.
  assign occ_low_sum = {1'b0, occ_noise_low_q} + (OccLowW + 1)'(root_noise_i[OccLowW-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_noise_low_q  <= '0;
      occ_noise_high_q <= '0;
      occ_carry_q      <= 1'b0;
      occ_count_q      <= '0;
    end else if (head_clear_i) begin
      occ_noise_low_q  <= '0;
      occ_noise_high_q <= '0;
      occ_carry_q      <= 1'b0;
      occ_count_q      <= '0;
    end else if (root_noise_valid_i) begin
      occ_noise_low_q <= occ_low_sum[OccLowW-1:0];
      occ_carry_q <= occ_low_sum[OccLowW];
      occ_noise_high_q <= occ_noise_high_q + OccHighW'(root_noise_i[RootNoiseW-1:OccLowW])
          + OccHighW'(occ_carry_q);
      occ_count_q <= occ_count_q + OccCountW'(root_count_i);
    end else if (occ_carry_q) begin
      occ_noise_high_q <= occ_noise_high_q + OccHighW'(1);
      occ_carry_q      <= 1'b0;
    end
  end

  // Carry fold, then two normalization cycles
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_fold_q    <= 1'b0;
      occ_final_q   <= 1'b0;
      occ_pending_q <= 1'b0;
    end else begin
      occ_fold_q  <= root_noise_valid_i;
      occ_final_q <= occ_fold_q;
      if (root_noise_valid_i) begin
        occ_pending_q <= 1'b1;
      end else if (occ_norm_valid) begin
        occ_pending_q <= 1'b0;
      end
    end
  end

  lnt_det_norm #(
      .ValueW(OccNoiseW)
  ) u_occ_norm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(occ_final_q),
      .value_i({occ_noise_high_q, occ_noise_low_q}),
      .valid_o(occ_norm_valid),
      .mant_o (occ_noise_mant),
      .exp_o  (occ_noise_exp)
  );

  assign occ_busy = root_noise_valid_i || (occ_pending_q && !occ_norm_valid);

  // --------------------------------------------------------------------------
  // Report buffer
  // --------------------------------------------------------------------------
  lnt_ram_1r1w #(
      .Depth(ReportDepth),
      .Width(RecordW)
  ) u_report (
      .clk_i  (clk_i),
      .we_i   (det_we_i),
      .waddr_i(det_count_i[ReportIdxW-1:0]),
      .wdata_i(det_wdata_i),
      .re_i   (read_issue),
      .raddr_i(read_idx_q[ReportIdxW-1:0]),
      .rdata_o(report_rdata)
  );

  // --------------------------------------------------------------------------
  // Report sequencing
  // --------------------------------------------------------------------------

  // Detection records go first and the header last, because the header
  // completes the report in the store. A silent head is drained through the
  // same states with no record offered.
  assign report_ready = head_ready_i && !occ_busy;
  assign has_body = (head_status_i == ST_OK) && (det_count_i != '0);
  assign rec_taken = rec_ready_i || head_silent_i;
  assign header_accept = (rpt_state_q == RptHeader) && rec_taken;
  assign body_accept = (rpt_state_q == RptBody) && out_valid && rec_taken;
  assign job_pop_o = header_accept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpt_state_q  <= RptIdle;
      body_count_q <= '0;
    end else begin
      unique case (rpt_state_q)
        RptIdle: begin
          if (report_ready) begin
            rpt_state_q  <= has_body ? RptBody : RptHeader;
            body_count_q <= det_count_i;
          end
        end
        RptBody:   if (body_accept && out_data.last) rpt_state_q <= RptHeader;
        RptHeader: if (header_accept) rpt_state_q <= RptIdle;
        default:   rpt_state_q <= RptIdle;
      endcase
    end
  end

  assign idle_o = (rpt_state_q == RptIdle);
  assign busy_o = (rpt_state_q != RptIdle) || (out_count != '0);
  assign header_accept_o = header_accept;

  // Header fields
  // The restricted sets put the count of preambles searched into bits that
  // are zero in every report of the unrestricted set
  assign header_sat = (head_job_i.sat_count >> SatW != '0) ? '1 : head_job_i.sat_count[SatW-1:0];
  assign header_searched = head_restricted_i ? head_searched_i : '0;

  always_comb begin
    header_flags             = head_job_i.flags;
    header_flags.roots_short = head_restricted_i && head_short_i;
    header                   = '0;
    header[3:0]              = REC_HEADER;
    header[7:4]              = head_status_i;
    header[15:8]             = head_job_i.cfg.tag;
    header[31:16]            = head_job_i.cfg.seq;
    header[63:48]            = head_restricted_i ? 16'(header_sat) : head_job_i.sat_count;
    if (head_status_i == ST_OK) begin
      header[38:32]   = 7'(det_count_i);
      header[39]      = (head_job_i.cfg.ports_log2 != '0) && head_job_i.cfg.wset;
      header[45:40]   = header_flags;
      header[47:46]   = header_searched[1:0];
      header[63:61]   = head_restricted_i ? header_searched[4:2] : head_job_i.sat_count[15:13];
      header[71:64]   = head_job_i.rdd_exp;
      header[76:72]   = head_job_i.white_exp_max;
      header[77]      = head_job_i.cfg.cov_src;
      header[79:78]   = header_searched[6:5];
      header[103:80]  = occ_noise_mant;
      header[109:104] = occ_noise_exp;
      header[111:110] = head_job_i.cfg.cs_set;
      header[127:112] = occ_count_q;
    end
  end

  // --------------------------------------------------------------------------
  // Body reads
  // --------------------------------------------------------------------------

  // Body reads run ahead of the output FIFO by at most its free space. The
  // count is latched at the report start, because an abort of the head job
  // during the body clears the scan count.
  assign read_issue = (rpt_state_q == RptBody) && (read_idx_q != body_count_q) &&
      ((OutCountW + 1)'(out_count) + (OutCountW + 1)'(read_valid_q) -
       (OutCountW + 1)'(body_accept) < (OutCountW + 1)'(OutDepth));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_idx_q   <= '0;
      read_valid_q <= 1'b0;
      read_index_q <= '0;
      read_last_q  <= 1'b0;
    end else begin
      if (rpt_state_q != RptBody) begin
        read_idx_q <= '0;
      end else if (read_issue) begin
        read_idx_q <= read_idx_q + ReportCountW'(1);
      end
      read_valid_q <= read_issue;
      read_index_q <= PreambleW'(read_idx_q) + PreambleW'(1);
      read_last_q  <= (read_idx_q + ReportCountW'(1) == body_count_q);
    end
  end

  lnt_fifo #(
      .Width($bits(body_rec_t)),
      .Depth(OutDepth)
  ) u_out (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_valid_q),
      .in_ready_o (out_in_ready),
      .in_data_i  ({read_index_q, report_rdata, read_last_q}),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (out_count)
  );

  assign out_ready = (rpt_state_q == RptBody) && rec_taken;
  assign rec_valid_o = !head_silent_i &&
      ((rpt_state_q == RptHeader) || ((rpt_state_q == RptBody) && out_valid));

  always_comb begin
    rec_o       = '0;
    rec_o.entry = head_job_i.cfg.entry;
    rec_o.ctx   = head_job_i.cfg.ctx;
    if (rpt_state_q == RptHeader) begin
      rec_o.data = header;
      rec_o.last = 1'b1;
    end else begin
      rec_o.index = out_data.index;
      rec_o.data  = out_data.data;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(OutputFifoRoom_A, read_valid_q |-> out_in_ready)
  `LNT_ASSERT(NoiseFigureSettled_A, rpt_state_q == RptHeader |-> !occ_busy)
  `LNT_ASSERT(
      NoiseCountFits_A,
      root_noise_valid_i |-> (OccCountW + 1)'(occ_count_q) + (OccCountW + 1)'(root_count_i) < (OccCountW + 1)'(1 << OccCountW))
  `LNT_ASSERT(BodyIndexInRange_A,
              rec_valid_o && !rec_o.last |-> rec_o.index != '0 && 32'(rec_o.index) <= MaxPreambles)
  `LNT_COVER(AbortDuringBody_C, rpt_state_q == RptBody && head_status_i != ST_OK)
  `LNT_COVER(HeaderNoNoiseBins_C, header_accept && (head_status_i == ST_OK) && (occ_count_q == '0))

endmodule
