// ============================================================================
// lnt_det_quot.sv : quotient and remainder by the sequence length 839
// ============================================================================

`include "lnt_assert.svh"

module lnt_det_quot
  import lnt_prach_pkg::*;
#(
    localparam int unsigned DividendW = 20,
    localparam int unsigned QuotW     = 10
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 valid_i,
    input  logic [DividendW-1:0] value_i,
    output logic                 valid_o,
    output logic [    QuotW-1:0] quot_o,
    output logic [     LraW-1:0] rem_o
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  // 1250 / 2^20 lies above 1 / 839 by less than 0.21 / 2^20, so the estimate
  // is the quotient or one above it for every dividend below 2^20
  localparam int unsigned ScaleShift = 20;
  localparam int unsigned Reciprocal = 1250;
  localparam int unsigned ProductW = DividendW + 11;
  localparam int unsigned EstimateW = QuotW + 1;
  localparam int unsigned BackW = EstimateW + LraW;
  localparam int unsigned RestW = DividendW + 1;

  logic [2:0] valid_q;
  logic [DividendW-1:0] value_q[2];
  logic [ProductW-1:0] product_q;
  logic [EstimateW-1:0] estimate_q;
  logic [BackW-1:0] back_q;
  logic signed [RestW:0] rest;
  logic [QuotW-1:0] quot_q;
  logic [LraW-1:0] rem_q;

  // --------------------------------------------------------------------------
  // Valid pipe
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[1:0], valid_i};
    end
  end

  // --------------------------------------------------------------------------
  // Reciprocal estimate
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      value_q[0] <= value_i;
      product_q  <= ProductW'(value_i) * ProductW'(Reciprocal);
    end
  end

  // --------------------------------------------------------------------------
  // Back product
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (valid_q[0]) begin
      value_q[1] <= value_q[0];
      estimate_q <= product_q[ProductW-1:ScaleShift];
      back_q     <= BackW'(product_q[ProductW-1:ScaleShift]) * BackW'(LraLong);
    end
  end

  // --------------------------------------------------------------------------
  // Correction
  // --------------------------------------------------------------------------
  assign rest = $signed({2'b0, value_q[1]}) - $signed((RestW + 1)'(back_q));

  always_ff @(posedge clk_i) begin
    if (valid_q[1]) begin
      if (rest < 0) begin
        quot_q <= QuotW'(estimate_q - EstimateW'(1));
        rem_q  <= LraW'(rest + (RestW + 1)'(LraLong));
      end else begin
        quot_q <= QuotW'(estimate_q);
        rem_q  <= LraW'(rest);
      end
    end
  end

  assign valid_o = valid_q[2];
  assign quot_o  = quot_q;
  assign rem_o   = rem_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT_KNOWN(ValidKnown_A, valid_i)
  `LNT_ASSERT(RestInRange_A, valid_q[1] |-> rest >= -$signed((RestW + 1)'(LraLong))
                             && rest < $signed((RestW + 1)'(LraLong)))
  `LNT_ASSERT(OperandsHeld_A, !valid_i |=> $stable(product_q))
  `LNT_COVER(EstimateHigh_C, valid_q[1] && rest < 0)

endmodule
