// ============================================================================
// lnt_det_norm.sv : power mantissa and exponent
// ============================================================================

`include "lnt_assert.svh"

module lnt_det_norm
  import lnt_prach_pkg::*;
#(
    parameter int unsigned ValueW = 48
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  valid_i,
    input  logic [    ValueW-1:0] value_i,
    output logic                  valid_o,
    output logic [PowerMantW-1:0] mant_o,
    output logic [ PowerExpW-1:0] exp_o
);

  logic [ValueW-1:0] value_q;
  logic [PowerExpW-1:0] exp_d;
  logic [PowerExpW-1:0] exp_q;
  logic [ValueW-1:0] shifted;
  logic [PowerMantW-1:0] mant_q;
  logic [PowerExpW-1:0] exp_out_q;
  logic [1:0] valid_q;

  // --------------------------------------------------------------------------
  // Exponent from the leading one
  // --------------------------------------------------------------------------
  always_comb begin
    exp_d = '0;
    for (int b = PowerMantW; b < ValueW; b++) begin
      if (value_i[b]) begin
        exp_d = PowerExpW'(b - PowerMantW + 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    value_q <= value_i;
    exp_q   <= exp_d;
  end

  // --------------------------------------------------------------------------
  // Mantissa
  // --------------------------------------------------------------------------
  assign shifted = value_q >> exp_q;

  always_ff @(posedge clk_i) begin
    mant_q    <= shifted[PowerMantW-1:0];
    exp_out_q <= exp_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], valid_i};
    end
  end

  assign valid_o = valid_q[1];
  assign mant_o  = mant_q;
  assign exp_o   = exp_out_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT_INIT(ExponentFits_A, ValueW - PowerMantW < (1 << PowerExpW))
  `LNT_ASSERT(MantissaFits_A, valid_q[0] |-> (shifted >> PowerMantW) == '0)

endmodule
