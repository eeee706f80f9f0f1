// ============================================================================
// lnt_chol_mac.sv : pipelined complex multiply-accumulate
// ============================================================================

`include "lnt_assert.svh"

module lnt_chol_mac #(
    parameter int unsigned AW   = 28,
    parameter int unsigned BW   = 26,
    parameter int unsigned AccW = 56,
    parameter int unsigned TagW = 8
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  flush_i,
    input  logic                                  op_valid_i,
    input  logic                                  op_first_i,
    input  logic                                  op_last_i,
    input  logic                                  op_add_i,
    input  logic        [               TagW-1:0] op_tag_i,
    input  logic signed [                 AW-1:0] op_a_re_i,
    input  logic signed [                 AW-1:0] op_a_im_i,
    input  logic signed [                 BW-1:0] op_b_re_i,
    input  logic signed [                 BW-1:0] op_b_im_i,
    input  logic signed [lnt_prach_pkg::RddW-1:0] op_init_re_i,
    input  logic signed [lnt_prach_pkg::RddW-1:0] op_init_im_i,
    output logic                                  busy_o,
    output logic                                  res_valid_o,
    output logic        [               TagW-1:0] res_tag_o,
    output logic signed [               AccW-1:0] res_re_o,
    output logic signed [               AccW-1:0] res_im_o
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned LowW = 13;
  localparam int unsigned HighW = BW - LowW;
  localparam int unsigned PartLowW = AW + LowW + 1;
  localparam int unsigned PartHighW = AW + HighW;
  localparam int unsigned ProductW = AW + BW;
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned HalfW = AccW / 2;
  localparam int unsigned InitShift = 33 - HalfW;
  localparam int unsigned NumProducts = 4;

  typedef struct packed {
    logic            valid;
    logic            first;
    logic            last;
    logic [TagW-1:0] tag;
  } ctrl_t;

  // Product order: a_re b_re, a_im b_im, a_im b_re, a_re b_im
  ctrl_t operand_q;
  ctrl_t part_q;
  ctrl_t product_q;
  ctrl_t sum_q;
  ctrl_t low_q;

  logic signed [AW-1:0] a_re_q;
  logic signed [AW-1:0] a_im_q;
  logic signed [BW-1:0] b_re_q;
  logic signed [BW-1:0] b_im_q;

  logic signed [lnt_prach_pkg::RddW-1:0] init_re_q[5];
  logic signed [lnt_prach_pkg::RddW-1:0] init_im_q[5];

  logic signed [AW-1:0] mul_x[NumProducts];
  logic signed [BW-1:0] mul_y[NumProducts];
  logic signed [PartLowW-1:0] part_low_q[NumProducts];
  logic signed [PartHighW-1:0] part_high_q[NumProducts];
  logic signed [ProductW-1:0] full_q[NumProducts];
  logic signed [SumW-1:0] sum_re_q;
  logic signed [SumW-1:0] sum_im_q;

  logic signed [AccW-1:0] term_re;
  logic signed [AccW-1:0] term_im;
  logic [HalfW:0] low_re_sum;
  logic [HalfW:0] low_im_sum;
  logic [HalfW-1:0] low_re_q;
  logic [HalfW-1:0] low_im_q;
  logic carry_re_q;
  logic carry_im_q;
  logic signed [HalfW-1:0] term_high_re_q;
  logic signed [HalfW-1:0] term_high_im_q;
  logic signed [HalfW-1:0] high_re_base;
  logic signed [HalfW-1:0] high_im_base;
  logic signed [HalfW-1:0] high_re_sum;
  logic signed [HalfW-1:0] high_im_sum;
  logic signed [HalfW-1:0] high_re_q;
  logic signed [HalfW-1:0] high_im_q;

  logic res_valid_q;
  logic [TagW-1:0] res_tag_q;
  logic signed [AccW-1:0] res_re_q;
  logic signed [AccW-1:0] res_im_q;

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_q <= '0;
    end else if (flush_i || !op_valid_i) begin
      operand_q <= '0;
    end else begin
      operand_q <= '{valid: 1'b1, first: op_first_i, last: op_last_i, tag: op_tag_i};
    end
  end

  // Operands hold their last value while idle to keep the multipliers quiet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_re_q <= '0;
      a_im_q <= '0;
      b_re_q <= '0;
      b_im_q <= '0;
    end else if (op_valid_i && !flush_i) begin
      a_re_q <= op_add_i ? op_a_re_i : -op_a_re_i;
      a_im_q <= op_add_i ? op_a_im_i : -op_a_im_i;
      b_re_q <= op_b_re_i;
      b_im_q <= op_b_im_i;
    end
  end

  // Initial value travels beside the products
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < 5; s++) begin
        init_re_q[s] <= '0;
        init_im_q[s] <= '0;
      end
    end else begin
      init_re_q[0] <= op_valid_i ? op_init_re_i : '0;
      init_im_q[0] <= op_valid_i ? op_init_im_i : '0;
      for (int s = 1; s < 5; s++) begin
        init_re_q[s] <= init_re_q[s-1];
        init_im_q[s] <= init_im_q[s-1];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Partial products
  // --------------------------------------------------------------------------
  assign mul_x[0] = a_re_q;
  assign mul_y[0] = b_re_q;
  assign mul_x[1] = a_im_q;
  assign mul_y[1] = b_im_q;
  assign mul_x[2] = a_im_q;
  assign mul_y[2] = b_re_q;
  assign mul_x[3] = a_re_q;
  assign mul_y[3] = b_im_q;

  // Each real product is split on the B operand so that no stage holds more than a 28x13 multiply.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < NumProducts; n++) begin
        part_low_q[n]  <= '0;
        part_high_q[n] <= '0;
        full_q[n]      <= '0;
      end
    end else begin
      for (int n = 0; n < NumProducts; n++) begin
        part_low_q[n] <= PartLowW'(mul_x[n]) * $signed({1'b0, mul_y[n][LowW-1:0]});
        part_high_q[n] <= PartHighW'(mul_x[n]) * PartHighW'($signed(mul_y[n][BW-1:LowW]));
        full_q[n] <= (ProductW'(part_high_q[n]) <<< LowW) + ProductW'(part_low_q[n]);
      end
    end
  end

  `LNT_ASSERT(OperandsHeld_A, !op_valid_i || flush_i |=> $stable(a_re_q) && $stable(a_im_q)
                              && $stable(b_re_q) && $stable(b_im_q))

  // --------------------------------------------------------------------------
  // Complex combine
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_re_q <= '0;
      sum_im_q <= '0;
    end else begin
      sum_re_q <= SumW'(full_q[0]) + SumW'(full_q[1]);
      sum_im_q <= SumW'(full_q[2]) - SumW'(full_q[3]);
    end
  end

  // --------------------------------------------------------------------------
  // Accumulator, low half
  // --------------------------------------------------------------------------
  // The accumulator is split in two halves, the high half one cycle behind with the carry.
  assign term_re = AccW'(sum_re_q);
  assign term_im = AccW'(sum_im_q);
  assign low_re_sum = {1'b0, (sum_q.first ? '0 : low_re_q)} + {1'b0, term_re[HalfW-1:0]};
  assign low_im_sum = {1'b0, (sum_q.first ? '0 : low_im_q)} + {1'b0, term_im[HalfW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_re_q <= '0;
      low_im_q <= '0;
      carry_re_q <= 1'b0;
      carry_im_q <= 1'b0;
      term_high_re_q <= '0;
      term_high_im_q <= '0;
    end else if (sum_q.valid) begin
      low_re_q <= low_re_sum[HalfW-1:0];
      low_im_q <= low_im_sum[HalfW-1:0];
      carry_re_q <= low_re_sum[HalfW];
      carry_im_q <= low_im_sum[HalfW];
      term_high_re_q <= term_re[AccW-1:HalfW];
      term_high_im_q <= term_im[AccW-1:HalfW];
    end
  end

  // --------------------------------------------------------------------------
  // Accumulator, high half
  // --------------------------------------------------------------------------
  assign high_re_base = low_q.first ? (HalfW'(init_re_q[4]) <<< InitShift) : high_re_q;
  assign high_im_base = low_q.first ? (HalfW'(init_im_q[4]) <<< InitShift) : high_im_q;
  assign high_re_sum  = high_re_base + term_high_re_q + HalfW'(carry_re_q);
  assign high_im_sum  = high_im_base + term_high_im_q + HalfW'(carry_im_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_re_q <= '0;
      high_im_q <= '0;
    end else if (low_q.valid) begin
      high_re_q <= high_re_sum;
      high_im_q <= high_im_sum;
    end
  end

  // --------------------------------------------------------------------------
  // Control pipeline and result
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q <= '0;
      product_q <= '0;
      sum_q <= '0;
      low_q <= '0;
      res_valid_q <= 1'b0;
      res_tag_q <= '0;
      res_re_q <= '0;
      res_im_q <= '0;
    end else if (flush_i) begin
      part_q <= '0;
      product_q <= '0;
      sum_q <= '0;
      low_q <= '0;
      res_valid_q <= 1'b0;
    end else begin
      part_q <= operand_q;
      product_q <= part_q;
      sum_q <= product_q;
      low_q <= sum_q;
      res_valid_q <= low_q.valid && low_q.last;
      if (low_q.valid && low_q.last) begin
        res_tag_q <= low_q.tag;
        res_re_q  <= {high_re_sum, low_re_q};
        res_im_q  <= {high_im_sum, low_im_q};
      end
    end
  end

  assign busy_o = operand_q.valid || part_q.valid || product_q.valid || sum_q.valid ||
      low_q.valid || res_valid_q;
  assign res_valid_o = res_valid_q;
  assign res_tag_o = res_tag_q;
  assign res_re_o = res_re_q;
  assign res_im_o = res_im_q;

  `LNT_ASSERT(FirstBeforeAccumulate, sum_q.valid && !sum_q.first |-> low_q.valid && !low_q.last)
  `LNT_ASSERT(InitOnlyOnFirst,
              op_valid_i && !op_first_i |-> op_init_re_i == '0 && op_init_im_i == '0)

endmodule
