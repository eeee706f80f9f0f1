// ============================================================================
// tb_lnt_seq.sv : occasion sequencer testbench with unit models
// ============================================================================

module tb_lnt_seq
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams  = 4,
    parameter int unsigned Lanes       = 1,
    parameter int unsigned NumContexts = 4,
    parameter int unsigned Occasions   = 150,
    parameter int unsigned Cycles      = 600_000
);

  localparam time ClockPeriod = 10ns;
  localparam int unsigned MaxOcc = 4096;

  // --------------------------------------------------------------------------
  // Clock, reset and power model
  // --------------------------------------------------------------------------

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  domain_mask_t                     wake;
  domain_mask_t                     req;
  domain_mask_t                     en;

  // --------------------------------------------------------------------------
  // Sequencer ports
  // --------------------------------------------------------------------------

  logic                             idle;
  logic                             result_valid;
  logic                             result_ready;
  ingress_done_t                    result;
  occ_cfg_t                         entry_cfg          [ QueueDepth];
  logic           [ QueueDepth-1:0] entry_live;
  logic           [ QueueDepth-1:0] entry_started;
  logic           [ QueueDepth-1:0] entry_older        [ QueueDepth];
  logic           [     QuotaW-1:0] queue_count;
  logic           [ QueueDepth-1:0] aborted;
  logic           [ QueueDepth-1:0] settle;
  logic                             det_busy;
  logic           [ QueueDepth-1:0] det_held;
  logic           [ QueueDepth-1:0] reset_stale = '0;
  logic           [NumContexts-1:0] ctx_stale;
  ctx_cmd_t                         ctx_cmd            [NumContexts];
  logic           [NumContexts-1:0] ctx_resetting;
  logic           [NumContexts-1:0] abort_miss;
  logic           [NumContexts-1:0] proc_busy;
  logic                             report_start;
  logic                             report_drop;
  entry_t                           report_start_entry;
  logic           [ QueueDepth-1:0] det_next;
  logic                             commit;
  entry_t                           commit_entry;
  logic           [            1:0] release_half;
  entry_t                           release_index      [          2];
  logic           [            1:0] half_proc;
  entry_t                           half_index         [          2];
  buf_req_t                         buf_req            [          2] [NumStreams];
  buf_word_t                        buf_rdata          [          2] [NumStreams];
  logic                             white_half;
  logic                             corr_half;
  logic                             cov_sel;
  logic                             cov_half;
  logic                             comb_sel;
  logic                             corr_sel;
  logic                             cov_start;
  logic                             cov_flush;
  occ_ctx_t                         cov_ctx;
  logic                             cov_busy;
  logic                             cov_done;
  buf_req_t                         cov_req            [ NumStreams];
  buf_word_t                        cov_rdata          [ NumStreams];
  logic                             chol_start;
  logic                             chol_flush;
  logic                             chol_busy;
  logic                             chol_done;
  logic                             chol_factor_valid;
  logic                             chol_factor_ready;
  logic                             chol_factor_last;
  factor_status_t                   chol_status;
  logic                             comb_start;
  logic                             comb_flush;
  occ_ctx_t                         white_ctx;
  logic                             comb_busy;
  logic                             comb_done;
  buf_req_t                         comb_req           [ NumStreams];
  buf_word_t                        comb_rdata         [ NumStreams];
  logic                             white_start;
  logic                             white_flush;
  logic                             white_busy;
  logic                             white_done;
  logic                             white_factor_valid;
  logic                             white_factor_ready;
  logic                             factor_pair;

  // Factor link as at the top level
  assign white_factor_valid = chol_factor_valid && factor_pair && en[DOM_CHOL] && en[DOM_WHITE];
  assign chol_factor_ready  = white_factor_ready && factor_pair && en[DOM_CHOL] && en[DOM_WHITE];
  wexp_t     white_exp_max;
  logic      white_sat;
  logic      corr_start;
  logic      corr_flush;
  occ_ctx_t  corr_ctx;
  logic      corr_busy;
  logic      corr_done;
  logic      corr_read_done;
  buf_req_t  corr_req        [NumStreams];
  buf_word_t corr_rdata      [NumStreams];
  logic      xf_valid;
  logic      xf_ready;
  cplx18_t   xf_data         [     Lanes] [SamplesPerBeat];
  xf_meta_t  xf_meta;
  logic      xf_long;
  logic      xf_first;
  logic      xf_last;
  logic      ifft_valid;
  logic      ifft_ready;
  cplx18_t   ifft_data       [     Lanes] [SamplesPerBeat];
  xf_meta_t  ifft_meta;
  logic      ifft_long;
  logic      ifft_first;
  logic      ifft_last;
  logic      pdp_fire;
  logic      pdp_last;
  logic      pdp_long;
  logic      job_valid;
  logic      job_ready;
  det_job_t  job;
  logic      det_flush;
  entry_t    det_flush_entry;

  lnt_seq #(
      .NumStreams (NumStreams),
      .Lanes      (Lanes),
      .NumContexts(NumContexts)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .domain_en_i         (en),
      .wake_o              (wake),
      .idle_o              (idle),
      .result_valid_i      (result_valid),
      .result_ready_o      (result_ready),
      .result_i            (result),
      .ingress_active_i    (result_valid),
      .entry_cfg_i         (entry_cfg),
      .entry_live_i        (entry_live),
      .entry_started_i     (entry_started),
      .entry_older_i       (entry_older),
      .queue_count_i       (queue_count),
      .aborted_o           (aborted),
      .settle_o            (settle),
      .reset_stale_i       (reset_stale),
      .ctx_stale_o         (ctx_stale),
      .ctx_cmd_i           (ctx_cmd),
      .ctx_resetting_i     (ctx_resetting),
      .abort_miss_o        (abort_miss),
      .proc_busy_o         (proc_busy),
      .report_start_i      (report_start),
      .report_drop_i       (report_drop),
      .report_start_entry_i(report_start_entry),
      .commit_i            (commit),
      .commit_entry_i      (commit_entry),
      .writer_busy_i       (1'b0),
      .release_o           (release_half),
      .release_index_o     (release_index),
      .half_proc_i         (half_proc),
      .half_index_i        (half_index),
      .white_half_o        (white_half),
      .corr_half_o         (corr_half),
      .cov_start_o         (cov_start),
      .cov_flush_o         (cov_flush),
      .cov_ctx_o           (cov_ctx),
      .cov_busy_i          (cov_busy),
      .cov_done_i          (cov_done),
      .cov_sel_o           (cov_sel),
      .cov_half_o          (cov_half),
      .chol_start_o        (chol_start),
      .chol_flush_o        (chol_flush),
      .chol_busy_i         (chol_busy),
      .chol_done_i         (chol_done),
      .chol_factor_valid_i (chol_factor_valid),
      .factor_pair_o       (factor_pair),
      .chol_factor_last_i  (chol_factor_last),
      .chol_status_i       (chol_status),
      .comb_start_o        (comb_start),
      .comb_flush_o        (comb_flush),
      .white_ctx_o         (white_ctx),
      .comb_busy_i         (comb_busy),
      .comb_done_i         (comb_done),
      .comb_sel_o          (comb_sel),
      .white_start_o       (white_start),
      .white_flush_o       (white_flush),
      .white_busy_i        (white_busy),
      .white_done_i        (white_done),
      .white_factor_ready_i(white_factor_ready),
      .white_exp_max_i     (white_exp_max),
      .white_sat_i         (white_sat),
      .corr_start_o        (corr_start),
      .corr_flush_o        (corr_flush),
      .corr_ctx_o          (corr_ctx),
      .corr_busy_i         (corr_busy),
      .corr_done_i         (corr_done),
      .corr_read_done_i    (corr_read_done),
      .corr_sel_o          (corr_sel),
      .xf_valid_i          (xf_valid),
      .xf_ready_o          (xf_ready),
      .xf_data_i           (xf_data),
      .xf_meta_i           (xf_meta),
      .xf_long_i           (xf_long),
      .xf_first_i          (xf_first),
      .xf_last_i           (xf_last),
      .ifft_valid_o        (ifft_valid),
      .ifft_ready_i        (ifft_ready),
      .ifft_data_o         (ifft_data),
      .ifft_meta_o         (ifft_meta),
      .ifft_long_o         (ifft_long),
      .ifft_first_o        (ifft_first),
      .ifft_last_o         (ifft_last),
      .pdp_fire_i          (pdp_fire),
      .pdp_last_i          (pdp_last),
      .pdp_long_o          (pdp_long),
      .job_valid_o         (job_valid),
      .job_ready_i         (job_ready),
      .job_o               (job),
      .det_flush_o         (det_flush),
      .det_flush_entry_o   (det_flush_entry),
      .det_busy_i          (det_busy),
      .det_held_o          (det_held),
      .det_next_o          (det_next)
  );

  // --------------------------------------------------------------------------
  // Occasion records
  // --------------------------------------------------------------------------

  logic           [TagW-1:0] occ_tag                 [     MaxOcc];
  lra_e                      occ_lra                 [     MaxOcc];
  occ_status_e               occ_ingress             [     MaxOcc];
  bit                        occ_aborted             [     MaxOcc];
  int                        occ_half                [     MaxOcc];
  stream_exp_t               occ_exp                 [     MaxOcc];
  logic           [    15:0] occ_sat                 [     MaxOcc];
  factor_status_t            occ_factor              [     MaxOcc];
  wexp_t                     occ_wexp                [     MaxOcc];
  bit                        occ_wsat                [     MaxOcc];
  int                        occ_xf                  [     MaxOcc];
  bit                        occ_restricted          [     MaxOcc];
  int                        occ_walk                [     MaxOcc];
  bit                        occ_want_ok             [     MaxOcc];
  bit                        occ_cov_done            [     MaxOcc];
  bit                        occ_white_done          [     MaxOcc];
  bit                        occ_comb_done           [     MaxOcc];
  bit                        occ_corr_done           [     MaxOcc];
  bit                        occ_read_done           [     MaxOcc];
  bit                        occ_popped              [     MaxOcc];
  int                        occ_xf_seen             [     MaxOcc];
  int                        release_deadline        [     MaxOcc];
  int                        occ_ctx                 [     MaxOcc];
  int                        occ_entry               [     MaxOcc];
  int                        occ_pos                 [     MaxOcc];
  bit                        occ_removed             [     MaxOcc];
  bit                        occ_started             [     MaxOcc];
  bit                        occ_dropped             [     MaxOcc];
  int                        pos_occ                 [     MaxOcc];
  int                        entry_occ               [ QueueDepth];
  bit                        occ_stale               [     MaxOcc];
  longint                    occ_drop_cycle          [     MaxOcc];
  int                        ctx_pushed              [NumContexts];

  int                        n_pushed = 0;
  int                        n_results = 0;
  int                        n_dropped = 0;
  int                        cross_context_order = 0;
  int                        n_starts = 0;
  int                        n_reported = 0;
  int                        half_owner              [          2] = '{-1, -1};
  int                        last_cov = -1;
  int                        last_white = -1;
  int                        last_corr = -1;
  int                        aborts_hit = 0;
  int                        aborts_missed = 0;
  int                        flushes_seen = 0;
  int                        pads_seen = 0;
  int                        walk_only_reports = 0;
  int                        restricted_reports = 0;
  int                        ok_reports = 0;
  int                        status_count            [         16];
  string                     test_name;

  function automatic int occ_of_seq(logic [SeqW-1:0] seq);
    return int'(seq);
  endfunction

  function automatic int xf_beats(bit long_xf);
    return long_xf ? NfftLong / SamplesPerBeat : NfftShort / SamplesPerBeat;
  endfunction

  // --------------------------------------------------------------------------
  // Watchdog and power model
  // --------------------------------------------------------------------------

  initial begin
    repeat (Cycles) @(posedge clk);
    $fatal(1, "watchdog expired: %0d pushed, %0d results, %0d reported", n_pushed, n_results,
           n_reported);
  end

  logic ifft_model_busy;
  logic det_model_busy;

  always_comb begin
    req = wake;
    req[DOM_COV] = wake[DOM_COV] || cov_busy;
    req[DOM_CHOL] = wake[DOM_CHOL] || chol_busy;
    req[DOM_WHITE] = wake[DOM_WHITE] || comb_busy || white_busy;
    req[DOM_CORR] = wake[DOM_CORR] || corr_busy;
    req[DOM_DESC] = wake[DOM_DESC] || corr_busy;
    req[DOM_IFFT] = wake[DOM_IFFT] || xf_valid || ifft_model_busy;
    req[DOM_DET] = wake[DOM_DET] || det_model_busy || ifft_model_busy;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) en <= '0;
    else en <= req;
  end

  // --------------------------------------------------------------------------
  // Host and descriptor queue model
  // --------------------------------------------------------------------------

  assign queue_count = QuotaW'($countones(entry_live));

  // Called at a rising edge with a free entry. Entries come from a pool in
  // random order, contexts are drawn at random, and tags repeat across
  // contexts. A restricted-set occasion walks its roots before its first
  // read, and one without a correlated root has no read and no transform.
  typedef enum int {
    ShapeRandom,
    ShapeWalk,
    ShapeWalkOnly
  } shape_e;

  bit prefer_stale = 0;
  int want_entry = -1;

  // An occasion of the entry ended by a reset still has its job or result in
  // the sequencer
  function automatic bit stale_left(int e);
    if (u_dut.u_job.stale_q[e] || u_dut.stale_results_q[e] != '0) return 1;
    return u_dut.u_job.stale_job_q && u_dut.u_job.job_q.cfg.entry == entry_t'(e);
  endfunction

  function automatic int free_entry();
    int pick;
    int seen;
    pick = -1;
    seen = 0;
    if (want_entry >= 0) return entry_live[want_entry] ? -1 : want_entry;
    for (int e = 0; e < QueueDepth; e++) begin
      if (!entry_live[e]) begin
        seen++;
        if ($urandom_range(seen - 1) == 0) pick = e;
        // A directed case takes an entry freed with a stale item first
        if (prefer_stale && stale_left(e)) return e;
      end
    end
    return pick;
  endfunction

  task automatic push_occasion(bit want_ok, shape_e shape = ShapeRandom, int ctx = -1);
    occ_cfg_t cfg;
    int n;
    int e;
    cfg = '0;
    n   = n_pushed;
    e   = free_entry();
    if (e < 0) $fatal(1, "push without a free entry");
    if (ctx < 0) ctx = $urandom_range(NumContexts - 1);
    cfg.seq   = SeqW'(n);
    cfg.entry = entry_t'(e);
    cfg.ctx   = context_t'(ctx);
    cfg.tag   = TagW'(ctx_pushed[ctx] * 37 + 5);
    ctx_pushed[ctx]++;
    cfg.lra = ($urandom_range(3) == 0) ? LRA_839 : LRA_139;
    occ_restricted[n] = (shape != ShapeRandom) || ($urandom_range(2) == 0);
    if (occ_restricted[n]) begin
      cfg.lra = LRA_839;
      cfg.cs_set = ($urandom_range(1) == 0) ? CS_TYPE_A : CS_TYPE_B;
      cfg.ncs = LraW'($urandom_range(15, 839));
    end
    cfg.irc_bypass = ($urandom_range(7) == 0);
    cfg.streams_log2 = 3'($clog2(NumStreams));
    cfg.symbols = 2;
    occ_tag[n] = cfg.tag;
    occ_lra[n] = cfg.lra;
    occ_ctx[n] = ctx;
    occ_entry[n] = e;
    occ_pos[n] = -1;
    occ_removed[n] = 0;
    occ_started[n] = 0;
    occ_dropped[n] = 0;
    occ_stale[n] = 0;
    occ_drop_cycle[n] = -1;
    occ_aborted[n] = 0;
    occ_half[n] = -1;
    occ_xf[n] = $urandom_range(1, 3);
    occ_walk[n] = 0;
    if (occ_restricted[n]) begin
      occ_xf[n] = (shape == ShapeWalkOnly) ?
          0 : (shape == ShapeWalk) ? $urandom_range(1, 3) : $urandom_range(0, 3);
      occ_walk[n] = (shape == ShapeRandom) ? $urandom_range(1, 300) : $urandom_range(200, 600);
    end
    occ_want_ok[n] = want_ok;
    occ_xf_seen[n] = 0;
    occ_popped[n] = 0;
    occ_cov_done[n] = 0;
    occ_white_done[n] = 0;
    occ_comb_done[n] = 0;
    occ_corr_done[n] = 0;
    occ_read_done[n] = 0;
    release_deadline[n] = 0;
    entry_occ[e] = n;
    entry_cfg[e] = cfg;
    entry_started[e] = 1'b0;
    for (int i = 0; i < QueueDepth; i++) begin
      entry_older[i][e] = entry_live[i];
      entry_older[e][i] = 1'b0;
    end
    entry_live[e] = 1'b1;
    n_pushed++;
  endtask

  initial begin
    entry_live = '0;
    entry_started = '0;
    foreach (entry_cfg[i]) entry_cfg[i] = '0;
    foreach (entry_older[i]) entry_older[i] = '0;
    foreach (ctx_pushed[i]) ctx_pushed[i] = 0;
    wait (rst_n);
    while (n_pushed < Occasions) begin
      @(posedge clk);
      if (queue_count < QueueDepth && $urandom_range(9) == 0) begin
        push_occasion($urandom_range(9) < 7);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Ingress model: outcomes in push order within a context, in any order
  // across contexts
  // --------------------------------------------------------------------------

  // Oldest undecided occasion of a context, or -1
  function automatic int oldest_undecided(int ctx);
    for (int n = 0; n < n_pushed; n++) begin
      if (occ_ctx[n] == ctx && occ_pos[n] < 0 && !occ_removed[n]) return n;
    end
    return -1;
  endfunction

  int presented = -1;

  initial begin
    result_valid = 1'b0;
    result = '0;
    wait (rst_n);
    forever begin
      int n;
      int ctx;
      @(posedge clk);
      if (result_valid) begin
        if (!result_ready) continue;
        occ_popped[presented] = 1;
        occ_pos[presented] = n_results;
        pos_occ[n_results] = presented;
        if (n_results > 0 && occ_ctx[pos_occ[n_results-1]] != occ_ctx[presented]
            && presented < pos_occ[n_results-1]) begin
          cross_context_order++;
        end
        n_results++;
        result_valid <= 1'b0;
        presented = -1;
        continue;
      end
      if ($urandom_range(3) != 0) continue;
      ctx = $urandom_range(NumContexts - 1);
      if (ctx_resetting[ctx]) continue;
      n = oldest_undecided(ctx);
      if (n < 0) continue;
      if (aborted[occ_entry[n]]) begin
        occ_ingress[n] = ST_ABORTED;
      end else if (occ_want_ok[n]) begin
        int h;
        h = (half_owner[0] < 0) ? 0 : (half_owner[1] < 0) ? 1 : -1;
        if (h < 0) continue;
        half_owner[h] = n;
        occ_half[n] = h;
        occ_ingress[n] = ST_OK;
      end else begin
        occ_ingress[n] = occ_status_e'($urandom_range(1, 8));
      end
      occ_exp[n] = '0;
      for (int st = 0; st < NumStreams; st++) occ_exp[n][st] = WordExpW'($urandom_range(16));
      occ_sat[n] = ($urandom_range(3) == 0) ? 16'($urandom_range(1, 500)) : 16'd0;
      presented  = n;
      result_valid <= 1'b1;
      result.entry <= entry_t'(occ_entry[n]);
      result.half <= (occ_half[n] == 1);
      result.status <= occ_ingress[n];
      result.sat_count <= occ_sat[n];
      result.stream_exp <= occ_exp[n];
    end
  end

  // Owner records as the occasion buffer shows them, sampled away from the
  // clock edge at which the models change them
  always @(negedge clk) begin
    for (int h = 0; h < 2; h++) begin
      half_proc[h]  <= (half_owner[h] >= 0);
      half_index[h] <= (half_owner[h] >= 0) ? entry_t'(occ_entry[half_owner[h]]) : '0;
    end
  end

  // Half release by the current owner only, within 64 cycles of an abort
  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < 2; h++) begin
        if (release_half[h]) begin
          int n;
          n = half_owner[h];
          if (n < 0 || release_index[h] != entry_t'(occ_entry[n])) begin
            $fatal(1, "cycle %0d: release of half %0d by entry %0d, owner %0d", cycle, h,
                   release_index[h], n);
          end
          if (!occ_aborted[n] && !occ_read_done[n] && !ctx_resetting[occ_ctx[n]]) begin
            $fatal(1, "cycle %0d: half %0d released before the last correlator read", cycle, h);
          end
          half_owner[h] = -1;
        end
        if (half_owner[h] >= 0 && release_deadline[half_owner[h]] != 0
            && cycle > release_deadline[half_owner[h]]) begin
          $fatal(1, "cycle %0d: aborted occasion %0d kept half %0d", cycle, half_owner[h], h);
        end
      end
    end
  end

  // Buffer switch of the top level, driven by the sequencer selects
  lnt_buf_mux #(
      .NumStreams(NumStreams)
  ) u_buf_mux (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cov_sel_i   (cov_sel),
      .cov_half_i  (cov_half),
      .comb_sel_i  (comb_sel),
      .comb_half_i (white_half),
      .corr_sel_i  (corr_sel),
      .corr_half_i (corr_half),
      .cov_req_i   (cov_req),
      .cov_rdata_o (cov_rdata),
      .comb_req_i  (comb_req),
      .comb_rdata_o(comb_rdata),
      .corr_req_i  (corr_req),
      .corr_rdata_o(corr_rdata),
      .half_req_o  (buf_req),
      .half_rdata_i(buf_rdata)
  );

  // Buffer words carry the half index so that routing can be checked
  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < NumStreams; b++) begin
        buf_rdata[h][b] = '0;
        buf_rdata[h][b].exponent = WordExpW'(h + 1);
        buf_rdata[h][b].sample[0].i = MantW'(b);
      end
    end
  end

  task automatic check_port(string unit, int n, buf_req_t req_in[NumStreams],
                            buf_word_t rdata[NumStreams]);
    int h = occ_half[n];
    for (int b = 0; b < NumStreams; b++) begin
      if (buf_req[h][b] !== req_in[b] || buf_req[1-h][b].addr === req_in[b].addr
          && buf_req[1-h][b].en) begin
        $fatal(1, "cycle %0d: %s request of occasion %0d not routed to half %0d", cycle, unit, n,
               h);
      end
      if (rdata[b].exponent != WordExpW'(h + 1)) begin
        $fatal(1, "cycle %0d: %s read data not from half %0d", cycle, unit, h);
      end
    end
  endtask

  function automatic buf_req_t signature(int n, int unit);
    buf_req_t r = '0;
    r.en   = 1'b1;
    r.addr = BankAddrW'((n * 3 + unit) % BankDepth);
    return r;
  endfunction

  // --------------------------------------------------------------------------
  // Covariance and Cholesky models
  // --------------------------------------------------------------------------

  int cov_occ = -1;
  int cov_left = 0;
  int cov_drain = 0;
  int chol_occ = -1;
  int chol_started = -1;
  int chol_wait = 0;
  int chol_sent = 0;
  int chol_drain = 0;

  always_comb begin
    for (int b = 0; b < NumStreams; b++) begin
      cov_req[b] = (cov_occ >= 0) ? signature(cov_occ, 1) : '0;
    end
  end

  always @(posedge clk) begin
    cov_done  <= 1'b0;
    chol_done <= 1'b0;
    if (!rst_n) begin
      cov_busy <= 1'b0;
      chol_busy <= 1'b0;
      chol_factor_valid <= 1'b0;
      cov_occ  = -1;
      chol_occ = -1;
    end else begin
      if (cov_start != chol_start) $fatal(1, "cycle %0d: cov and chol started apart", cycle);
      if (cov_start) begin
        int n;
        n = occ_of_seq(cov_ctx.cfg.seq);
        if (!en[DOM_COV] || !en[DOM_CHOL] || cov_busy || chol_busy) begin
          $fatal(1, "cycle %0d: cov start while gated or busy", cycle);
        end
        if (occ_pos[n] <= last_cov || occ_ingress[n] != ST_OK || !occ_popped[n]) begin
          $fatal(1, "cycle %0d: cov started occasion %0d out of order", cycle, n);
        end
        if (cov_ctx.half != (occ_half[n] == 1) || cov_ctx.stream_exp != occ_exp[n]
            || cov_ctx.cfg.tag != occ_tag[n] || cov_ctx.cfg.entry != entry_t'(occ_entry[n])) begin
          $fatal(1, "cycle %0d: cov context of occasion %0d wrong", cycle, n);
        end
        check_order(n, cov_ctx.cfg.order, "covariance start");
        last_cov = occ_pos[n];
        cov_occ  = n;
        cov_left = $urandom_range(10, 60);
        cov_busy <= 1'b1;
        chol_occ = n;
        chol_started = n;
        chol_wait = $urandom_range(5, 80);
        chol_sent = 0;
        chol_busy <= 1'b1;
        occ_factor[n].retry = $urandom_range(1);
        occ_factor[n].fallback = ($urandom_range(3) == 0);
        occ_factor[n].rdd_exp = RddExpW'($urandom_range(255));
        chol_status <= occ_factor[n];
      end else begin
        if (en[DOM_COV]) begin
          if (cov_flush) begin
            cov_occ   = -1;
            cov_drain = $urandom_range(1, 20);
            flushes_seen++;
          end else if (cov_occ >= 0) begin
            check_port("cov", cov_occ, cov_req, cov_rdata);
            if (--cov_left == 0) begin
              cov_done <= 1'b1;
              occ_cov_done[cov_occ] = 1;
              cov_occ = -1;
              cov_drain = 1;
            end
          end else if (cov_drain > 0) begin
            if (--cov_drain == 0) cov_busy <= 1'b0;
          end
        end
        if (en[DOM_CHOL]) begin
          if (chol_flush) begin
            chol_occ = -1;
            chol_factor_valid <= 1'b0;
            chol_drain = $urandom_range(1, 20);
          end else if (chol_occ >= 0) begin
            if (chol_factor_valid && chol_factor_ready) begin
              chol_sent++;
              if (chol_factor_last) begin
                chol_factor_valid <= 1'b0;
                chol_done <= 1'b1;
                chol_occ   = -1;
                chol_drain = 1;
              end
            end
            if (chol_occ >= 0) begin
              if (chol_wait > 0) chol_wait--;
              else begin
                chol_factor_valid <= 1'b1;
                chol_factor_last  <= (chol_sent == 2);
              end
            end
          end else if (chol_drain > 0) begin
            if (--chol_drain == 0) chol_busy <= 1'b0;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Combiner and whitener models
  // --------------------------------------------------------------------------

  int white_occ = -1;
  int white_left = 0;
  int white_factors = 0;
  int white_drain = 0;
  int comb_occ = -1;
  int comb_left = 0;
  int comb_drain = 0;

  always_comb begin
    for (int b = 0; b < NumStreams; b++) begin
      comb_req[b] = (comb_occ >= 0) ? signature(comb_occ, 2) : '0;
    end
  end

  assign white_factor_ready = (white_occ >= 0) && (white_factors < 3);

  always @(posedge clk) begin
    white_done <= 1'b0;
    comb_done  <= 1'b0;
    if (!rst_n) begin
      white_busy <= 1'b0;
      comb_busy  <= 1'b0;
      white_occ = -1;
      comb_occ  = -1;
    end else begin
      if (white_start != comb_start) $fatal(1, "cycle %0d: comb and white started apart", cycle);
      if (white_start) begin
        int n;
        n = occ_of_seq(white_ctx.cfg.seq);
        if (!en[DOM_WHITE] || white_busy || comb_busy) begin
          $fatal(1, "cycle %0d: white start while gated or busy", cycle);
        end
        if (occ_pos[n] <= last_white || !occ_cov_done[n] || occ_aborted[n]) begin
          $fatal(1, "cycle %0d: white started occasion %0d early or out of order", cycle, n);
        end
        if (white_ctx.half != (occ_half[n] == 1) || white_ctx.cfg.tag != occ_tag[n]) begin
          $fatal(1, "cycle %0d: white context of occasion %0d wrong", cycle, n);
        end
        check_order(n, white_ctx.cfg.order, "whitener start");
        last_white = occ_pos[n];
        white_occ = n;
        white_factors = 0;
        white_left = $urandom_range(10, 80);
        white_busy <= 1'b1;
        comb_occ  = n;
        comb_left = $urandom_range(10, 80);
        comb_busy <= 1'b1;
      end else if (en[DOM_WHITE]) begin
        if (white_flush) begin
          white_occ   = -1;
          white_drain = $urandom_range(1, 30);
        end
        if (comb_flush) begin
          comb_occ   = -1;
          comb_drain = $urandom_range(1, 30);
        end
        begin
          if (white_occ >= 0) begin
            if (white_factor_valid && white_factor_ready) begin
              if (chol_started != white_occ) begin
                $fatal(1, "cycle %0d: factor of occasion %0d reached whitener of %0d", cycle,
                       chol_started, white_occ);
              end
              white_factors++;
            end else if (white_factors == 3 && --white_left == 0) begin
              occ_wexp[white_occ] = WordExpW'($urandom_range(31));
              occ_wsat[white_occ] = $urandom_range(1);
              white_exp_max <= occ_wexp[white_occ];
              white_sat <= occ_wsat[white_occ];
              white_done <= 1'b1;
              occ_white_done[white_occ] = 1;
              white_occ = -1;
              white_drain = 1;
            end
          end else if (white_drain > 0) begin
            if (--white_drain == 0) white_busy <= 1'b0;
          end
          if (comb_occ >= 0) begin
            check_port("comb", comb_occ, comb_req, comb_rdata);
            if (--comb_left == 0) begin
              comb_done <= 1'b1;
              occ_comb_done[comb_occ] = 1;
              comb_occ = -1;
              comb_drain = 1;
            end
          end else if (comb_drain > 0) begin
            if (--comb_drain == 0) comb_busy <= 1'b0;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Correlator model
  // --------------------------------------------------------------------------

  int corr_occ = -1;
  int corr_xf = 0;
  int corr_beat = 0;
  int corr_drain = 0;
  bit corr_reads_over = 0;
  int corr_walk = 0;

  // A half is taken again while its previous occasion is still unreported
  int last_install[2] = '{-1, -1};
  int reuse_in_detection = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < 2; h++) begin
        if (u_dut.install[h]) begin
          if (last_install[h] >= n_reported) reuse_in_detection++;
          last_install[h] = n_results;
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < NumStreams; b++) begin
      corr_req[b] = (corr_occ >= 0 && !corr_reads_over && corr_walk == 0) ? signature(corr_occ, 3) :
          '0;
    end
    for (int l = 0; l < Lanes; l++) begin
      for (int p = 0; p < SamplesPerBeat; p++) begin
        xf_data[l][p].re = XfW'(corr_beat + 1);
        xf_data[l][p].im = XfW'(p);
      end
    end
  end

  always @(posedge clk) begin
    corr_done <= 1'b0;
    corr_read_done <= 1'b0;
    if (!rst_n) begin
      corr_busy <= 1'b0;
      xf_valid  <= 1'b0;
      corr_occ = -1;
    end else if (corr_start) begin
      int n;
      n = occ_of_seq(corr_ctx.cfg.seq);
      if (!en[DOM_CORR] || !en[DOM_DESC] || corr_busy) begin
        $fatal(1, "cycle %0d: corr start while gated or busy", cycle);
      end
      if (occ_pos[n] <= last_corr || !occ_white_done[n] || !occ_comb_done[n] || occ_aborted[n]) begin
        $fatal(1, "cycle %0d: corr started occasion %0d early or out of order", cycle, n);
      end
      if (corr_ctx.white_exp_max != occ_wexp[n] || corr_ctx.fallback != occ_factor[n].fallback
          || corr_ctx.half != (occ_half[n] == 1)) begin
        $fatal(1, "cycle %0d: corr context of occasion %0d wrong", cycle, n);
      end
      check_order(n, corr_ctx.cfg.order, "correlator start");
      last_corr = occ_pos[n];
      corr_occ = n;
      corr_reads_over = 0;
      corr_walk = occ_walk[n];
      if (corr_ctx.cfg.cs_set != entry_cfg[occ_entry[n]].cs_set) begin
        $fatal(1, "cycle %0d: corr context of occasion %0d lost its cyclic-shift set", cycle, n);
      end
      corr_xf   = 0;
      corr_beat = 0;
      corr_busy <= 1'b1;
      xf_valid  <= 1'b0;
    end else if (en[DOM_CORR]) begin
      if (corr_flush) begin
        corr_occ  = -1;
        corr_walk = 0;
        xf_valid <= 1'b0;
        corr_drain = $urandom_range(1, 40);
      end else if (corr_occ >= 0 && corr_walk > 0) begin
        // Root walk: no read and no transform. A walk without a correlated
        // root releases the half at its end and closes a cycle later.
        if (--corr_walk == 0 && occ_xf[corr_occ] == 0) begin
          corr_read_done <= 1'b1;
          corr_reads_over = 1;
          occ_read_done[corr_occ] = 1;
          corr_walk = -1;
        end
      end else if (corr_occ >= 0 && corr_walk < 0) begin
        xf_valid  <= 1'b0;
        corr_done <= 1'b1;
        occ_corr_done[corr_occ] = 1;
        corr_occ = -1;
        corr_walk = 0;
        corr_drain = 1;
      end else if (corr_occ >= 0) begin
        if (!corr_reads_over) check_port("corr", corr_occ, corr_req, corr_rdata);
        if (xf_valid && xf_ready) begin
          corr_beat++;
          if (corr_beat == xf_beats(occ_lra[corr_occ] == LRA_839)) begin
            corr_beat = 0;
            corr_xf++;
          end
        end
        // The last read comes half a transform before the last output beat
        if (!corr_reads_over && corr_xf + 1 == occ_xf[corr_occ] && corr_beat >= xf_beats(
                occ_lra[corr_occ] == LRA_839
            ) / 2) begin
          corr_read_done <= 1'b1;
          corr_reads_over = 1;
          occ_read_done[corr_occ] = 1;
        end
        if (corr_xf == occ_xf[corr_occ]) begin
          xf_valid  <= 1'b0;
          corr_done <= 1'b1;
          occ_corr_done[corr_occ] = 1;
          corr_occ = -1;
          corr_drain = 1;
        end else if (!(xf_valid && !xf_ready)) begin
          xf_valid <= ($urandom_range(4) != 0);
          xf_meta <= '0;
          xf_meta.entry <= entry_t'(occ_entry[corr_occ]);
          xf_meta.order <= SeqW'(occ_pos[corr_occ]);
          xf_meta.root <= RootCountW'(corr_xf);
          xf_long <= (occ_lra[corr_occ] == LRA_839);
          xf_first <= (corr_beat == 0);
          xf_last <= (corr_beat == xf_beats(occ_lra[corr_occ] == LRA_839) - 1);
        end
      end else if (corr_drain > 0) begin
        if (--corr_drain == 0) corr_busy <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Inverse FFT model: whole transforms only, size carried to the detector
  // --------------------------------------------------------------------------

  typedef struct {
    int occ;
    bit long_xf;
    int due;
  } xf_t;

  xf_t xf_q[$];
  int ifft_beats = 0;
  bit ifft_open = 0;
  xf_meta_t ifft_meta_q;
  logic ready_draw;

  always @(posedge clk) ready_draw <= ($urandom_range(9) < 7);
  assign ifft_ready = ready_draw && en[DOM_IFFT];
  assign ifft_model_busy = ifft_open || (xf_q.size() != 0);
  assign pdp_fire = rst_n && (xf_q.size() != 0) && (xf_q[0].due <= cycle) && en[DOM_DET];
  assign pdp_last = 1'b1;

  always @(posedge clk) begin
    if (!rst_n) begin
      ifft_open = 0;
      xf_q.delete();
    end else begin
      if (pdp_fire) begin
        int n;
        n = -1;
        if (pdp_long !== xf_q[0].long_xf) begin
          $fatal(1, "cycle %0d: transform size lost on the way to the detector", cycle);
        end
        n = xf_q[0].occ;
        if (n >= 0) occ_xf_seen[n]++;
        void'(xf_q.pop_front());
      end
      if (ifft_valid && ifft_ready) begin
        if (ifft_first == ifft_open) begin
          $fatal(1, "cycle %0d: transform framing broken (first %b, open %b)", cycle, ifft_first,
                 ifft_open);
        end
        if (ifft_first) begin
          ifft_beats  = 0;
          ifft_meta_q = ifft_meta;
        end else if (ifft_meta != ifft_meta_q) begin
          $fatal(1, "cycle %0d: transform meta changed inside a transform", cycle);
        end
        if (ifft_data[0][0].re == 0) pads_seen++;
        ifft_beats++;
        ifft_open = !ifft_last;
        if (ifft_last) begin
          xf_t t;
          if (ifft_beats != xf_beats(ifft_long)) begin
            $fatal(1, "cycle %0d: transform of %0d beats", cycle, ifft_beats);
          end
          // A transform cut short by a flush can still be in flight when its
          // entry is reused, so it is named by its order number
          if (exact_order) begin
            t.occ = pos_occ[int'(ifft_meta.order)];
            if (occ_entry[t.occ] != int'(ifft_meta.entry)) begin
              $fatal(1, "cycle %0d: transform of order %0d carries entry %0d", cycle,
                     ifft_meta.order, ifft_meta.entry);
            end
          end else begin
            t.occ = entry_occ[ifft_meta.entry];
            if (occ_pos[t.occ] < 0 || occ_finished[t.occ]) t.occ = -1;
          end
          t.long_xf = ifft_long;
          t.due = cycle + $urandom_range(5, 200);
          xf_q.push_back(t);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Detector and report writer model
  // --------------------------------------------------------------------------

  typedef struct {
    det_job_t job;
    int       occ;
    bit       flushed;
    bit       silent;
  } det_entry_t;

  det_entry_t det_q[$];
  // A flush whose job has not entered waits as a bit of its entry
  logic [QueueDepth-1:0] flush_pending = '0;
  int report_timer = 0;
  bit report_open = 0;
  logic job_draw;
  int last_job_pos = -1;
  bit exact_order = 1;
  bit occ_reset[MaxOcc];
  bit occ_finished[MaxOcc];
  bit hold_starts = 0;
  int n_silent = 0;
  int n_left_silent = 0;
  int stale_jobs_fired = 0;
  int stale_jobs_reused = 0;
  int stale_drops = 0;
  int stale_drops_reused = 0;
  int stale_results = 0;
  int stale_results_reused = 0;

  always @(posedge clk) begin
    if (rst_n && u_dut.res_drop && u_dut.res_stale) begin
      stale_results++;
      if (entry_live[u_dut.res_idx]) stale_results_reused++;
    end
  end

  // The pool drops the records of a context while it resets, and while a
  // job of an ended occasion of it waits in the job register
  function automatic bit ctx_drop(int ctx);
    int n;
    if (ctx_resetting[ctx]) return 1;
    n = occ_of_seq(u_dut.u_job.job_q.cfg.seq);
    return u_dut.u_job.job_valid_q && occ_stale[n] && occ_ctx[n] == ctx;
  endfunction

  always @(posedge clk) job_draw <= ($urandom_range(2) != 0);
  // The top level gates the job handshake with the detector enable
  assign job_ready = job_draw && (det_q.size() < 2) && en[DOM_DET];
  assign det_model_busy = (det_q.size() != 0) || report_open || (flush_pending != '0);

  function automatic occ_status_e expected_status(int n);
    return occ_aborted[n] ? ST_ABORTED : occ_ingress[n];
  endfunction

  // Until the first context reset every result takes the next order number
  function automatic void check_order(int n, logic [SeqW-1:0] order, string where);
    if (exact_order && order != SeqW'(occ_pos[n])) begin
      $fatal(1, "cycle %0d: %s of occasion %0d carries order %0d, expected %0d", cycle, where, n,
             order, occ_pos[n]);
    end
  endfunction

  function automatic void finish(int n);
    if (!occ_finished[n]) begin
      occ_finished[n] = 1;
      n_reported++;
    end
  endfunction

  always @(posedge clk) begin
    report_start <= 1'b0;
    report_drop  <= 1'b0;
    commit       <= 1'b0;
    det_busy     <= (det_q.size() != 0) || report_open || job_valid;
    if (!rst_n) begin
      det_q.delete();
      det_busy <= 1'b0;
    end else begin
      // The pool frees the entry in the cycle after the commit
      if (commit) entry_live[commit_entry] = 1'b0;
      if (report_start) begin
        if (occ_stale[entry_occ[report_start_entry]]) begin
          $fatal(1, "cycle %0d: report start of stale entry %0d", cycle, report_start_entry);
        end
        entry_started[report_start_entry] = 1'b1;
      end
      if (ctx_stale != '0 && !$onehot(ctx_stale)) $fatal(1, "cycle %0d: two stale drops", cycle);
      for (int c = 0; c < NumContexts; c++) begin
        if (ctx_stale[c] && !ctx_drop(c) && !ctx_resetting[c]) begin
          $fatal(1, "cycle %0d: stale drop of context %0d without a stale job", cycle, c);
        end
      end
      for (int e = 0; e < QueueDepth; e++) begin
        if (settle[e]) begin
          int n;
          n = entry_occ[e];
          // Only the newest occasion of an entry can be settled, and never
          // once a reset has ended it
          if (occ_stale[n] || !entry_live[e]) begin
            $fatal(1, "cycle %0d: entry %0d settled after its reset ended", cycle, e);
          end
          if (occ_started[n]) begin
            $fatal(1, "cycle %0d: entry %0d settled after its report started", cycle, e);
          end
          entry_started[e] = 1'b1;
          if (occ_drop_cycle[n] >= 0) begin
            // A job that the detector dropped silently, settled with its drop
            foreach (det_q[i]) begin
              if (det_q[i].occ == n) begin
                $fatal(1, "cycle %0d: entry %0d settled with its job in the detector", cycle, e);
              end
            end
            if (longint'(cycle) - occ_drop_cycle[n] > 2) begin
              $fatal(1, "cycle %0d: entry %0d settled %0d cycles after its drop", cycle, e,
                     longint'(cycle) - occ_drop_cycle[n]);
            end
            occ_drop_cycle[n] = -1;
            n_left_silent++;
          end else begin
            // Apart from a silent drop only a reset of its context settles
            // an entry, never a stale item that leaves beside a new occasion
            if (!ctx_resetting[occ_ctx[n]]) begin
              $fatal(1, "cycle %0d: entry %0d settled while context %0d is not resetting", cycle,
                     e, occ_ctx[n]);
            end
            occ_dropped[entry_occ[e]] = 1;
            n_dropped++;
          end
        end
      end

      // Jobs of a dropping context are killed silently, except a head whose
      // report has started
      foreach (det_q[i]) begin
        if (!det_q[i].silent && ctx_drop(
                int'(det_q[i].job.cfg.ctx)
            ) && !(i == 0 && report_open)) begin
          det_q[i].silent = 1;
        end
      end
      if (det_flush) begin
        bit applied;
        applied = 0;
        flushes_seen++;
        if (!en[DOM_DET]) $fatal(1, "cycle %0d: detector flush while gated", cycle);
        foreach (det_q[i]) begin
          if (!applied && det_q[i].job.cfg.entry == det_flush_entry && !(i == 0 && report_open))
          begin
            det_q[i].flushed = 1;
            applied = 1;
          end
        end
        if ($test$plusargs("trace")) begin
          $display("%0d: det flush entry %0d applied %b queue %0d front %0d open %b", cycle,
                   det_flush_entry, applied, det_q.size(), det_q.size() ? det_q[0].occ : -1,
                   report_open);
        end
        if (!applied) begin
          flush_pending[det_flush_entry] = 1'b1;
        end
      end
      if (job_valid && job_ready) begin
        det_entry_t e;
        int n;
        n = occ_of_seq(job.cfg.seq);
        if (occ_stale[n]) begin
          stale_jobs_fired++;
          if (entry_live[job.cfg.entry]) stale_jobs_reused++;
        end
        if (det_held[job.cfg.entry]) $fatal(1, "cycle %0d: job fired over a held job", cycle);
        e.job = job;
        e.occ = n;
        e.flushed = flush_pending[job.cfg.entry];
        e.silent = ctx_drop(int'(job.cfg.ctx));
        flush_pending[job.cfg.entry] = 1'b0;
        if (occ_pos[n] <= last_job_pos || job.cfg.seq != SeqW'(n)) begin
          $fatal(1, "cycle %0d: job of occasion %0d out of order", cycle, n);
        end
        last_job_pos = occ_pos[n];
        check_order(n, job.cfg.order, "job");
        if (job.cfg.tag != occ_tag[n] || job.cfg.lra != occ_lra[n]
            || job.cfg.ctx != context_t'(occ_ctx[n])) begin
          $fatal(1, "cycle %0d: job configuration of occasion %0d wrong", cycle, n);
        end
        if (job.status == ST_OK && !occ_reset[n]) begin
          if (job.flags.retry != occ_factor[n].retry || job.flags.fallback != occ_factor[n].fallback
              || job.rdd_exp != occ_factor[n].rdd_exp || job.white_exp_max != occ_wexp[n]
              || job.flags.white_sat != occ_wsat[n] || job.sat_count != occ_sat[n]
              || job.flags.input_sat != (occ_sat[n] != 0)
              || job.flags.irc_bypass != entry_cfg[occ_entry[n]].irc_bypass) begin
            $fatal(1, "cycle %0d: job flags of occasion %0d wrong", cycle, n);
          end
        end
        det_q.push_back(e);
      end

      // One report at a time, in job order. A silent job leaves without a
      // report start. A report of a reset context is dropped by the writer
      // and never committed.
      if (!report_open && det_q.size() != 0 && det_q[0].silent) begin
        if ($urandom_range(3) == 0) begin
          det_entry_t e;
          e = det_q.pop_front();
          if (!occ_reset[e.occ]) begin
            $fatal(1, "cycle %0d: job of occasion %0d dropped silently", cycle, e.occ);
          end
          report_drop <= 1'b1;
          report_start_entry <= e.job.cfg.entry;
          occ_drop_cycle[e.occ] = longint'(cycle);
          if (occ_stale[e.occ]) begin
            stale_drops++;
            if (entry_live[e.job.cfg.entry]) stale_drops_reused++;
          end
          n_silent++;
          finish(e.occ);
        end
      end else if (!report_open && det_q.size() != 0 && !hold_starts) begin
        det_entry_t e;
        bit ready;
        e = det_q[0];
        ready = (e.job.status != ST_OK) || e.flushed || (occ_xf_seen[e.occ] == occ_xf[e.occ]
            && (!occ_restricted[e.occ] || occ_corr_done[e.occ]));
        if (ready && $urandom_range(3) == 0) begin
          report_start <= 1'b1;
          report_start_entry <= e.job.cfg.entry;
          occ_started[e.occ] = 1;
          report_open = 1;
          // Now and then the ring holds a report for a long time
          report_timer = ($urandom_range(7) == 0) ? $urandom_range(2000, 5000) :
              $urandom_range(2, 60);
          n_starts++;
        end
      end else if (report_open) begin
        if (--report_timer == 0) begin
          det_entry_t  e;
          occ_status_e final_status;
          e = det_q.pop_front();
          final_status = e.flushed ? ST_ABORTED : e.job.status;
          report_open = 0;
          if (occ_reset[e.occ]) begin
            finish(e.occ);
          end else begin
            if (final_status != expected_status(e.occ)) begin
              $fatal(1, "cycle %0d: occasion %0d reported %s, expected %s", cycle, e.occ,
                     final_status.name(), expected_status(e.occ).name());
            end
            if (final_status == ST_OK) ok_reports++;
            if (final_status == ST_OK && occ_restricted[e.occ]) begin
              restricted_reports++;
              if (occ_xf[e.occ] == 0) walk_only_reports++;
            end
            status_count[final_status]++;
            commit <= 1'b1;
            commit_entry <= e.job.cfg.entry;
            finish(e.occ);
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Abort host
  // --------------------------------------------------------------------------

  bit random_aborts = 1;
  int equal_tag_aborts = 0;

  // Oldest occasion of a context whose report has not started, counting a
  // report start in the coming edge, or -1
  function automatic int abort_target(int ctx);
    for (int n = 0; n < n_pushed; n++) begin
      if (occ_ctx[n] == ctx && !occ_removed[n] && !occ_started[n] && !occ_finished[n]
          && !(report_start && report_start_entry == entry_t'(occ_entry[n]))) begin
        return n;
      end
    end
    return -1;
  endfunction

  // Called at a falling edge, drives the abort for one cycle and checks it
  task automatic abort_once(int ctx, logic [TagW-1:0] tag);
    bit hit;
    int target;
    target = abort_target(ctx);
    hit = (target >= 0) && (tag == occ_tag[target]);
    for (int n = 0; n < n_pushed; n++) begin
      if (occ_ctx[n] != ctx && occ_tag[n] == tag && !occ_started[n] && !occ_finished[n]
          && !occ_removed[n]) begin
        equal_tag_aborts++;
        break;
      end
    end
    ctx_cmd[ctx].abort_req = 1'b1;
    ctx_cmd[ctx].abort_tag = tag;
    @(posedge clk);
    #1ns;
    ctx_cmd[ctx].abort_req = 1'b0;
    if ($test$plusargs("trace")) begin
      $display("%0d: abort context %0d tag %0d target %0d hit %b", cycle, ctx, tag, target, hit);
    end
    if (hit) begin
      occ_aborted[target] = 1;
      aborts_hit++;
      // Wherever the occasion is, a half it still owns comes back in time
      if (occ_half[target] >= 0 && half_owner[occ_half[target]] == target) begin
        release_deadline[target] = cycle + 64;
      end
    end else begin
      aborts_missed++;
    end
    @(posedge clk);
    if (abort_miss[ctx] != !hit || (abort_miss & ~(NumContexts'(1) << ctx)) != '0) begin
      $fatal(1, "cycle %0d: abort_miss %b, expected %b in context %0d", cycle, abort_miss, !hit,
             ctx);
    end
  endtask

  // Occasion whose report starts at the coming edge while it is the oldest
  // unstarted occasion of its context, or -1
  int race_hits = 0;
  int race_misses = 0;

  function automatic int racing_occasion();
    int started;
    started = -1;
    if (!report_start) return -1;
    for (int n = 0; n < n_pushed; n++) begin
      if (occ_entry[n] == int'(report_start_entry) && occ_started[n] && !occ_finished[n]
          && !occ_removed[n]) begin
        started = n;
      end
    end
    if (started < 0) return -1;
    for (int n = 0; n < n_pushed; n++) begin
      if (occ_ctx[n] == occ_ctx[started] && !occ_removed[n] && !occ_finished[n]
          && (!occ_started[n] || n == started)) begin
        return (n == started) ? started : -1;
      end
    end
    return -1;
  endfunction

  // Random aborts, and aborts in the cycle of a report start of the oldest
  // occasion, named by its tag or by that of the next one
  initial begin
    foreach (ctx_cmd[c]) ctx_cmd[c] = '0;
    ctx_resetting = '0;
    wait (rst_n);
    while (random_aborts) begin
      int ctx;
      int target;
      int race;
      race = -1;
      repeat ($urandom_range(
          300, 1500
      )) begin
        @(negedge clk);
        race = racing_occasion();
        if (race >= 0 && $urandom_range(1) == 0) break;
        race = -1;
      end
      if (!random_aborts) break;
      if (race >= 0) begin
        ctx = occ_ctx[race];
        target = abort_target(ctx);
        if (target >= 0 && $urandom_range(1) == 0) begin
          abort_once(ctx, occ_tag[target]);
          race_hits += int'(occ_tag[target] != occ_tag[race]);
        end else begin
          abort_once(ctx, occ_tag[race]);
          race_misses += int'(target < 0 || occ_tag[target] != occ_tag[race]);
        end
      end else begin
        ctx = $urandom_range(NumContexts - 1);
        target = abort_target(ctx);
        if ($urandom_range(9) < 6 && target >= 0) abort_once(ctx, occ_tag[target]);
        else abort_once(ctx, TagW'($urandom));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Directed aborts, one per phase of a lone occasion
  // --------------------------------------------------------------------------

  typedef enum int {
    PhaseResult,
    PhaseWaitCov,
    PhaseInCov,
    PhaseWaitWhite,
    PhaseInWhite,
    PhaseWaitCorr,
    PhaseInCorr,
    PhaseInWalk,
    PhaseWalkOnly,
    PhaseInDetection,
    NumPhases
  } phase_e;

  function automatic bit in_phase(int n, phase_e phase);
    for (int h = 0; h < 2; h++) begin
      if (u_dut.slot_valid_q[h] && u_dut.slot_idx_q[h] == entry_t'(occ_entry[n])) begin
        unique case (phase)
          PhaseWaitCov: return !u_dut.cov_started_q[h];
          PhaseInCov: return u_dut.cov_started_q[h] && !u_dut.cov_done_q[h];
          PhaseWaitWhite: return u_dut.cov_done_q[h] && !u_dut.white_started_q[h];
          PhaseInWhite:
          return u_dut.white_started_q[h] && !(u_dut.white_done_q[h] && u_dut.comb_done_q[h]);
          PhaseWaitCorr:
          return u_dut.white_done_q[h] && u_dut.comb_done_q[h] && !u_dut.corr_started_q[h];
          PhaseInCorr: return u_dut.corr_started_q[h] && !u_dut.read_done_q[h];
          PhaseInWalk, PhaseWalkOnly:
          return u_dut.corr_started_q[h] && !u_dut.read_done_q[h] && corr_occ == n && corr_walk > 1;
          default: return 0;
        endcase
      end
    end
    // The result is on its way into the sequencer and not yet in a slot, or
    // the slot has been left for detection. A walk-only occasion has no
    // transform to wait for, so its report can start in the cycle its slot
    // is freed. The directed cases hold report starts while they wait for
    // detection and let them go once their command has been taken.
    if (phase == PhaseResult) begin
      return result_valid && (presented == n) && (result.status == ST_OK);
    end
    return (phase == PhaseInDetection) && occ_read_done[n] && !occ_started[n];
  endfunction

  task automatic directed_aborts();
    for (int index = 0; index < NumPhases; index++) begin
      int n;
      int waited;
      phase_e phase;
      phase = phase_e'(index);
      @(posedge clk);
      n = n_pushed;
      hold_starts = (phase == PhaseInDetection);
      push_occasion(1,
                    (phase == PhaseInWalk) ? ShapeWalk : (phase == PhaseWalkOnly) ?
                    ShapeWalkOnly : ShapeRandom);
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
        if (waited > 20_000) begin
          $fatal(1, "occasion %0d never reached phase %s", n, phase.name());
        end
      end while (!in_phase(
          n, phase
      ));
      fork
        abort_once(occ_ctx[n], occ_tag[n]);
        begin
          @(posedge clk);
          #1ns;
          hold_starts = 0;
        end
      join
      wait (n_reported == n_pushed);
      $display("aborted occasion %0d in phase %s", n, phase.name());
    end
  endtask

  // --------------------------------------------------------------------------
  // Context resets, with another context's occasion beside them
  // --------------------------------------------------------------------------

  int resets_done = 0;
  int retired_seen = 0;
  int reset_cycles_worst = 0;

  // The ingress side ends when no result of the context is presented
  function automatic bit reset_may_end(int ctx);
    if (proc_busy[ctx]) return 0;
    for (int e = 0; e < QueueDepth; e++) begin
      if (det_next[e] && entry_live[e] && occ_ctx[entry_occ[e]] == ctx) return 0;
    end
    if (result_valid && presented >= 0 && occ_ctx[presented] == ctx) return 0;
    return 1;
  endfunction

  // Plays the pool side of a context reset for the sequencer: the waiting
  // descriptors are removed at once, and the entries are freed when nothing
  // of the context is left in processing
  task automatic reset_context(int ctx);
    int waited;
    bit blocked;
    @(negedge clk);
    ctx_cmd[ctx].reset = 1'b1;
    @(posedge clk);
    #1ns;
    ctx_cmd[ctx].reset = 1'b0;
    ctx_resetting[ctx] = 1'b1;
    exact_order = 0;
    for (int n = 0; n < n_pushed; n++) begin
      if (occ_ctx[n] == ctx && !occ_finished[n] && entry_live[occ_entry[n]]
          && entry_occ[occ_entry[n]] == n) begin
        occ_reset[n] = 1;
        if (occ_pos[n] < 0 && presented != n) begin
          occ_removed[n] = 1;
          entry_started[occ_entry[n]] = 1'b1;
        end
        if (occ_half[n] >= 0 && half_owner[occ_half[n]] == n) begin
          release_deadline[n] = cycle + 64;
        end
      end
    end
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 20_000) $fatal(1, "reset of context %0d never ended", ctx);
    end while (waited < 2 || !reset_may_end(
        ctx
    ));
    // The reset ends in this cycle. An entry whose job or result is still
    // queued is named stale, as the pool does, and is free at once. The jobs
    // of the context that the detector can drop at once are waited for, so
    // an entry is stale only behind a job or a result of another occasion
    // that is still alive.
    blocked = (u_dut.fifo_count != 0);
    foreach (det_q[i]) blocked |= !det_q[i].silent;
    for (int e = 0; e < QueueDepth; e++) begin
      if (entry_live[e] && occ_ctx[entry_occ[e]] == ctx && !entry_started[e] && !settle[e]
          && !(report_start && report_start_entry == entry_t'(e))) begin
        reset_stale[e] = 1'b1;
      end
    end
    @(posedge clk);
    #1ns;
    reset_stale = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      if (entry_live[e] && occ_ctx[entry_occ[e]] == ctx) begin
        entry_live[e] = 1'b0;
        occ_stale[entry_occ[e]] = !entry_started[e];
        if (!entry_started[e]) retired_seen++;
        if (!entry_started[e] && !blocked) begin
          $fatal(1, "cycle %0d: entry %0d stale with nothing of another occasion ahead", cycle, e);
        end
        finish(entry_occ[e]);
      end
    end
    ctx_resetting[ctx] = 1'b0;
    resets_done++;
    if (waited > reset_cycles_worst) reset_cycles_worst = waited;
  endtask

  // The reset context holds the later occasion, so the other context's
  // occasion is ahead of it in whichever half it took
  task automatic directed_resets();
    for (int index = 0; index < NumPhases; index++) begin
      int a;
      int b;
      int waited;
      phase_e phase;
      phase = phase_e'(index);
      @(posedge clk);
      a = n_pushed;
      hold_starts = (phase == PhaseInDetection);
      push_occasion(1, ShapeRandom, 0);
      b = n_pushed;
      push_occasion(1,
                    (phase == PhaseInWalk) ? ShapeWalk : (phase == PhaseWalkOnly) ?
                    ShapeWalkOnly : ShapeRandom,
                    1);
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
        if (waited > 20_000) begin
          $fatal(1, "occasion %0d never reached phase %s", b, phase.name());
        end
      end while (!in_phase(
          b, phase
      ));
      fork
        reset_context(1);
        begin
          wait (ctx_resetting[1]);
          hold_starts = 0;
        end
      join
      wait (n_reported == n_pushed);
      if (!occ_finished[a] || occ_reset[a]) $fatal(1, "occasion %0d of context 0 was lost", a);
      $display("reset context 1 with occasion %0d in phase %s, context 0 occasion %0d in half %0d",
               b, phase.name(), a, occ_half[a]);
    end
    // A reset with only waiting descriptors and one with nothing at all
    @(posedge clk);
    push_occasion(1, ShapeRandom, 2);
    push_occasion(1, ShapeRandom, 2);
    reset_context(2);
    reset_context(3);
    wait (n_reported == n_pushed);
  endtask

  // --------------------------------------------------------------------------
  // Context reset with several jobs issued to the detector
  // --------------------------------------------------------------------------

  int flush_count[QueueDepth];
  int flushes_other_ctx = 0;
  int queued_flush_cycles = 0;
  int flush_watch_ctx = -1;
  bit fired_watch[QueueDepth];
  bit fired_early[QueueDepth];

  always @(posedge clk) begin
    if (rst_n) begin
      if (job_valid && job_ready && flush_watch_ctx >= 0) begin
        fired_watch[job.cfg.entry] = 1'b1;
        if (!ctx_resetting[flush_watch_ctx]) fired_early[job.cfg.entry] = 1'b1;
      end
      if (det_flush && flush_watch_ctx >= 0) begin
        if (entry_cfg[det_flush_entry].ctx == context_t'(flush_watch_ctx)) begin
          flush_count[det_flush_entry]++;
        end else begin
          flushes_other_ctx++;
        end
      end
      if ($countones(u_dut.u_job.flush_pend_q) > 1) queued_flush_cycles++;
    end
  end

  // Live jobs of the context waiting in the detector model or in the job
  // register, none with a started report or a flush
  function automatic bit queued_job(det_entry_t e, int ctx);
    return occ_ctx[e.occ] == ctx && !occ_started[e.occ] && !occ_finished[e.occ] && !e.flushed;
  endfunction

  function automatic int issued_jobs(int ctx);
    int count = 0;
    foreach (det_q[i]) begin
      if (queued_job(det_q[i], ctx)) count++;
    end
    if (job_valid && job.cfg.ctx == context_t'(ctx)) count++;
    return count;
  endfunction

  // A transform of an ended occasion still in flight would be counted for
  // the next occasion in its entry, so every case starts on an empty pipeline
  function automatic bit pipeline_empty();
    return xf_q.size() == 0 && !ifft_open && !xf_valid && !ifft_valid && corr_occ < 0
        && det_q.size() == 0 && !report_open;
  endfunction

  // Report starts are held back so that the jobs of context 1 pile up in
  // the detector and the job register. The detector drops its own jobs of
  // the context silently, so none of them may be flushed, as a flush that
  // arrives after such a job has left would abort the next occasion of its
  // entry. A job still in the job register when the reset comes must be
  // flushed, and no flush may touch context 0.
  task automatic reset_with_jobs(int variant);
    int ctx0_occ;
    int first;
    int waited;
    int issued;
    bit expect_flush[QueueDepth];
    bit expect_none [QueueDepth];
    waited = 0;
    do begin
      @(posedge clk);
      if (++waited > 20_000) $fatal(1, "variant %0d: pipeline never empty", variant);
    end while (!pipeline_empty());
    hold_starts = 1;
    first = n_pushed;
    if (variant == 0) begin
      push_occasion(0, ShapeRandom, 1);
      push_occasion(0, ShapeRandom, 1);
      push_occasion(0, ShapeRandom, 1);
    end else if (variant == 2) begin
      // Two jobs fill the detector and the third waits in the job register,
      // so the occasion of context 0 pushed next keeps its job in its slot
      push_occasion(1, ShapeRandom, 1);
      push_occasion(1, ShapeRandom, 1);
      push_occasion(1, ShapeRandom, 1);
      while (issued_jobs(
          1
      ) < 3) begin
        @(negedge clk);
        if (++waited > 40_000) $fatal(1, "variant %0d: job register never filled", variant);
      end
    end else begin
      push_occasion(1, ShapeRandom, 1);
      push_occasion(0, ShapeRandom, 1);
      push_occasion(1, ShapeRandom, 1);
    end
    ctx0_occ = n_pushed;
    push_occasion(1, ShapeRandom, 0);
    waited = 0;
    do begin
      @(negedge clk);
      waited++;
      if (waited > 40_000) begin
        $fatal(1, "variant %0d: jobs of context 1 never queued in the detector", variant);
      end
    end while (issued_jobs(
        1
    ) < 2);
    foreach (expect_flush[e]) begin
      expect_flush[e] = 1'b0;
      expect_none[e]  = 1'b0;
      fired_watch[e]  = 1'b0;
      fired_early[e]  = 1'b0;
      flush_count[e]  = 0;
    end
    foreach (det_q[i]) begin
      if (queued_job(det_q[i], 1)) expect_none[occ_entry[det_q[i].occ]] = 1;
    end
    if (job_valid && job.cfg.ctx == context_t'(1)) expect_flush[job.cfg.entry] = 1;
    flushes_other_ctx = 0;
    flush_watch_ctx   = 1;
    if (variant == 2) begin
      // The occasion of context 0 is aborted in correlation, before its job
      // leaves its slot, in the cycle of the reset command, so that its
      // flush and the reset flush are queued together
      waited = 0;
      while (!(occ_half[ctx0_occ] >= 0 && u_dut.slot_valid_q[occ_half[ctx0_occ]]
          && u_dut.slot_idx_q[occ_half[ctx0_occ]] == entry_t'(occ_entry[ctx0_occ])
          && u_dut.corr_started_q[occ_half[ctx0_occ]]
          && u_dut.slot_owes_job[occ_half[ctx0_occ]])) begin
        @(negedge clk);
        if (++waited > 40_000) begin
          $fatal(1, "variant %0d: occasion %0d never correlated without its job", variant,
                 ctx0_occ);
        end
      end
      @(posedge clk);
      fork
        reset_context(1);
        begin
          @(negedge clk);
          abort_once(0, occ_tag[ctx0_occ]);
        end
      join
    end else begin
      reset_context(1);
    end
    flush_watch_ctx = -1;
    for (int e = 0; e < QueueDepth; e++) begin
      if (expect_flush[e] && !fired_watch[e] && flush_count[e] == 0) begin
        $fatal(1, "variant %0d: waiting job of entry %0d of the reset context not flushed",
               variant, e);
      end
      if ((expect_none[e] || fired_early[e]) && flush_count[e] != 0) begin
        $fatal(1, "variant %0d: job of entry %0d flushed after it entered the detector", variant,
               e);
      end
    end
    if (flushes_other_ctx != int'(variant == 2)) begin
      $fatal(1, "variant %0d: %0d flushes of context 0 during the reset of context 1", variant,
             flushes_other_ctx);
    end
    // The freed entries are pushed again at once for context 2 while the
    // stale jobs still wait behind the held report of context 0. The jobs of
    // the new occasions wait for the stale ones to leave, and an abort of the
    // older new occasion must still reach it.
    if (variant != 0) begin
      int reuse;
      reuse = n_pushed;
      prefer_stale = 1;
      @(posedge clk);
      push_occasion(1, ShapeRandom, 2);
      @(posedge clk);
      push_occasion(1, ShapeRandom, 2);
      prefer_stale = 0;
      waited = 0;
      while (!(u_dut.u_job.job_valid_q && !job_valid) && waited < 20_000) begin
        @(negedge clk);
        waited++;
      end
      if (variant == 2) abort_once(2, occ_tag[reuse]);
      repeat ($urandom_range(50)) @(negedge clk);
    end
    hold_starts = 0;
    wait (n_reported == n_pushed && det_q.size() == 0 && !report_open);
    for (int n = first; n < ctx0_occ; n++) begin
      if (!occ_reset[n]) $fatal(1, "occasion %0d of context 1 survived its reset", n);
    end
    if (!occ_finished[ctx0_occ] || occ_reset[ctx0_occ]) begin
      $fatal(1, "occasion %0d of context 0 was lost", ctx0_occ);
    end
    issued = 0;
    foreach (expect_flush[e]) issued += int'(expect_flush[e]) + int'(expect_none[e]);
    $display("reset of context 1 with %0d issued jobs, variant %0d", issued, variant);
  endtask

  // --------------------------------------------------------------------------
  // Entries pushed again beside a stale result or a stale held job
  // --------------------------------------------------------------------------

  int stale_flush_waits = 0;

  always @(posedge clk) begin
    if (rst_n && (u_dut.u_job.flush_pend_q & u_dut.u_job.stale_q) != '0) stale_flush_waits++;
  end

  task automatic step(inout int waited, input string what);
    @(negedge clk);
    if (++waited > 40_000) $fatal(1, "%s never happened", what);
  endtask

  function automatic bit in_detector(int n);
    foreach (det_q[i]) begin
      if (det_q[i].occ == n) return 1;
    end
    return 0;
  endfunction

  function automatic bit in_job_register(int n);
    return u_dut.u_job.job_valid_q && occ_of_seq(job.cfg.seq) == n;
  endfunction

  task automatic push_into_detector(int ctx);
    int n;
    int waited;
    n = n_pushed;
    push_occasion(0, ShapeRandom, ctx);
    waited = 0;
    while (!in_detector(n)) step(waited, $sformatf("job of occasion %0d in the detector", n));
  endtask

  // Two held reports of context 0 fill the detector, and the job register
  // holds a job of context 1. An error result of context 0 at the head of
  // the result FIFO waits for the register, and a result of context 1 waits
  // behind it. The reset of context 1 leaves that result and the job stale,
  // and both entries are pushed again for context 2 before either item has
  // left.
  task automatic stale_result_reuse();
    int waited;
    int jobbed;
    int head;
    int behind;
    int reused;
    int results_before;
    int jobs_before;
    waited = 0;
    while (!pipeline_empty()) step(waited, "empty pipeline");

    // Detector, job register and result FIFO
    hold_starts = 1;
    push_into_detector(0);
    push_into_detector(0);
    jobbed = n_pushed;
    push_occasion(0, ShapeRandom, 1);
    waited = 0;
    while (!in_job_register(jobbed)) step(waited, "job of context 1 in the job register");
    head = n_pushed;
    push_occasion(0, ShapeRandom, 0);
    waited = 0;
    while (!occ_popped[head]) step(waited, "error result at the head of the result FIFO");
    behind = n_pushed;
    push_occasion(0, ShapeRandom, 1);
    waited = 0;
    while (!occ_popped[behind]) step(waited, "result of context 1 behind the head");

    repeat ($urandom_range(20)) @(negedge clk);
    if (det_q.size() != 2 || !in_job_register(jobbed) || u_dut.fifo_count != 2) begin
      $fatal(1, "stale result case: detector %0d jobs, FIFO %0d results before the reset",
             det_q.size(), u_dut.fifo_count);
    end
    reset_context(1);

    // Reuse of both entries
    results_before = stale_results_reused;
    jobs_before = stale_jobs_reused;
    reused = n_pushed;
    @(posedge clk);
    want_entry = occ_entry[behind];
    push_occasion(1, ShapeRandom, 2);
    @(posedge clk);
    want_entry = occ_entry[jobbed];
    push_occasion(1, ShapeRandom, 2);
    want_entry = -1;
    repeat ($urandom_range(50)) @(negedge clk);

    hold_starts = 0;
    wait (n_reported == n_pushed && det_q.size() == 0 && !report_open);
    for (int n = reused; n < n_pushed; n++) begin
      if (!occ_finished[n] || occ_reset[n] || occ_dropped[n]) begin
        $fatal(1, "stale result case: occasion %0d of a reused entry was lost", n);
      end
    end
    if (stale_results_reused == results_before || stale_jobs_reused == jobs_before) begin
      $fatal(1, "stale result case: %0d stale results and %0d stale jobs met a new occasion",
             stale_results_reused - results_before, stale_jobs_reused - jobs_before);
    end
    $display("stale result and stale job of context 1 met occasions %0d and %0d", reused,
             reused + 1);
  endtask

  // A held report of context 0 keeps the job of context 1 behind it in the
  // detector after the reset of context 1. The stale entry is pushed again
  // for context 2, an error result or a good occasion, and that occasion is
  // aborted while its job waits in the job register for the stale one to
  // leave. Its flush waits too and must reach the new job.
  task automatic stale_flush_reuse(bit good);
    int waited;
    int stale;
    int reused;
    int waits_before;
    string kind;
    waited = 0;
    while (!pipeline_empty()) step(waited, "empty pipeline");

    hold_starts = 1;
    push_into_detector(0);
    stale = n_pushed;
    push_into_detector(1);
    reset_context(1);

    // Reuse and abort behind the stale job
    reused = n_pushed;
    @(posedge clk);
    want_entry = occ_entry[stale];
    push_occasion(good, ShapeRandom, 2);
    want_entry = -1;
    waited = 0;
    while (!in_job_register(reused)) step(waited, "job of the reused entry in the job register");
    waits_before = stale_flush_waits;
    abort_once(2, occ_tag[reused]);
    if (!occ_aborted[reused]) $fatal(1, "stale flush case: abort missed occasion %0d", reused);
    repeat ($urandom_range(1, 50)) @(negedge clk);

    hold_starts = 0;
    wait (n_reported == n_pushed && det_q.size() == 0 && !report_open);
    if (!occ_finished[reused] || occ_reset[reused] || occ_dropped[reused]) begin
      $fatal(1, "stale flush case: occasion %0d was lost", reused);
    end
    if (stale_flush_waits == waits_before) begin
      $fatal(1, "stale flush case: flush of entry %0d never waited behind its stale job",
             occ_entry[reused]);
    end
    kind = good ? "good occasion" : "error result";
    $display("abort of %s %0d waited behind the stale job of occasion %0d", kind, reused, stale);
  endtask

  // --------------------------------------------------------------------------
  // Main sequence
  // --------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "tb_lnt_seq";
    #(ClockPeriod * 2 + 1ns);
    rst_n = 1'b0;
    #(ClockPeriod * 4);
    rst_n = 1'b1;
    wait (n_reported == Occasions);
    random_aborts = 0;
    repeat (2000) @(posedge clk);
    directed_aborts();
    directed_resets();
    reset_with_jobs(0);
    reset_with_jobs(1);
    reset_with_jobs(2);
    stale_result_reuse();
    stale_flush_reuse(0);
    stale_flush_reuse(1);
    if (queued_flush_cycles == 0) $fatal(1, "weak coverage: never two detector flushes queued");
    repeat (20) @(posedge clk);
    if (!idle) $fatal(1, "idle low after every report");
    if (half_owner[0] >= 0 || half_owner[1] >= 0) $fatal(1, "a half is still owned at the end");
    foreach (status_count[i])
    if (status_count[i] != 0) $display("status %0d: %0d", i, status_count[i]);
    if (walk_only_reports == 0 || restricted_reports < Occasions / 20) begin
      $fatal(1, "weak coverage: %0d restricted reports, %0d without a correlated root",
             restricted_reports, walk_only_reports);
    end
    if (aborts_hit < 5 || aborts_missed < 5 || ok_reports < Occasions / 3
        || reuse_in_detection == 0 || cross_context_order == 0 || equal_tag_aborts == 0) begin
      $fatal(
          1,
          "weak coverage: %0d %0d %0d %0d %0d %0d (aborts hit and missed, good reports, reuses, results ahead of an older push, aborts with the tag elsewhere)",
          aborts_hit, aborts_missed, ok_reports, reuse_in_detection, cross_context_order,
          equal_tag_aborts);
    end
    if (race_hits == 0 || race_misses == 0) begin
      $fatal(1, "weak coverage: %0d hits and %0d misses of aborts racing a report start",
             race_hits, race_misses);
    end
    $display("aborts racing a report start: %0d hit the next occasion, %0d missed", race_hits,
             race_misses);
    $display("results ahead of an older push of another context: %0d", cross_context_order);
    $display("aborts whose tag was queued in another context: %0d", equal_tag_aborts);
    $display("cycles with two or more detector flushes queued: %0d", queued_flush_cycles);
    $display("context resets %0d, dropped without a job %0d, stale %0d, longest %0d cycles",
             resets_done, n_dropped, retired_seen, reset_cycles_worst);
    $display("stale jobs fired %0d (entry taken again %0d), dropped %0d (%0d), results %0d (%0d)",
             stale_jobs_fired, stale_jobs_reused, stale_drops, stale_drops_reused, stale_results,
             stale_results_reused);
    $display("silent detector jobs %0d, seen to leave %0d", n_silent, n_left_silent);
    if (retired_seen == 0) $fatal(1, "weak coverage: no entry left stale by a reset");
    if (stale_jobs_reused == 0 || stale_drops_reused == 0) begin
      $fatal(1, "weak coverage: no stale job met a new occasion of its entry");
    end
    if (n_silent == 0 || n_left_silent == 0) $fatal(1, "weak coverage: no silent detector job");
    $display("cycles with a flush waiting behind a stale held job: %0d", stale_flush_waits);
    for (int e = 0; e < QueueDepth; e++) begin
      if (stale_left(e)) $fatal(1, "entry %0d still has a stale item at the end", e);
    end
    $display("halves taken again while the previous occasion was unreported: %0d",
             reuse_in_detection);
    $display("occasions %0d good %0d aborts hit %0d missed %0d flushes %0d padded beats %0d",
             n_reported, ok_reports, aborts_hit, aborts_missed, flushes_seen, pads_seen);
    $display("restricted-set reports %0d, of them without a correlated root %0d",
             restricted_reports, walk_only_reports);
    foreach (status_count[i])
    if (status_count[i] != 0) $display("status %0d: %0d", i, status_count[i]);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
