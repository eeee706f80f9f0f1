// ============================================================================
// lnt_white_lane.sv : forward substitution lane for two vectors
// ============================================================================

`include "lnt_assert.svh"

module lnt_white_lane #(
    parameter int unsigned NumStreams = 16,
    parameter int unsigned XWidth     = 30
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    // Input vectors
    input  logic                                                load_i,
    input  logic                                                load_slot_i,
    input  lnt_prach_pkg::iq15_t                                load_data_i [2][NumStreams],
    // Multiply stage
    input  logic                                                mac_i,
    input  logic                                                mac_vector_i,
    input  logic                   [    $clog2(NumStreams)-1:0] mac_col_i,
    input  lnt_prach_pkg::cplx16_t                              factor_i,
    // Product stage, two stages ahead of the accumulator
    input  logic                   [                       3:0] term_shift_i,
    // Input read, one stage ahead of the accumulator
    input  logic                                                z_read_i,
    input  logic                                                z_slot_i,
    input  logic                                                z_vector_i,
    input  logic                   [    $clog2(NumStreams)-1:0] z_row_i,
    // Accumulate stage
    input  logic                                                acc_mac_i,
    input  logic                                                acc_diag_i,
    input  logic                   [lnt_prach_pkg::FactorW-1:0] acc_recip_i,
    input  logic                   [                       3:0] acc_down_i,
    // Result stage
    input  logic                                                res_diag_i,
    input  logic                                                res_vector_i,
    input  logic                   [    $clog2(NumStreams)-1:0] res_row_i,
    output logic signed            [                XWidth-1:0] x_re_o      [2],
    output logic signed            [                XWidth-1:0] x_im_o      [2],
    output logic                                                sat_o
);

  import lnt_prach_pkg::*;

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  // Product L x X is 16 x 30 bits, one complex part is below 2^45 in
  // magnitude, and at most 15 terms plus z x 2^8 stay below 2^49, so a
  // 50-bit accumulator is exact. acc x rm is 66 bits before rounding.
  localparam int unsigned XW = XWidth;
  localparam int unsigned LW = FactorW;
  localparam int unsigned ProdW = LW + XW;
  localparam int unsigned TermW = ProdW + 1;
  localparam int unsigned AccW = 50;
  localparam int unsigned HalfW = 25;
  localparam int unsigned HalfProdW = HalfW + LW + 1;
  localparam int unsigned FullW = AccW + LW + 1;
  localparam int unsigned RoundW = FullW - 15;
  localparam int unsigned ZShift = 8;
  localparam int unsigned RoundBit = 14;

  typedef logic signed [XW-1:0] x_t;
  typedef logic signed [AccW-1:0] acc_t;

  // --------------------------------------------------------------------------
  // Input vector store, two batch slots
  // --------------------------------------------------------------------------
  iq15_t z_q[2][2][NumStreams];

  always_ff @(posedge clk_i) begin
    if (load_i) begin
      for (int vector = 0; vector < 2; vector++) begin
        for (int stream = 0; stream < NumStreams; stream++) begin
          z_q[load_slot_i][vector][stream] <= load_data_i[vector][stream];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Solved values
  // --------------------------------------------------------------------------
  x_t x_re_q[2][NumStreams];
  x_t x_im_q[2][NumStreams];

  // --------------------------------------------------------------------------
  // Multiply stage
  // --------------------------------------------------------------------------
  logic signed [LW-1:0] op_l_re_q;
  logic signed [LW-1:0] op_l_im_q;
  x_t op_x_re_q;
  x_t op_x_im_q;

  // Operands hold their last value outside a multiply to keep the array quiet
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_l_re_q <= '0;
      op_l_im_q <= '0;
      op_x_re_q <= '0;
      op_x_im_q <= '0;
    end else if (mac_i) begin
      op_l_re_q <= factor_i.re;
      op_l_im_q <= factor_i.im;
      op_x_re_q <= x_re_q[mac_vector_i][mac_col_i];
      op_x_im_q <= x_im_q[mac_vector_i][mac_col_i];
    end
  end

  logic signed [ProdW-1:0] prod_rr_q;
  logic signed [ProdW-1:0] prod_ii_q;
  logic signed [ProdW-1:0] prod_ri_q;
  logic signed [ProdW-1:0] prod_ir_q;

  always_ff @(posedge clk_i) begin
    prod_rr_q <= ProdW'(op_l_re_q) * ProdW'(op_x_re_q);
    prod_ii_q <= ProdW'(op_l_im_q) * ProdW'(op_x_im_q);
    prod_ri_q <= ProdW'(op_l_re_q) * ProdW'(op_x_im_q);
    prod_ir_q <= ProdW'(op_l_im_q) * ProdW'(op_x_re_q);
  end

  `LNT_ASSERT(ProductOperandsHeld_A, !mac_i |=> $stable(op_l_re_q) && $stable(op_l_im_q) && $stable
                                     (op_x_re_q) && $stable(op_x_im_q))

  // --------------------------------------------------------------------------
  // Term stage
  // --------------------------------------------------------------------------
  // The term is aligned to its column scale here rather than in the
  // accumulator, so the shift amount is registered at the lane input and the
  // accumulator path holds only the subtraction.
  logic [3:0] term_shift_q;
  logic signed [TermW-1:0] product_re;
  logic signed [TermW-1:0] product_im;
  logic signed [TermW-1:0] term_re_q;
  logic signed [TermW-1:0] term_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      term_shift_q <= '0;
    end else begin
      term_shift_q <= term_shift_i;
    end
  end

  assign product_re = TermW'(prod_rr_q) - TermW'(prod_ii_q);
  assign product_im = TermW'(prod_ri_q) + TermW'(prod_ir_q);

  always_ff @(posedge clk_i) begin
    term_re_q <= product_re >>> term_shift_q;
    term_im_q <= product_im >>> term_shift_q;
  end

  // --------------------------------------------------------------------------
  // Accumulate stage
  // --------------------------------------------------------------------------
  acc_t  acc_re_q     [2];
  acc_t  acc_im_q     [2];
  acc_t  base_re;
  acc_t  base_im;
  acc_t  step_re;
  acc_t  step_im;
  iq15_t z_value_q;
  logic  acc_first_q;
  logic  acc_vector_q;

  always_ff @(posedge clk_i) begin
    if (z_read_i) begin
      z_value_q <= z_q[z_slot_i][z_vector_i][z_row_i];
    end
  end

  // An operation starts from the input value when it read one in the stage
  // before, and takes the vector of that read
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_first_q  <= 1'b0;
      acc_vector_q <= 1'b0;
    end else begin
      acc_first_q  <= z_read_i;
      acc_vector_q <= z_vector_i;
    end
  end

  always_comb begin
    if (acc_first_q) begin
      base_re = AccW'(z_value_q.i) <<< ZShift;
      base_im = AccW'(z_value_q.q) <<< ZShift;
    end else begin
      base_re = acc_re_q[acc_vector_q];
      base_im = acc_im_q[acc_vector_q];
    end
    step_re = AccW'(term_re_q);
    step_im = AccW'(term_im_q);
  end

  always_ff @(posedge clk_i) begin
    if (acc_mac_i) begin
      acc_re_q[acc_vector_q] <= base_re - step_re;
      acc_im_q[acc_vector_q] <= base_im - step_im;
    end
  end

  // --------------------------------------------------------------------------
  // Reciprocal multiply, split in halves
  // --------------------------------------------------------------------------
  acc_t div_re_q;
  acc_t div_im_q;
  logic [LW-1:0] div_recip_q;
  logic [3:0] div_down_q;
  logic [3:0] round_down_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_re_q    <= '0;
      div_im_q    <= '0;
      div_recip_q <= '0;
      div_down_q  <= '0;
    end else if (acc_diag_i) begin
      div_re_q    <= base_re;
      div_im_q    <= base_im;
      div_recip_q <= acc_recip_i;
      div_down_q  <= acc_down_i;
    end
  end

  logic signed [HalfProdW-1:0] half_re_hi_q;
  logic signed [HalfProdW-1:0] half_re_lo_q;
  logic signed [HalfProdW-1:0] half_im_hi_q;
  logic signed [HalfProdW-1:0] half_im_lo_q;
  logic signed [HalfProdW-1:0] recip_ext;

  assign recip_ext = HalfProdW'({1'b0, div_recip_q});

  always_ff @(posedge clk_i) begin
    half_re_hi_q <= HalfProdW'($signed(div_re_q[AccW-1:HalfW])) * recip_ext;
    half_re_lo_q <= HalfProdW'($signed({1'b0, div_re_q[HalfW-1:0]})) * recip_ext;
    half_im_hi_q <= HalfProdW'($signed(div_im_q[AccW-1:HalfW])) * recip_ext;
    half_im_lo_q <= HalfProdW'($signed({1'b0, div_im_q[HalfW-1:0]})) * recip_ext;
    round_down_q <= div_down_q;
  end

  `LNT_ASSERT(RecipOperandsHeld_A, !acc_diag_i |=> $stable(div_re_q) && $stable(div_im_q)
                                   && $stable(div_recip_q))

  // --------------------------------------------------------------------------
  // Round and saturate
  // --------------------------------------------------------------------------
  logic signed [FullW-1:0] full_re;
  logic signed [FullW-1:0] full_im;
  logic signed [RoundW-1:0] round_re;
  logic signed [RoundW-1:0] round_im;
  x_t x_re;
  x_t x_im;
  logic sat_re;
  logic sat_im;

  localparam logic signed [RoundW-1:0] XMax = RoundW'((1 << (XW - 1)) - 1);
  localparam logic signed [RoundW-1:0] XMin = -RoundW'(1 << (XW - 1));

  function automatic x_t sat_x(logic signed [RoundW-1:0] value, output logic hit);
    hit = 1'b1;
    if (value > XMax) begin
      return x_t'(XMax);
    end
    if (value < XMin) begin
      return x_t'(XMin);
    end
    hit = 1'b0;
    return x_t'(value);
  endfunction

  always_comb begin
    // The row scale can exceed the row's own reciprocal exponent, which
    // moves the rounding point up by the difference
    full_re  = (FullW'(half_re_hi_q) <<< HalfW) + FullW'(half_re_lo_q)
             + (FullW'(1) <<< (RoundBit + 32'(round_down_q)));
    full_im  = (FullW'(half_im_hi_q) <<< HalfW) + FullW'(half_im_lo_q)
             + (FullW'(1) <<< (RoundBit + 32'(round_down_q)));
    round_re = RoundW'(full_re >>> (15 + 32'(round_down_q)));
    round_im = RoundW'(full_im >>> (15 + 32'(round_down_q)));
    x_re = sat_x(round_re, sat_re);
    x_im = sat_x(round_im, sat_im);
  end

  always_ff @(posedge clk_i) begin
    if (res_diag_i) begin
      x_re_q[res_vector_i][res_row_i] <= x_re;
      x_im_q[res_vector_i][res_row_i] <= x_im;
    end
  end

  // --------------------------------------------------------------------------
  // Output pair
  // --------------------------------------------------------------------------
  x_t out_re_q[2];
  x_t out_im_q[2];

  always_ff @(posedge clk_i) begin
    if (res_diag_i) begin
      out_re_q[res_vector_i] <= x_re;
      out_im_q[res_vector_i] <= x_im;
    end
  end

  // Saturation flag
  logic sat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= 1'b0;
    end else begin
      sat_q <= res_diag_i && (sat_re || sat_im);
    end
  end

  assign x_re_o = out_re_q;
  assign x_im_o = out_im_q;
  assign sat_o  = sat_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(OneStage_A, !(acc_mac_i && acc_diag_i))

endmodule
