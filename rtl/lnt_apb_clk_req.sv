// ============================================================================
// lnt_apb_clk_req.sv : register bank clock request
// ============================================================================

`include "lnt_assert.svh"

module lnt_apb_clk_req (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic psel_i,
    input  logic penable_i,
    input  logic pwrite_i,
    input  logic pready_i,
    output logic req_o
);

  // This is the decode condition of lnt_regs, restricted to writes. It is
  // repeated outside the register file so that lnt_regs keeps no path from a
  // port input to a port output.
  assign req_o = psel_i && pwrite_i && (!penable_i || !pready_i);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // The bank clock runs in the cycle after a request, which must cover every
  // write access phase
  `LNT_ASSERT(AccessRequested_A, psel_i && penable_i && pwrite_i |-> $past(req_o))
  `LNT_COVER(SetupRequest_C, req_o && !penable_i)
  `LNT_COVER(LateRequest_C, req_o && penable_i)

endmodule
