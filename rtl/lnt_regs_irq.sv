// ============================================================================
// lnt_regs_irq.sv : interrupt status of one context page
// ============================================================================

`include "lnt_assert.svh"

module lnt_regs_irq
  import lnt_prach_pkg::*;
#(
    parameter int unsigned IrqW = 8
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // events
    input  logic                   report_done_i,
    input  occ_status_e            report_status_i,
    input  logic                   push_done_i,
    input  logic        [     3:0] push_reason_i,
    input  logic                   discard_i,
    input  logic                   abort_miss_i,
    input  logic                   bus_error_i,
    input  logic                   ring_full_i,
    input  logic                   ring_cfg_i,
    // status register
    input  logic                   reset_i,
    input  logic        [IrqW-1:0] clear_i,
    input  logic        [IrqW-1:0] enable_i,
    output logic        [IrqW-1:0] status_o,
    output logic                   pending_o
);

  typedef enum int unsigned {
    IRQ_REPORT      = 0,
    IRQ_PUSH_REJECT = 1,
    IRQ_OCC_ERROR   = 2,
    IRQ_DISCARD     = 3,
    IRQ_ABORT_MISS  = 4,
    IRQ_BUS_ERROR   = 5,
    IRQ_RING_FULL   = 6,
    IRQ_RING_CFG    = 7
  } irq_bit_e;

  logic [IrqW-1:0] event_bits;
  logic [IrqW-1:0] status_d;
  logic [IrqW-1:0] status_q;
  logic            ring_full_q;

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  always_comb begin
    event_bits                  = '0;
    event_bits[IRQ_REPORT]      = report_done_i;
    event_bits[IRQ_PUSH_REJECT] = push_done_i && push_reason_i != '0;
    event_bits[IRQ_OCC_ERROR]   = report_done_i && report_status_i != ST_OK;
    event_bits[IRQ_DISCARD]     = discard_i;
    event_bits[IRQ_ABORT_MISS]  = abort_miss_i;
    event_bits[IRQ_BUS_ERROR]   = bus_error_i;
    event_bits[IRQ_RING_FULL]   = ring_full_i && !ring_full_q;
    event_bits[IRQ_RING_CFG]    = ring_cfg_i;
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  // A new event wins over a clear in the same cycle. The context reset wins
  // over both, so a report committed in the reset's access phase leaves no
  // bit behind.
  assign status_d = reset_i ? '0 : ((status_q & ~clear_i) | event_bits);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q    <= '0;
      ring_full_q <= 1'b0;
    end else begin
      status_q    <= status_d;
      ring_full_q <= ring_full_i;
    end
  end

  assign status_o  = status_d;
  assign pending_o = |(status_d & enable_i);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(IrqWidth_A, IrqW == IRQ_RING_CFG + 1)
  `LNT_ASSERT(EventSets_A, |event_bits && !reset_i |=> (status_q & $past(event_bits)) == $past
                           (event_bits))
  `LNT_ASSERT(ResetClears_A, reset_i |=> status_q == '0)
  `LNT_COVER(EventWinsClear_C, |(event_bits & clear_i & status_q))

endmodule
