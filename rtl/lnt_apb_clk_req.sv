// ============================================================================
// lnt_apb_clk_req.sv : register bank and weight clock requests
// ============================================================================

`include "lnt_assert.svh"

module lnt_apb_clk_req (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               psel_i,
    input  logic                               penable_i,
    input  logic                               pwrite_i,
    input  logic [lnt_prach_pkg::ApbAddrW-1:0] paddr_i,
    input  logic                               pready_i,
    output logic                               req_o,
    output logic                               weight_req_o
);

  import lnt_prach_pkg::*;

  localparam logic [PageOffsetW-1:0] AddrWaddr = 12'h070;
  localparam logic [PageOffsetW-1:0] AddrWdata = 12'h074;
  localparam logic [PageOffsetW-1:0] AddrWcmd = 12'h078;

  logic                   decode;
  logic [PageOffsetW-1:0] offset;
  logic                   context_page;
  logic                   weight_access;

  // This is the decode condition of lnt_regs. It is repeated outside the
  // register file so that lnt_regs keeps no path from a port input to a port
  // output.
  assign decode = psel_i && (!penable_i || !pready_i);

  // Weight accesses that the weight domain performs: WADDR and WCMD writes
  // and WDATA reads and writes of a context page. The request also stays up
  // in the wait states of a WDATA read, one cycle longer than needed. Pages
  // above NUM_CONTEXTS are not told apart here, because their transfers
  // change nothing.
  assign offset = paddr_i[PageOffsetW-1:0];
  assign context_page = paddr_i[ApbAddrW-1:PageOffsetW] != '0;
  assign weight_access = context_page &&
      ((offset == AddrWdata) || (pwrite_i && (offset == AddrWaddr || offset == AddrWcmd)));
  assign weight_req_o = decode && weight_access;

  // A weight register write changes no bank flop, and its request and
  // response flops run on the ungated clock, so it leaves the bank gated.
  // The report writer, which follows the bank enable, then stays gated too.
  assign req_o = decode && pwrite_i && !weight_access;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // The bank clock runs in the cycle after a request, which must cover every
  // write access phase outside the weight registers
  `LNT_ASSERT(AccessRequested_A, psel_i && penable_i && pwrite_i && !weight_access |-> $past(req_o))
  `LNT_ASSERT(WeightAccessRequested_A, psel_i && penable_i && weight_access |-> $past(weight_req_o))
  `LNT_ASSERT(WeightLeavesBank_A, weight_access |-> !req_o)
  `LNT_COVER(SetupRequest_C, req_o && !penable_i)
  `LNT_COVER(LateRequest_C, req_o && penable_i)
  `LNT_COVER(WeightRequest_C, weight_req_o && !penable_i)

endmodule
