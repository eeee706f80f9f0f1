// ============================================================================
// lnt_corr_walk.sv : root fetch and restricted-set root walk
// ============================================================================

`include "lnt_assert.svh"

module lnt_corr_walk
  import lnt_prach_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        start_i,
    input  logic                        flush_i,
    input  cs_set_e                     cs_set_i,
    input  logic       [      LraW-1:0] ncs_i,
    input  logic       [ PreambleW-1:0] preambles_i,
    input  logic       [RootCountW-1:0] roots_i,
    input  entry_t                      entry_i,
    input  logic                        restricted_i,
    input  logic                        du_valid_i,
    output logic                        du_ready_o,
    input  root_du_t                    du_i,
    input  logic                        idle_i,
    input  logic                        wait_i,
    input  logic                        change_i,
    input  logic       [RootCountW-1:0] root_i,
    input  logic       [RootCountW-1:0] root_count_i,
    input  logic                        fetch_i,
    output logic                        root_re_o,
    output logic       [           5:0] root_index_o,
    output logic                        root_valid_o,
    output logic                        held_o,
    output logic                        zones_o,
    output logic                        last_o,
    output logic                        stop_o,
    output logic                        take_o,
    output logic                        skip_o,
    output logic                        quiet_o,
    output logic                        item_valid_o,
    input  logic                        item_ready_i,
    output plan_item_t                  item_o,
    output logic                        busy_o
);

  // Root fetch
  logic [RootCountW-1:0] fetch_index_q;
  logic fetch_wait_q;

  // Held plan
  logic plan_held_q;
  root_plan_t plan_q;
  logic cur_last_q;
  logic walk_end_q;
  logic drain_quiet_q;
  logic take_plan;
  logic skip_root;
  logic walk_stop;

  // Shift planner
  logic root_plan_valid;
  logic root_plan_ready;
  root_plan_t root_plan;
  logic plan_du_ready;

  // --------------------------------------------------------------------------
  // Root fetch
  // --------------------------------------------------------------------------

  // Root r + 1 is fetched as soon as root r was taken, so its inverse search
  // runs under the transforms of root r
  // A root read in a flush cycle is dropped, since the fetch restarts
  assign root_re_o = fetch_i && !fetch_wait_q && !walk_end_q && (fetch_index_q < root_count_i);
  assign root_index_o = fetch_index_q[5:0];
  assign root_valid_o = fetch_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_index_q <= '0;
      fetch_wait_q  <= 1'b0;
    end else if (start_i || flush_i) begin
      fetch_index_q <= '0;
      fetch_wait_q  <= 1'b0;
    end else begin
      fetch_wait_q <= root_re_o;
      if (root_re_o) begin
        fetch_index_q <= fetch_index_q + RootCountW'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Shift planner
  // --------------------------------------------------------------------------
  lnt_shift_plan u_plan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .cs_set_i    (cs_set_i),
      .ncs_i       (ncs_i),
      .preambles_i (preambles_i),
      .roots_i     (roots_i),
      .entry_i     (entry_i),
      .flush_i     (flush_i),
      .du_valid_i  (du_valid_i && restricted_i),
      .du_ready_o  (plan_du_ready),
      .du_i        (du_i),
      .plan_valid_o(root_plan_valid),
      .plan_ready_i(root_plan_ready),
      .plan_o      (root_plan),
      .item_valid_o(item_valid_o),
      .item_ready_i(item_ready_i),
      .item_o      (item_o),
      .busy_o      (busy_o)
  );

  // The unrestricted set has no use for the shift distance
  assign du_ready_o = restricted_i ? plan_du_ready : 1'b1;

  // --------------------------------------------------------------------------
  // Held plan
  // --------------------------------------------------------------------------

  // The plan of the next root waits here until the root is taken or skipped.
  // The generator prepares a root only after the previous one left it, so
  // one plan is held at most.
  assign take_plan = restricted_i && !flush_i && ((wait_i && plan_q.zones != '0) || change_i);
  assign skip_root = restricted_i && !flush_i && wait_i && (plan_q.zones == '0);
  assign walk_stop = plan_q.last || (root_i + RootCountW'(1) == root_count_i);
  assign root_plan_ready = !plan_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_held_q   <= 1'b0;
      plan_q        <= '0;
      cur_last_q    <= 1'b0;
      walk_end_q    <= 1'b0;
      drain_quiet_q <= 1'b0;
    end else if (start_i || flush_i) begin
      plan_held_q   <= 1'b0;
      plan_q        <= '0;
      cur_last_q    <= 1'b0;
      walk_end_q    <= 1'b0;
      drain_quiet_q <= 1'b0;
    end else begin
      if (root_plan_valid && root_plan_ready) begin
        plan_held_q <= 1'b1;
        plan_q      <= root_plan;
      end else if (take_plan || skip_root) begin
        plan_held_q <= 1'b0;
      end
      if (take_plan) begin
        cur_last_q <= plan_q.last;
      end
      if ((take_plan && plan_q.last) || (skip_root && walk_stop)) begin
        walk_end_q <= 1'b1;
      end
      if (skip_root && walk_stop) begin
        drain_quiet_q <= 1'b1;
      end else if (idle_i) begin
        drain_quiet_q <= 1'b0;
      end
    end
  end

  assign held_o  = plan_held_q;
  assign zones_o = (plan_q.zones != '0);
  assign last_o  = cur_last_q;
  assign stop_o  = walk_stop;
  assign take_o  = take_plan;
  assign skip_o  = skip_root;
  assign quiet_o = drain_quiet_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(WalkOnlyRestricted_A, take_plan || skip_root || plan_held_q |-> restricted_i)
  `LNT_ASSERT(TakeOrSkip_A, !(take_plan && skip_root))
  `LNT_ASSERT(NoFetchAfterWalk_A, walk_end_q |-> !root_re_o)
  `LNT_COVER(SkippedRoot_C, skip_root)
  `LNT_COVER(WalkEndsSkipped_C, skip_root && walk_stop)

endmodule
