// ============================================================================
// lnt_chol_column.sv : Cholesky column datapath
// ============================================================================

`include "lnt_assert.svh"

module lnt_chol_column
  import lnt_prach_pkg::*;
#(
    parameter  int unsigned NumStreams   = 16,
    localparam int unsigned StreamCountW = StreamW + 1,
    localparam int unsigned WorkW        = 26,
    localparam int unsigned AccW         = 56
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           clear_i,
    input  logic        [     StreamW-1:0] column_i,
    input  logic                           issue_i,
    input  logic        [     StreamW-1:0] row_i,
    input  logic        [     StreamW-1:0] index_i,
    input  logic                           last_i,
    input  logic                           scale_i,
    input  logic        [     StreamW-1:0] scale_index_i,
    input  logic                           retry_i,
    input  logic        [       LoadW-1:0] retry_load_i,
    input  cplx16_t                        rdd_i,
    input  logic signed [       WorkW-1:0] work_re_i,
    input  logic signed [       WorkW-1:0] work_im_i,
    output logic                           mac_busy_o,
    output logic                           scale_valid_o,
    output logic        [     StreamW-1:0] scale_row_o,
    output logic signed [        AccW-1:0] scale_re_o,
    output logic signed [        AccW-1:0] scale_im_o,
    output logic                           pivot_ready_o,
    output logic                           pivot_failed_o,
    output logic        [StreamCountW-1:0] gather_count_o,
    output logic        [StreamCountW-1:0] scale_count_o,
    output logic                           root_valid_o,
    output logic                           root_fail_o,
    output logic        [            15:0] root_recip_o,
    output logic        [  FactorExpW-1:0] root_exp_o,
    output logic        [            15:0] root_diag_o
);

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  localparam int unsigned IndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned Gathers = (NumStreams > 1) ? NumStreams - 1 : 1;

  // The scaled residual h is clamped to 28 bits
  localparam int unsigned ScaledW = 28;
  localparam int unsigned MacTagW = 2 + StreamW;

  localparam logic [1:0] KindPivot = 2'd0;
  localparam logic [1:0] KindGather = 2'd1;
  localparam logic [1:0] KindScale = 2'd2;

  typedef struct packed {
    logic               valid;
    logic [1:0]         kind;
    logic               first;
    logic               last;
    logic               zero;
    logic [StreamW-1:0] row;
    logic [StreamW-1:0] index;
  } issue_t;

  typedef struct packed {
    logic signed [WorkW-1:0] re;
    logic signed [WorkW-1:0] im;
  } work_t;

  typedef struct packed {
    logic signed [AccW-1:0] re;
    logic signed [AccW-1:0] im;
  } gather_t;

  function automatic logic signed [ScaledW-1:0] scale_gather(logic signed [AccW-1:0] value,
                                                             logic [4:0] shift);
    logic signed [AccW-1:0] shifted;
    shifted = value >>> (shift - 5'd2);
    if (shifted > AccW'((1 << (ScaledW - 1)) - 1)) begin
      return {1'b0, {(ScaledW - 1) {1'b1}}};
    end else if (shifted < -AccW'(1 << (ScaledW - 1))) begin
      return {1'b1, {(ScaledW - 1) {1'b0}}};
    end
    return shifted[ScaledW-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  logic [StreamCountW-1:0] gather_count_q;
  logic [StreamCountW-1:0] scale_count_q;
  logic pivot_ready_q;
  logic pivot_failed_q;
  logic [4:0] shift_q;
  logic [23:0] recip_q;
  logic signed [AccW-1:0] pivot_q;

  issue_t issue_q;
  logic signed [ScaledW-1:0] scaled_re_q;
  logic signed [ScaledW-1:0] scaled_im_q;
  work_t row_cache_q[Gathers];
  gather_t gather_q[Gathers];

  logic mac_valid;
  logic mac_add;
  logic signed [ScaledW-1:0] mac_a_re;
  logic signed [ScaledW-1:0] mac_a_im;
  logic signed [WorkW-1:0] mac_b_re;
  logic signed [WorkW-1:0] mac_b_im;
  logic signed [RddW-1:0] mac_init_re;
  logic signed [RddW-1:0] mac_init_im;
  logic res_valid;
  logic [MacTagW-1:0] res_tag;
  logic [1:0] res_kind;
  logic [StreamW-1:0] res_row;
  logic signed [AccW-1:0] res_re;
  logic signed [AccW-1:0] res_im;

  logic rsqrt_start;
  logic rsqrt_busy;
  logic rsqrt_done;
  logic rsqrt_fail;
  logic [4:0] rsqrt_shift;
  logic [23:0] rsqrt_recip;

  // --------------------------------------------------------------------------
  // Column bookkeeping
  // --------------------------------------------------------------------------
  assign res_kind = res_tag[MacTagW-1-:2];
  assign res_row = res_tag[StreamW-1:0];

  assign rsqrt_start = res_valid && (res_kind == KindPivot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_count_q <= '0;
      scale_count_q  <= '0;
      pivot_ready_q  <= 1'b0;
      pivot_failed_q <= 1'b0;
      shift_q        <= '0;
      recip_q        <= '0;
      pivot_q        <= '0;
    end else if (clear_i) begin
      gather_count_q <= '0;
      scale_count_q  <= '0;
      pivot_ready_q  <= 1'b0;
      pivot_failed_q <= 1'b0;
    end else begin
      if (rsqrt_start) begin
        pivot_q <= res_re;
      end
      if (res_valid && (res_kind == KindGather)) begin
        gather_count_q <= gather_count_q + StreamCountW'(1);
      end
      if (res_valid && (res_kind == KindScale)) begin
        scale_count_q <= scale_count_q + StreamCountW'(1);
      end
      if (rsqrt_done) begin
        pivot_ready_q  <= 1'b1;
        pivot_failed_q <= rsqrt_fail;
        shift_q        <= rsqrt_shift;
        recip_q        <= rsqrt_recip;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Gathers; s++) begin
        gather_q[s] <= '0;
      end
    end else if (res_valid && (res_kind == KindGather)) begin
      gather_q[IndexW'(res_row-column_i-StreamW'(1))] <= '{re: res_re, im: res_im};
    end
  end

  // --------------------------------------------------------------------------
  // Operand issue
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q     <= '0;
      scaled_re_q <= '0;
      scaled_im_q <= '0;
    end else if (flush_i) begin
      issue_q     <= '0;
      scaled_re_q <= '0;
      scaled_im_q <= '0;
    end else if (issue_i) begin
      issue_q <= '{
          valid: 1'b1,
          kind: (row_i == column_i) ? KindPivot : KindGather,
          first: (index_i == '0),
          last: last_i,
          zero: (column_i == '0),
          row: row_i,
          index: index_i
      };
      scaled_re_q <= '0;
      scaled_im_q <= '0;
    end else if (scale_i) begin
      issue_q <= '{
          valid: 1'b1,
          kind: KindScale,
          first: 1'b1,
          last: 1'b1,
          zero: 1'b0,
          row: column_i + scale_index_i + StreamW'(1),
          index: '0
      };
      scaled_re_q <= scale_gather(gather_q[IndexW'(scale_index_i)].re, shift_q);
      scaled_im_q <= scale_gather(gather_q[IndexW'(scale_index_i)].im, shift_q);
    end else begin
      issue_q     <= '0;
      scaled_re_q <= '0;
      scaled_im_q <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Gathers; s++) begin
        row_cache_q[s] <= '0;
      end
    end else if (issue_q.valid && (issue_q.kind == KindPivot) && !issue_q.zero) begin
      row_cache_q[IndexW'(issue_q.index)] <= '{re: work_re_i, im: work_im_i};
    end
  end

  always_comb begin
    mac_valid   = issue_q.valid;
    mac_add     = 1'b0;
    mac_a_re    = '0;
    mac_a_im    = '0;
    mac_b_re    = '0;
    mac_b_im    = '0;
    mac_init_re = '0;
    mac_init_im = '0;
    if (issue_q.valid && issue_q.first && (issue_q.kind != KindScale)) begin
      mac_init_re = rdd_i.re;
      mac_init_im = rdd_i.im;
      if ((issue_q.kind == KindPivot) && retry_i) begin
        mac_init_re = rdd_i.re + RddW'(retry_load_i);
      end
    end
    if (issue_q.valid && !issue_q.zero) begin
      unique case (issue_q.kind)
        KindPivot: begin
          mac_a_re = ScaledW'(work_re_i);
          mac_a_im = ScaledW'(work_im_i);
          mac_b_re = work_re_i;
          mac_b_im = work_im_i;
        end
        KindGather: begin
          mac_a_re = ScaledW'(work_re_i);
          mac_a_im = ScaledW'(work_im_i);
          mac_b_re = row_cache_q[IndexW'(issue_q.index)].re;
          mac_b_im = row_cache_q[IndexW'(issue_q.index)].im;
        end
        default: begin
          mac_add  = 1'b1;
          mac_a_re = scaled_re_q;
          mac_a_im = scaled_im_q;
          mac_b_re = WorkW'(recip_q);
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Complex MAC and reciprocal square root
  // --------------------------------------------------------------------------
  lnt_chol_mac #(
      .AW  (ScaledW),
      .BW  (WorkW),
      .AccW(AccW),
      .TagW(MacTagW)
  ) u_mac (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .op_valid_i  (mac_valid),
      .op_first_i  (issue_q.first),
      .op_last_i   (issue_q.last),
      .op_add_i    (mac_add),
      .op_tag_i    ({issue_q.kind, issue_q.row}),
      .op_a_re_i   (mac_a_re),
      .op_a_im_i   (mac_a_im),
      .op_b_re_i   (mac_b_re),
      .op_b_im_i   (mac_b_im),
      .op_init_re_i(mac_init_re),
      .op_init_im_i(mac_init_im),
      .busy_o      (mac_busy_o),
      .res_valid_o (res_valid),
      .res_tag_o   (res_tag),
      .res_re_o    (res_re),
      .res_im_o    (res_im)
  );

  lnt_chol_rsqrt #(
      .PivotW(AccW)
  ) u_rsqrt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .start_i     (rsqrt_start),
      .pivot_i     (res_re),
      .busy_o      (rsqrt_busy),
      .done_o      (rsqrt_done),
      .fail_o      (rsqrt_fail),
      .shift_o     (rsqrt_shift),
      .recip_o     (rsqrt_recip),
      .recip_mant_o(root_recip_o),
      .recip_exp_o (root_exp_o),
      .diag_mant_o (root_diag_o)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign scale_valid_o = res_valid && (res_kind == KindScale);
  assign scale_row_o = res_row;
  assign scale_re_o = res_re;
  assign scale_im_o = res_im;
  assign pivot_ready_o = pivot_ready_q;
  assign pivot_failed_o = pivot_failed_q;
  assign gather_count_o = gather_count_q;
  assign scale_count_o = scale_count_q;
  assign root_valid_o = rsqrt_done;
  assign root_fail_o = rsqrt_fail;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(PivotPositive, rsqrt_done && !rsqrt_fail |-> pivot_q > 0)
  `LNT_ASSERT(OneResultSource, !(rsqrt_start && rsqrt_busy))

endmodule
