// ============================================================================
// lnt_cov_lane.sv : covariance MAC lane for one row pair
// ============================================================================

`include "lnt_assert.svh"

module lnt_cov_lane #(
    parameter int unsigned Slots = 17,
    parameter int unsigned SlotW = 5,
    parameter int unsigned AccW  = 44
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             flush_i,
    input  logic                             op_valid_i,
    input  logic                             op_first_i,
    input  logic                 [SlotW-1:0] op_slot_i,
    input  lnt_prach_pkg::iq15_t             op_row_a_i,
    input  lnt_prach_pkg::iq15_t             op_col_a_i,
    input  lnt_prach_pkg::iq15_t             op_row_b_i,
    input  lnt_prach_pkg::iq15_t             op_col_b_i,
    input  logic                 [SlotW-1:0] read_slot_i,
    output logic                             busy_o,
    output logic signed          [ AccW-1:0] read_re_o,
    output logic signed          [ AccW-1:0] read_im_o
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned MantW = lnt_prach_pkg::MantW;
  localparam int unsigned ProductW = 2 * MantW;
  localparam int unsigned PairW = ProductW + 1;
  localparam int unsigned TermW = PairW + 1;
  localparam int unsigned LowW = AccW / 2;
  localparam int unsigned HighW = AccW - LowW;

  typedef struct packed {
    logic             valid;
    logic             first;
    logic [SlotW-1:0] slot;
  } ctrl_t;

  ctrl_t                               operand_q;
  ctrl_t                               product_q;
  ctrl_t                               pair_q;
  ctrl_t                               term_q;
  ctrl_t                               low_q;

  lnt_prach_pkg::iq15_t                row_a_q;
  lnt_prach_pkg::iq15_t                col_a_q;
  lnt_prach_pkg::iq15_t                row_b_q;
  lnt_prach_pkg::iq15_t                col_b_q;

  // Products per vector: row.i col.i, row.q col.q, row.q col.i, row.i col.q
  logic signed          [ProductW-1:0] product_a_q    [    4];
  logic signed          [ProductW-1:0] product_b_q    [    4];
  logic signed          [   PairW-1:0] pair_re_a_q;
  logic signed          [   PairW-1:0] pair_im_a_q;
  logic signed          [   PairW-1:0] pair_re_b_q;
  logic signed          [   PairW-1:0] pair_im_b_q;
  logic signed          [   TermW-1:0] term_re_q;
  logic signed          [   TermW-1:0] term_im_q;

  logic                 [    LowW-1:0] low_re_q       [Slots];
  logic                 [    LowW-1:0] low_im_q       [Slots];
  logic signed          [   HighW-1:0] high_re_q      [Slots];
  logic signed          [   HighW-1:0] high_im_q      [Slots];

  logic                 [   SlotW-1:0] low_index;
  logic                 [   SlotW-1:0] high_index;
  logic signed          [    AccW-1:0] term_re_wide;
  logic signed          [    AccW-1:0] term_im_wide;
  logic                 [      LowW:0] low_re_sum;
  logic                 [      LowW:0] low_im_sum;
  logic                                carry_re_q;
  logic                                carry_im_q;
  logic signed          [   HighW-1:0] term_high_re_q;
  logic signed          [   HighW-1:0] term_high_im_q;

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      operand_q <= '0;
    end else if (flush_i || !op_valid_i) begin
      operand_q <= '0;
    end else begin
      operand_q <= '{valid: 1'b1, first: op_first_i, slot: op_slot_i};
    end
  end

  // Operands hold their last value while idle to keep the multipliers quiet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_a_q <= '0;
      col_a_q <= '0;
      row_b_q <= '0;
      col_b_q <= '0;
    end else if (op_valid_i && !flush_i) begin
      row_a_q <= op_row_a_i;
      col_a_q <= op_col_a_i;
      row_b_q <= op_row_b_i;
      col_b_q <= op_col_b_i;
    end
  end

  `LNT_ASSERT(OperandsHeld_A, !op_valid_i || flush_i |=> $stable(row_a_q) && $stable(col_a_q)
                              && $stable(row_b_q) && $stable(col_b_q))

  // --------------------------------------------------------------------------
  // Products and sums
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int n = 0; n < 4; n++) begin
        product_a_q[n] <= '0;
        product_b_q[n] <= '0;
      end
      pair_re_a_q <= '0;
      pair_im_a_q <= '0;
      pair_re_b_q <= '0;
      pair_im_b_q <= '0;
      term_re_q   <= '0;
      term_im_q   <= '0;
    end else begin
      product_a_q[0] <= row_a_q.i * col_a_q.i;
      product_a_q[1] <= row_a_q.q * col_a_q.q;
      product_a_q[2] <= row_a_q.q * col_a_q.i;
      product_a_q[3] <= row_a_q.i * col_a_q.q;
      product_b_q[0] <= row_b_q.i * col_b_q.i;
      product_b_q[1] <= row_b_q.q * col_b_q.q;
      product_b_q[2] <= row_b_q.q * col_b_q.i;
      product_b_q[3] <= row_b_q.i * col_b_q.q;
      pair_re_a_q    <= PairW'(product_a_q[0]) + PairW'(product_a_q[1]);
      pair_im_a_q    <= PairW'(product_a_q[2]) - PairW'(product_a_q[3]);
      pair_re_b_q    <= PairW'(product_b_q[0]) + PairW'(product_b_q[1]);
      pair_im_b_q    <= PairW'(product_b_q[2]) - PairW'(product_b_q[3]);
      term_re_q      <= TermW'(pair_re_a_q) + TermW'(pair_re_b_q);
      term_im_q      <= TermW'(pair_im_a_q) + TermW'(pair_im_b_q);
    end
  end

  // --------------------------------------------------------------------------
  // Accumulators
  // --------------------------------------------------------------------------
  // Each accumulator is split in two halves, the high half one cycle behind with
  // the carry. The slot index doubles as the read address once the lane is idle.
  assign low_index = term_q.valid ? term_q.slot : read_slot_i;
  assign high_index = low_q.valid ? low_q.slot : read_slot_i;

  assign term_re_wide = AccW'(term_re_q);
  assign term_im_wide = AccW'(term_im_q);
  assign low_re_sum = {1'b0, (term_q.first ? '0 : low_re_q[low_index])} +
      {1'b0, term_re_wide[LowW-1:0]};
  assign low_im_sum = {1'b0, (term_q.first ? '0 : low_im_q[low_index])} +
      {1'b0, term_im_wide[LowW-1:0]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        low_re_q[s] <= '0;
        low_im_q[s] <= '0;
      end
      carry_re_q     <= 1'b0;
      carry_im_q     <= 1'b0;
      term_high_re_q <= '0;
      term_high_im_q <= '0;
    end else if (term_q.valid) begin
      low_re_q[low_index] <= low_re_sum[LowW-1:0];
      low_im_q[low_index] <= low_im_sum[LowW-1:0];
      carry_re_q          <= low_re_sum[LowW];
      carry_im_q          <= low_im_sum[LowW];
      term_high_re_q      <= term_re_wide[AccW-1:LowW];
      term_high_im_q      <= term_im_wide[AccW-1:LowW];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        high_re_q[s] <= '0;
        high_im_q[s] <= '0;
      end
    end else if (low_q.valid) begin
      high_re_q[high_index] <= (low_q.first ? '0 : high_re_q[high_index]) + term_high_re_q +
          HighW'(carry_re_q);
      high_im_q[high_index] <= (low_q.first ? '0 : high_im_q[high_index]) + term_high_im_q +
          HighW'(carry_im_q);
    end
  end

  // --------------------------------------------------------------------------
  // Control pipeline
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      product_q <= '0;
      pair_q    <= '0;
      term_q    <= '0;
      low_q     <= '0;
    end else if (flush_i) begin
      product_q <= '0;
      pair_q    <= '0;
      term_q    <= '0;
      low_q     <= '0;
    end else begin
      product_q <= operand_q;
      pair_q    <= product_q;
      term_q    <= pair_q;
      low_q     <= term_q;
    end
  end

  assign busy_o = operand_q.valid || product_q.valid || pair_q.valid || term_q.valid || low_q.valid;
  assign read_re_o = {high_re_q[high_index], low_re_q[low_index]};
  assign read_im_o = {high_im_q[high_index], low_im_q[low_index]};

  `LNT_ASSERT(SlotInRange, op_valid_i |-> op_slot_i < SlotW'(Slots))
  `LNT_ASSERT(ReadWhenIdle, !busy_o |-> read_slot_i < SlotW'(Slots))

endmodule
