// ============================================================================
// tb_fv_lnt_desc_q.sv : random stimulus for the lnt_desc_q formal harness
// ============================================================================

module tb_fv_lnt_desc_q
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams  = 16,
    parameter int unsigned NumContexts = 4,
    parameter int unsigned Depth       = QueueDepth,
    parameter int unsigned Cycles      = 40_000
);

  localparam time ClockPeriod = 10ns;

  logic                          clk = 1'b0;
  logic                          rst_n = 1'b0;
  logic                          enable;
  logic        [NumContexts-1:0] ctx_enable;
  logic        [     QuotaW-1:0] quota              [NumContexts];
  ctx_cmd_t                      ctx_cmd            [NumContexts];
  occ_cfg_t                      stage_cfg;
  logic                          root_we;
  context_t                      root_ctx;
  logic        [            5:0] root_index;
  logic        [      RootW-1:0] root_value;
  logic                          data_adv;
  entry_t                        data_adv_entry;
  logic                          ingress_valid;
  entry_t                        ingress_entry;
  occ_status_e                   ingress_status;
  logic        [      Depth-1:0] aborted;
  logic        [      Depth-1:0] settle;
  logic        [      Depth-1:0] det_next;
  logic        [NumContexts-1:0] ctx_stale;
  logic        [NumContexts-1:0] proc_busy;
  logic        [NumContexts-1:0] ingress_open;
  logic        [NumContexts-1:0] ctx_quiet;
  logic                          report_start;
  entry_t                        report_start_entry;
  logic                          commit;
  entry_t                        commit_entry;
  logic        [ WeightSets-1:0] weight_ready       [NumContexts];
  logic                          root_re;
  logic        [  RootSlotW-1:0] root_slot;
  logic        [            5:0] root_rindex;

  always #(ClockPeriod / 2) clk = ~clk;

  fv_lnt_desc_q #(
      .NumStreams (NumStreams),
      .NumContexts(NumContexts),
      .Depth      (Depth)
  ) u_harness (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .enable_i            (enable),
      .ctx_enable_i        (ctx_enable),
      .quota_i             (quota),
      .ctx_cmd_i           (ctx_cmd),
      .stage_cfg_i         (stage_cfg),
      .root_we_i           (root_we),
      .root_ctx_i          (root_ctx),
      .root_index_i        (root_index),
      .root_value_i        (root_value),
      .data_adv_i          (data_adv),
      .data_adv_entry_i    (data_adv_entry),
      .ingress_valid_i     (ingress_valid),
      .ingress_entry_i     (ingress_entry),
      .ingress_status_i    (ingress_status),
      .aborted_i           (aborted),
      .settle_i            (settle),
      .det_next_i          (det_next),
      .ctx_stale_i         (ctx_stale),
      .proc_busy_i         (proc_busy),
      .ingress_open_i      (ingress_open),
      .ctx_quiet_i         (ctx_quiet),
      .report_start_i      (report_start),
      .report_start_entry_i(report_start_entry),
      .commit_i            (commit),
      .commit_entry_i      (commit_entry),
      .weight_ready_i      (weight_ready),
      .root_re_i           (root_re),
      .root_slot_i         (root_slot),
      .root_rindex_i       (root_rindex)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  // One short-root occasion that passes every field check, with a tag from a
  // small set so that the TAG check and equal tags across contexts are common
  function automatic occ_cfg_t legal_cfg(int ctx);
    occ_cfg_t cfg;
    cfg = '0;
    cfg.ctx = context_t'(ctx);
    cfg.tag = TagW'($urandom_range(5));
    cfg.lra = LRA_139;
    cfg.symbols = SymbolW'(1);
    cfg.ncoh = SymbolW'(1);
    cfg.groups = SymbolW'(1);
    cfg.roots = RootCountW'(1);
    cfg.shifts = RootCountW'(1);
    cfg.preambles = PreambleW'(1);
    return cfg;
  endfunction

  // A random entry among those set in a mask, or -1
  function automatic int pick(logic [Depth-1:0] mask);
    int chosen = -1;
    int seen = 0;
    for (int e = 0; e < Depth; e++) begin
      if (mask[e]) begin
        seen++;
        if ($urandom_range(seen - 1) == 0) chosen = e;
      end
    end
    return chosen;
  endfunction

  task automatic drive();
    logic busy;
    logic [Depth-1:0] live;
    logic [Depth-1:0] waiting;
    logic [Depth-1:0] started;
    logic [Depth-1:0] decided;
    int e;
    int ctx;

    live = u_harness.live;
    waiting = u_harness.waiting;
    started = u_harness.started;
    decided = live & ~waiting & ~started;
    busy = u_harness.u_queue.done_q || u_harness.u_queue.accept_q;
    for (int c = 0; c < NumContexts; c++) begin
      busy |= ctx_cmd[c].push || root_we;
      ctx_cmd[c] = '0;
    end
    enable = ($urandom_range(49) != 0);
    ctx_enable = ($urandom_range(19) == 0) ? NumContexts'($urandom) : '1;
    root_we = 1'b0;
    ctx = $urandom_range(NumContexts - 1);
    if (!busy) begin
      case ($urandom_range(
          3
      ))
        0: begin
          root_we    = 1'b1;
          root_ctx   = context_t'(ctx);
          root_index = '0;
          root_value = RootW'($urandom_range(LraShort - 1, 1));
        end
        1: begin
          ctx_cmd[stage_cfg.ctx].push = 1'b1;
        end
        2: begin
          stage_cfg = ($urandom_range(7) == 0) ?
              occ_cfg_t'({$urandom, $urandom, $urandom, $urandom, $urandom}) : legal_cfg(ctx);
          stage_cfg.ctx = context_t'(ctx);
        end
        default: ;
      endcase
    end
    if ($urandom_range(499) == 0) begin
      ctx_cmd[ctx].reset = 1'b1;
    end

    // The ingress decides waiting entries, the detector starts reports and
    // the writer commits them
    e = pick(waiting);
    data_adv = (e >= 0) && ($urandom_range(2) == 0);
    data_adv_entry = entry_t'((e >= 0) ? e : 0);
    e = pick(live);
    ingress_valid = (e >= 0) && ($urandom_range(5) == 0);
    ingress_entry = entry_t'((e >= 0) ? e : 0);
    ingress_status = occ_status_e'($urandom_range(9));
    e = pick(decided);
    report_start = (e >= 0) && ($urandom_range(2) == 0);
    report_start_entry = entry_t'((e >= 0) ? e : 0);
    e = pick(live & started);
    commit = (e >= 0) && ($urandom_range(2) == 0);
    commit_entry = entry_t'((e >= 0) ? e : 0);
    settle = '0;
    e = pick(decided & ~((report_start ? Depth'(1) : '0) << report_start_entry));
    if (e >= 0 && $urandom_range(19) == 0) settle[e] = 1'b1;
    det_next = '0;
    e = pick(u_harness.referred_q);
    if (e >= 0 && $urandom_range(2) == 0) det_next[e] = 1'b1;
    ctx_stale = ($urandom_range(7) == 0) ? NumContexts'($urandom) : '0;
    aborted = ($urandom_range(9) == 0) ? Depth'($urandom) & live : '0;
    proc_busy = ($urandom_range(3) == 0) ? NumContexts'($urandom) : '0;
    ingress_open = ($urandom_range(3) == 0) ? NumContexts'($urandom) : '0;
    ctx_quiet = ($urandom_range(3) == 0) ? NumContexts'($urandom) : '1;
    root_re = ($urandom_range(1) == 0);
    root_slot = RootSlotW'($urandom_range(Depth + NumContexts - 1));
    root_rindex = 6'($urandom_range(MaxRoots - 1));
  endtask

  initial begin
    int unsigned accepted;
    int unsigned resets;
    enable             = 1'b0;
    ctx_enable         = '1;
    stage_cfg          = legal_cfg(0);
    root_we            = 1'b0;
    root_ctx           = '0;
    root_index         = '0;
    root_value         = '0;
    data_adv           = 1'b0;
    data_adv_entry     = '0;
    ingress_valid      = 1'b0;
    ingress_entry      = '0;
    ingress_status     = ST_OK;
    aborted            = '0;
    settle             = '0;
    det_next           = '0;
    ctx_stale          = '0;
    proc_busy          = '0;
    ingress_open       = '0;
    ctx_quiet          = '1;
    report_start       = 1'b0;
    report_start_entry = '0;
    commit             = 1'b0;
    commit_entry       = '0;
    root_re            = 1'b0;
    root_slot          = '0;
    root_rindex        = '0;
    accepted           = 0;
    resets             = 0;
    for (int c = 0; c < NumContexts; c++) begin
      quota[c] = QuotaW'(Depth / NumContexts + c % 2);
      ctx_cmd[c] = '0;
      weight_ready[c] = '1;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1;
      for (int c = 0; c < NumContexts; c++) begin
        if (u_harness.ctx_state[c].push_done && u_harness.ctx_state[c].push_reason == '0) begin
          accepted++;
        end
        if (u_harness.u_queue.reset_done[c]) resets++;
      end
      drive();
    end

    if (accepted < 100 || resets < 5) begin
      $fatal(1, "only %0d pushes accepted and %0d resets ended", accepted, resets);
    end
    $display("PASS tb_fv_lnt_desc_q (%0d pushes accepted, %0d resets)", accepted, resets);
    $finish;
  end

endmodule
