// ============================================================================
// tb_lnt_desc_q.sv : descriptor pool testbench with directed context cases
// ============================================================================

module tb_lnt_desc_q
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams  = 4,
    parameter int unsigned NumContexts = 4
);

  localparam time ClockPeriod = 10ns;
  localparam int unsigned Depth = QueueDepth;

  // Push reasons of the interface specification, section 3.2
  localparam int unsigned Accepted = 0;
  localparam int unsigned QueueFull = 1;
  localparam int unsigned Disabled = 2;
  localparam int unsigned Roots = 7;
  localparam int unsigned Preambles = 9;
  localparam int unsigned Load = 10;
  localparam int unsigned TagTaken = 11;
  localparam int unsigned Beam = 14;

  // --------------------------------------------------------------------------
  // Clock and ports
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  logic                         enable;
  logic       [NumContexts-1:0] ctx_enable;
  logic       [     QuotaW-1:0] quota              [NumContexts];
  ctx_cmd_t                     ctx_cmd            [NumContexts];
  occ_cfg_t                     stage_cfg;
  logic                         root_we;
  context_t                     root_ctx;
  logic       [            5:0] root_index;
  logic       [      RootW-1:0] root_value;
  ctx_state_t                   ctx_state          [NumContexts];
  logic       [NumContexts-1:0] ctx_resetting;
  logic       [     QuotaW-1:0] count;
  occ_cfg_t                     entry_cfg          [      Depth];
  logic       [      Depth-1:0] entry_live;
  logic       [      Depth-1:0] entry_waiting;
  logic       [      Depth-1:0] entry_started;
  logic       [      Depth-1:0] entry_older        [      Depth];
  logic                         waiting_aborted;
  logic                         data_adv;
  entry_t                       data_adv_entry;
  logic       [      Depth-1:0] aborted;
  logic       [      Depth-1:0] settle;
  logic       [NumContexts-1:0] ctx_stale;
  logic       [      Depth-1:0] reset_stale;
  logic       [      Depth-1:0] stale_seen;
  logic       [      Depth-1:0] det_next;
  logic       [NumContexts-1:0] ingress_open;
  logic       [NumContexts-1:0] proc_busy;
  logic                         report_start;
  entry_t                       report_start_entry;
  logic                         commit;
  entry_t                       commit_entry;
  logic       [NumContexts-1:0] ctx_quiet;
  logic       [ WeightSets-1:0] weight_ready       [NumContexts];
  logic       [      RootW-1:0] root;

  lnt_desc_q #(
      .NumStreams (NumStreams),
      .NumContexts(NumContexts)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .clk_store_i         (clk),
      .enable_i            (enable),
      .ctx_enable_i        (ctx_enable),
      .quota_i             (quota),
      .ctx_cmd_i           (ctx_cmd),
      .stage_cfg_i         (stage_cfg),
      .root_we_i           (root_we),
      .root_ctx_i          (root_ctx),
      .root_index_i        (root_index),
      .root_value_i        (root_value),
      .ctx_state_o         (ctx_state),
      .ctx_resetting_o     (ctx_resetting),
      .ctx_drop_o          (),
      .ctx_stale_i         (ctx_stale),
      .count_o             (count),
      .entry_cfg_o         (entry_cfg),
      .entry_live_o        (entry_live),
      .entry_waiting_o     (entry_waiting),
      .entry_started_o     (entry_started),
      .entry_older_o       (entry_older),
      .waiting_aborted_o   (waiting_aborted),
      .reset_stale_o       (reset_stale),
      .data_adv_i          (data_adv),
      .data_adv_entry_i    (data_adv_entry),
      .ingress_valid_i     (1'b0),
      .ingress_ready_i     (1'b1),
      .ingress_entry_i     ('0),
      .ingress_status_i    (ST_OK),
      .ingress_discard_i   ('0),
      .ingress_open_i      (ingress_open),
      .ingress_held_i      ('0),
      .aborted_i           (aborted),
      .settle_i            (settle),
      .det_next_i          (det_next),
      .abort_miss_i        ('0),
      .proc_busy_i         (proc_busy),
      .report_start_i      (report_start),
      .report_start_entry_i(report_start_entry),
      .commit_i            (commit),
      .commit_entry_i      (commit_entry),
      .ctx_quiet_i         (ctx_quiet),
      .weight_ready_i      (weight_ready),
      .root_re_i           (1'b0),
      .root_slot_i         ('0),
      .root_rindex_i       ('0),
      .root_o              (root)
  );

  // Entries that a reset end named stale, gathered until the case clears them
  always @(posedge clk) stale_seen <= stale_seen | reset_stale;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  int errors = 0;
  int checks = 0;
  string test_name;

  task automatic expect_eq(string what, int got, int want);
    checks++;
    if (got != want) begin
      errors++;
      $display("FAIL %s: got %0d, expected %0d", what, got, want);
    end
  endtask

  // Live entry of a context with a tag, or -1
  function automatic int find_entry(int ctx, int tag);
    for (int e = 0; e < Depth; e++) begin
      if (entry_live[e] && entry_cfg[e].ctx == context_t'(ctx) && entry_cfg[e].tag == TagW'(tag)) begin
        return e;
      end
    end
    return -1;
  endfunction

  function automatic int live_of(int ctx);
    int n = 0;
    for (int e = 0; e < Depth; e++) begin
      if (entry_live[e] && entry_cfg[e].ctx == context_t'(ctx)) n++;
    end
    return n;
  endfunction

  // --------------------------------------------------------------------------
  // Host tasks, driven on the falling edge
  // --------------------------------------------------------------------------

  task automatic write_root(int ctx, int index, int value);
    @(negedge clk);
    root_we    = 1'b1;
    root_ctx   = context_t'(ctx);
    root_index = 6'(index);
    root_value = RootW'(value);
    @(negedge clk);
    root_we = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  function automatic occ_cfg_t legal_cfg(int ctx, int tag);
    occ_cfg_t cfg = '0;
    cfg.ctx          = context_t'(ctx);
    cfg.tag          = TagW'(tag);
    cfg.lra          = LRA_139;
    cfg.streams_log2 = 3'd0;
    cfg.symbols      = 4'd1;
    cfg.ncoh         = 4'd1;
    cfg.groups       = 4'd1;
    cfg.roots        = 7'd1;
    cfg.shifts       = 7'd1;
    cfg.preambles    = 7'd1;
    return cfg;
  endfunction

  // Push of a staged configuration, and the reason it gets
  task automatic push_cfg(occ_cfg_t cfg, output int reason);
    int ctx = int'(cfg.ctx);
    @(negedge clk);
    stage_cfg = cfg;
    ctx_cmd[ctx].push = 1'b1;
    @(negedge clk);
    ctx_cmd[ctx].push = 1'b0;
    if (!ctx_state[ctx].push_done) begin
      errors++;
      $display("FAIL push of context %0d tag %0d gave no result", ctx, cfg.tag);
    end
    reason = int'(ctx_state[ctx].push_reason);
    @(negedge clk);
  endtask

  // Push with root 0 written first unless told not to, and return the reason
  task automatic push(int ctx, int tag, output int reason, input bit roots = 1);
    if (roots) write_root(ctx, 0, 1);
    push_cfg(legal_cfg(ctx, tag), reason);
  endtask

  task automatic push_expect(int ctx, int tag, int want, input bit roots = 1);
    int reason;
    push(ctx, tag, reason, roots);
    expect_eq($sformatf("reason of context %0d tag %0d", ctx, tag), reason, want);
  endtask

  // The ingress decides an entry, and the detector starts its report
  task automatic decide(int entry);
    @(negedge clk);
    data_adv = 1'b1;
    data_adv_entry = entry_t'(entry);
    @(negedge clk);
    data_adv = 1'b0;
  endtask

  task automatic start_report(int entry);
    @(negedge clk);
    report_start = 1'b1;
    report_start_entry = entry_t'(entry);
    @(negedge clk);
    report_start = 1'b0;
  endtask

  task automatic settle_entry(int entry);
    @(negedge clk);
    settle[entry] = 1'b1;
    @(negedge clk);
    settle[entry] = 1'b0;
  endtask

  // The status view counts a commit in its own cycle, so the strobe is let
  // settle before the caller reads it
  task automatic commit_entry_now(int entry);
    @(negedge clk);
    commit = 1'b1;
    commit_entry = entry_t'(entry);
    @(negedge clk);
    commit = 1'b0;
    #1ns;
  endtask

  task automatic finish_entry(int entry);
    decide(entry);
    start_report(entry);
    commit_entry_now(entry);
  endtask

  task automatic reset_context(int ctx);
    @(negedge clk);
    ctx_cmd[ctx].reset = 1'b1;
    @(negedge clk);
    ctx_cmd[ctx].reset = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Cases
  // --------------------------------------------------------------------------

  task automatic case_pool_reuse();
    int e[3];
    int reused;
    push_expect(0, 10, Accepted);
    push_expect(0, 11, Accepted);
    push_expect(0, 12, Accepted);
    for (int i = 0; i < 3; i++) e[i] = find_entry(0, 10 + i);
    expect_eq("count after three pushes", int'(ctx_state[0].count), 3);
    // Commit the middle entry first, then push again
    decide(e[0]);
    decide(e[1]);
    start_report(e[1]);
    commit_entry_now(e[1]);
    expect_eq("count after an out-of-order commit", int'(ctx_state[0].count), 2);
    expect_eq("committed entry freed", int'(entry_live[e[1]]), 0);
    push_expect(0, 13, Accepted);
    reused = find_entry(0, 13);
    expect_eq("new entry is live", int'(reused >= 0), 1);
    expect_eq("new entry is the youngest",
              int'(entry_older[e[0]][reused] && entry_older[e[2]][reused]), 1);
    expect_eq("older entries stay ordered", int'(entry_older[e[0]][e[2]]), 1);
    expect_eq("new entry waits", int'(entry_waiting[reused]), 1);
    // The sequence number counts accepted pushes of the context
    expect_eq("sequence number of the fourth push", int'(entry_cfg[reused].seq), 3);
    // Tag of a committed descriptor can be used again at once
    start_report(e[0]);
    commit_entry_now(e[0]);
    push_expect(0, 10, Accepted);
    finish_entry(find_entry(0, 12));
    finish_entry(find_entry(0, 13));
    finish_entry(find_entry(0, 10));
    expect_eq("count after every commit", int'(ctx_state[0].count), 0);
  endtask

  task automatic case_tags();
    // Equal tags in two contexts are accepted, a repeat within one is not
    push_expect(0, 5, Accepted);
    push_expect(1, 5, Accepted);
    push_expect(0, 5, TagTaken);
    push_expect(1, 5, TagTaken);
    expect_eq("context 0 sequence restarts per context", int'(entry_cfg[find_entry(1, 5)].seq), 0);
    finish_entry(find_entry(0, 5));
    finish_entry(find_entry(1, 5));
  endtask

  task automatic case_roots();
    // Roots written for one context do not satisfy a push of another
    write_root(2, 0, 1);
    push_expect(3, 40, Roots, 0);
    push_expect(2, 40, Accepted, 0);
    // The accepted push clears the written marks of its own context only
    write_root(3, 0, 1);
    push_expect(2, 41, Roots, 0);
    push_expect(3, 41, Accepted, 0);
    finish_entry(find_entry(2, 40));
    finish_entry(find_entry(3, 41));
  endtask

  task automatic case_quota_full();
    int reason;
    int first;
    // Quota of one context
    quota[1] = 2;
    push_expect(1, 20, Accepted);
    push_expect(1, 21, Accepted);
    push_expect(1, 22, QueueFull);
    expect_eq("queue full flag at quota", int'(ctx_state[1].queue_full), 1);
    // The rest of the pool goes to context 0
    quota[0] = 14;
    for (int t = 0; t < 14; t++) push_expect(0, 100 + t, Accepted);
    expect_eq("pool count", int'(count), 16);
    quota[2] = 4;
    push_expect(2, 30, QueueFull);
    // A push in the cycle of a commit of another context is accepted
    first = find_entry(1, 20);
    decide(first);
    start_report(first);
    write_root(2, 0, 1);
    @(negedge clk);
    stage_cfg = legal_cfg(2, 30);
    ctx_cmd[2].push = 1'b1;
    commit = 1'b1;
    commit_entry = entry_t'(first);
    @(negedge clk);
    ctx_cmd[2].push = 1'b0;
    commit = 1'b0;
    reason = int'(ctx_state[2].push_reason);
    expect_eq("push in the commit cycle", reason, Accepted);
    @(negedge clk);
    expect_eq("pool count after the swap", int'(count), 16);
    // Quota written below the count refuses pushes until it falls below
    quota[0] = 3;
    finish_entry(find_entry(0, 100));
    push_expect(0, 200, QueueFull);
    for (int t = 1; t < 14; t++) finish_entry(find_entry(0, 100 + t));
    push_expect(0, 200, Accepted);
    finish_entry(find_entry(0, 200));
    finish_entry(find_entry(1, 21));
    finish_entry(find_entry(2, 30));
    for (int c = 0; c < NumContexts; c++) quota[c] = QuotaW'(Depth / NumContexts);
    expect_eq("pool empty", int'(count), 0);
  endtask

  task automatic case_disabled();
    ctx_enable[3] = 1'b0;
    push_expect(3, 1, Disabled);
    ctx_enable[3] = 1'b1;
    enable = 1'b0;
    push_expect(3, 1, Disabled);
    enable = 1'b1;
    push_expect(3, 1, Accepted);
    finish_entry(find_entry(3, 1));
  endtask

  task automatic case_reset();
    int waiting_entry;
    int busy_entry;
    int other;
    int cycles;
    int reason;
    occ_cfg_t two_roots;
    // Context 1 holds a waiting descriptor and one in processing, context 0
    // one with an equal tag
    push_expect(1, 7, Accepted);
    push_expect(1, 8, Accepted);
    push_expect(0, 7, Accepted);
    busy_entry = find_entry(1, 7);
    waiting_entry = find_entry(1, 8);
    other = find_entry(0, 7);
    decide(busy_entry);
    ctx_quiet[1] = 1'b0;
    proc_busy[1] = 1'b1;
    reset_context(1);
    expect_eq("resetting after the command", int'(ctx_resetting[1]), 1);
    expect_eq("status shows resetting", int'(ctx_state[1].resetting), 1);
    expect_eq("waiting descriptor removed", int'(entry_waiting[waiting_entry]), 0);
    expect_eq("other context untouched", int'(entry_waiting[other]), 1);
    // A push is refused while resetting, with DISABLED also at a full quota,
    // and QUEUE_FULL still shows the quota
    push_expect(1, 9, Disabled, 0);
    quota[1] = 2;
    @(negedge clk);
    expect_eq("queue full at the quota while resetting", int'(ctx_state[1].queue_full), 1);
    push_expect(1, 10, Disabled, 0);
    // A root write while resetting counts for the next push
    write_root(1, 1, 5);
    repeat (10) @(negedge clk);
    expect_eq("reset waits for processing", int'(ctx_resetting[1]), 1);
    proc_busy[1] = 1'b0;
    repeat (10) @(negedge clk);
    expect_eq("reset waits for the writer", int'(ctx_resetting[1]), 1);
    ctx_quiet[1] = 1'b1;
    cycles = 0;
    while (ctx_resetting[1] && cycles < 128) begin
      @(negedge clk);
      cycles++;
    end
    expect_eq("reset ended", int'(ctx_resetting[1]), 0);
    quota[1] = QuotaW'(Depth / NumContexts);
    expect_eq("count of the reset context", int'(ctx_state[1].count), 0);
    expect_eq("entries of the reset context freed", live_of(1), 0);
    expect_eq("other context keeps its entry", int'(entry_live[other]), 1);
    // The entry in processing had no report start, so it is freed and named
    // stale to the sequencer. The context drops while the sequencer holds a
    // stale job of it in its job register.
    expect_eq("entry in processing named stale", int'(stale_seen[busy_entry]), 1);
    expect_eq("removed waiting entry not stale", int'(stale_seen[waiting_entry]), 0);
    expect_eq("drop low after the reset", int'(u_dut.ctx_drop_o[1]), 0);
    @(negedge clk);
    ctx_stale[1] = 1'b1;
    #1ns;
    expect_eq("drop follows a stale job of the context", int'(u_dut.ctx_drop_o[1]), 1);
    expect_eq("no drop of another context", int'(u_dut.ctx_drop_o[0]), 0);
    @(negedge clk);
    ctx_stale[1] = 1'b0;
    #1ns;
    expect_eq("drop ends when the stale job has entered the detector", int'(u_dut.ctx_drop_o[1]),
              0);
    expect_eq("other context count", int'(ctx_state[0].count), 1);
    // Root marks before the reset were cleared, the one written while
    // resetting is kept, and the sequence restarts
    push_expect(1, 8, Roots, 0);
    write_root(1, 0, 1);
    two_roots = legal_cfg(1, 8);
    two_roots.roots = 7'd2;
    push_cfg(two_roots, reason);
    expect_eq("push with a root written while resetting", reason, Accepted);
    expect_eq("sequence number after the reset", int'(entry_cfg[find_entry(1, 8)].seq), 0);
    finish_entry(find_entry(1, 8));
    finish_entry(other);
  endtask

  // The pool is full when context 1 is reset, and the job of one of its
  // occasions is the next to leave the detector. The detector drops that
  // job some cycles into the reset. The reset must end only after the drop,
  // so that the pushes of the context right after RESETTING falls find the
  // entry free and are accepted up to the quota.
  task automatic case_reset_full_pool();
    localparam int DropDelay = 60;
    int per_ctx;
    int held_entry;
    int reason;
    int cycles;
    bit dropped;
    bit fell_before_drop;
    per_ctx = Depth / NumContexts;
    for (int c = 0; c < NumContexts; c++) begin
      for (int t = 0; t < per_ctx; t++) push_expect(c, 50 + t, Accepted);
    end
    expect_eq("pool full before the reset", int'(count), int'(Depth));
    held_entry = find_entry(1, 50);
    decide(held_entry);
    @(negedge clk);
    det_next[held_entry] = 1'b1;
    dropped = 0;
    fork
      begin
        // Detector: the killed job drains and leaves with a drop, which the
        // sequencer settles in the same cycle, forgets in the next and
        // stops naming as next one cycle later
        wait (ctx_resetting[1]);
        repeat (DropDelay) @(negedge clk);
        settle[held_entry] = 1'b1;
        @(negedge clk);
        settle[held_entry] = 1'b0;
        dropped = 1;
        @(negedge clk);
        det_next[held_entry] = 1'b0;
      end
    join_none
    reset_context(1);
    write_root(1, 0, 1);
    cycles = 0;
    while (ctx_resetting[1] && cycles < 2 * DropDelay) begin
      @(negedge clk);
      cycles++;
    end
    fell_before_drop = !dropped;
    expect_eq("reset ended", int'(ctx_resetting[1]), 0);
    expect_eq("reset waits for the detector to drop the job", int'(fell_before_drop), 0);
    expect_eq("dropped entry counted free at the end of the reset", int'(entry_live[held_entry]),
              0);
    push_cfg(legal_cfg(1, 60), reason);
    expect_eq("first push after RESETTING falls", reason, Accepted);
    for (int t = 1; t < per_ctx; t++) push_expect(1, 60 + t, Accepted);
    expect_eq("pool full again", int'(count), int'(Depth));
    expect_eq("queue full at the quota", int'(ctx_state[1].queue_full), 1);
    for (int t = 0; t < per_ctx; t++) finish_entry(find_entry(1, 60 + t));
    for (int c = 0; c < NumContexts; c++) begin
      if (c != 1) begin
        for (int t = 0; t < per_ctx; t++) finish_entry(find_entry(c, 50 + t));
      end
    end
    expect_eq("pool empty after the full-pool reset", int'(count), 0);
  endtask

  // Context 1 of a full pool is reset with one entry decided and not
  // started (its job queued behind another context's) and one whose report
  // has started. The reset end frees all four and names only the decided one
  // stale. The context then fills its quota again at once, the stale entry
  // among the new ones, and a settle or drop of the stale job never arrives.
  task automatic case_reset_stale_reuse();
    int per_ctx;
    int stale_entry;
    int started_entry;
    int cycles;
    int reused;
    per_ctx = Depth / NumContexts;
    for (int c = 0; c < NumContexts; c++) begin
      for (int t = 0; t < per_ctx; t++) push_expect(c, 80 + t, Accepted);
    end
    expect_eq("pool full before the stale reset", int'(count), int'(Depth));
    stale_entry = find_entry(1, 80);
    started_entry = find_entry(1, 81);
    decide(stale_entry);
    decide(started_entry);
    start_report(started_entry);
    stale_seen = '0;
    reset_context(1);
    cycles = 0;
    while (ctx_resetting[1] && cycles < 128) begin
      @(negedge clk);
      cycles++;
    end
    expect_eq("stale reset ended", int'(ctx_resetting[1]), 0);
    expect_eq("decided entry named stale", int'(stale_seen[stale_entry]), 1);
    expect_eq("started entry not stale", int'(stale_seen[started_entry]), 0);
    expect_eq("pool count after the stale reset", int'(count), int'(Depth - per_ctx));
    expect_eq("pool not full with a stale entry", int'(ctx_state[1].queue_full), 0);
    write_root(1, 0, 1);
    for (int t = 0; t < per_ctx; t++) push_expect(1, 90 + t, Accepted, t != 0);
    reused = 0;
    for (int t = 0; t < per_ctx; t++) reused += int'(find_entry(1, 90 + t) == stale_entry);
    expect_eq("stale entry taken by a new push", reused, 1);
    expect_eq("pool full again after the stale reset", int'(count), int'(Depth));
    for (int t = 0; t < per_ctx; t++) finish_entry(find_entry(1, 90 + t));
    for (int c = 0; c < NumContexts; c++) begin
      if (c != 1) begin
        for (int t = 0; t < per_ctx; t++) finish_entry(find_entry(c, 80 + t));
      end
    end
    expect_eq("pool empty after the stale reset", int'(count), 0);
  endtask

  // Push of one configuration with its roots written, and the reason checked
  task automatic push_cfg_expect(string what, occ_cfg_t cfg, int want);
    int reason;
    for (int i = 0; i < int'(cfg.roots); i++) write_root(int'(cfg.ctx), i, 1 + i);
    push_cfg(cfg, reason);
    expect_eq(what, reason, want);
    if (reason == Accepted) finish_entry(find_entry(int'(cfg.ctx), int'(cfg.tag)));
  endtask

  function automatic occ_cfg_t limit_cfg(int tag, int preambles, int shifts, int load,
                                         int retry_load);
    occ_cfg_t cfg = legal_cfg(2, tag);
    cfg.ncs        = 10'd2;
    cfg.shifts     = 7'(shifts);
    cfg.preambles  = 7'(preambles);
    cfg.load       = 15'(load);
    cfg.retry_load = 15'(retry_load);
    return cfg;
  endfunction

  task automatic case_limits();
    // PREAMBLES at and above 64, with ROOTS x SHIFTS of 64 (64 x NCS 2 fits LRA 139)
    push_cfg_expect("64 preambles of 64 shifts", limit_cfg(50, 64, 64, 0, 0), Accepted);
    push_cfg_expect("65 preambles", limit_cfg(51, 65, 64, 0, 0), Preambles);
    push_cfg_expect("64 preambles of 63 shifts", limit_cfg(52, 64, 63, 0, 0), Preambles);

    // LOAD and LOAD + RETRY_LOAD against 16384
    push_cfg_expect("LOAD 16384", limit_cfg(53, 1, 1, 16384, 0), Accepted);
    push_cfg_expect("LOAD 16385", limit_cfg(54, 1, 1, 16385, 0), Load);
    push_cfg_expect("sum 16384", limit_cfg(55, 1, 1, 10000, 6384), Accepted);
    push_cfg_expect("sum 16385", limit_cfg(56, 1, 1, 10000, 6385), Load);
    push_cfg_expect("RETRY_LOAD above LOAD", limit_cfg(57, 1, 1, 100, 2000), Accepted);
    push_cfg_expect("equal halves above the limit", limit_cfg(58, 1, 1, 12000, 12000), Load);
    push_cfg_expect("RETRY_LOAD 16385 alone", limit_cfg(59, 1, 1, 0, 16385), Load);
    expect_eq("pool empty after the limits", int'(count), 0);
  endtask

  function automatic occ_cfg_t beam_cfg(int ctx, int tag, int wset);
    occ_cfg_t cfg = legal_cfg(ctx, tag);
    cfg.ports_log2 = 3'd1;
    cfg.wset       = 1'(wset);
    return cfg;
  endfunction

  task automatic case_weight_lock();
    int reason;
    int first;
    int second;
    // An accepted beam push locks its set of its own context until commit
    write_root(1, 0, 1);
    push_cfg(beam_cfg(1, 60, 1), reason);
    expect_eq("beam push accepted", reason, Accepted);
    repeat (8) @(negedge clk);
    expect_eq("set 1 of context 1 locked while queued", int'(ctx_state[1].weight_lock), 2);
    expect_eq("context 0 keeps its sets free", int'(ctx_state[0].weight_lock), 0);

    // A second occasion on the set keeps it locked past the first commit
    write_root(1, 0, 1);
    push_cfg(beam_cfg(1, 61, 1), reason);
    expect_eq("second beam push accepted", reason, Accepted);
    first  = find_entry(1, 60);
    second = find_entry(1, 61);
    finish_entry(first);
    repeat (4) @(negedge clk);
    expect_eq("set stays locked by the second occasion", int'(ctx_state[1].weight_lock), 2);
    decide(second);
    repeat (20) @(negedge clk);
    expect_eq("set locked while the report is pending", int'(ctx_state[1].weight_lock), 2);
    start_report(second);
    commit_entry_now(second);
    @(negedge clk);
    expect_eq("set free after the last commit", int'(ctx_state[1].weight_lock), 0);

    // A refused push holds its lock only until its result
    weight_ready[3][0] = 1'b0;
    write_root(3, 0, 1);
    push_cfg(beam_cfg(3, 62, 0), reason);
    expect_eq("push with a set not ready", reason, Beam);
    repeat (2) @(negedge clk);
    expect_eq("refused push leaves no lock", int'(ctx_state[3].weight_lock), 0);
    weight_ready[3][0] = 1'b1;
    expect_eq("pool empty after the locks", int'(count), 0);
  endtask

  // The ingress decides a waiting entry in the cycle of the context's reset
  // command (a first beat in the access phase of the CMD.RESET write). Its
  // result is still on the way to the sequencer, so the reset end names the
  // entry stale, and the entry is free for the next push at once.
  task automatic case_adv_in_reset_cycle();
    int entry;
    int other;
    int cycles;
    push_expect(2, 70, Accepted);
    entry = find_entry(2, 70);
    @(negedge clk);
    ctx_cmd[2].reset = 1'b1;
    data_adv = 1'b1;
    data_adv_entry = entry_t'(entry);
    @(negedge clk);
    ctx_cmd[2].reset = 1'b0;
    data_adv = 1'b0;
    cycles = 0;
    while (ctx_resetting[2] && cycles < 128) begin
      @(negedge clk);
      cycles++;
    end
    expect_eq("reset with a decision in its command cycle ended", int'(ctx_resetting[2]), 0);
    expect_eq("decided entry left its context", int'(entry_live[entry]), 0);
    expect_eq("decided entry named stale", int'(stale_seen[entry]), 1);
    push_expect(0, 71, Accepted);
    other = find_entry(0, 71);
    expect_eq("new push takes the stale entry", int'(other == entry), 1);
    finish_entry(other);
    expect_eq("pool empty after the decision in the reset cycle", int'(count), 0);
  endtask

  // STATUS is read with the events of its setup cycle applied, and
  // PUSH_RESULT shows an accepted push two cycles after the access phase
  // (specification 3.2), so QUEUE_COUNT, IDLE and QUEUE_FULL must count the
  // push in that cycle. A report committed in a cycle is out of the count in
  // the same cycle, in which IRQ_STATUS.REPORT is set (5.1, 5.3).
  task automatic case_status_at_result();
    int entry;
    expect_eq("context 3 empty before the status case", int'(ctx_state[3].count), 0);
    quota[3] = 1;
    write_root(3, 0, 1);
    @(negedge clk);
    stage_cfg = legal_cfg(3, 90);
    ctx_cmd[3].push = 1'b1;
    @(negedge clk);
    ctx_cmd[3].push = 1'b0;
    expect_eq("push result of the status case", int'(ctx_state[3].push_done), 1);
    expect_eq("push accepted", int'(ctx_state[3].push_reason), Accepted);
    expect_eq("QUEUE_COUNT in the cycle the result is visible", int'(ctx_state[3].count), 1);
    expect_eq("QUEUE_FULL in the cycle the result is visible", int'(ctx_state[3].queue_full), 1);
    @(negedge clk);
    entry = find_entry(3, 90);
    decide(entry);
    start_report(entry);
    @(negedge clk);
    commit = 1'b1;
    commit_entry = entry_t'(entry);
    #1ns;
    expect_eq("QUEUE_COUNT in the commit cycle", int'(ctx_state[3].count), 0);
    expect_eq("QUEUE_FULL in the commit cycle", int'(ctx_state[3].queue_full), 0);
    @(negedge clk);
    commit   = 1'b0;
    quota[3] = QuotaW'(Depth / NumContexts);
    #1ns;
    expect_eq("pool empty after the status case", int'(count), 0);
  endtask

  // --------------------------------------------------------------------------
  // Push check vectors
  // --------------------------------------------------------------------------

  // Root list of every vector, as written by cs_set_vectors.py
  localparam int unsigned VectorRootBase = 1;
  localparam int unsigned VectorFields = 16;

  // Pushes every descriptor of the vector file, the contexts taken in turn,
  // and checks the reason against the one that the model's push check gave
  task automatic case_cs_set_vectors(string path);
    int fd;
    int line = 0;
    int accepted = 0;
    int count_by_reason[16];
    int unsigned field[VectorFields];
    occ_cfg_t cfg;
    foreach (count_by_reason[r]) count_by_reason[r] = 0;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    expect_eq("pool empty before the vectors", int'(count), 0);
    while (!$feof(
        fd
    )) begin
      int got;
      int ctx;
      int reason;
      int entry;
      got = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6],
          field[7],
          field[8],
          field[9],
          field[10],
          field[11],
          field[12],
          field[13],
          field[14],
          field[15]
      );
      if (got <= 0) break;
      if (got != VectorFields) $fatal(1, "%s line %0d: %0d fields", path, line + 1, got);
      ctx = line % NumContexts;
      line++;
      cfg = '0;
      cfg.ctx = context_t'(ctx);
      cfg.tag = TagW'(field[0]);
      cfg.lra = lra_e'(field[1]);
      cfg.kbar = 5'(field[2]);
      cfg.streams_log2 = 3'(field[3]);
      cfg.symbols = 4'(field[4]);
      cfg.ncoh = 4'(field[5]);
      cfg.groups = 4'(field[6]);
      cfg.roots = 7'(field[7]);
      cfg.ncs = 10'(field[8]);
      cfg.shifts = 7'(field[9]);
      cfg.preambles = 7'(field[10]);
      cfg.load = 15'(field[11]);
      cfg.retry_load = 15'(field[12]);
      cfg.cov_src = cov_src_e'(field[13]);
      cfg.cs_set = cs_set_e'(field[14]);
      cfg.threshold = 16'h0A00;
      cfg.window = 4'd3;
      for (int i = 0; i < ((field[7] > MaxRoots) ? MaxRoots : field[7]); i++) begin
        write_root(ctx, i, VectorRootBase + i);
      end
      push_cfg(cfg, reason);
      expect_eq($sformatf("reason of vector %0d (context %0d)", line, ctx), reason, field[15]);
      if ($test$plusargs("debug") || field[15] == 13) begin
        $display("  cs_set %0d lra %0d ncs %4d ncoh %0d shifts %3d preambles %3d reason %0d",
                 field[14], field[1] ? 839 : 139, field[8], field[5], field[9], field[10],
                 field[15]);
      end
      count_by_reason[field[15]]++;
      entry = find_entry(ctx, field[0]);
      expect_eq($sformatf("entry of vector %0d queued", line), int'(entry >= 0),
                int'(field[15] == 0));
      if (entry >= 0) begin
        accepted++;
        expect_eq("CS_SET of the queued entry", int'(entry_cfg[entry].cs_set), field[14]);
        finish_entry(entry);
      end
    end
    $fclose(fd);
    if (line == 0) $fatal(1, "no cyclic-shift set vectors in %s", path);
    if (count_by_reason[13] == 0 || count_by_reason[8] == 0 || count_by_reason[9] == 0 ||
        accepted == 0)
      $fatal(1, "vectors miss a reason");
    $display("cs_set_vectors: %0d pushes, %0d accepted, %0d refused with reason 13", line,
             accepted, count_by_reason[13]);
  endtask

  // --------------------------------------------------------------------------
  // Main sequence
  // --------------------------------------------------------------------------

  initial begin
    string vector_path;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "tb_lnt_desc_q";
    enable = 1'b1;
    ctx_enable = '1;
    for (int c = 0; c < NumContexts; c++) begin
      quota[c] = QuotaW'(Depth / NumContexts);
      ctx_cmd[c] = '0;
      weight_ready[c] = '1;
    end
    stage_cfg = '0;
    root_we = 1'b0;
    root_ctx = '0;
    root_index = '0;
    root_value = '0;
    data_adv = 1'b0;
    data_adv_entry = '0;
    aborted = '0;
    settle = '0;
    ctx_stale = '0;
    stale_seen = '0;
    det_next = '0;
    ingress_open = '0;
    proc_busy = '0;
    report_start = 1'b0;
    report_start_entry = '0;
    commit = 1'b0;
    commit_entry = '0;
    ctx_quiet = '1;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    case_pool_reuse();
    case_tags();
    case_roots();
    case_disabled();
    case_limits();
    case_weight_lock();
    case_quota_full();
    case_reset();
    case_reset_full_pool();
    case_reset_stale_reuse();
    if ($test$plusargs("case_adv_reset")) case_adv_in_reset_cycle();
    if ($test$plusargs("case_status_view")) case_status_at_result();
    if ($value$plusargs("cs_vectors=%s", vector_path)) case_cs_set_vectors(vector_path);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors != 0) $fatal(1, "FAIL %s", test_name);
    $display("PASS %s", test_name);
    $finish;
  end

  initial begin
    #(ClockPeriod * 2_000_000);
    $fatal(1, "watchdog expired");
  end

endmodule
