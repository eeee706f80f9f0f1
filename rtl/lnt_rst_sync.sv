// ============================================================================
// lnt_rst_sync.sv : reset synchronizer
// ============================================================================

`include "lnt_assert.svh"

module lnt_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic test_mode_i,
    output logic rst_no
);

  logic [1:0] sync_q;

  // Asynchronous assert, two-flop release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  // Scan test drives the reset directly
  assign rst_no = test_mode_i ? rst_ni : sync_q[1];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_KNOWN(TestModeKnown_A, test_mode_i)
  `LNT_ASSERT(ReleaseAfterTwo_A, !test_mode_i && $rose(rst_no) |-> $past(rst_ni, 2))

endmodule
