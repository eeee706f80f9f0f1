// ============================================================================
// tb_lnt_det.sv : detector unit testbench
// ============================================================================

module tb_lnt_det #(
    parameter int unsigned Lanes       = 2,
    parameter int unsigned NumContexts = 4
);

  import lnt_prach_pkg::*;

  localparam time ClockPeriod = 10ns;
  localparam int unsigned Samples = SamplesPerBeat;
  // Order numbers start close to the wrap of their modulo-2^16 count
  localparam int unsigned OrderOffset = 65500;
  // Full state of a detector profile bank, which Verilator cannot reach by
  // a hierarchical name of the enumeration in every build
  localparam logic [1:0] BankFull = 2'd2;
  // Reset raised at a plan item: kill of the job of the item, kill of another
  // job, or entry of the job of the item during the reset
  localparam int ResetOwn = 0;
  localparam int ResetOther = 1;
  localparam int ResetEnter = 2;

  typedef struct {
    det_job_t job;
    int       hold;
    bit       late;
    int       after_reports;
    int       reset_hold;
    int       plan_lead;
  } job_item_t;

  typedef struct {
    plan_item_t item;
    int         wait_flushes;
    int         job;
  } plan_entry_t;

  typedef struct {
    context_t ctx;
    int       job;
    int       delay;
    int       length;
    int       abort_tag;
  } sweep_item_t;

  typedef struct {
    int unsigned records;
    int unsigned cycles;
  } hold_item_t;

  typedef struct {
    context_t ctx;
    int       plan;
    int       length;
    int       kind;
  } plan_reset_t;

  typedef struct {
    bit                  flush;
    bit                  at_header;
    bit                  reset;
    bit                  level;
    context_t            ctx;
    int                  wait_jobs;
    int                  delay;
    int                  wait_reports;
    int                  job;
    logic [TagW-1:0]     tag;
    xf_meta_t            meta;
    logic [PdpWordW-1:0] word;
    logic                first;
    logic                last;
    logic                long_xf;
    cplx18_t             data[Lanes][Samples];
  } beat_item_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic busy;
  logic job_valid = 1'b0;
  logic job_ready;
  det_job_t job;
  logic flush = 1'b0;
  entry_t flush_entry = '0;
  logic race_flush = 1'b0;
  entry_t race_entry = '0;
  logic sweep_flush = 1'b0;
  entry_t sweep_entry = '0;
  logic det_flush;
  entry_t det_flush_entry;
  int unsigned race_flushes = 0;
  logic [NumContexts-1:0] ctx_resetting = '0;
  logic in_valid = 1'b0;
  logic in_ready;
  cplx18_t in_data[Lanes][Samples];
  logic [PdpWordW-1:0] in_word = '0;
  xf_meta_t in_meta;
  logic in_long = 1'b0;
  logic in_first = 1'b0;
  logic in_last = 1'b0;
  logic plan_valid = 1'b0;
  logic plan_ready;
  plan_item_t plan_item = '0;
  logic rec_valid;
  logic rec_draw = 1'b0;
  logic rec_ready;
  logic hold_header = 1'b0;
  entry_t hold_entry = '0;
  logic force_ready = 1'b0;
  int unsigned header_flushes = 0;
  int unsigned held_resets = 0;
  int unsigned taken_back = 0;
  store_rec_t rec;
  logic report_start;
  entry_t report_start_entry;
  logic [RecordW-1:0] store_image[QueueDepth][MaxReportRecords];
  int unsigned body_next = 1;

  job_item_t jobs[$];
  beat_item_t beats[$];
  plan_entry_t plans[$];
  sweep_item_t sweeps[$];
  plan_reset_t plan_resets[$];
  logic [128:0] expected[$];
  string test_name;
  string stim_path;
  string expect_path;
  int unsigned backpressure;
  int unsigned gaps;
  int unsigned seed;
  int unsigned max_latency;
  int unsigned max_stalls;
  int unsigned max_scan;
  int unsigned plan_gaps;
  int unsigned max_leftover_wait;
  int unsigned leftover_wait = 0;
  int unsigned leftover_wait_max = 0;
  bit flushed[int];
  int beat_job = 0;
  hold_item_t holds[$];
  bit plans_done = 1'b0;
  int unsigned plans_passed = 0;
  int unsigned beats_passed = 0;
  int unsigned jobs_offered = 0;
  bit beats_done = 1'b0;
  longint unsigned cycle = 0;
  int unsigned reports_started = 0;
  int unsigned flushes_issued = 0;
  int unsigned resets_issued = 0;
  int unsigned jobs_pushed = 0;
  int unsigned records_seen = 0;
  int unsigned stalls = 0;
  bit stream_started = 1'b0;
  longint unsigned occasion_end_cycle = 0;
  int unsigned latency_max = 0;
  int unsigned scan_cycles = 0;
  int unsigned scan_max = 0;
  int unsigned scans = 0;
  longint unsigned scan_total = 0;
  int unsigned kill_open_hits = 0;
  int unsigned kill_scan_hits = 0;
  int unsigned kill_plan_hits = 0;
  int unsigned pair_hits = 0;
  int unsigned pair_plan_hits = 0;
  int unsigned full_acc_need = 0;
  int unsigned full_abort_need = 0;
  int unsigned full_acc_waits = 0;
  int unsigned full_abort_waits = 0;
  int plan_reset_now = -1;
  int unsigned own_kill_hits = 0;
  int unsigned other_kill_hits = 0;
  int unsigned silent_entry_hits = 0;

  always #(ClockPeriod / 2) clk = ~clk;

  lnt_det #(
      .Lanes      (Lanes),
      .NumContexts(NumContexts)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .busy_o              (busy),
      .job_valid_i         (job_valid),
      .job_ready_o         (job_ready),
      .job_i               (job),
      .flush_i             (det_flush),
      .flush_entry_i       (det_flush_entry),
      .ctx_resetting_i     (ctx_resetting),
      .in_valid_i          (in_valid),
      .in_ready_o          (in_ready),
      .in_data_i           (in_data),
      .in_word_i           (in_word),
      .in_meta_i           (in_meta),
      .in_long_i           (in_long),
      .in_first_i          (in_first),
      .in_last_i           (in_last),
      .plan_valid_i        (plan_valid),
      .plan_ready_o        (plan_ready),
      .plan_item_i         (plan_item),
      .rec_valid_o         (rec_valid),
      .rec_ready_i         (rec_ready),
      .rec_o               (rec),
      .report_start_o      (report_start),
      .report_drop_o       (),
      .report_start_entry_o(report_start_entry)
  );

  // Inside the block an occasion is named by its queue entry. The tags of the
  // stimulus are distinct among the jobs that can be queued together, and a
  // reused tag models an entry reused after its report was committed.
  function automatic entry_t entry_of(logic [TagW-1:0] tag);
    return entry_t'(tag);
  endfunction

  function automatic context_t ctx_of(logic [TagW-1:0] tag);
    return context_t'((tag >> QueueIdxW) % NumContexts);
  endfunction

  // --------------------------------------------------------------------------
  // Stimulus file
  // --------------------------------------------------------------------------
  task automatic load_files();
    int fd;
    string kind;
    int values[20];
    int code;

    fd = $fopen(stim_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", stim_path);
    forever begin
      code = $fscanf(fd, "%s", kind);
      if (code != 1 || kind == "E") break;
      if (kind == "J") begin
        job_item_t item;
        for (int i = 0; i < 20; i++) code = $fscanf(fd, "%d", values[i]);
        item.job = '0;
        item.job.cfg.tag = TagW'(values[0]);
        item.job.cfg.seq = SeqW'(values[1]);
        item.job.cfg.order = SeqW'(values[1] + OrderOffset);
        item.job.cfg.entry = entry_of(item.job.cfg.tag);
        item.job.cfg.ctx = ctx_of(item.job.cfg.tag);
        item.job.cfg.lra = lra_e'(values[2]);
        item.job.cfg.ncs = LraW'(values[3]);
        item.job.cfg.shifts = RootCountW'(values[4]);
        item.job.cfg.preambles = PreambleW'(values[5]);
        item.job.cfg.threshold = ThresholdW'(values[6]);
        item.job.cfg.window = WindowW'(values[7]);
        item.job.status = occ_status_e'(values[8]);
        item.job.flags = occ_flags_t'(values[9]);
        item.job.sat_count = 16'(values[10]);
        item.job.rdd_exp = RddExpW'(values[11]);
        item.job.white_exp_max = wexp_t'(values[12]);
        item.job.cfg.roots = RootCountW'($urandom_range(1, 64));
        item.job.cfg.cov_src = cov_src_e'(values[14]);
        item.job.cfg.cs_set = cs_set_e'(values[15]);
        item.hold = values[13];
        item.late = values[16][0];
        item.after_reports = values[17];
        item.reset_hold = values[18];
        item.plan_lead = values[19];
        jobs.push_back(item);
      end else if (kind == "P") begin
        plan_entry_t entry;
        for (int i = 0; i < 11; i++) code = $fscanf(fd, "%d", values[i]);
        entry.item = '0;
        entry.item.kind = plan_kind_e'(values[0]);
        entry.item.entry = entry_of(TagW'(values[1]));
        entry.item.root = RootCountW'(values[2]);
        entry.item.roots = RootCountW'(values[3]);
        entry.item.base = PreambleW'(values[4]);
        entry.item.zones = ZoneW'(values[5]);
        entry.item.du = DuW'(values[6]);
        entry.item.negative = values[7][0];
        entry.item.start = LraW'(values[8]);
        entry.item.walk_short = values[9][0];
        entry.wait_flushes = values[10];
        entry.job = jobs.size() - 1;
        plans.push_back(entry);
      end else if (kind == "F") begin
        beat_item_t item;
        code = $fscanf(fd, "%d %d %d %d", values[0], values[1], values[2], values[3]);
        item = '{default: 0};
        item.flush = 1'b1;
        item.tag = TagW'(values[0]);
        item.job = values[1];
        item.wait_reports = values[2];
        item.at_header = values[3][0];
        beats.push_back(item);
      end else if (kind == "X") begin
        beat_item_t item;
        code = $fscanf(fd, "%d %d %d %d %d %d", values[0], values[1], values[2], values[3],
                       values[4], values[5]);
        item = '{default: 0};
        item.reset = 1'b1;
        item.ctx = context_t'(values[0]);
        item.level = values[1][0];
        item.wait_reports = values[2];
        item.wait_jobs = values[3];
        item.job = values[4];
        item.at_header = values[5][0];
        beats.push_back(item);
      end else if (kind == "K") begin
        plan_reset_t item;
        int found;
        code = $fscanf(fd, "%d %d %d %d %d", values[0], values[1], values[2], values[3],
                       values[4]);
        item.ctx = context_t'(values[0]);
        item.plan = -1;
        found = 0;
        foreach (plans[k]) begin
          if (plans[k].job == values[1]) begin
            if (found == values[2]) item.plan = k;
            found++;
          end
        end
        if (item.plan < 0)
          $fatal(
              1, "reset at plan item %0d of job %0d, which has no such item", values[2], values[1]
          );
        item.length = values[3];
        item.kind   = values[4];
        plan_resets.push_back(item);
      end else if (kind == "S") begin
        sweep_item_t item;
        code = $fscanf(fd, "%d %d %d %d %d", values[0], values[1], values[2], values[3],
                       values[4]);
        item.ctx = context_t'(values[0]);
        item.job = values[1];
        item.delay = values[2];
        item.length = values[3];
        item.abort_tag = values[4];
        sweeps.push_back(item);
      end else if (kind == "W") begin
        beat_item_t item;
        code = $fscanf(fd, "%d %d", values[0], values[1]);
        item = '{default: 0};
        item.flush = 1'b0;
        item.delay = values[0];
        item.job = values[1];
        beats.push_back(item);
      end else if (kind == "B") begin
        beat_item_t item;
        int re;
        int im;
        for (int i = 0; i < 14; i++) code = $fscanf(fd, "%d", values[i]);
        item.flush = 1'b0;
        item.reset = 1'b0;
        item.delay = 0;
        item.job = values[13];
        item.meta = '0;
        item.meta.entry = entry_of(TagW'(values[0]));
        item.meta.order = jobs[item.job].job.cfg.order;
        item.meta.root = RootCountW'(values[1]);
        item.meta.group = SymbolW'(values[2]);
        item.meta.stream = StreamW'(values[3]);
        item.meta.lane1_valid = (Lanes > 1) ? values[4][0] : 1'b0;
        item.meta.exp_lane0 = wexp_t'(values[5]);
        item.meta.exp_lane1 = wexp_t'(values[6]);
        item.meta.last_of_root = values[7][0];
        item.meta.last_of_occasion = values[8][0];
        item.word = PdpWordW'(values[9]);
        item.first = values[10][0];
        item.last = values[11][0];
        item.long_xf = values[12][0];
        for (int l = 0; l < Lanes; l++) begin
          for (int p = 0; p < Samples; p++) begin
            code = $fscanf(fd, "%d %d", re, im);
            item.data[l][p].re = XfW'(re);
            item.data[l][p].im = XfW'(im);
          end
        end
        beats.push_back(item);
      end else if (kind == "H") begin
        code = $fscanf(fd, "%d %d", values[0], values[1]);
        if (values[1] != 0) holds.push_back('{records: values[0], cycles: values[1]});
      end else if (kind == "Q") begin
        code = $fscanf(fd, "%d %d", values[0], values[1]);
        full_acc_need = values[0];
        full_abort_need = values[1];
      end else begin
        $fatal(1, "bad stimulus token %s", kind);
      end
    end
    $fclose(fd);

    fd = $fopen(expect_path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", expect_path);
    forever begin
      logic [127:0] word;
      int last;
      code = $fscanf(fd, "%s %d %h", kind, last, word);
      if (code != 3) break;
      expected.push_back({word, last[0]});
    end
    $fclose(fd);
  endtask

  // --------------------------------------------------------------------------
  // Drivers
  // --------------------------------------------------------------------------
  // Valid stays high between back-to-back items, so a signal is never given
  // two values in one time step
  task automatic drive_jobs();
    foreach (jobs[i]) begin
      while ($urandom_range(
          99
      ) < gaps) begin
        job_valid <= 1'b0;
        @(posedge clk);
      end
      while (flushes_issued < jobs[i].hold || reports_started < jobs[i].after_reports ||
             resets_issued < jobs[i].reset_hold ||
             (jobs[i].late && beat_pending(
          i
      ))) begin
        job_valid <= 1'b0;
        @(posedge clk);
      end
      job_valid <= 1'b1;
      job <= jobs[i].job;
      jobs_offered = i + 1;
      do @(posedge clk); while (!job_ready);
    end
    job_valid <= 1'b0;
  endtask

  task automatic drive_plans();
    foreach (plans[i]) begin
      while (plan_held(
          plans[i].job
      ) || not_offered(
          plans[i].job
      )) begin
        plan_valid <= 1'b0;
        @(posedge clk);
      end
      while ($urandom_range(
          99
      ) < plan_gaps || flushes_issued < plans[i].wait_flushes) begin
        plan_valid <= 1'b0;
        @(posedge clk);
      end
      plan_valid <= 1'b1;
      plan_item  <= plans[i].item;
      do @(posedge clk); while (!plan_ready);
      plans_passed++;
    end
    plan_valid <= 1'b0;
    plans_done = 1'b1;
  endtask

  // A late job is issued before the correlator starts its occasion, so its
  // plan and transforms wait until the job has been offered
  function automatic bit not_offered(int job);
    return jobs[job].late && job >= jobs_offered;
  endfunction

  // The shift planner holds the correlator until every item of its occasion
  // has passed, so no transform of a later occasion comes before them
  function automatic bit plan_pending(int job);
    if (plans_passed >= plans.size()) return 1'b0;
    return plans[plans_passed].job < job;
  endfunction

  // The correlator starts the next occasion, and with it its plan, once the
  // transforms of the previous one have left it
  function automatic bit beat_pending(int job);
    if (beats_passed >= beats.size()) return 1'b0;
    return beats[beats_passed].job < job;
  endfunction

  // The plan of a job with a lead starts while that many beats of the jobs
  // before it are still in the inverse FFT
  function automatic bit plan_held(int job);
    int unsigned ahead;
    ahead = beats_passed + jobs[job].plan_lead;
    if (ahead >= beats.size()) return 1'b0;
    return beats[ahead].job < job;
  endfunction

  task automatic drive_beats();
    foreach (beats[i]) begin
      while (!beats[i].flush && !beats[i].reset && (plan_pending(
          beats[i].job
      ) || not_offered(
          beats[i].job
      ))) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      // The header of the target is held until the flush meets it, and it
      // is taken in the cycle after the flush
      if (beats[i].flush && beats[i].at_header) begin
        in_valid <= 1'b0;
        hold_entry  = entry_of(beats[i].tag);
        hold_header = 1'b1;
        do @(negedge clk); while (!(rec_valid && rec.last && rec.entry == hold_entry));
        flush = 1'b1;
        flush_entry = hold_entry;
        @(negedge clk);
        flush = 1'b0;
        hold_header = 1'b0;
        force_ready = 1'b1;
        @(negedge clk);
        force_ready = 1'b0;
        flushed[beats[i].job] = 1'b1;
        flushes_issued++;
        header_flushes++;
        beats_passed++;
        continue;
      end
      if (beats[i].flush) begin
        in_valid <= 1'b0;
        while (reports_started < beats[i].wait_reports) @(posedge clk);
        flush <= 1'b1;
        flush_entry <= entry_of(beats[i].tag);
        @(posedge clk);
        // Flushes leave the queue side one per cycle, so flush stays high
        // between two of them
        if (i + 1 >= beats.size() || !beats[i+1].flush) flush <= 1'b0;
        flushed[beats[i].job] = 1'b1;
        flushes_issued++;
        beats_passed++;
        continue;
      end
      // Context reset from the queue side, raised or lowered
      if (beats[i].reset) begin
        in_valid <= 1'b0;
        while (reports_started < beats[i].wait_reports || jobs_pushed < beats[i].wait_jobs)
          @(posedge clk);
        if (beats[i].at_header) begin
          // The header of the job is held back, and the reset rises while it
          // is offered, so the kill must take it back
          hold_entry  = jobs[beats[i].job].job.cfg.entry;
          hold_header = 1'b1;
          do @(negedge clk); while (!(rec_valid && rec.last && rec.entry == hold_entry));
          ctx_resetting[beats[i].ctx] = 1'b1;
          @(negedge clk);
          hold_header = 1'b0;
          held_resets++;
        end else begin
          ctx_resetting[beats[i].ctx] <= beats[i].level;
          @(posedge clk);
        end
        if (beats[i].level) resets_issued++;
        beats_passed++;
        continue;
      end
      // Transforms still in the inverse FFT leave it some cycles later
      if (beats[i].delay != 0) begin
        in_valid <= 1'b0;
        repeat (beats[i].delay) @(posedge clk);
        beats_passed++;
        continue;
      end
      while ($urandom_range(
          99
      ) < gaps) begin
        in_valid <= 1'b0;
        @(posedge clk);
      end
      in_valid <= 1'b1;
      beat_job = beats[i].job;
      in_data  <= beats[i].data;
      in_word  <= beats[i].word;
      in_meta  <= beats[i].meta;
      in_long  <= beats[i].long_xf;
      in_first <= beats[i].first;
      in_last  <= beats[i].last;
      do @(posedge clk); while (!in_ready);
      beats_passed++;
      if (beats[i].last && beats[i].meta.last_of_occasion) occasion_end_cycle = cycle;
    end
    in_valid <= 1'b0;
    beats_done = 1'b1;
  endtask

  // Context resets timed from the first accepted beat of a job, while the
  // beats keep flowing, so that a sweep of the delay meets every event of
  // the detector in the cycle of the kill. A flush one cycle ahead of the
  // reset acts in the cycle of the kill.
  task automatic drive_sweeps();
    foreach (sweeps[i]) begin
      do @(negedge clk);
      while (!(in_valid && in_ready && in_meta.order == jobs[sweeps[i].job].job.cfg.order));
      repeat (sweeps[i].delay) @(negedge clk);
      if (sweeps[i].abort_tag >= 0) begin
        sweep_flush = 1'b1;
        sweep_entry = entry_of(TagW'(sweeps[i].abort_tag));
        @(negedge clk);
        sweep_flush = 1'b0;
        flushes_issued++;
      end
      ctx_resetting[sweeps[i].ctx] = 1'b1;
      resets_issued++;
      repeat (sweeps[i].length) @(negedge clk);
      ctx_resetting[sweeps[i].ctx] = 1'b0;
    end
  endtask

  // Context resets raised while a given plan item waits at the head of the
  // plan channel, so that the kill or the entry of a silent job meets it
  task automatic drive_plan_resets();
    foreach (plan_resets[i]) begin
      do @(negedge clk); while (!(plan_valid && plans_passed == plan_resets[i].plan));
      ctx_resetting[plan_resets[i].ctx] = 1'b1;
      resets_issued++;
      plan_reset_now = i;
      repeat (plan_resets[i].length) @(negedge clk);
      ctx_resetting[plan_resets[i].ctx] = 1'b0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------

  // Kills of queued jobs in the cycle in which a reset rises at a plan item,
  // while the accumulating job lives on, and silent jobs that enter with an
  // item of their own entry at the channel head
  always @(posedge clk) begin
    if (rst_n && plan_valid) begin
      if (plan_reset_now >= 0 && plan_item == plans[plan_resets[plan_reset_now].plan].item &&
          u_dut.reset_kill != '0 && !(u_dut.acc_valid && u_dut.kill[u_dut.acc_q])) begin
        int owner;
        bit own_ctx;
        owner   = plans[plan_resets[plan_reset_now].plan].job;
        own_ctx = (jobs[owner].job.cfg.ctx == plan_resets[plan_reset_now].ctx);
        if (plan_resets[plan_reset_now].kind == ResetOwn && own_ctx && jobs_pushed > owner)
          own_kill_hits++;
        if (plan_resets[plan_reset_now].kind == ResetOther && !own_ctx) other_kill_hits++;
      end
      if (job_valid && job_ready && ctx_resetting[job.cfg.ctx] &&
          plan_item.entry == job.cfg.entry) begin
        silent_entry_hits++;
      end
    end
    plan_reset_now = -1;
  end

  // Kill cycles that meet a bank open, a scan start or a root item of the
  // killed job. A scan is due when the head could start one, whether or not
  // the kill holds it back.
  logic scan_due;

  assign scan_due = !u_dut.scan_busy && (u_dut.bank_state_q[u_dut.scan_sel] == BankFull) &&
      (u_dut.count_q != '0) && (u_dut.bank_info_q[u_dut.scan_sel].slot == u_dut.head_q) &&
      !u_dut.inflight[u_dut.scan_sel] && u_dut.report_idle && !u_dut.head_complete_q &&
      !u_dut.flush_now && (!u_dut.head_restricted || u_dut.plan_complete[u_dut.scan_sel]);

  always @(posedge clk) begin
    if (rst_n && u_dut.reset_kill != '0) begin
      if (u_dut.acc_valid && u_dut.reset_kill[u_dut.acc_q] && in_valid && u_dut.own_beat &&
          !u_dut.acc_open_q && u_dut.bank_ok) begin
        kill_open_hits++;
      end
      if (scan_due && u_dut.reset_kill[u_dut.head_q]) kill_scan_hits++;
      if (rec_valid && !rec_ready && u_dut.reset_kill[u_dut.head_q]) taken_back++;
      if (u_dut.u_plan.take && plan_item.kind == PLAN_ROOT && u_dut.reset_kill[u_dut.acc_q])
        kill_plan_hits++;
      // Abort of another job in the cycle of the kill of the accumulating job
      if (u_dut.abort_now && u_dut.acc_valid && u_dut.reset_kill[u_dut.acc_q]) begin
        pair_hits++;
        if (plan_valid && plan_item.entry == u_dut.acc_entry) pair_plan_hits++;
      end
    end
  end

  // Plan items held back while their job waits outside the full queue, no
  // job accumulates and a killed entry is kept. One wait is counted per job.
  logic full_wait;
  logic full_acc_kept;
  logic full_abort_kept;
  logic full_acc_kept_q = 1'b0;
  logic full_abort_kept_q = 1'b0;

  assign full_wait = rst_n && plan_valid && !plan_ready && job_valid && !job_ready &&
      (plan_item.entry == job.cfg.entry) && !u_dut.acc_valid;
  assign full_acc_kept = full_wait && u_dut.u_plan.acc_drop_valid_q;
  assign full_abort_kept = full_wait && u_dut.u_plan.drop_valid_q;

  always @(posedge clk) begin
    if (full_acc_kept && !full_acc_kept_q) full_acc_waits++;
    if (full_abort_kept && !full_abort_kept_q) full_abort_waits++;
    full_acc_kept_q   <= full_acc_kept;
    full_abort_kept_q <= full_abort_kept;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      rec_draw <= ($urandom_range(99) >= backpressure);
      if (in_valid && in_ready) stream_started = 1'b1;
      if (job_valid && job_ready) jobs_pushed++;
      if (in_valid && !in_ready && stream_started && !det_flush) stalls++;
      // Longest wait of a leftover of an aborted occasion at the input
      if (in_valid && !in_ready && flushed.exists(beat_job)) begin
        leftover_wait++;
        if (leftover_wait > leftover_wait_max) leftover_wait_max = leftover_wait;
      end else begin
        leftover_wait = 0;
      end
      if (u_dut.u_scan.busy_o || u_dut.u_rscan.busy_o) begin
        scan_cycles++;
      end else if (scan_cycles != 0) begin
        scans++;
        scan_total += scan_cycles;
        if (scan_cycles > scan_max) scan_max = scan_cycles;
        scan_cycles = 0;
      end
      if (report_start) begin
        reports_started++;
        if (!(rec_valid && rec_ready && rec.last))
          $fatal(1, "report start without a header accepted");
        if (report_start_entry != rec.entry)
          $fatal(1, "report start entry %0d differs from the header", report_start_entry);
      end
      // The store takes the detection records at their index and the header
      // last, so the report is rebuilt in ring order before it is compared
      if (rec_valid && rec_ready) begin
        logic [128:0] want;
        int unsigned count;
        if (!rec.last) begin
          if (32'(rec.index) != body_next)
            $fatal(1, "detection record at index %0d, expected %0d", rec.index, body_next);
          store_image[rec.entry][rec.index] = rec.data;
          body_next++;
        end else begin
          if (rec.index != '0) $fatal(1, "header at index %0d", rec.index);
          if (expected.size() == 0) $fatal(1, "unexpected header %h", rec.data);
          want = expected.pop_front();
          if (rec.data !== want[128:1]) begin
            $display("header %0d: got  %h", records_seen, rec.data);
            $display("header %0d: want %h", records_seen, want[128:1]);
            $fatal(1, "header mismatch");
          end
          records_seen++;
          count = 32'(want[39:33]);
          if (want[8:5] == ST_OK && body_next - 1 != count)
            $fatal(1, "%0d detection records sent for a count of %0d", body_next - 1, count);
          for (int unsigned k = 1; k <= count; k++) begin
            if (expected.size() == 0) $fatal(1, "expected records run out");
            want = expected.pop_front();
            if (store_image[rec.entry][k] !== want[128:1]) begin
              $display("record %0d: got  %h", records_seen, store_image[rec.entry][k]);
              $display("record %0d: want %h", records_seen, want[128:1]);
              $fatal(1, "record mismatch");
            end
            records_seen++;
          end
          body_next = 1;
          if (occasion_end_cycle != 0) begin
            if (cycle - occasion_end_cycle > latency_max)
              latency_max = int'(cycle - occasion_end_cycle);
            occasion_end_cycle = 0;
          end
        end
      end
      // Records held back for a while, as by a full report ring
      if (holds.size() != 0 && records_seen >= holds[0].records) begin
        rec_draw <= 1'b0;
        holds[0].cycles = holds[0].cycles - 1;
        if (holds[0].cycles == 0) void'(holds.pop_front());
      end
    end
  end


  // --------------------------------------------------------------------------
  // Flushes racing a header
  // --------------------------------------------------------------------------

  // Held header of an at-header flush
  assign rec_ready = force_ready ||
      (rec_draw && !(hold_header && rec_valid && rec.last && rec.entry == hold_entry));

  // Every header accepted outside a flush of the stimulus meets a flush of
  // its own entry in the same cycle. The report start is decided first, so
  // such a flush must change nothing, and the expected reports stand.
  assign det_flush = flush || sweep_flush || race_flush;
  assign det_flush_entry = flush ? flush_entry : (sweep_flush ? sweep_entry : race_entry);

  always @(negedge clk) begin
    race_flush = 1'b0;
    if (rst_n && !flush && !sweep_flush && !hold_header && !force_ready) begin
      if (rec_valid && rec_ready && rec.last) begin
        race_flush = 1'b1;
        race_entry = rec.entry;
        race_flushes++;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    longint unsigned limit;
    if (!$value$plusargs("name=%s", test_name)) test_name = "det";
    if (!$value$plusargs("stim=%s", stim_path)) $fatal(1, "missing +stim");
    if (!$value$plusargs("expect=%s", expect_path)) $fatal(1, "missing +expect");
    if (!$value$plusargs("bp=%d", backpressure)) backpressure = 0;
    if (!$value$plusargs("gaps=%d", gaps)) gaps = 0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_latency=%d", max_latency)) max_latency = 0;
    if (!$value$plusargs("max_stalls=%d", max_stalls)) max_stalls = 32'hFFFF_FFFF;
    if (!$value$plusargs("max_scan=%d", max_scan)) max_scan = 0;
    if (!$value$plusargs("plan_gaps=%d", plan_gaps)) plan_gaps = 0;
    if (!$value$plusargs("max_leftover_wait=%d", max_leftover_wait)) max_leftover_wait = 0;
    void'($urandom(seed));
    load_files();
    limit = 64'(beats.size()) * 4 + 200_000;

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (3) @(posedge clk);

    fork
      drive_jobs();
      drive_beats();
      drive_plans();
      drive_sweeps();
      drive_plan_resets();
      begin
        wait (beats_done && expected.size() == 0);
      end
      begin
        while (cycle < limit) @(posedge clk);
        $fatal(1, "watchdog: %0d records outstanding after %0d cycles", expected.size(), cycle);
      end
    join_any

    wait (beats_done && expected.size() == 0);
    wait (plans_done);
    repeat (200) @(posedge clk);
    if (rec_valid) $fatal(1, "extra record %h", rec.data);
    if (busy) $fatal(1, "detector still busy");
    if (max_latency != 0 && latency_max > max_latency) begin
      $fatal(1, "report latency %0d above %0d", latency_max, max_latency);
    end
    if (stalls > max_stalls) $fatal(1, "input stalled %0d cycles", stalls);
    if (records_seen != 0 && race_flushes == 0) $fatal(1, "no flush raced a header");
    if (sweeps.size() != 0) begin
      int unsigned kills;
      int unsigned pairs;
      bit kill_restricted;
      bit pair_restricted;
      kills = 0;
      pairs = 0;
      kill_restricted = 1'b0;
      pair_restricted = 1'b0;
      foreach (sweeps[i]) begin
        bit restricted;
        restricted = (jobs[sweeps[i].job].job.cfg.cs_set != CS_UNRESTRICTED);
        if (sweeps[i].abort_tag < 0) begin
          kills++;
          kill_restricted |= restricted;
        end else begin
          pairs++;
          pair_restricted |= restricted;
        end
      end
      if (kills != 0) begin
        $display("%s: %0d kills met a bank open, %0d a scan start, %0d a root item", test_name,
                 kill_open_hits, kill_scan_hits, kill_plan_hits);
        if (kill_open_hits == 0 || kill_scan_hits == 0 || (kill_restricted && kill_plan_hits == 0))
          $fatal(1, "reset sweep missed its events");
      end
      if (pairs != 0) begin
        $display("%s: %0d of %0d aborts met the kill of the accumulating job, %0d with its plan held",
                 test_name, pair_hits, pairs, pair_plan_hits);
        if (pair_hits != pairs || (pair_restricted && pair_plan_hits == 0))
          $fatal(1, "abort missed the cycle of the reset kill");
      end
    end
    if (full_acc_need != 0 || full_abort_need != 0) begin
      $display("%s: %0d plans waited at a full queue with a killed job kept, %0d with a target kept",
               test_name, full_acc_waits, full_abort_waits);
      if (full_acc_waits < full_acc_need || full_abort_waits < full_abort_need)
        $fatal(1, "plan waits at a full queue missed a kept entry");
    end
    if (plan_resets.size() != 0) begin
      int unsigned need[3];
      need = '{0, 0, 0};
      foreach (plan_resets[i]) need[plan_resets[i].kind]++;
      $display(
          "%s: resets at a plan item killed %0d jobs owning it and %0d other jobs, %0d silent jobs entered with it",
          test_name, own_kill_hits, other_kill_hits, silent_entry_hits);
      if (own_kill_hits != need[ResetOwn] || other_kill_hits != need[ResetOther] ||
          silent_entry_hits < need[ResetEnter])
        $fatal(1, "a reset at a plan item missed its event");
    end
    $display("%s: %0d flushes raced a header, %0d met a held header", test_name, race_flushes,
             header_flushes);
    if (held_resets != 0) begin
      $display("%s: %0d resets met a held header, %0d offered records taken back", test_name,
               held_resets, taken_back);
      if (taken_back < held_resets) $fatal(1, "a reset missed its held header");
    end
    if (max_scan != 0 && scan_max > max_scan) begin
      $fatal(1, "scan of %0d cycles above %0d", scan_max, max_scan);
    end
    if (max_leftover_wait != 0) begin
      $display("%s: a leftover of an aborted occasion waited at most %0d cycles", test_name,
               leftover_wait_max);
      if (leftover_wait_max > max_leftover_wait) $fatal(1, "leftover held at the input");
    end
    $display(
        "%s: %0d records, %0d scans, scan cycles max %0d mean %0d, input stalls %0d, last report %0d cycles after the occasion",
        test_name, records_seen, scans, scan_max, scans != 0 ? int'(scan_total / scans) : 0,
        stalls, latency_max);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
