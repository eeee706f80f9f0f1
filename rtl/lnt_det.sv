// ============================================================================
// lnt_det.sv : preamble detector
// ============================================================================

`include "lnt_assert.svh"

module lnt_det #(
    parameter int unsigned Lanes       = 2,
    parameter int unsigned NumContexts = 4
) (
    input logic clk_i,
    input logic rst_ni,
    output logic busy_o,
    input logic job_valid_i,
    output logic job_ready_o,
    input lnt_prach_pkg::det_job_t job_i,
    input logic flush_i,
    input lnt_prach_pkg::entry_t flush_entry_i,
    input logic [NumContexts-1:0] ctx_resetting_i,
    input logic in_valid_i,
    output logic in_ready_o,
    input lnt_prach_pkg::cplx18_t in_data_i[Lanes][lnt_prach_pkg::SamplesPerBeat],
    input logic [lnt_prach_pkg::PdpWordW-1:0] in_word_i,
    input lnt_prach_pkg::xf_meta_t in_meta_i,
    input logic in_long_i,
    input logic in_first_i,
    input logic in_last_i,
    input logic plan_valid_i,
    output logic plan_ready_o,
    input lnt_prach_pkg::plan_item_t plan_item_i,
    output logic rec_valid_o,
    input logic rec_ready_i,
    output lnt_prach_pkg::store_rec_t rec_o,
    output logic report_start_o,
    output logic report_drop_o,
    output lnt_prach_pkg::entry_t report_start_entry_o
);

  import lnt_prach_pkg::*;

  // --------------------------------------------------------------------------
  // Widths and types
  // --------------------------------------------------------------------------
  localparam int unsigned JobSlots = 4;
  localparam int unsigned SlotW = $clog2(JobSlots);
  localparam int unsigned Banks = 2;
  localparam int unsigned BankDepthWords = NfftLong / SamplesPerBeat;
  localparam int unsigned BankWordW = SamplesPerBeat * PdpW;
  localparam int unsigned ShiftW = 6;
  localparam int unsigned ReportDepth = MaxPreambles;
  localparam int unsigned ReportIdxW = $clog2(ReportDepth);
  localparam int unsigned ReportCountW = ReportIdxW + 1;
  localparam int unsigned RootNoiseW = PdpW + BinW;

  typedef enum logic [1:0] {
    BankFree,
    BankAcc,
    BankFull,
    BankScan
  } bank_state_e;

  typedef struct packed {
    logic [SlotW-1:0]      slot;
    logic [RootCountW-1:0] root;
    logic                  last;
  } bank_info_t;

  // Job queue
  det_job_t job_q[JobSlots];
  logic [JobSlots-1:0] aborted_q;
  logic [JobSlots-1:0] silent_q;
  logic [JobSlots-1:0] slot_valid;
  logic [SlotW-1:0] head_q;
  logic [SlotW-1:0] tail_q;
  logic [SlotW-1:0] acc_q;
  logic [SlotW:0] count_q;
  logic [SlotW:0] acc_count_q;
  logic job_push;
  logic job_pop;
  logic [QueueDepth-1:0] pending_q;
  logic [QueueDepth-1:0] pending_d;

  // Abort and context reset
  logic flush_q;
  entry_t flush_entry_q;
  logic accept_q;
  entry_t accept_entry_q;
  logic flush_raced;
  logic flush_now;
  logic head_flushed;
  logic [JobSlots-1:0] entry_held;
  logic [JobSlots-1:0] entry_hit;
  logic [JobSlots-1:0] target_hit;
  logic [SlotW-1:0] target_slot;
  logic abort_now;
  logic flush_waits;
  logic push_aborted;
  logic push_silent;
  logic [JobSlots-1:0] reset_kill;
  logic [MaxContexts-1:0] resetting;
  logic [JobSlots-1:0] stale_q;
  logic [JobSlots-1:0] stale;
  logic plan_kill_rest;
  logic [JobSlots-1:0] kill;
  logic plan_drop;
  entry_t plan_drop_entry;
  logic [SlotW-1:0] plan_drop_slot;

  // Input
  entry_t acc_entry;
  logic [SeqW-1:0] acc_order;
  wexp_t acc_exp_max;
  lra_e acc_lra;
  logic acc_valid;
  logic acc_ok;
  logic acc_advance;
  logic own_beat;
  logic bank_ok;
  logic take_ready;
  logic drop_ready;
  logic take;
  logic bank_open;
  logic acc_open_q;
  logic acc_bank_q;
  logic first_xf_q;
  logic entered_q;
  logic [SeqW-1:0] entered_order_q;
  logic entered_beat;
  logic [ShiftW-1:0] lane_shift[Lanes];
  logic root_close;
  logic acc_restricted;
  logic acc_end;
  logic acc_leftover;
  logic [RootCountW-1:0] acc_closed_q;

  // Profile banks
  bank_state_e bank_state_q[Banks];
  bank_info_t bank_info_q[Banks];
  logic older_q;
  logic acc_re;
  logic acc_rbank;
  logic [PdpWordW-1:0] acc_raddr;
  logic acc_we;
  logic acc_wbank;
  logic [PdpWordW-1:0] acc_waddr;
  logic [BankWordW-1:0] acc_wdata;
  logic [Banks-1:0] inflight;
  logic [BankWordW-1:0] bank_rdata[Banks];
  logic [Banks-1:0] bank_re;
  logic [PdpWordW-1:0] bank_raddr[Banks];
  logic [Banks-1:0] bank_we;

  // Shift plan
  logic [Banks-1:0] plan_complete;
  logic [RootCountW-1:0] plan_root[Banks];
  logic [PreambleW-1:0] plan_base[Banks];
  logic [ZoneW-1:0] plan_zones[Banks];
  logic [DuW-1:0] plan_du[Banks];
  logic [Banks-1:0] plan_negative;
  logic [ZoneW-1:0] plan_read_zone;
  logic [LraW-1:0] plan_read_start;
  logic [JobSlots-1:0] end_seen;
  logic [PreambleW-1:0] end_searched[JobSlots];
  logic [RootCountW-1:0] end_roots[JobSlots];
  logic [JobSlots-1:0] end_short;
  logic plan_busy;
  logic plan_release;

  // Scan
  logic head_restricted;
  logic [RootCountW-1:0] head_scans_q;
  logic plain_start;
  logic plain_busy;
  logic plain_done;
  logic plain_re;
  logic [PdpWordW-1:0] plain_raddr;
  logic plain_noise_valid;
  logic [RootNoiseW-1:0] plain_noise;
  logic [CountW-1:0] plain_count;
  logic plain_rec_valid;
  logic [RecordW-1:0] plain_rec;
  logic rs_start;
  logic rs_busy;
  logic rs_done;
  logic rs_re;
  logic [PdpWordW-1:0] rs_raddr;
  logic rs_noise_valid;
  logic [RootNoiseW-1:0] rs_noise;
  logic [CountW-1:0] rs_count;
  logic rs_rec_valid;
  logic [RecordW-1:0] rs_rec;
  logic scan_restricted_q;
  logic scan_sel;
  logic scan_start;
  logic scan_ready;
  logic head_resetting;
  logic scan_kill;
  logic scan_busy;
  logic scan_done;
  logic scan_bank_q;
  logic scan_re;
  logic [PdpWordW-1:0] scan_raddr;
  logic scan_rec_valid;
  logic [RecordW-1:0] scan_rec;
  logic head_complete_q;
  logic [ReportCountW-1:0] det_count_q;
  logic head_clear;

  // Report
  logic root_noise_valid;
  logic [RootNoiseW-1:0] root_noise;
  logic [CountW-1:0] root_count;
  det_job_t head_job;
  occ_status_e head_status;
  logic head_passed;
  logic report_ready;
  logic report_idle;
  logic report_busy;
  logic header_accept;
  logic busy_q;

  // --------------------------------------------------------------------------
  // Job queue
  // --------------------------------------------------------------------------
  assign job_ready_o = (count_q != (SlotW + 1)'(JobSlots));
  assign job_push    = job_valid_i && job_ready_o;

  always_ff @(posedge clk_i) begin
    if (job_push) begin
      job_q[tail_q] <= job_i;
    end
  end

  // The offset from the head wraps in SlotW bits before it meets the count
  always_comb begin
    for (int s = 0; s < JobSlots; s++) begin
      logic [SlotW-1:0] offset;
      offset        = SlotW'(s) - head_q;
      slot_valid[s] = {1'b0, offset} < count_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      tail_q      <= '0;
      acc_q       <= '0;
      count_q     <= '0;
      acc_count_q <= '0;
      aborted_q   <= '0;
      silent_q    <= '0;
      stale_q     <= '0;
    end else begin
      aborted_q <= aborted_q | kill;
      silent_q  <= silent_q | reset_kill;
      stale_q   <= stale;
      if (job_push) begin
        tail_q            <= tail_q + SlotW'(1);
        aborted_q[tail_q] <= push_aborted;
        silent_q[tail_q]  <= push_silent;
        stale_q[tail_q]   <= 1'b0;
      end
      if (job_pop) begin
        head_q <= head_q + SlotW'(1);
      end
      if (acc_advance) begin
        acc_q <= acc_q + SlotW'(1);
      end
      count_q     <= count_q + (SlotW + 1)'(job_push) - (SlotW + 1)'(job_pop);
      acc_count_q <= acc_count_q + (SlotW + 1)'(job_push) - (SlotW + 1)'(acc_advance);
    end
  end

  // --------------------------------------------------------------------------
  // Abort
  // --------------------------------------------------------------------------

  // Flush register
  // The sequencer decides an abort late in the cycle, against the report
  // start of the same cycle, so the flush is registered and acted on one
  // cycle later. A flush whose target accepted its header in the flush cycle
  // misses, as the report start was decided first. A head hit by the
  // registered flush already shows the aborted status, so its header reads
  // exactly as if the flush had acted at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q        <= 1'b0;
      flush_entry_q  <= '0;
      accept_q       <= 1'b0;
      accept_entry_q <= '0;
    end else begin
      flush_q        <= flush_i;
      flush_entry_q  <= flush_entry_i;
      accept_q       <= header_accept;
      accept_entry_q <= head_job.cfg.entry;
    end
  end

  assign flush_raced = accept_q && (accept_entry_q == flush_entry_q);
  assign flush_now = flush_q && !flush_raced;
  assign head_flushed = flush_now && (count_q != '0) && !silent_q[head_q] &&
      (head_job.cfg.entry == flush_entry_q);

  // A flush names the queue entry of its occasion, which at most one queued
  // job holds. The target must not have started its report. A header
  // accepted in the cycle of the registered flush wins too, so the flush
  // then misses. A flush whose job has not yet entered waits as a bit of its
  // entry until that job enters. A context reset can leave several such
  // flushes at once.
  always_comb begin
    target_slot = '0;
    for (int s = 0; s < JobSlots; s++) begin
      entry_held[s] = slot_valid[s] && (job_q[s].cfg.entry == flush_entry_q);
      entry_hit[s]  = entry_held[s] && !silent_q[s];
      target_hit[s] = entry_hit[s] && !(SlotW'(s) == head_q && header_accept);
      if (target_hit[s]) begin
        target_slot = SlotW'(s);
      end
    end
  end

  assign abort_now = flush_now && (target_hit != '0);
  // A flush of a silent job finds it already killed, and must not wait for
  // a later job that reuses the entry
  assign flush_waits = flush_now && (entry_held == '0);
  // Contexts above the build count never reset
  assign resetting = MaxContexts'(ctx_resetting_i);
  assign push_silent = resetting[job_i.cfg.ctx];
  assign push_aborted = push_silent || pending_q[job_i.cfg.entry] ||
      (flush_waits && (job_i.cfg.entry == flush_entry_q));

  // Pending flushes
  always_comb begin
    pending_d = pending_q;
    if (flush_waits) begin
      pending_d[flush_entry_q] = 1'b1;
    end
    if (job_push) begin
      pending_d[job_i.cfg.entry] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      pending_q <= pending_d;
    end
  end

  // Context reset
  // Every job of a resetting context that has not started its report is
  // killed and marked silent. A silent job leaves the queue without records
  // and without a report start, because its entry may already belong to a
  // new occasion of the context by the time it reaches the head.
  always_comb begin
    for (int s = 0; s < JobSlots; s++) begin
      reset_kill[s] = slot_valid[s] && !silent_q[s] && resetting[job_q[s].cfg.ctx] &&
          !(SlotW'(s) == head_q && header_accept);
      kill[s] = reset_kill[s] || (abort_now && target_slot == SlotW'(s));
    end
  end

  // Stale jobs
  // The entry of a silent job is freed when the reset of its context ends,
  // and a new occasion of the entry can send plan items while the silent
  // job is still queued. The slot stays stale until the next job enters it.
  always_comb begin
    for (int s = 0; s < JobSlots; s++) begin
      stale[s] = stale_q[s] || (silent_q[s] && !resetting[job_q[s].cfg.ctx]);
    end
  end

  // The plan store forgets the rest of the plan of the abort target, and
  // on its own that of an accumulating job that any kill hits
  assign plan_drop = abort_now;
  assign plan_drop_entry = job_q[target_slot].cfg.entry;
  assign plan_drop_slot = target_slot;

  // Rest of a plan silenced by a reset
  // A reset stops the correlator, so the rest of the plan of a job that it
  // silences is on the channel when the kill comes or the job enters, and is
  // dropped before the entry can be reused. A pending flush has already
  // dropped that rest, and an item of the entry may then be a new occasion's.
  always_comb begin
    plan_kill_rest = job_push && push_silent && !pending_q[job_i.cfg.entry] &&
        (job_i.cfg.entry == plan_item_i.entry);
    for (int s = 0; s < JobSlots; s++) begin
      if (reset_kill[s] && (job_q[s].cfg.entry == plan_item_i.entry)) begin
        plan_kill_rest = 1'b1;
      end
    end
  end

  // Processing order number of the newest job
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q       <= 1'b0;
      entered_order_q <= '0;
    end else if (job_push) begin
      entered_q       <= 1'b1;
      entered_order_q <= job_i.cfg.order;
    end
  end

  // --------------------------------------------------------------------------
  // Input classification
  // --------------------------------------------------------------------------

  // A beat belongs to the accumulating job when its entry and its order
  // number both match, so that a leftover of an aborted occasion is never
  // taken by a later occasion that reuses the entry. Other beats while a job
  // accumulates are leftovers and are dropped. While no job accumulates,
  // every job in the queue has passed accumulation, so a beat of a job that
  // has entered is a leftover and is dropped, and a beat of a later job waits
  // for it. Every beat stalls in the cycle in which a flush acts.
  assign acc_valid = (acc_count_q != '0);
  assign acc_entry = job_q[acc_q].cfg.entry;
  assign acc_order = job_q[acc_q].cfg.order;
  assign acc_exp_max = job_q[acc_q].white_exp_max;
  assign acc_lra = job_q[acc_q].cfg.lra;
  assign acc_ok = acc_valid && (job_q[acc_q].status == ST_OK) && !aborted_q[acc_q];
  assign own_beat = (in_meta_i.entry == acc_entry) && (in_meta_i.order == acc_order);
  assign bank_ok = acc_open_q || (bank_state_q[acc_bank_q] == BankFree);
  assign take_ready = acc_ok && own_beat && bank_ok && !flush_now;
  assign drop_ready = !flush_now && ((acc_ok && !own_beat && (!acc_restricted || acc_leftover)) ||
      (!acc_valid && entered_beat));
  assign in_ready_o = take_ready || drop_ready;
  assign take = in_valid_i && take_ready;
  // A beat taken in the cycle that kills its job opens no bank. A reset kill
  // does not stall the input, because that would put the kill on in_ready_o.
  assign bank_open = take && !acc_open_q && !kill[acc_q];
  assign root_close = take && in_last_i && in_meta_i.last_of_root;
  assign acc_restricted = (job_q[acc_q].cfg.cs_set != CS_UNRESTRICTED);

  // Order numbers are compared modulo 2^SeqW. A leftover is dropped within
  // the latency of the transform path after its abort, long before half of
  // the numbers have been used.
  assign entered_beat = entered_q && !seq_after(in_meta_i.order, entered_order_q);

  // The next occasion starts its transforms only after the PLAN_END of a
  // restricted occasion has been taken, so a beat of another occasion is a
  // leftover until then, and afterwards while this occasion expects a root
  assign acc_leftover = acc_open_q || !end_seen[acc_q] || (acc_closed_q != end_roots[acc_q]);
  assign acc_end = !acc_leftover;
  assign acc_advance = acc_valid && (!acc_ok ||
      (acc_restricted ? acc_end : (root_close && in_meta_i.last_of_occasion)));

  // A restricted occasion ends on its PLAN_END once that many roots closed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_closed_q <= '0;
    end else if (acc_advance) begin
      acc_closed_q <= '0;
    end else if (root_close) begin
      acc_closed_q <= acc_closed_q + RootCountW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_open_q <= 1'b0;
      acc_bank_q <= 1'b0;
      first_xf_q <= 1'b0;
    end else begin
      if (bank_open) begin
        acc_open_q <= 1'b1;
        first_xf_q <= 1'b1;
      end
      if (take && in_last_i) begin
        first_xf_q <= 1'b0;
      end
      if (root_close) begin
        acc_open_q <= 1'b0;
        acc_bank_q <= !acc_bank_q;
      end
      if (acc_open_q && kill[bank_info_q[acc_bank_q].slot]) begin
        acc_open_q <= 1'b0;
      end
    end
  end

  // Squares are scaled to the largest whitened exponent of the occasion
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      wexp_t lane_exp;
      lane_exp = (l == 0) ? in_meta_i.exp_lane0 : in_meta_i.exp_lane1;
      if (lane_exp > acc_exp_max) begin
        lane_shift[l] = '0;
      end else begin
        lane_shift[l] = ShiftW'(acc_exp_max - lane_exp) << 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Accumulator
  // --------------------------------------------------------------------------
  lnt_det_acc #(
      .Lanes(Lanes)
  ) u_acc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .beat_valid_i(take),
      .beat_data_i (in_data_i),
      .beat_lane1_i(in_meta_i.lane1_valid),
      .beat_shift_i(lane_shift),
      .beat_word_i (in_word_i),
      .beat_bank_i (acc_bank_q),
      .beat_first_i(!acc_open_q || first_xf_q),
      .ram_re_o    (acc_re),
      .ram_rbank_o (acc_rbank),
      .ram_raddr_o (acc_raddr),
      .ram_rdata_i (bank_rdata),
      .ram_we_o    (acc_we),
      .ram_wbank_o (acc_wbank),
      .ram_waddr_o (acc_waddr),
      .ram_wdata_o (acc_wdata),
      .inflight_o  (inflight)
  );

  // --------------------------------------------------------------------------
  // Profile banks
  // --------------------------------------------------------------------------
  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic scan_reads;

    assign scan_reads    = scan_re && (scan_bank_q == 1'(b));
    assign bank_re[b]    = scan_reads || (acc_re && (acc_rbank == 1'(b)));
    assign bank_raddr[b] = scan_reads ? scan_raddr : acc_raddr;
    assign bank_we[b]    = acc_we && (acc_wbank == 1'(b));

    lnt_ram_1r1w #(
        .Depth(BankDepthWords),
        .Width(BankWordW)
    ) u_profile (
        .clk_i  (clk_i),
        .we_i   (bank_we[b]),
        .waddr_i(acc_waddr),
        .wdata_i(acc_wdata),
        .re_i   (bank_re[b]),
        .raddr_i(bank_raddr[b]),
        .rdata_o(bank_rdata[b])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        bank_state_q[b] <= BankFree;
        bank_info_q[b]  <= '0;
      end else if (bank_state_q[b] != BankFree && kill[bank_info_q[b].slot]) begin
        bank_state_q[b] <= BankFree;
      end else if (bank_open && acc_bank_q == 1'(b)) begin
        bank_state_q[b] <= BankAcc;
        bank_info_q[b]  <= '{slot: acc_q, root: in_meta_i.root, last: 1'b0};
      end else if (root_close && acc_bank_q == 1'(b)) begin
        bank_state_q[b]     <= BankFull;
        bank_info_q[b].last <= in_meta_i.last_of_occasion;
      end else if (scan_start && scan_sel == 1'(b)) begin
        bank_state_q[b] <= BankScan;
      end else if (scan_done && scan_bank_q == 1'(b)) begin
        bank_state_q[b] <= BankFree;
      end
    end

    `LNT_ASSERT(OneReader_A, !(scan_reads && acc_re && acc_rbank == 1'(b)))
  end

  // Profiles are scanned in the order in which they were closed
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= 1'b0;
    end else if (root_close && bank_state_q[!acc_bank_q] != BankFull) begin
      older_q <= acc_bank_q;
    end
  end

  // --------------------------------------------------------------------------
  // Shift plan
  // --------------------------------------------------------------------------
  assign plan_release = scan_done && scan_restricted_q;

  lnt_det_plan #(
      .JobSlots(JobSlots)
  ) u_plan (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .plan_valid_i    (plan_valid_i),
      .plan_ready_o    (plan_ready_o),
      .plan_item_i     (plan_item_i),
      .flush_i         (flush_now),
      .flush_entry_i   (flush_entry_q),
      .kill_i          (kill),
      .drop_i          (plan_drop),
      .drop_slot_i     (plan_drop_slot),
      .drop_entry_i    (plan_drop_entry),
      .push_i          (job_push),
      .push_slot_i     (tail_q),
      .push_aborted_i  (push_aborted),
      .push_entry_i    (job_i.cfg.entry),
      .stale_i         (stale),
      .kill_rest_i     (plan_kill_rest),
      .acc_valid_i     (acc_valid),
      .acc_ok_i        (acc_ok),
      .acc_restricted_i(acc_restricted),
      .acc_slot_i      (acc_q),
      .acc_entry_i     (acc_entry),
      .acc_bank_i      (acc_bank_q),
      .acc_closed_odd_i(acc_closed_q[0]),
      .acc_advance_i   (acc_advance),
      .release_i       (plan_release),
      .release_bank_i  (scan_bank_q),
      .plan_complete_o (plan_complete),
      .plan_root_o     (plan_root),
      .plan_base_o     (plan_base),
      .plan_zones_o    (plan_zones),
      .plan_du_o       (plan_du),
      .plan_negative_o (plan_negative),
      .read_bank_i     (scan_bank_q),
      .read_zone_i     (plan_read_zone),
      .read_start_o    (plan_read_start),
      .end_seen_o      (end_seen),
      .end_searched_o  (end_searched),
      .end_roots_o     (end_roots),
      .end_short_o     (end_short),
      .busy_o          (plan_busy)
  );

  // --------------------------------------------------------------------------
  // Scan
  // --------------------------------------------------------------------------
  assign head_job = job_q[head_q];
  assign head_restricted = (head_job.cfg.cs_set != CS_UNRESTRICTED);
  assign scan_sel = (bank_state_q[older_q] == BankFull) ? older_q : !older_q;
  assign scan_ready = !scan_busy && (bank_state_q[scan_sel] == BankFull) &&
      (count_q != '0) && (bank_info_q[scan_sel].slot == head_q) && !inflight[scan_sel] &&
      report_idle && !head_complete_q && !flush_now &&
      (!head_restricted || plan_complete[scan_sel]);
  // A scan never starts for a head that a context reset kills in the same
  // cycle, as the kill frees its bank. With the report idle that kill is just
  // the reset of the head context, which is taken instead of reset_kill to
  // keep the report handshake off the start.
  assign head_resetting = resetting[head_job.cfg.ctx] && !silent_q[head_q];
  assign scan_start = scan_ready && !head_resetting;
  assign scan_kill = (bank_state_q[scan_bank_q] == BankScan) && kill[bank_info_q[scan_bank_q].slot];
  assign plain_start = scan_start && !head_restricted;
  assign rs_start = scan_start && head_restricted;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_bank_q       <= 1'b0;
      scan_restricted_q <= 1'b0;
    end else if (scan_start) begin
      scan_bank_q       <= scan_sel;
      scan_restricted_q <= head_restricted;
    end
  end

  lnt_det_scan u_scan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (plain_start),
      .kill_i       (scan_kill),
      .lra_i        (head_job.cfg.lra),
      .ncs_i        (head_job.cfg.ncs),
      .shifts_i     (head_job.cfg.shifts),
      .preambles_i  (head_job.cfg.preambles),
      .threshold_i  (head_job.cfg.threshold),
      .window_i     (head_job.cfg.window),
      .root_i       (bank_info_q[scan_sel].root),
      .busy_o       (plain_busy),
      .done_o       (plain_done),
      .ram_re_o     (plain_re),
      .ram_raddr_o  (plain_raddr),
      .ram_rdata_i  (bank_rdata[scan_bank_q]),
      .noise_valid_o(plain_noise_valid),
      .noise_o      (plain_noise),
      .count_o      (plain_count),
      .rec_valid_o  (plain_rec_valid),
      .rec_o        (plain_rec)
  );

  lnt_det_rscan u_rscan (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (rs_start),
      .kill_i       (scan_kill),
      .cs_set_i     (head_job.cfg.cs_set),
      .ncs_i        (head_job.cfg.ncs),
      .preambles_i  (head_job.cfg.preambles),
      .threshold_i  (head_job.cfg.threshold),
      .window_i     (head_job.cfg.window),
      .root_i       (bank_info_q[scan_sel].root),
      .base_i       (plan_base[scan_sel]),
      .zones_i      (plan_zones[scan_sel]),
      .du_i         (plan_du[scan_sel]),
      .negative_i   (plan_negative[scan_sel]),
      .zone_index_o (plan_read_zone),
      .zone_start_i (plan_read_start),
      .busy_o       (rs_busy),
      .done_o       (rs_done),
      .ram_re_o     (rs_re),
      .ram_raddr_o  (rs_raddr),
      .ram_rdata_i  (bank_rdata[scan_bank_q]),
      .noise_valid_o(rs_noise_valid),
      .noise_o      (rs_noise),
      .count_o      (rs_count),
      .rec_valid_o  (rs_rec_valid),
      .rec_o        (rs_rec)
  );

  // Only one of the two scans runs at a time
  assign scan_busy        = plain_busy || rs_busy;
  assign scan_done        = plain_done || rs_done;
  assign scan_re          = plain_re || rs_re;
  assign scan_raddr       = rs_busy ? rs_raddr : plain_raddr;
  assign root_noise_valid = plain_noise_valid || rs_noise_valid;
  assign root_noise       = rs_busy ? rs_noise : plain_noise;
  assign root_count       = rs_busy ? rs_count : plain_count;
  assign scan_rec_valid   = plain_rec_valid || rs_rec_valid;
  assign scan_rec         = rs_busy ? rs_rec : plain_rec;

  // Results of the head job
  assign head_clear       = job_pop || kill[head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_complete_q <= 1'b0;
      det_count_q     <= '0;
    end else if (head_clear) begin
      head_complete_q <= 1'b0;
      det_count_q     <= '0;
    end else begin
      if (scan_done && bank_info_q[scan_bank_q].last && !head_restricted) begin
        head_complete_q <= 1'b1;
      end
      if (head_restricted && (count_q != '0) && end_seen[head_q] &&
          (head_scans_q == end_roots[head_q])) begin
        head_complete_q <= 1'b1;
      end
      if (scan_rec_valid) begin
        det_count_q <= det_count_q + ReportCountW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_scans_q <= '0;
    end else if (head_clear) begin
      head_scans_q <= '0;
    end else if (scan_done) begin
      head_scans_q <= head_scans_q + RootCountW'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Report
  // --------------------------------------------------------------------------
  assign head_status = (aborted_q[head_q] || head_flushed) ? ST_ABORTED : head_job.status;
  assign head_passed = !(acc_valid && (acc_q == head_q));
  assign report_ready = (count_q != '0) && head_passed &&
      ((head_status != ST_OK) || head_complete_q);

  lnt_det_report u_report (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .head_clear_i      (head_clear),
      .head_ready_i      (report_ready),
      .head_job_i        (head_job),
      .head_status_i     (head_status),
      .head_silent_i     (silent_q[head_q]),
      .head_restricted_i (head_restricted),
      .head_short_i      (end_short[head_q]),
      .head_searched_i   (end_searched[head_q]),
      .root_noise_valid_i(root_noise_valid),
      .root_noise_i      (root_noise),
      .root_count_i      (root_count),
      .det_we_i          (scan_rec_valid && !scan_kill),
      .det_wdata_i       (scan_rec),
      .det_count_i       (det_count_q),
      .idle_o            (report_idle),
      .busy_o            (report_busy),
      .header_accept_o   (header_accept),
      .job_pop_o         (job_pop),
      .rec_valid_o       (rec_valid_o),
      .rec_ready_i       (rec_ready_i),
      .rec_o             (rec_o)
  );

  // A silent head leaves with a drop strobe instead, on the same entry
  assign report_start_o       = header_accept && !silent_q[head_q];
  assign report_drop_o        = header_accept && silent_q[head_q];
  assign report_start_entry_o = head_job.cfg.entry;

  // --------------------------------------------------------------------------
  // Activity
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else begin
      busy_q <= (count_q != '0) || (inflight != '0) || scan_busy ||
          (bank_state_q[0] != BankFree) || (bank_state_q[1] != BankFree) ||
          report_busy || job_valid_i || in_valid_i ||
          plan_busy;
    end
  end

  assign busy_o = busy_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic [QueueDepth-1:0] queued_entries;
  logic record_waits;
  logic record_flushed;
  logic reused_item;

  assign record_waits   = rec_valid_o && !rec_ready_i;
  assign record_flushed = flush_i && (flush_entry_i == rec_o.entry);

  always_comb begin
    queued_entries = '0;
    for (int s = 0; s < JobSlots; s++) begin
      if (slot_valid[s]) begin
        queued_entries[job_q[s].cfg.entry] = 1'b1;
      end
    end
  end

  // Item of an entry that a queued stale job holds
  always_comb begin
    reused_item = 1'b0;
    for (int s = 0; s < JobSlots; s++) begin
      if (slot_valid[s] && stale[s] && (job_q[s].cfg.entry == plan_item_i.entry)) begin
        reused_item = plan_valid_i;
      end
    end
  end
`endif

  `LNT_ASSERT_KNOWN(ControlKnown_A, {job_valid_i, in_valid_i, rec_ready_i, flush_i})
  // An abort of the head rewrites its header in place, and a reset kill of
  // the head takes its record back
  `LNT_ASSERT(RecordStable_A,
              record_waits && !record_flushed && !reset_kill[head_q] |=> rec_valid_o && $stable
              (rec_o))
  `LNT_ASSERT(RecordTakenBack_A, record_waits && reset_kill[head_q] |=> !rec_valid_o)
  `LNT_ASSERT(JobStable_A, job_valid_i && !job_ready_o |=> job_valid_i && $stable(job_i))
  `LNT_ASSERT(BeatStable_A, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_word_i)
                            && $stable(in_meta_i) && $stable(in_last_i))
  `LNT_ASSERT(ReportRoom_A, scan_rec_valid |-> det_count_q < ReportCountW'(ReportDepth))
  `LNT_ASSERT(QueueBounds_A, acc_count_q <= count_q)
  `LNT_ASSERT(ExponentOrder_A, take |-> in_meta_i.exp_lane0 <= acc_exp_max)
  `LNT_ASSERT(LongMatchesJob_A, take |-> in_long_i == (acc_lra == LRA_839))
  `LNT_ASSERT(RootStartsTransform_A, take && !acc_open_q |-> in_first_i)
  `LNT_ASSERT(NoScanOfKilledHead_A, scan_start |-> !kill[head_q])
  `LNT_ASSERT(OneScan_A, !(plain_busy && rs_busy))
  `LNT_ASSERT(PlanMatchesRoot_A, rs_start |-> plan_root[scan_sel] == bank_info_q[scan_sel].root)
  `LNT_ASSERT(RestrictedLong_A, take && acc_restricted |-> acc_lra == LRA_839)

  // Leftovers of aborted occasions
  `LNT_ASSERT(JobsInOrder_A, job_push && entered_q |-> seq_after(job_i.cfg.order, entered_order_q))
  `LNT_ASSERT(OwnBeatTaken_A, take |-> own_beat && !aborted_q[acc_q])
  `LNT_ASSERT(OneEntryQueued_A, $onehot0(entry_hit))
  `LNT_ASSERT(PendingNotQueued_A, (pending_q & queued_entries) == '0)
  `LNT_ASSERT(SilentAborted_A, (silent_q & slot_valid & ~aborted_q) == '0)
  `LNT_ASSERT(RecordOfHead_A, rec_valid_o |-> rec_o.entry == head_job.cfg.entry)
  `LNT_ASSERT(LeftoverNotHeld_A,
              in_valid_i && !acc_valid && entered_beat && !flush_now |-> in_ready_o)
  // Such an item belongs to the new occasion of the entry, whose job waits
  // outside until the stale job has left
  `LNT_ASSERT(ReusedItemHeld_A, reused_item |-> !plan_ready_o)
  `LNT_COVER(FlushWhileScanning_C, scan_kill)
  `LNT_COVER(FlushRaced_C, flush_q && flush_raced)
  `LNT_COVER(FlushMeetsHeader_C, head_flushed && header_accept)
  `LNT_COVER(
      NoRootHeader_C,
      header_accept && (head_status == ST_OK) && head_restricted && (end_roots[head_q] == '0))
  `LNT_COVER(RestrictedFlush_C, scan_kill && scan_restricted_q)
  `LNT_COVER(FlushPending_C, job_push && push_aborted)
  `LNT_COVER(TwoFlushesPending_C, $countones(pending_q) > 1)
  `LNT_COVER(LeftoverDropped_C, in_valid_i && drop_ready)
  `LNT_COVER(
      ReusedEntryDropped_C,
      in_valid_i && drop_ready && !acc_valid && job_valid_i && (job_i.cfg.entry == in_meta_i.entry))
  `LNT_COVER(ResetKill_C, reset_kill != '0)
  `LNT_COVER(RecordTakenBack_C, record_waits && reset_kill[head_q])
  `LNT_COVER(KillMeetsOpen_C, take && !acc_open_q && kill[acc_q])
  `LNT_COVER(KillMeetsScanStart_C, scan_ready && kill[head_q])
  `LNT_COVER(SilentHeadPopped_C, job_pop && silent_q[head_q])
  `LNT_COVER(ReusedItemHeld_C, reused_item)
  `LNT_COVER(ResetRestDropped_C, plan_valid_i && plan_kill_rest && !(acc_valid && kill[acc_q]))

endmodule
