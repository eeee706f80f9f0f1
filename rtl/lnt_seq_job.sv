// ============================================================================
// lnt_seq_job.sv : detector jobs in occasion order and detector flush
// ============================================================================

`include "lnt_assert.svh"

module lnt_seq_job
  import lnt_prach_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            det_en_i,
    // result at the head of the result FIFO
    input  logic                            result_valid_i,
    input  logic                            result_good_i,
    input  logic                            result_drop_i,
    input  occ_cfg_t                        result_cfg_i,
    input  logic                            result_aborted_i,
    input  occ_status_e                     result_status_i,
    input  logic           [          15:0] result_sat_i,
    output logic                            result_job_o,
    // slots
    input  logic           [           1:0] slot_ready_i,
    input  logic           [           1:0] slot_owes_i,
    input  logic                            older_i,
    input  logic           [           1:0] slot_killed_i,
    input  logic           [           1:0] slot_pushed_i,
    input  logic           [           1:0] slot_doomed_i,
    input  logic           [           1:0] slot_corr_i,
    input  logic           [           1:0] kill_i,
    input  occ_cfg_t                        slot_cfg_i       [2],
    input  logic           [          15:0] slot_sat_i       [2],
    input  factor_status_t                  slot_factor_i    [2],
    input  wexp_t                           slot_wexp_i      [2],
    input  logic           [           1:0] slot_wsat_i,
    output logic           [           1:0] slot_take_o,
    // entries
    output logic           [QueueDepth-1:0] jobbed_now_o,
    input  logic           [QueueDepth-1:0] jobbed_i,
    input  logic           [QueueDepth-1:0] doomed_i,
    input  logic           [QueueDepth-1:0] live_i,
    input  logic           [QueueDepth-1:0] started_i,
    input  logic           [QueueDepth-1:0] start_i,
    input  logic           [QueueDepth-1:0] drop_i,
    input  logic                            leave_i,
    input  entry_t                          leave_entry_i,
    input  logic           [QueueDepth-1:0] reset_stale_i,
    output logic                            stale_job_o,
    output logic                            job_queued_o,
    // abort
    input  logic                            abort_hit_i,
    input  entry_t                          abort_entry_i,
    input  logic                            abort_jobbed_i,
    // detector
    output logic                            job_valid_o,
    input  logic                            job_ready_i,
    output det_job_t                        job_o,
    output logic                            det_flush_o,
    output entry_t                          det_flush_entry_o,
    output logic           [QueueDepth-1:0] flush_pending_o,
    output logic                            det_wake_o,
    input  logic                            det_busy_i,
    output logic           [QueueDepth-1:0] det_held_o,
    output logic           [QueueDepth-1:0] det_left_o,
    output logic           [QueueDepth-1:0] det_next_o
);

  localparam int unsigned NumHalves = 2;
  localparam int unsigned StampW = QueueIdxW + 1;

  logic                      job_valid_q;
  det_job_t                  job_q;
  logic                      job_fire;
  logic                      job_free;
  logic                      job_from_result;
  logic     [           1:0] job_take;
  logic     [           1:0] older_owes;
  logic     [QueueDepth-1:0] jobbed_now;
  logic                      abort_flush;
  logic     [QueueDepth-1:0] flush_late;
  logic     [QueueDepth-1:0] job_waiting;
  logic     [QueueDepth-1:0] reset_entered;
  logic     [QueueDepth-1:0] flush_set;
  logic     [QueueDepth-1:0] flush_pend_q;
  logic     [QueueDepth-1:0] flush_pend_d;
  logic     [QueueDepth-1:0] flushed_q;
  logic     [QueueDepth-1:0] flush_issue;
  entry_t                    pend_entry;
  logic     [QueueDepth-1:0] held_q;
  logic     [QueueDepth-1:0] held_set;
  logic     [QueueDepth-1:0] held_ahead;
  logic     [QueueDepth-1:0] held_left;
  logic     [    StampW-1:0] fire_stamp_q;
  logic     [    StampW-1:0] stamp_q         [QueueDepth];
  logic     [    StampW-1:0] leave_stamp_q;
  logic     [QueueDepth-1:0] leave;
  logic     [QueueDepth-1:0] oldest_held;
  logic     [QueueDepth-1:0] next_d;
  logic     [QueueDepth-1:0] next_q;
  logic     [QueueDepth-1:0] stale_q;
  logic     [QueueDepth-1:0] stale_d;
  logic                      stale_job_q;
  logic                      abort_direct;
  logic     [QueueDepth-1:0] flush_ready;

  // --------------------------------------------------------------------------
  // Job sources
  // --------------------------------------------------------------------------

  // Jobs leave in the processing order. An error result follows every slot
  // that still owes its job, and a slot waits for the older slot.
  assign job_free = !job_valid_q || job_fire;
  assign job_from_result = result_valid_i && !result_good_i && !result_drop_i
                           && (slot_owes_i == '0) && job_free;

  assign older_owes[0] = slot_owes_i[1] && older_i;
  assign older_owes[1] = slot_owes_i[0] && !older_i;
  assign job_take[0] = slot_ready_i[0] && job_free && !job_from_result && !older_owes[0];
  assign job_take[1] = slot_ready_i[1] && job_free && !job_from_result && !older_owes[1];

  assign result_job_o = job_from_result;
  assign slot_take_o = job_take;

  always_comb begin
    jobbed_now = '0;
    if (job_from_result) begin
      jobbed_now[result_cfg_i.entry] = 1'b1;
    end
    for (int h = 0; h < NumHalves; h++) begin
      if (job_take[h]) begin
        jobbed_now[slot_cfg_i[h].entry] = 1'b1;
      end
    end
  end

  assign jobbed_now_o = jobbed_now;

  // --------------------------------------------------------------------------
  // Job register
  // --------------------------------------------------------------------------

  function automatic det_job_t slot_job(occ_cfg_t cfg, logic killed, logic [15:0] sat_count,
                                        factor_status_t factor, wexp_t wexp, logic wsat);
    det_job_t job;
    job.cfg              = cfg;
    job.status           = killed ? ST_ABORTED : ST_OK;
    job.flags            = '0;
    job.flags.input_sat  = (sat_count != '0);
    job.flags.irc_bypass = cfg.irc_bypass;
    job.flags.retry      = factor.retry;
    job.flags.fallback   = factor.fallback;
    job.flags.white_sat  = wsat;
    job.sat_count        = sat_count;
    job.rdd_exp          = factor.rdd_exp;
    job.white_exp_max    = wexp;
    if (killed) begin
      job.flags         = '0;
      job.rdd_exp       = '0;
      job.white_exp_max = '0;
    end
    return job;
  endfunction

  assign job_fire = job_valid_o && job_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_q       <= '0;
    end else begin
      if (job_fire) begin
        job_valid_q <= 1'b0;
      end
      if (job_from_result) begin
        job_valid_q     <= 1'b1;
        job_q           <= '0;
        job_q.cfg       <= result_cfg_i;
        job_q.status    <= result_aborted_i ? ST_ABORTED : result_status_i;
        job_q.sat_count <= result_sat_i;
      end else begin
        for (int h = 0; h < NumHalves; h++) begin
          if (job_take[h]) begin
            job_valid_q <= 1'b1;
            job_q <= slot_job(
                slot_cfg_i[h],
                slot_killed_i[h] || kill_i[h],
                slot_sat_i[h],
                slot_factor_i[h],
                slot_wexp_i[h],
                slot_wsat_i[h]
            );
          end
        end
      end
    end
  end

  // A new job of an entry waits while a stale job of the entry is still
  // held by the detector, because both would carry the same entry and stamp.
  // The top level gates the handshake with the detector clock enable.
  assign job_valid_o = job_valid_q && !held_q[job_q.cfg.entry];
  assign job_o = job_q;

  // A stale job in the register keeps its context dropping until it fires,
  // so it enters the detector killed and leaves with a drop. Its flush, if
  // any, was sent during the reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_job_q <= 1'b0;
    end else if (job_fire) begin
      stale_job_q <= 1'b0;
    end else if (job_valid_q && reset_stale_i[job_q.cfg.entry]) begin
      stale_job_q <= 1'b1;
    end
  end

  assign stale_job_o  = stale_job_q;
  assign job_queued_o = job_valid_q;

  // --------------------------------------------------------------------------
  // Detector flush
  // --------------------------------------------------------------------------

  // An aborted entry whose job has been issued, counting a job issued in the
  // same cycle, is flushed in the detector. The flush of an abort leaves in
  // the cycle of the decision, and the detector resolves it against the
  // report start of that cycle. Other flushes wait in a mask and leave one
  // per cycle: an abort seen while the detector is gated, a killed occasion
  // whose job is held back but whose transforms may be in flight, and a job
  // of a resetting context still in the job register.
  assign abort_flush  = abort_hit_i && abort_jobbed_i;

  // A flush of an entry whose stale job is still held waits in the mask
  // until that job has left, because the detector skips a flush that finds
  // a killed job of its entry. It then reaches the new job of the entry.
  // A flush waits until the job of its entry has been taken, because a
  // flush that finds no job leaves a pending bit in the detector, and a slot
  // that a context reset empties never takes its job. Such a flush is dropped.
  assign abort_direct = abort_flush && !stale_q[abort_entry_i];
  assign flush_ready  = flush_pend_q & ~stale_q & jobbed_i;

  always_comb begin
    job_waiting = '0;
    if (job_valid_q && !job_fire) begin
      job_waiting[job_q.cfg.entry] = 1'b1;
    end
  end

  // Reset flushes
  // A job of a resetting context that has entered the detector is killed
  // there and leaves silently, without a report start, so its flush is
  // dropped from the mask. Such a flush could reach the detector after the
  // job has left, and its pending bit would then abort the next occasion of
  // the entry.
  assign reset_entered = doomed_i & jobbed_i & ~job_waiting;

  always_comb begin
    flush_late = '0;
    if (abort_flush && (!det_en_i || stale_q[abort_entry_i])) begin
      flush_late[abort_entry_i] = 1'b1;
    end
    flush_set = doomed_i & jobbed_i & ~started_i & ~flushed_q;
    for (int h = 0; h < NumHalves; h++) begin
      if (kill_i[h] && !slot_pushed_i[h] && slot_corr_i[h] && !slot_doomed_i[h]) begin
        flush_set[slot_cfg_i[h].entry] = 1'b1;
      end
    end
  end

  always_comb begin
    pend_entry = '0;
    for (int e = QueueDepth - 1; e >= 0; e--) begin
      if (flush_ready[e]) begin
        pend_entry = entry_t'(e);
      end
    end
  end

  always_comb begin
    flush_issue = '0;
    if (det_flush_o) begin
      flush_issue[det_flush_entry_o] = 1'b1;
    end
  end

  assign flush_pend_d = (flush_pend_q | flush_set | flush_late) & ~flush_issue & ~reset_entered &
      ~(doomed_i & ~jobbed_i) & live_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_pend_q <= '0;
      flushed_q    <= '0;
    end else begin
      flush_pend_q <= flush_pend_d;
      flushed_q    <= (flushed_q | flush_issue | flush_set | flush_late) & live_i;
    end
  end

  assign det_flush_o = det_en_i && (abort_direct || (flush_ready != '0));
  assign det_flush_entry_o = abort_direct ? abort_entry_i : pend_entry;
  // Flushes decided this cycle count as pending, so a reset never ends
  // between the decision and the mask. A gated abort flush is left out,
  // because it decides late in the cycle and its context is not resetting.
  // Its bit is in the mask before a reset of that context can end. A flush
  // held back by a stale job is left out too, so the reset of the new
  // occasion's context does not wait for the job ahead of the stale one. The
  // job it targets is still in the sequencer, and the end of that reset
  // clears the bit with the entry.
  assign flush_pending_o = (flush_pend_q | flush_set) & ~stale_q;
  assign det_wake_o = job_valid_q || (flush_pend_q != '0);

  // --------------------------------------------------------------------------
  // Jobs held by the detector
  // --------------------------------------------------------------------------

  // Every fired job is stamped in firing order and leaves the detector in
  // that order, with a report start or, if a context reset silenced it, a
  // drop. Either proves that every job fired before it has left, and an idle
  // detector that all have left. Held entries span at most 16 consecutive
  // stamps, so one extra stamp bit orders them modulo the counter.
  always_comb begin
    held_set = '0;
    if (job_fire) begin
      held_set[job_q.cfg.entry] = 1'b1;
    end
  end

  // A report start and a drop name the head entry on the same port, which
  // selects the stamp directly. The leaving entry itself is at distance 0.
  assign leave = start_i | drop_i;

  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      logic [StampW-1:0] distance;
      distance = stamp_q[leave_entry_i] - stamp_q[e];
      held_ahead[e] = held_q[e] && leave_i && (distance != '0) && !distance[StampW-1];
    end
  end

  assign held_left = held_ahead | (held_q & drop_i) | (det_busy_i ? '0 : (held_q & ~start_i));

  // Stale held jobs
  // A held job of an entry freed by a reset end is stale. It was killed in
  // the detector and leaves with a drop, which settles nothing, because the
  // entry may already hold a new occasion.
  always_comb begin
    stale_d = (stale_q | (reset_stale_i & held_q)) & ~held_left;
    if (job_fire && (stale_job_q || reset_stale_i[job_q.cfg.entry])) begin
      stale_d[job_q.cfg.entry] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stale_q <= '0;
    end else begin
      stale_q <= stale_d;
    end
  end

  // The stamp of the next job to leave follows the leaves, and catches up
  // with the firing count whenever the detector is idle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q        <= '0;
      fire_stamp_q  <= '0;
      leave_stamp_q <= '0;
      for (int e = 0; e < QueueDepth; e++) begin
        stamp_q[e] <= '0;
      end
    end else begin
      held_q <= (held_q & ~start_i & ~held_left) | held_set;
      if (job_fire) begin
        fire_stamp_q             <= fire_stamp_q + StampW'(1);
        stamp_q[job_q.cfg.entry] <= fire_stamp_q;
      end
      if (!det_busy_i) begin
        leave_stamp_q <= fire_stamp_q;
      end else if (leave_i) begin
        leave_stamp_q <= stamp_q[leave_entry_i] + StampW'(1);
      end
    end
  end

  // The job that leaves the detector next: the oldest held job, or the job
  // in the register while the detector holds none. It is registered, so the
  // pool sees it one cycle late, which only leaves stale a job that became next
  // in the last cycle of a reset.
  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      oldest_held[e] = held_q[e] && (stamp_q[e] == leave_stamp_q);
    end
    next_d = oldest_held;
    if (held_q == '0 && job_valid_q) begin
      next_d[job_q.cfg.entry] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q <= '0;
    end else begin
      next_q <= next_d;
    end
  end

  assign det_next_o = next_q;

  assign det_held_o = held_q;
  assign det_left_o = held_left & ~stale_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(JobStable_A, job_valid_o && !job_ready_i |=> job_valid_q && $stable(job_q))
  `LNT_ASSERT(JobInOrder_A, job_from_result |-> !(|slot_ready_i))
  `LNT_ASSERT(OneJobSource_A, $onehot0({job_from_result, job_take}))
  `LNT_ASSERT(JobEntryLive_A, (jobbed_now & ~live_i) == '0)
  `LNT_ASSERT(NoDoomedJob_A, (jobbed_now & doomed_i) == '0)
  `LNT_ASSERT(FlushLive_A, det_flush_o |-> live_i[det_flush_entry_o])
  `LNT_ASSERT(FlushJobbed_A,
              det_flush_o |-> jobbed_i[det_flush_entry_o] || jobbed_now[det_flush_entry_o])
  `LNT_ASSERT(
      AbortJobbed_A,
      abort_hit_i |-> abort_jobbed_i == (jobbed_i[abort_entry_i] || jobbed_now[abort_entry_i]))
  `LNT_ASSERT(StartHeld_A, (start_i & live_i & ~held_q) == '0)
  `LNT_ASSERT(FireNotHeld_A, (held_set & held_q) == '0)
  `LNT_ASSERT(OneLeave_A, $onehot0(leave)
              && (leave != '0) == leave_i && (!leave_i || leave[leave_entry_i]))
  `LNT_ASSERT(DropHeld_A, (drop_i & ~held_q) == '0)
  `LNT_ASSERT(LeaveInOrder_A, leave_i && held_q[leave_entry_i] |-> oldest_held[leave_entry_i])
  `LNT_ASSERT(OneNext_A, $onehot0(oldest_held))
  `LNT_ASSERT(StaleHeld_A, (stale_q & ~held_q) == '0)
  `LNT_ASSERT(StaleNoStart_A, (start_i & stale_q) == '0)
  `LNT_ASSERT(StaleLeavesByDrop_A, leave_i && stale_q[leave_entry_i] |-> drop_i[leave_entry_i])
  `LNT_ASSERT(StaleNotLive_A, (reset_stale_i & ~live_i) == '0)
  `LNT_ASSERT(StaleJobbed_A, (reset_stale_i & jobbed_i & ~held_q & ~job_waiting & ~held_set) == '0)
  `LNT_ASSERT(StaleJobFires_A, stale_job_q |-> job_valid_q)
  `LNT_ASSERT(StaleFlushHeld_A, det_flush_o |-> !stale_q[det_flush_entry_o])
  `LNT_ASSERT(StaleNoLiveFlush_A, (flush_pending_o & stale_q) == '0)
  `LNT_COVER(StaleHeldReuse_C, (stale_q & live_i) != '0)
  `LNT_COVER(StaleHeldFireWaits_C, job_valid_q && stale_q[job_q.cfg.entry])
  `LNT_COVER(StaleHeldFlushWaits_C, (flush_pend_q & stale_q) != '0)
  `LNT_COVER(StaleJobReuse_C, stale_job_q && live_i[job_q.cfg.entry])
  `LNT_COVER(StaleJobFires_C, stale_job_q && job_fire)
  `LNT_COVER(HeldLeftSilently_C, held_ahead != '0)
  `LNT_COVER(DropWithHeldBehind_C, drop_i != '0 && (held_q & ~drop_i) != '0)
  `LNT_COVER(HeldLeftIdle_C, !det_busy_i && (held_q & ~start_i) != '0)
  `LNT_COVER(AbortInDetection_C, abort_hit_i && abort_flush && !(|kill_i))
  `LNT_COVER(ResetFlush_C, det_flush_o && !abort_flush && doomed_i[det_flush_entry_o])
  `LNT_COVER(FlushesQueued_C, $countones(flush_pend_q) > 1)

endmodule
