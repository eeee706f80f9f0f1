// ============================================================================
// fv_lnt_shift_plan.sv : formal harness for the plan item protocol of lnt_shift_plan
// ============================================================================

`include "lnt_assert.svh"

module fv_lnt_shift_plan
  import lnt_prach_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      start_i,
    input logic                      type_b_i,
    input logic     [      LraW-1:0] ncs_i,
    input logic     [ PreambleW-1:0] preambles_i,
    input logic     [RootCountW-1:0] roots_i,
    input entry_t                    entry_i,
    input logic                      flush_i,
    input logic                      du_valid_i,
    input root_du_t                  du_i,
    input logic                      plan_ready_i,
    input logic                      item_ready_i
);

  localparam int unsigned SinceW = 3;
  localparam int unsigned FirstItem = 4;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  // The solver starts from an arbitrary state, so the first cycle is held in
  // reset. This is the only register that relies on an initial value.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // --------------------------------------------------------------------------
  // Planner under proof
  // --------------------------------------------------------------------------
  logic       du_ready;
  logic       plan_valid;
  root_plan_t plan;
  logic       item_valid;
  plan_item_t item;
  logic       busy;
  logic       start;

  // The correlator starts an occasion only when the planner is idle, never
  // in a flush cycle, and with a configuration the queue admits
  assign start = start_i && !busy && !flush_i;

  always_comb begin
    if (!first_q) begin
      assume (ncs_i >= LraW'(MinRestrictedNcs) && ncs_i <= LraW'(LraLong));
      assume (preambles_i != '0 && preambles_i <= PreambleW'(MaxPreambles));
      assume (roots_i != '0 && roots_i <= RootCountW'(MaxRoots));
      assume (du_i.du != '0 && du_i.du <= DuW'(LraLong / 2));
    end
  end

  lnt_shift_plan u_plan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .cs_set_i    (type_b_i ? CS_TYPE_B : CS_TYPE_A),
      .ncs_i       (ncs_i),
      .preambles_i (preambles_i),
      .roots_i     (roots_i),
      .entry_i     (entry_i),
      .flush_i     (flush_i),
      .du_valid_i  (du_valid_i),
      .du_ready_o  (du_ready),
      .du_i        (du_i),
      .plan_valid_o(plan_valid),
      .plan_ready_i(plan_ready_i),
      .plan_o      (plan),
      .item_valid_o(item_valid),
      .item_ready_i(item_ready_i),
      .item_o      (item),
      .busy_o      (busy)
  );

  // --------------------------------------------------------------------------
  // Protocol monitor
  // --------------------------------------------------------------------------

  // The monitor follows one occasion from its start: its entry, the zones left
  // in the current root, whether the last root plan has been handed over
  // (tail) and whether its PLAN_END has left (ended). A stalled item is kept
  // to compare it with the next cycle.
  logic                    item_fire;
  logic                    plan_fire;
  entry_t                  entry_q;
  logic       [ ZoneW-1:0] left_q;
  logic                    tail_q;
  logic                    last_head_q;
  logic                    ended_q;
  logic                    stall_q;
  logic                    flush_q;
  plan_item_t              held_q;
  logic       [SinceW-1:0] since_q;

  assign item_fire = item_valid && item_ready_i;
  assign plan_fire = plan_valid && plan_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q     <= '0;
      left_q      <= '0;
      tail_q      <= 1'b0;
      last_head_q <= 1'b0;
      ended_q     <= 1'b1;
      stall_q     <= 1'b0;
      flush_q     <= 1'b0;
      held_q      <= '0;
      since_q     <= '0;
    end else begin
      stall_q <= item_valid && !item_ready_i && !flush_i;
      flush_q <= flush_i;
      held_q  <= item;
      if (start) begin
        since_q <= '0;
      end else if (since_q != '1) begin
        since_q <= since_q + SinceW'(1);
      end
      if (start) begin
        entry_q     <= entry_i;
        left_q      <= '0;
        tail_q      <= 1'b0;
        last_head_q <= 1'b0;
        ended_q     <= 1'b0;
      end else if (flush_i) begin
        tail_q  <= 1'b0;
        ended_q <= 1'b1;
      end else begin
        if (plan_fire && plan.last) begin
          tail_q <= 1'b1;
        end
        if (item_fire && item.kind == PLAN_ROOT) begin
          left_q      <= item.zones;
          last_head_q <= tail_q;
        end else if (item_fire && item.kind == PLAN_ZONE) begin
          left_q <= left_q - ZoneW'(1);
        end
        if (item_fire && item.kind == PLAN_END) begin
          tail_q  <= 1'b0;
          ended_q <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
  logic item_owned;
  logic item_order;
  logic head_zones;
  logic tail_no_gap;
  logic item_held;
  logic flush_clears;
  logic first_late;
  logic ended_idle;

  // Items belong to the occasion started last and follow its walk
  assign item_owned = !item_valid || (!ended_q && item.entry == entry_q);
  assign item_order = !item_valid || ((left_q != '0) == (item.kind == PLAN_ZONE)) &&
      (item.kind != PLAN_ROOT || !last_head_q) && (item.kind != 2'd3);
  assign head_zones = !(item_valid && item.kind == PLAN_ROOT) ||
      (item.zones != '0 && item.zones <= ZoneW'(MaxZones));

  // From the hand-over of the last root plan to the PLAN_END there is no gap
  assign tail_no_gap = !tail_q || item_valid;

  // A stalled item stays, a flush withdraws it, and nothing comes within the
  // first cycles after a start or after the PLAN_END
  assign item_held = !stall_q || (item_valid && item == held_q);
  assign flush_clears = !flush_q || (!item_valid && !busy);
  assign first_late = !item_valid || since_q >= SinceW'(FirstItem);
  assign ended_idle = !ended_q || !item_valid;

  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      assert (item_owned);
      assert (item_order);
      assert (head_zones);
      assert (tail_no_gap);
      assert (item_held);
      assert (flush_clears);
      assert (first_late);
      assert (ended_idle);
    end
  end

  `LNT_ASSERT(ItemOwned_A, item_owned)
  `LNT_ASSERT(ItemOrder_A, item_order)
  `LNT_ASSERT(HeadZones_A, head_zones)
  `LNT_ASSERT(TailNoGap_A, tail_no_gap)
  `LNT_ASSERT(ItemHeld_A, item_held)
  `LNT_ASSERT(FlushClears_A, flush_clears)
  `LNT_ASSERT(FirstLate_A, first_late)
  `LNT_ASSERT(EndedIdle_A, ended_idle)

endmodule
