// ============================================================================
// lnt_det_plan.sv : shift plan store of the restricted sets
// ============================================================================

`include "lnt_assert.svh"

module lnt_det_plan
  import lnt_prach_pkg::*;
#(
    parameter  int unsigned JobSlots = 4,
    localparam int unsigned SlotW    = $clog2(JobSlots),
    localparam int unsigned Banks    = 2
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        plan_valid_i,
    output logic                        plan_ready_o,
    input  plan_item_t                  plan_item_i,
    input  logic                        flush_i,
    input  entry_t                      flush_entry_i,
    input  logic       [  JobSlots-1:0] kill_i,
    input  logic                        drop_i,
    input  logic       [     SlotW-1:0] drop_slot_i,
    input  entry_t                      drop_entry_i,
    input  logic                        push_i,
    input  logic       [     SlotW-1:0] push_slot_i,
    input  logic                        push_aborted_i,
    input  entry_t                      push_entry_i,
    input  logic       [  JobSlots-1:0] stale_i,
    input  logic                        kill_rest_i,
    input  logic                        acc_valid_i,
    input  logic                        acc_ok_i,
    input  logic                        acc_restricted_i,
    input  logic       [     SlotW-1:0] acc_slot_i,
    input  entry_t                      acc_entry_i,
    input  logic                        acc_bank_i,
    input  logic                        acc_closed_odd_i,
    input  logic                        acc_advance_i,
    input  logic                        release_i,
    input  logic                        release_bank_i,
    output logic       [     Banks-1:0] plan_complete_o,
    output logic       [RootCountW-1:0] plan_root_o     [   Banks],
    output logic       [ PreambleW-1:0] plan_base_o     [   Banks],
    output logic       [     ZoneW-1:0] plan_zones_o    [   Banks],
    output logic       [       DuW-1:0] plan_du_o       [   Banks],
    output logic       [     Banks-1:0] plan_negative_o,
    input  logic                        read_bank_i,
    input  logic       [     ZoneW-1:0] read_zone_i,
    output logic       [      LraW-1:0] read_start_o,
    output logic       [  JobSlots-1:0] end_seen_o,
    output logic       [ PreambleW-1:0] end_searched_o  [JobSlots],
    output logic       [RootCountW-1:0] end_roots_o     [JobSlots],
    output logic       [  JobSlots-1:0] end_short_o,
    output logic                        busy_o
);

  typedef struct packed {
    logic [SlotW-1:0]      slot;
    logic [RootCountW-1:0] root;
    logic [PreambleW-1:0]  base;
    logic [ZoneW-1:0]      zones;
    logic [DuW-1:0]        du;
    logic                  negative;
  } plan_root_t;

  // Plan store
  logic [Banks-1:0] valid_q;
  plan_root_t root_q[Banks];
  logic [ZoneW-1:0] filled_q[Banks];
  logic [LraW-1:0] start_q[Banks][MaxZones];
  logic write_bank_q;
  logic [RootCountW-1:0] planned_q;
  logic next_bank;

  // Occasion ends
  logic [JobSlots-1:0] end_seen_q;
  logic [PreambleW-1:0] end_searched_q[JobSlots];
  logic [RootCountW-1:0] end_roots_q[JobSlots];
  logic [JobSlots-1:0] end_short_q;

  // Classification
  logic open;
  logic entry_match;
  logic room;
  logic take_ready;
  logic drop_ready;
  logic take;
  logic drop_valid_q;
  entry_t drop_entry_q;
  logic [SlotW-1:0] drop_slot_q;
  logic acc_killed;
  logic acc_drop_valid_q;
  entry_t acc_drop_entry_q;
  logic [SlotW-1:0] acc_drop_slot_q;
  logic drop_kept;
  logic acc_kept;
  logic leftover_q;
  entry_t leftover_entry_q;
  logic leftover;
  logic leftover_start;

  // --------------------------------------------------------------------------
  // Classification
  // --------------------------------------------------------------------------

  // Items of the accumulating job are taken until its PLAN_END. While that
  // job still expects items, an item of another entry is a leftover of an
  // aborted occasion and is dropped, as are items of the last aborted entry
  // while no job accumulates. Items of a later occasion wait for their job.
  assign next_bank = acc_bank_i ^ planned_q[0] ^ acc_closed_odd_i;
  assign open = acc_valid_i && acc_ok_i && acc_restricted_i && !end_seen_q[acc_slot_i];
  assign entry_match = (plan_item_i.entry == acc_entry_i);
  assign room = (plan_item_i.kind != PLAN_ROOT) || !valid_q[next_bank];
  assign take_ready = open && entry_match && room && !flush_i;
  assign leftover = leftover_q && (plan_item_i.entry == leftover_entry_q);
  assign drop_kept = drop_valid_q && !stale_i[drop_slot_q] && (plan_item_i.entry == drop_entry_q);
  assign acc_kept = acc_drop_valid_q && !stale_i[acc_drop_slot_q] &&
      (plan_item_i.entry == acc_drop_entry_q);
  assign drop_ready = !flush_i && ((open && !entry_match) || leftover ||
      (!acc_valid_i && (drop_kept || acc_kept)));
  assign plan_ready_o = take_ready || drop_ready;
  assign take = plan_valid_i && take_ready;

  // Two killed entries are kept, that of the last abort target and that of
  // the last killed accumulating job, because a context reset can kill the
  // accumulating job in the cycle in which an abort hits another one.
  // A kept entry is forgotten once a job enters the slot of the killed job.
  // A later occasion can reuse the entry after that job has left, and its
  // job can wait outside a full queue while its items arrive, but a full
  // queue has given the slot to a newer job by then. The rest of a killed
  // plan after the last read is dropped by the leftover rule below.
  // A context reset frees the entry of a job that it silenced while the job
  // is still queued, and the job of the next occasion of the entry then
  // waits outside until it has left. The entry of a stale slot is therefore
  // no longer matched. The rest of its plan went as a leftover at the kill.
  assign acc_killed = acc_valid_i && kill_i[acc_slot_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_valid_q <= 1'b0;
      drop_entry_q <= '0;
      drop_slot_q  <= '0;
    end else if (drop_i) begin
      drop_valid_q <= 1'b1;
      drop_entry_q <= drop_entry_i;
      drop_slot_q  <= drop_slot_i;
    end else if (push_i && push_aborted_i) begin
      drop_valid_q <= 1'b1;
      drop_entry_q <= push_entry_i;
      drop_slot_q  <= push_slot_i;
    end else if (take || (push_i && push_slot_i == drop_slot_q)) begin
      drop_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_drop_valid_q <= 1'b0;
      acc_drop_entry_q <= '0;
      acc_drop_slot_q  <= '0;
    end else if (acc_killed) begin
      acc_drop_valid_q <= 1'b1;
      acc_drop_entry_q <= acc_entry_i;
      acc_drop_slot_q  <= acc_slot_i;
    end else if (take || (push_i && push_slot_i == acc_drop_slot_q)) begin
      acc_drop_valid_q <= 1'b0;
    end
  end

  // A flush or kill after the last read of a restricted occasion leaves the
  // rest of its plan on the channel, where the planner holds it without a gap
  // until its PLAN_END. That rest is dropped whatever job accumulates,
  // because a later unrestricted job takes no item and would hold it forever.
  assign leftover_start = plan_valid_i && ((flush_i && (plan_item_i.entry == flush_entry_i)) ||
      (drop_i && (plan_item_i.entry == drop_entry_i)) || (acc_killed && entry_match) ||
      kill_rest_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      leftover_q       <= 1'b0;
      leftover_entry_q <= '0;
    end else if (leftover_start) begin
      leftover_q       <= 1'b1;
      leftover_entry_q <= plan_item_i.entry;
    end else if (!plan_valid_i || (plan_ready_o && plan_item_i.kind == PLAN_END)) begin
      leftover_q <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Plan store
  // --------------------------------------------------------------------------

  // The k-th PLAN_ROOT of an occasion goes with the k-th root of transforms,
  // which fills bank acc_bank_i when k equals the count of closed roots. A
  // root taken in the cycle that kills its job fills no bank.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      planned_q <= '0;
      write_bank_q <= 1'b0;
    end else if (acc_advance_i) begin
      planned_q <= '0;
    end else if (take && plan_item_i.kind == PLAN_ROOT) begin
      planned_q <= planned_q + RootCountW'(1);
      write_bank_q <= next_bank;
    end
  end


  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic root_write;
    logic zone_write;

    assign root_write = take && (plan_item_i.kind == PLAN_ROOT) && (next_bank == 1'(b));
    assign zone_write = take && (plan_item_i.kind == PLAN_ZONE) && (write_bank_q == 1'(b));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[b]  <= 1'b0;
        filled_q[b] <= '0;
      end else if (valid_q[b] && kill_i[root_q[b].slot]) begin
        valid_q[b] <= 1'b0;
      end else if (root_write && !kill_i[acc_slot_i]) begin
        valid_q[b]  <= 1'b1;
        filled_q[b] <= '0;
      end else if (zone_write) begin
        filled_q[b] <= filled_q[b] + ZoneW'(1);
      end else if (release_i && release_bank_i == 1'(b)) begin
        valid_q[b] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (root_write) begin
        root_q[b] <= '{
            slot: acc_slot_i,
            root: plan_item_i.root,
            base: plan_item_i.base,
            zones: plan_item_i.zones,
            du: plan_item_i.du,
            negative: plan_item_i.negative
        };
      end
      if (zone_write) begin
        start_q[b][filled_q[b]] <= plan_item_i.start;
      end
    end

    assign plan_complete_o[b] = valid_q[b] && (filled_q[b] == root_q[b].zones);
    assign plan_root_o[b]     = root_q[b].root;
    assign plan_base_o[b]     = root_q[b].base;
    assign plan_zones_o[b]    = root_q[b].zones;
    assign plan_du_o[b]       = root_q[b].du;
    assign plan_negative_o[b] = root_q[b].negative;

    `LNT_ASSERT(ZoneCount_A, zone_write |-> valid_q[b] && filled_q[b] < root_q[b].zones)
    `LNT_ASSERT(ReleaseHeld_A, release_i && release_bank_i == 1'(b) |-> plan_complete_o[b])
  end

  assign read_start_o = (read_zone_i < ZoneW'(MaxZones)) ? start_q[read_bank_i][read_zone_i] : '0;

  // --------------------------------------------------------------------------
  // Occasion ends
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_seen_q <= '0;
    end else begin
      if (push_i) begin
        end_seen_q[push_slot_i] <= 1'b0;
      end
      if (take && plan_item_i.kind == PLAN_END) begin
        end_seen_q[acc_slot_i] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take && plan_item_i.kind == PLAN_END) begin
      end_searched_q[acc_slot_i] <= plan_item_i.base;
      end_roots_q[acc_slot_i]    <= plan_item_i.roots;
      end_short_q[acc_slot_i]    <= plan_item_i.walk_short;
    end
  end

  assign end_seen_o     = end_seen_q;
  assign end_searched_o = end_searched_q;
  assign end_roots_o    = end_roots_q;
  assign end_short_o    = end_short_q;
  assign busy_o         = (valid_q != '0) || plan_valid_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic kept_item;
  logic pushed_item;
  logic stale_item;

  // Item of a kept killed entry, and item of a job entering in this cycle
  assign kept_item = drop_kept || acc_kept;
  assign pushed_item = plan_valid_i && push_i && !push_aborted_i &&
      (plan_item_i.entry == push_entry_i);

  // Item of a kept entry whose slot is stale
  assign stale_item = (drop_valid_q && stale_i[drop_slot_q] &&
      (plan_item_i.entry == drop_entry_q)) || (acc_drop_valid_q && stale_i[acc_drop_slot_q] &&
      (plan_item_i.entry == acc_drop_entry_q));
`endif

  `LNT_ASSERT_KNOWN(PlanValidKnown_A, plan_valid_i)
  // The correlator may withdraw an item when its occasion is flushed
  `LNT_ASSERT(PlanStable_A, plan_valid_i && !plan_ready_o |=> !plan_valid_i || $stable(plan_item_i))
  `LNT_ASSERT(
      RootHasZones_A,
      take && plan_item_i.kind == PLAN_ROOT |-> plan_item_i.zones != '0 && plan_item_i.zones <= ZoneW'(MaxZones))
  `LNT_ASSERT(ZonesAfterRoot_A, take && plan_item_i.kind == PLAN_ZONE |-> valid_q[write_bank_q])
  `LNT_ASSERT(KnownKind_A, plan_valid_i |-> plan_item_i.kind != 2'd3)
  `LNT_ASSERT(LeftoverNotTaken_A, leftover |-> !take)
  // Every kill of the accumulating job keeps its entry, and the rest of its
  // plan that is on the channel becomes a leftover
  `LNT_ASSERT(KilledEntryKept_A, acc_killed |=> acc_drop_valid_q && acc_drop_entry_q == $past
                                 (acc_entry_i))
  `LNT_ASSERT(KilledRestDropped_A,
              acc_killed && plan_valid_i && entry_match |=> leftover_q && leftover_entry_q == $past
              (acc_entry_i))
  // So does the rest of a plan that a reset silences
  `LNT_ASSERT(KillRestDropped_A,
              plan_valid_i && kill_rest_i |=> leftover_q && leftover_entry_q == $past
              (plan_item_i.entry))
  // An item of a job that enters while no job accumulates is dropped if its
  // entry is still kept. A job that finds room enters before its first item,
  // and one that waits at a full queue enters after a newer job has taken the
  // slot of the killed job, which forgets the entry.
  `LNT_ASSERT(PushedItemNotDropped_A, pushed_item |-> flush_i || acc_valid_i || !kept_item)
  `LNT_COVER(PlanHeldBack_C, plan_valid_i && open && entry_match && !room)
  `LNT_COVER(PlanLeftoverDropped_C, plan_valid_i && drop_ready)
  `LNT_COVER(LeftoverAfterFlush_C, plan_valid_i && leftover && acc_valid_i && !acc_restricted_i)
  `LNT_COVER(NoRootEnd_C, take && plan_item_i.kind == PLAN_END && plan_item_i.roots == '0)
  `LNT_COVER(StaleEntryIgnored_C, plan_valid_i && !acc_valid_i && stale_item)

endmodule
