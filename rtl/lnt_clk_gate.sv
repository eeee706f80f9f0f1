// ============================================================================
// lnt_clk_gate.sv : integrated clock gate wrapper
// ============================================================================

`include "lnt_assert.svh"

module lnt_clk_gate (
    input  logic clk_i,
    input  logic en_i,
    input  logic test_en_i,
    output logic clk_o
);

`ifdef LNT_ASAP7

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk_i),
      .ENA (en_i),
      .SE  (test_en_i),
      .GCLK(clk_o)
  );

`else

  logic enable_q;

  // Enable latch, transparent while the clock is low
  always_latch begin
    if (!clk_i) begin
      enable_q = en_i || test_en_i;
    end
  end

  assign clk_o = clk_i && enable_q;

`endif

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_CLK(EnableKnown_A, !$isunknown({en_i, test_en_i}), clk_i, 1'b1)

endmodule
