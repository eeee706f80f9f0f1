// ============================================================================
// fv_lnt_plan_chan.sv : formal harness for the plan items from planner to detector
// ============================================================================

`include "lnt_assert.svh"

module fv_lnt_plan_chan
  import lnt_prach_pkg::*;
#(
    parameter int unsigned JobSlots = 4,
    parameter int unsigned EntryBits  = 2,
    parameter int unsigned Bound    = 20,
    parameter int unsigned Checks   = 7
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    // host
    input logic                       new_i,
    input logic       [EntryBits-1:0] new_entry_i,
    input logic                       new_restricted_i,
    input logic                       new_good_i,
    input logic                       abort_i,
    input logic                       early_flush_i,
    // correlator and planner
    input logic                       corr_start_i,
    input logic                       read_done_i,
    input logic                       gap_i,
    input logic                       head_i,
    input logic                       tail_i,
    input plan_item_t                 item_i,
    // detector
    input logic                       job_push_i,
    input logic                       header_i,
    input logic                       pop_i,
    input logic                       root_close_i,
    input logic                       last_root_i,
    input logic                       acc_open_i,
    input logic                       release_i,
    input logic                       release_bank_i
);

  localparam int unsigned SlotW = $clog2(JobSlots);
  localparam int unsigned IdW = SlotW + 1;
  localparam int unsigned Ids = 1 << IdW;
  localparam int unsigned OccW = IdW + 1;
  localparam int unsigned LiveLimit = JobSlots + 2;
  localparam int unsigned Banks = 2;
  localparam int unsigned SinceW = 3;
  // Cycles from a start to the first possible item, proved in fv_lnt_shift_plan
  localparam int unsigned FirstItem = 4;

  typedef logic [OccW-1:0] occ_t;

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
  // Signals
  // --------------------------------------------------------------------------

  // Occasions, numbered in acceptance order
  occ_t                        created_q;
  occ_t                        reported_q;
  occ_t                        pushed_q;
  occ_t                        acc_q;
  occ_t                        corr_q;
  logic       [ EntryBits-1:0] entry_q         [     Ids];
  logic       [       Ids-1:0] restricted_q;
  logic       [       Ids-1:0] good_q;
  logic       [       Ids-1:0] aborted_q;
  logic       [       Ids-1:0] started_q;
  occ_t                        live;
  occ_t                        count;
  logic                        entry_taken;
  logic                        create;

  // Abort
  logic                        abort_last_q;
  logic                        abort;
  logic                        header_fire;
  logic                        started_now;
  occ_t                        target;
  logic                        target_live;
  logic                        target_pushed;
  logic                        target_pushing;
  logic                        target_reached;
  logic                        det_flush;
  logic       [ QueueIdxW-1:0] det_flush_entry;
  logic                        kill_q;
  occ_t                        kill_occ_q;
  logic                        corr_flush;

  // Correlator
  logic                        reading_q;
  occ_t                        corr_cur_q;
  logic                        last_given_q;
  logic                        corr_skip;
  logic                        corr_start;
  logic                        plan_start;
  logic                        read_done;

  // Planner
  logic                        item_valid;
  logic                        item_ready;
  plan_item_t                  item;
  logic                        plan_busy;
  occ_t                        plan_occ_q;
  logic                        tail_q;
  logic                        item_fire;
  logic                        stall_q;
  plan_item_t                  held_q;
  plan_item_t                  fresh;
  logic       [     ZoneW-1:0] left_q;
  logic                        last_head_q;
  logic                        tail_enter;
  logic       [    SinceW-1:0] since_q;

  // Detector jobs
  logic                        hdr_q;
  logic                        pop;
  logic                        push;
  logic                        push_forced;
  logic                        push_aborted;
  logic       [  JobSlots-1:0] job_ok_q;
  logic       [  JobSlots-1:0] job_aborted_q;
  logic                        pend_q;
  logic       [ QueueIdxW-1:0] pend_entry_q;
  logic                        abort_now;
  logic       [  JobSlots-1:0] kill_slots;
  logic                        flush_waits;
  logic                        acc_valid;
  logic                        acc_ok;
  logic                        acc_restricted;
  logic       [ QueueIdxW-1:0] acc_entry;
  logic                        acc_end;
  logic                        acc_advance;
  logic                        root_close;
  logic       [RootCountW-1:0] closed_q;
  logic                        acc_bank_q;
  logic                        release_fire;

  // Plan store outputs
  logic       [     Banks-1:0] plan_complete;
  logic       [RootCountW-1:0] plan_root       [   Banks];
  logic       [ PreambleW-1:0] plan_base       [   Banks];
  logic       [     ZoneW-1:0] plan_zones      [   Banks];
  logic       [       DuW-1:0] plan_du         [   Banks];
  logic       [     Banks-1:0] plan_negative;
  logic       [      LraW-1:0] read_start;
  logic       [  JobSlots-1:0] end_seen;
  logic       [ PreambleW-1:0] end_searched    [JobSlots];
  logic       [RootCountW-1:0] end_roots       [JobSlots];
  logic       [  JobSlots-1:0] end_short;
  logic                        store_busy;

  function automatic logic [IdW-1:0] id(occ_t occ);
    return occ[IdW-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Occasions
  // --------------------------------------------------------------------------

  // The host queues occasions in an entry that no queued occasion holds. An
  // occasion leaves the queue with its report. A good occasion has data and
  // is processed up to the detector unless it is aborted first.
  assign live  = created_q - reported_q;
  assign count = pushed_q - reported_q;

  always_comb begin
    entry_taken = 1'b0;
    for (int i = 0; i < Ids; i++) begin
      occ_t occ;
      occ = reported_q + occ_t'(i);
      if (occ_t'(i) < live && entry_q[id(occ)] == new_entry_i) begin
        entry_taken = 1'b1;
      end
    end
  end

  // The record and entry of an occasion whose leftover items the planner still
  // gives are kept until the planner leaves it. In the block a reused entry
  // reaches the detector only after the covariance, factor and whitening of
  // its own data, far longer than the drain bound of the leftovers.
  assign create = new_i && live < occ_t'(LiveLimit) && !entry_taken &&
      (!plan_busy || ((created_q - plan_occ_q) < occ_t'(Ids) &&
      new_entry_i != entry_q[id(
      plan_occ_q
  )]));

  always_ff @(posedge clk_i) begin
    if (create) begin
      entry_q[id(created_q)] <= new_entry_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      created_q    <= '0;
      restricted_q <= '0;
      good_q       <= '0;
      aborted_q    <= '0;
      started_q    <= '0;
    end else begin
      created_q <= created_q + occ_t'(create);
      if (create) begin
        restricted_q[id(created_q)] <= new_restricted_i;
        good_q[id(created_q)]       <= new_good_i;
        aborted_q[id(created_q)]    <= 1'b0;
        started_q[id(created_q)]    <= 1'b0;
      end
      if (abort) begin
        aborted_q[id(target)] <= 1'b1;
      end
      if (corr_start) begin
        started_q[id(corr_q)] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Abort
  // --------------------------------------------------------------------------

  // An abort takes the oldest occasion whose header has not left the
  // detector, counting a header that leaves in the same cycle. The detector
  // is flushed in that cycle once the job of the occasion has been issued,
  // which it is when the job enters the detector or the correlation has
  // started, and may be earlier. The correlator is
  // flushed one cycle later if it still reads the occasion. Aborts come from
  // register writes, so two of them are at least two cycles apart.
  assign header_fire = header_i && count != '0 && !hdr_q && !(acc_valid && acc_q == reported_q);
  assign started_now = hdr_q || header_fire;
  assign target = reported_q + occ_t'(started_now);
  assign target_live = (target - reported_q) < live;
  assign target_pushed = (target - reported_q) < count;
  assign target_pushing = push && (pushed_q == target);
  assign target_reached = (target - reported_q) < (corr_q - reported_q);
  assign abort = abort_i && !abort_last_q && target_live;
  assign det_flush = abort && (target_pushed || target_pushing || target_reached || early_flush_i);
  assign det_flush_entry = entry_t'(entry_q[id(target)]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      abort_last_q <= 1'b0;
      kill_q       <= 1'b0;
      kill_occ_q   <= '0;
    end else begin
      abort_last_q <= abort_i && !abort_last_q;
      kill_q       <= abort;
      kill_occ_q   <= target;
    end
  end

  assign corr_flush = kill_q && reading_q && (corr_cur_q == kill_occ_q);

  // --------------------------------------------------------------------------
  // Correlator
  // --------------------------------------------------------------------------

  // Occasions pass the correlator in order. A good occasion that is not
  // aborted is started once the correlator and the planner are idle and
  // at most two occasions hold buffer halves ahead of the detector, and the
  // others are passed over. The last read of a restricted occasion comes
  // after the planner has handed over the plan of its last root.
  assign corr_skip = (corr_q != created_q) && (!good_q[id(corr_q)] || aborted_q[id(corr_q)]);
  assign corr_start = corr_start_i && (corr_q != created_q) && good_q[id(
      corr_q
  )] && !aborted_q[id(
      corr_q
  )] && !reading_q && !plan_busy && (corr_q - reported_q) < count + occ_t'(2);
  assign plan_start = corr_start && restricted_q[id(corr_q)];
  assign read_done = read_done_i && reading_q && !corr_flush && (!restricted_q[id(
      corr_cur_q
  )] || last_given_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corr_q       <= '0;
      corr_cur_q   <= '0;
      reading_q    <= 1'b0;
      last_given_q <= 1'b0;
    end else begin
      corr_q <= corr_q + occ_t'(corr_skip || corr_start);
      if (corr_start) begin
        corr_cur_q   <= corr_q;
        reading_q    <= 1'b1;
        last_given_q <= 1'b0;
      end else if (corr_flush || read_done) begin
        reading_q <= 1'b0;
      end
      if (tail_enter) begin
        last_given_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Planner
  // --------------------------------------------------------------------------

  // The planner stands for lnt_shift_plan by the item protocol that
  // fv_lnt_shift_plan proves of it. From its start to its PLAN_END or a flush
  // it serves one occasion and gives items of that occasion's entry: a
  // PLAN_ROOT with 1 to MaxZones zones followed by that many PLAN_ZONE items,
  // any number of times, then one PLAN_END. A stalled item stays as it is.
  // Only the kind, entry, zone count and root count steer the plan store, so
  // the other fields are left at zero.
  // Items may leave gaps, except in the tail, which begins when the plan of
  // the last root is handed over and runs to the PLAN_END without a gap. The
  // first item comes at the earliest in the fifth cycle after the start.
  assign tail_enter = plan_busy && since_q >= SinceW'(FirstItem) && !tail_q && !stall_q &&
      left_q == '0 && tail_i;

  always_comb begin
    fresh       = '0;
    fresh.entry = entry_t'(entry_q[id(plan_occ_q)]);
    fresh.zones = item_i.zones;
    fresh.roots = item_i.roots;
    if (left_q != '0) begin
      fresh.kind = PLAN_ZONE;
    end else if (head_i && !last_head_q) begin
      fresh.kind = PLAN_ROOT;
    end else begin
      fresh.kind = PLAN_END;
    end
  end

  assign item_valid = plan_busy && since_q >= SinceW'(FirstItem) &&
      (stall_q || tail_q || tail_enter || !gap_i);
  assign item = stall_q ? held_q : fresh;

  always_comb begin
    if (!first_q && item_valid && item.kind == PLAN_ROOT) begin
      assume (item.zones != '0 && item.zones <= ZoneW'(MaxZones));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_busy   <= 1'b0;
      since_q     <= '0;
      plan_occ_q  <= '0;
      tail_q      <= 1'b0;
      stall_q     <= 1'b0;
      held_q      <= '0;
      left_q      <= '0;
      last_head_q <= 1'b0;
    end else begin
      held_q  <= item;
      stall_q <= item_valid && !item_ready && !corr_flush;
      if (plan_start) begin
        since_q <= '0;
      end else if (since_q != '1) begin
        since_q <= since_q + SinceW'(1);
      end
      if (plan_start) begin
        plan_busy   <= 1'b1;
        plan_occ_q  <= corr_q;
        tail_q      <= 1'b0;
        left_q      <= '0;
        last_head_q <= 1'b0;
      end else if (corr_flush || (item_fire && item.kind == PLAN_END)) begin
        plan_busy <= 1'b0;
        tail_q    <= 1'b0;
        stall_q   <= 1'b0;
      end else begin
        if (tail_enter) begin
          tail_q <= 1'b1;
        end
        if (item_fire && item.kind == PLAN_ROOT) begin
          left_q      <= item.zones;
          last_head_q <= tail_q || tail_enter;
        end else if (item_fire && item.kind == PLAN_ZONE) begin
          left_q <= left_q - ZoneW'(1);
        end
      end
    end
  end

  lnt_det_plan #(
      .JobSlots(JobSlots)
  ) u_store (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .plan_valid_i    (item_valid),
      .plan_ready_o    (item_ready),
      .plan_item_i     (item),
      .flush_i         (det_flush),
      .flush_entry_i   (det_flush_entry),
      .kill_i          (kill_slots),
      .drop_i          (abort_now),
      .drop_slot_i     (target[SlotW-1:0]),
      .drop_entry_i    (det_flush_entry),
      .push_i          (push),
      .push_slot_i     (pushed_q[SlotW-1:0]),
      .push_aborted_i  (push_aborted),
      .push_entry_i    (entry_t'(entry_q[id(pushed_q)])),
      // No context reset in this harness, so no job turns stale
      .stale_i         ('0),
      .kill_rest_i     (1'b0),
      .acc_valid_i     (acc_valid),
      .acc_ok_i        (acc_ok),
      .acc_restricted_i(acc_restricted),
      .acc_slot_i      (acc_q[SlotW-1:0]),
      .acc_entry_i     (acc_entry),
      .acc_bank_i      (acc_bank_q),
      .acc_closed_odd_i(closed_q[0]),
      .acc_advance_i   (acc_advance),
      .release_i       (release_fire),
      .release_bank_i  (release_bank_i),
      .plan_complete_o (plan_complete),
      .plan_root_o     (plan_root),
      .plan_base_o     (plan_base),
      .plan_zones_o    (plan_zones),
      .plan_du_o       (plan_du),
      .plan_negative_o (plan_negative),
      .read_bank_i     (1'b0),
      .read_zone_i     ('0),
      .read_start_o    (read_start),
      .end_seen_o      (end_seen),
      .end_searched_o  (end_searched),
      .end_roots_o     (end_roots),
      .end_short_o     (end_short),
      .busy_o          (store_busy)
  );

  assign item_fire = item_valid && item_ready;

  // --------------------------------------------------------------------------
  // Detector jobs
  // --------------------------------------------------------------------------

  // Jobs enter in occasion order and take the slot of their number. The job
  // of an occasion that the correlator has started or passed over has been
  // issued, so it enters as soon as a slot is free. A job accumulates until it is aborted, until its
  // PLAN_END and all its roots have closed (restricted), or until its last
  // root closes (unrestricted). Roots close only for an occasion whose
  // correlation has started. A header leaves only once its job has
  // passed accumulation, and the report ends with a pop.
  assign push_forced = (pushed_q - reported_q) < (corr_q - reported_q);
  assign push = (job_push_i || push_forced) && (pushed_q != created_q) &&
      (count < occ_t'(JobSlots));
  assign pop = pop_i && (hdr_q || header_fire);

  assign abort_now = det_flush && target_pushed;

  always_comb begin
    kill_slots = '0;
    kill_slots[target[SlotW-1:0]] = abort_now;
  end
  assign flush_waits = det_flush && !target_pushed;
  assign push_aborted = (pend_q && entry_t'(entry_q[id(
      pushed_q
  )]) == pend_entry_q) || (flush_waits && entry_t'(entry_q[id(
      pushed_q
  )]) == det_flush_entry);

  assign acc_valid = (acc_q != pushed_q);
  assign acc_ok = acc_valid && job_ok_q[acc_q[SlotW-1:0]] && !job_aborted_q[acc_q[SlotW-1:0]];
  assign acc_restricted = restricted_q[id(acc_q)];
  assign acc_entry = entry_t'(entry_q[id(acc_q)]);
  assign acc_end = end_seen[acc_q[SlotW-1:0]] && (closed_q == end_roots[acc_q[SlotW-1:0]]) &&
      !acc_open_i;
  assign root_close = root_close_i && acc_ok && started_q[id(acc_q)];
  assign acc_advance = acc_valid && (!acc_ok ||
      (acc_restricted ? acc_end : (root_close && last_root_i)));
  assign release_fire = release_i && plan_complete[release_bank_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reported_q    <= '0;
      pushed_q      <= '0;
      acc_q         <= '0;
      hdr_q         <= 1'b0;
      job_ok_q      <= '0;
      job_aborted_q <= '0;
      pend_q        <= 1'b0;
      pend_entry_q  <= '0;
      closed_q      <= '0;
      acc_bank_q    <= 1'b0;
    end else begin
      reported_q <= reported_q + occ_t'(pop);
      pushed_q   <= pushed_q + occ_t'(push);
      acc_q      <= acc_q + occ_t'(acc_advance);
      if (pop) begin
        hdr_q <= 1'b0;
      end else if (header_fire) begin
        hdr_q <= 1'b1;
      end
      if (push) begin
        job_ok_q[pushed_q[SlotW-1:0]] <= good_q[id(pushed_q)] && !aborted_q[id(pushed_q)];
        job_aborted_q[pushed_q[SlotW-1:0]] <= push_aborted;
      end
      if (abort_now) begin
        job_aborted_q[target[SlotW-1:0]] <= 1'b1;
      end
      if (push) begin
        pend_q <= 1'b0;
      end else if (flush_waits) begin
        pend_q       <= 1'b1;
        pend_entry_q <= det_flush_entry;
      end
      if (acc_advance) begin
        closed_q <= '0;
      end else if (root_close) begin
        closed_q <= closed_q + RootCountW'(1);
      end
      if (root_close) begin
        acc_bank_q <= !acc_bank_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // An item belongs to the occasion the planner serves. It is taken when the
  // plan store keeps it, and dropped when it is accepted otherwise.
  logic            taken;
  logic            dropped;
  logic            item_aborted;
  logic [OccW-1:0] drain_q;
  logic            tail_no_gap;
  logic            aborted_drops;
  logic            drain_bound;
  logic            taken_by_owner;
  logic            drop_only_aborted;

  assign taken = item_fire && u_store.take;
  assign dropped = item_fire && !u_store.take;
  assign item_aborted = aborted_q[id(plan_occ_q)];

  // Cycles the planner spends on an aborted occasion, flush cycles left out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q <= '0;
    end else if (!(plan_busy && item_aborted) || plan_start) begin
      drain_q <= '0;
    end else if (!det_flush && drain_q != '1) begin
      drain_q <= drain_q + OccW'(1);
    end
  end

  assign tail_no_gap = !tail_q || item_valid;
  assign aborted_drops = !(item_valid && item_aborted) || item_ready || det_flush || corr_flush;
  assign drain_bound = 32'(drain_q) <= Bound;
  assign taken_by_owner = !taken || (acc_q == plan_occ_q && !item_aborted);
  assign drop_only_aborted = !dropped || item_aborted;

  // Checks selects the proof: 1 drain after an abort, 2 owner of a taken
  // item, 4 dropped items
  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      if (Checks[0]) begin
        assert (tail_no_gap);
        assert (aborted_drops);
        assert (drain_bound);
      end
      if (Checks[1]) begin
        assert (taken_by_owner);
      end
      if (Checks[2]) begin
        assert (drop_only_aborted);
      end
    end
  end

  `LNT_ASSERT(TailNoGap_A, !Checks[0] || tail_no_gap)
  `LNT_ASSERT(AbortedDrops_A, !Checks[0] || aborted_drops)
  `LNT_ASSERT(DrainBound_A, !Checks[0] || drain_bound)
  `LNT_ASSERT(TakenByOwner_A, !Checks[1] || taken_by_owner)
  `LNT_ASSERT(DropOnlyAborted_A, !Checks[2] || drop_only_aborted)

endmodule
