// ============================================================================
// tb_lnt_ingress.sv : ingress and occasion buffer testbench
// ============================================================================

module tb_lnt_ingress
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams  = 16,
    parameter int unsigned NumContexts = 4,
    parameter int unsigned Cycles      = 400_000
);

  localparam time ClockPeriod = 10ns;
  localparam int unsigned BankSelW = $clog2(NumStreams);
  localparam int unsigned NumHalves = 2;

  // --------------------------------------------------------------------------
  // Testbench types
  // --------------------------------------------------------------------------

  typedef struct {
    logic [AxisDataW-1:0] data;
    logic [StreamW-1:0]   stream;
    logic [SymbolW-1:0]   symbol;
    logic [InExpW-1:0]    exponent;
    logic [TagW-1:0]      tag;
    context_t             ctx;
    bit                   last;
    int unsigned          gap;
  } beat_t;

  typedef struct {
    logic [TagW-1:0] tag;
    int              entry;
    occ_status_e     status;
    bit              detail;
    stream_exp_t     stream_exp;
    logic [15:0]     sat_count;
    bit              any_order;
  } result_t;

  typedef struct {
    logic [BankSelW-1:0]  bank;
    logic [BankAddrW-1:0] addr;
    buf_word_t            word;
  } write_t;

  // --------------------------------------------------------------------------
  // Clock, reset and gated domain
  // --------------------------------------------------------------------------

  // Reset starts high so that its falling edge resets the gated domain,
  // whose clock does not run in reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic domain_en_q;
  logic gated_clk;
  logic wake;
  logic active;

  always #(ClockPeriod / 2) clk = ~clk;

  // Same request-to-enable timing as the power controller
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      domain_en_q <= 1'b0;
    end else begin
      domain_en_q <= wake || tvalid || (|(aborted & waiting));
    end
  end

  lnt_clk_gate u_gate (
      .clk_i    (clk),
      .en_i     (domain_en_q),
      .test_en_i(1'b0),
      .clk_o    (gated_clk)
  );

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  logic                            tvalid;
  logic                            tready;
  logic          [  AxisDataW-1:0] tdata;
  axis_user_t                      tuser;
  logic                            tlast;
  occ_cfg_t                        entry_cfg         [QueueDepth];
  logic          [ QueueDepth-1:0] live;
  logic          [ QueueDepth-1:0] waiting;
  logic          [ QueueDepth-1:0] older             [QueueDepth];
  bit                              expected          [QueueDepth];
  logic          [NumContexts-1:0] ctx_enable;
  logic          [NumContexts-1:0] ctx_resetting;
  logic                            data_adv;
  entry_t                          data_adv_entry;
  logic          [ QueueDepth-1:0] aborted;
  logic          [NumContexts-1:0] discard;
  logic                            discard_unknown;
  logic          [NumContexts-1:0] ctx_open;
  logic          [            1:0] half_free;
  logic                            claim;
  logic                            claim_half;
  entry_t                          claim_index;
  logic                            handover;
  logic                            in_release;
  logic                            own_half;
  entry_t                          own_index;
  buf_req_t                        buf_req;
  logic                            buf_half;
  logic          [   BankSelW-1:0] buf_bank;
  buf_req_t                        bank_req          [NumStreams];
  buf_req_t                        beam_req          [NumStreams];
  logic                            done_valid;
  logic                            done_ready;
  ingress_done_t                   done;
  logic          [            1:0] proc_release;
  entry_t                          proc_release_index[         2];
  buf_req_t                        proc_req          [         2] [NumStreams];
  buf_word_t                       proc_rdata        [         2] [NumStreams];
  rexp_wr_t                        rexp_wr;
  logic          [       RowW-1:0] rexp_row          [         1];
  wexp_t                           rexp              [         1];

  lnt_ingress #(
      .NumStreams (NumStreams),
      .NumContexts(NumContexts)
  ) u_dut (
      .clk_i            (gated_clk),
      .rst_ni           (rst_n),
      .domain_en_i      (domain_en_q),
      .wake_o           (wake),
      .active_o         (active),
      .s_axis_tvalid_i  (tvalid),
      .s_axis_tready_o  (tready),
      .s_axis_tdata_i   (tdata),
      .s_axis_tuser_i   (tuser),
      .s_axis_tlast_i   (tlast),
      .entry_cfg_i      (entry_cfg),
      .entry_waiting_i  (waiting),
      .entry_older_i    (older),
      .aborted_i        (aborted),
      .ctx_enable_i     (ctx_enable),
      .ctx_resetting_i  (ctx_resetting),
      .data_adv_o       (data_adv),
      .data_adv_entry_o (data_adv_entry),
      .discard_o        (discard),
      .discard_unknown_o(discard_unknown),
      .ctx_open_o       (ctx_open),
      .entry_held_o     (),
      .half_free_i      (half_free),
      .claim_o          (claim),
      .claim_half_o     (claim_half),
      .claim_index_o    (claim_index),
      .handover_o       (handover),
      .release_o        (in_release),
      .own_half_o       (own_half),
      .own_index_o      (own_index),
      .buf_req_o        (bank_req),
      .buf_half_o       (buf_half),
      .beam_wake_o      (),
      .beam_start_o     (),
      .beam_occ_o       (),
      .beam_valid_o     (),
      .beam_ready_i     (1'b0),
      .beam_beat_o      (),
      .beam_busy_i      (1'b0),
      .beam_exp_i       ('0),
      .beam_req_i       (beam_req),
      .done_valid_o     (done_valid),
      .done_ready_i     (done_ready),
      .done_o           (done)
  );

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < NumStreams; b++) begin
        proc_req[h][b] = '0;
      end
    end
  end

  // Direct mode drives one bank at a time, which the write checker sees as
  // one request and its bank
  always_comb begin
    buf_req  = '0;
    buf_bank = '0;
    for (int b = 0; b < NumStreams; b++) begin
      beam_req[b] = '0;
      if (bank_req[b].en) begin
        buf_req  = bank_req[b];
        buf_bank = BankSelW'(b);
      end
    end
  end

  assign rexp_wr = '0;
  assign rexp_row[0] = '0;

  lnt_occ_buf #(
      .NumStreams(NumStreams),
      .Lanes     (1)
  ) u_buf (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .clk_mem_i           (clk),
      .in_req_i            (bank_req),
      .in_half_i           (buf_half),
      .in_rdata_o          (),
      .proc_req_i          (proc_req),
      .proc_rdata_o        (proc_rdata),
      .rexp_wr_i           (rexp_wr),
      .rexp_wr_half_i      (1'b0),
      .rexp_rd_half_i      (1'b0),
      .rexp_rd_row_i       (rexp_row),
      .rexp_rd_o           (rexp),
      .claim_i             (claim),
      .claim_half_i        (claim_half),
      .claim_index_i       (claim_index),
      .in_handover_i       (handover),
      .in_release_i        (in_release),
      .in_half_sel_i       (own_half),
      .in_index_i          (own_index),
      .proc_release_i      (proc_release),
      .proc_release_index_i(proc_release_index),
      .half_free_o         (half_free),
      .half_proc_o         (),
      .half_index_o        ()
  );

  // --------------------------------------------------------------------------
  // Testbench state
  // --------------------------------------------------------------------------

  string       test_name;
  int unsigned cycle;
  beat_t       stream_q          [          $];
  result_t     expect_q          [          $];
  write_t      write_q           [          $];
  int unsigned discards;
  int unsigned expect_discards;
  int unsigned results_seen;
  int unsigned writes_seen;
  int unsigned ignore_writes;
  bit          hold_halves;
  bit          random_ready;
  bit          hold_results;
  int unsigned gap_percent;
  int unsigned first_beat_stalls;
  int unsigned packet_stalls;
  bit          stale_release;
  int unsigned stale_half;
  int unsigned beats_sent;
  int unsigned release_timer     [          2];
  entry_t      release_idx_q     [          2];
  int unsigned discards_ctx      [NumContexts];
  int unsigned discards_unknown;
  context_t    row_ctx;
  bit          release_pending   [          2];
  int unsigned saturated_seen;
  int unsigned renorm_seen;
  int unsigned guard_shift_seen;
  int unsigned guard_exp_seen;
  bit          any_order;
  int unsigned abort_pairs_seen;

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------

  initial begin
    repeat (Cycles) @(posedge clk);
    $fatal(1, "watchdog expired at cycle %0d, %0d beats left, %0d results expected", cycle,
           stream_q.size(), expect_q.size());
  end

  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Stream source with random gaps
  // --------------------------------------------------------------------------

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tuser  = '0;
    tlast  = 1'b0;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        tvalid <= 1'b0;
        continue;
      end
      if (tvalid && !tready) begin
        continue;
      end
      if (tvalid && tready) begin
        void'(stream_q.pop_front());
        beats_sent++;
      end
      if (stream_q.size() == 0) begin
        tvalid <= 1'b0;
        continue;
      end
      if (stream_q[0].gap > 0) begin
        stream_q[0].gap--;
        tvalid <= 1'b0;
        continue;
      end
      if (($urandom_range(99) < gap_percent)) begin
        tvalid <= 1'b0;
        continue;
      end
      tvalid         <= 1'b1;
      tdata          <= stream_q[0].data;
      tuser.stream   <= stream_q[0].stream;
      tuser.symbol   <= stream_q[0].symbol;
      tuser.exponent <= stream_q[0].exponent;
      tuser.tag      <= stream_q[0].tag;
      tuser.ctx      <= stream_q[0].ctx;
      tlast          <= stream_q[0].last;
    end
  end

  // AXI4-Stream rules at the sink
  always @(posedge clk) begin
    if (!rst_n && tready) begin
      $fatal(1, "cycle %0d: TREADY high in reset", cycle);
    end
    if (tready && !domain_en_q) begin
      $fatal(1, "cycle %0d: TREADY high while the ingress clock is gated", cycle);
    end
    if (rst_n && tvalid && !tready && half_free == 2'b00 && u_dut.port_first_q) begin
      first_beat_stalls++;
    end
    // Beats after the first of a packet are never held back
    if (rst_n && tvalid && !tready && !u_dut.port_first_q && domain_en_q) begin
      packet_stalls++;
    end
  end

  // --------------------------------------------------------------------------
  // Descriptor queue model
  // --------------------------------------------------------------------------

  // The pool clears the waiting mark in the cycle after the advance
  always @(posedge clk) begin
    if (rst_n && data_adv) begin
      if (!waiting[data_adv_entry]) begin
        $fatal(1, "cycle %0d: data_adv of entry %0d, which is not waiting", cycle, data_adv_entry);
      end
      waiting[data_adv_entry] = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < NumContexts; c++) begin
        if (discard[c]) begin
          discards++;
          discards_ctx[c]++;
        end
      end
      if (discard_unknown) begin
        discards++;
        discards_unknown++;
      end
    end
  end

  // Oldest live entry of a context with a tag whose result is not yet
  // expected, or -1
  function automatic int entry_of(int ctx, logic [TagW-1:0] tag);
    int pick = -1;
    for (int e = 0; e < QueueDepth; e++) begin
      if (live[e] && !expected[e] && entry_cfg[e].ctx == context_t'(ctx) && entry_cfg[e].tag == tag
          && (pick < 0 || older[e][pick])) begin
        pick = e;
      end
    end
    return pick;
  endfunction

  // Entries come from the pool in random order
  task automatic push_desc(input logic [TagW-1:0] tag, input lra_e lra, input int kbar,
                           input int streams_log2, input int symbols, input int timeout,
                           input cov_src_e cov_src = COV_SEQUENCE, input int ctx = 0);
    occ_cfg_t cfg;
    int e;
    int seen;
    e = -1;
    seen = 0;
    for (int i = 0; i < QueueDepth; i++) begin
      if (!live[i]) begin
        seen++;
        if ($urandom_range(seen - 1) == 0) e = i;
      end
    end
    if (e < 0) begin
      $fatal(1, "testbench pushed into a full queue");
    end
    cfg = '0;
    cfg.entry = entry_t'(e);
    cfg.ctx = context_t'(ctx);
    cfg.tag = tag;
    cfg.lra = lra;
    cfg.kbar = KbarW'(kbar);
    cfg.streams_log2 = 3'(streams_log2);
    cfg.symbols = SymbolW'(symbols);
    cfg.ncoh = 1;
    cfg.groups = SymbolW'(symbols);
    cfg.timeout = TimeoutW'(timeout);
    cfg.cov_src = cov_src;
    entry_cfg[e] = cfg;
    aborted[e] = 1'b0;
    expected[e] = 0;
    for (int i = 0; i < QueueDepth; i++) begin
      older[i][e] = live[i];
      older[e][i] = 1'b0;
    end
    live[e] = 1'b1;
    waiting[e] = 1'b1;
  endtask

  // --------------------------------------------------------------------------
  // Sequencer model: results and half release
  // --------------------------------------------------------------------------

  logic ready_draw;

  always @(posedge clk) ready_draw <= ($urandom_range(3) != 0);

  assign done_ready = rst_n && (!random_ready || ready_draw) && !hold_results;

  always @(posedge clk) begin
    if (rst_n && done_valid && done_ready) begin
      result_t exp;
      int pick;
      results_seen++;
      if (expect_q.size() == 0) begin
        $fatal(1, "cycle %0d: unexpected result entry %0d status %0d", cycle, done.entry,
               done.status);
      end
      // Outcomes of two contexts decided together may come in either order
      pick = 0;
      for (int i = 0; i < expect_q.size() && expect_q[i].any_order; i++) begin
        if (expect_q[i].entry == int'(done.entry)) begin
          pick = i;
          break;
        end
      end
      exp = expect_q[pick];
      expect_q.delete(pick);
      if (int'(done.entry) !== exp.entry || done.status !== exp.status) begin
        $fatal(1, "cycle %0d: result entry %0d status %s, expected entry %0d (tag %0h) status %s",
               cycle, done.entry, done.status.name(), exp.entry, exp.tag, exp.status.name());
      end
      if (exp.detail && (done.stream_exp !== exp.stream_exp)) begin
        $fatal(1, "cycle %0d: stream exponents %h, expected %h", cycle, done.stream_exp,
               exp.stream_exp);
      end
      if (exp.detail && (done.sat_count !== exp.sat_count)) begin
        $fatal(1, "cycle %0d: saturated beats %0d, expected %0d", cycle, done.sat_count,
               exp.sat_count);
      end
      if (done.status == ST_OK) begin
        release_pending[done.half] <= 1'b1;
        release_timer[done.half]   <= $urandom_range(40);
        release_idx_q[done.half]   <= done.entry;
      end
      // The entry is committed at once
      live[done.entry] = 1'b0;
      expected[done.entry] = 0;
      aborted[done.entry] <= 1'b0;
    end
  end

  for (genvar h = 0; h < 2; h++) begin : gen_release
    assign proc_release[h] = rst_n && ((release_pending[h] && (release_timer[h] == 0)
                                        && !hold_halves) || (stale_release && stale_half == h));
    assign proc_release_index[h] = stale_release ? ~release_idx_q[h] : release_idx_q[h];

    always @(posedge clk) begin
      if (proc_release[h]) begin
        release_pending[h] <= 1'b0;
      end else if (release_pending[h] && release_timer[h] != 0) begin
        release_timer[h] <= release_timer[h] - 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Buffer write checker
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && buf_req.en) begin
      write_t exp;
      writes_seen++;
      if (ignore_writes == 0) begin
        if (write_q.size() == 0) begin
          $fatal(1, "cycle %0d: unexpected write bank %0d addr %0d", cycle, buf_bank, buf_req.addr);
        end
        exp = write_q.pop_front();
        if (buf_bank !== exp.bank || buf_req.addr !== exp.addr || buf_req.wdata !== exp.word) begin
          $fatal(1,
                 "cycle %0d: write bank %0d addr %0d word %h, expected bank %0d addr %0d word %h",
                 cycle, buf_bank, buf_req.addr, buf_req.wdata, exp.bank, exp.addr, exp.word);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Reference model
  // --------------------------------------------------------------------------

  function automatic int row_beats_of(lra_e lra);
    return (lra == LRA_839) ? 216 : 36;
  endfunction

  // Storage format of section 2.2 from integers, over the lanes of the fit set
  function automatic buf_word_t model_word(beat_t beat, bit [3:0] in_fit, output bit renorm,
                                           output bit sat);
    buf_word_t word;
    int value[8];
    bit fits;
    fits = 1'b1;
    sat  = 1'b0;
    for (int k = 0; k < 8; k++) begin
      value[k] = $signed(beat.data[16*k+:16]);
      if (in_fit[k/2] && (value[k] < -16384 || value[k] > 16383)) fits = 1'b0;
      if (value[k] == 32767 || value[k] == -32768) sat = 1'b1;
    end
    sat = sat && (beat.exponent == 15);
    renorm = !fits;
    word = '0;
    word.exponent = WordExpW'(beat.exponent) + (fits ? 0 : 1);
    for (int k = 0; k < 8; k++) begin
      int m;
      if (fits) begin
        m = value[k];
        if (m > 16383) m = 16383;
        if (m < -16384) m = -16384;
      end else begin
        m = (value[k] + 1) >>> 1;
        if (m > 16383) m = 16383;
        if (m < -16384) m = -16384;
      end
      if (k % 2 == 0) word.sample[k/2].i = MantW'(m);
      else word.sample[k/2].q = MantW'(m);
    end
    return word;
  endfunction

  // Checks of section 2.3 over the beats of one matched packet. Returns the
  // status of the first failing beat and its index, or OK and the count.
  function automatic occ_status_e model_checks(occ_cfg_t cfg, beat_t beats[$], output int fail_at);
    int streams = 1 << cfg.streams_log2;
    int total = streams * cfg.symbols;
    int rb = row_beats_of(cfg.lra);
    bit seen[256];
    bit in_row = 0;
    int beat = 0;
    int rows = 0;
    int cur_stream = 0;
    int cur_symbol = 0;
    foreach (seen[i]) seen[i] = 0;
    for (int k = 0; k < beats.size(); k++) begin
      beat_t b = beats[k];
      bit start = !in_row;
      int t = start ? 0 : beat;
      bit row_end = (t == rb - 1);
      int row = b.symbol * streams + b.stream;
      occ_status_e status = ST_OK;
      if (start && rows == total) status = ST_OVERRUN;
      else if (b.stream >= streams || b.symbol >= cfg.symbols) status = ST_ROW_RANGE;
      else if (!start && (b.stream != cur_stream || b.symbol != cur_symbol)) status = ST_ROW_LENGTH;
      else if (b.last && !row_end) status = ST_ROW_LENGTH;
      else if (start && seen[row]) status = ST_ROW_DUP;
      else if (b.last && rows + 1 != total) status = ST_ROWS_MISSING;
      if (status != ST_OK) begin
        fail_at = k;
        return status;
      end
      if (start) begin
        seen[row]  = 1;
        cur_stream = b.stream;
        cur_symbol = b.symbol;
      end
      if (row_end) begin
        in_row = 0;
        rows++;
      end else begin
        in_row = 1;
        beat   = t + 1;
      end
    end
    fail_at = beats.size();
    return ST_OK;
  endfunction

  // Expected writes of the beats before fail_at, plus exponents and count
  task automatic model_writes(occ_cfg_t cfg, beat_t beats[$], int upto,
                              output stream_exp_t stream_exp, output logic [15:0] sat_count);
    int streams = 1 << cfg.streams_log2;
    int rb = row_beats_of(cfg.lra);
    int t = 0;
    int prev_row = -1;
    bit free = (cfg.cov_src == COV_FREE);
    wexp_t seq_exp[MaxStreams];
    stream_exp = '0;
    sat_count  = 0;
    foreach (seq_exp[i]) seq_exp[i] = '0;
    for (int k = 0; k < upto; k++) begin
      write_t w;
      bit renorm;
      bit seq_renorm;
      bit sat;
      bit [3:0] in_seq;
      int row = beats[k].symbol * streams + beats[k].stream;
      if (row != prev_row || t == rb) t = 0;
      for (int j = 0; j < 4; j++) begin
        int subcarrier = 4 * t + j;
        in_seq[j] = subcarrier >= cfg.kbar && subcarrier < cfg.kbar + ((cfg.lra == LRA_839) ? 839 : 139);
      end
      w.word = model_word(beats[k], free ? 4'hf : in_seq, renorm, sat);
      w.bank = BankSelW'(row % NumStreams);
      w.addr = BankAddrW'((row / NumStreams) * rb + t);
      write_q.push_back(w);
      if ((free || |in_seq) && w.word.exponent > stream_exp[beats[k].stream]) begin
        stream_exp[beats[k].stream] = w.word.exponent;
      end
      if (|in_seq && w.word.exponent > seq_exp[beats[k].stream]) begin
        seq_exp[beats[k].stream] = w.word.exponent;
      end
      void'(model_word(beats[k], in_seq, seq_renorm, sat));
      if (free && renorm && !seq_renorm) guard_shift_seen++;
      if (sat) sat_count++;
      if (renorm) renorm_seen++;
      if (sat) saturated_seen++;
      prev_row = row;
      t++;
    end
    for (int a = 0; a < streams; a++) begin
      if (free && stream_exp[a] > seq_exp[a]) guard_exp_seen++;
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus builders
  // --------------------------------------------------------------------------

  // One sample part: mostly small, sometimes above 15 bits or at full scale
  function automatic logic [15:0] sample_value(int mode);
    case (mode)
      0: return 16'($signed($urandom_range(32767)) - 16384);
      1: return 16'($urandom);
      default: return ($urandom_range(1) != 0) ? 16'h7fff : 16'h8000;
    endcase
  endfunction

  // One row: every resource block of three beats has its own exponent
  task automatic make_row(ref beat_t beats[$], input logic [TagW-1:0] tag, input lra_e lra,
                          input int stream, input int symbol, input int length);
    int rb = row_beats_of(lra);
    int block_exp[72];
    foreach (block_exp[i]) begin
      block_exp[i] = ($urandom_range(9) == 0) ? 15 : $urandom_range(14);
    end
    for (int t = 0; t < length; t++) begin
      beat_t b;
      int mode = $urandom_range(9);
      mode = (mode < 6) ? 0 : (mode < 9) ? 1 : 2;
      for (int k = 0; k < 8; k++) begin
        b.data[16*k+:16] = sample_value((k == 0) ? mode : ((mode == 2) ? 1 : mode));
      end
      b.stream = StreamW'(stream);
      b.symbol = SymbolW'(symbol);
      b.exponent = InExpW'(block_exp[t/3]);
      b.tag = tag;
      b.ctx = row_ctx;
      b.last = 0;
      b.gap = 0;
      beats.push_back(b);
    end
    if (rb == 0) $fatal(1, "bad row length");
  endtask

  // Every row of an occasion in shuffled order, TLAST on the last beat
  task automatic make_packet(ref beat_t beats[$], input occ_cfg_t cfg);
    int streams = 1 << cfg.streams_log2;
    int order[$];
    row_ctx = cfg.ctx;
    for (int r = 0; r < streams * cfg.symbols; r++) order.push_back(r);
    order.shuffle();
    foreach (order[i]) begin
      make_row(beats, cfg.tag, cfg.lra, order[i] % streams, order[i] / streams, row_beats_of(cfg.lra
               ));
    end
    beats[beats.size()-1].last = 1;
    row_ctx = '0;
  endtask

  // Rows for the two covariance sources. Per stream, resource blocks that
  // hold a guard subcarrier sit at the top exponent of the stream and
  // guard-only blocks one above it. Guard parts often lie outside 15 bits.
  task automatic make_guard_packet(ref beat_t beats[$], input occ_cfg_t cfg);
    int streams = 1 << cfg.streams_log2;
    int rb = row_beats_of(cfg.lra);
    int length = (cfg.lra == LRA_839) ? 839 : 139;
    int order[$];
    for (int r = 0; r < streams * cfg.symbols; r++) order.push_back(r);
    order.shuffle();
    foreach (order[i]) begin
      int stream = order[i] % streams;
      int symbol = order[i] / streams;
      int top = 8 + (stream % 5);
      for (int t = 0; t < rb; t++) begin
        beat_t b;
        int block = t / 3;
        int guards = 0;
        int block_exp;
        for (int c = 12 * block; c < 12 * block + 12; c++) begin
          if (c < cfg.kbar || c >= cfg.kbar + length) guards++;
        end
        block_exp = (guards == 12) ? top + 1 : (guards != 0) ? top : (block * 7 + symbol) % (top + 1);
        for (int k = 0; k < 8; k++) begin
          int subcarrier = 4 * t + k / 2;
          bit guard = (subcarrier < cfg.kbar) || (subcarrier >= cfg.kbar + length);
          int value;
          if (guard && $urandom_range(2) == 0) begin
            value = 16384 + $urandom_range(16383);
            if ($urandom_range(1) != 0) value = -value - 1;
          end else if (!guard && $urandom_range(49) == 0) begin
            value = $signed(16'($urandom));
          end else begin
            value = $urandom_range(32767) - 16384;
          end
          b.data[16*k+:16] = 16'(value);
        end
        b.stream = StreamW'(stream);
        b.symbol = SymbolW'(symbol);
        b.exponent = InExpW'(block_exp);
        b.tag = cfg.tag;
        b.ctx = cfg.ctx;
        b.last = 0;
        b.gap = 0;
        beats.push_back(b);
      end
    end
    beats[beats.size()-1].last = 1;
  endtask

  function automatic occ_cfg_t cfg_of(logic [TagW-1:0] tag, lra_e lra, int kbar, int streams_log2,
                                      int symbols, int timeout, cov_src_e cov_src = COV_SEQUENCE,
                                      int ctx = 0);
    occ_cfg_t cfg = '0;
    cfg.tag = tag;
    cfg.ctx = context_t'(ctx);
    cfg.lra = lra;
    cfg.kbar = KbarW'(kbar);
    cfg.streams_log2 = 3'(streams_log2);
    cfg.symbols = SymbolW'(symbols);
    cfg.timeout = TimeoutW'(timeout);
    cfg.cov_src = cov_src;
    return cfg;
  endfunction

  // Queue a matched packet and its expected result
  task automatic send_matched(occ_cfg_t cfg, beat_t beats[$], occ_status_e end_status);
    int fail_at;
    occ_status_e status;
    result_t r;
    stream_exp_t stream_exp;
    logic [15:0] sat_count;
    status = model_checks(cfg, beats, fail_at);
    if (status == ST_OK) status = end_status;
    model_writes(cfg, beats, fail_at, stream_exp, sat_count);
    r.tag   = cfg.tag;
    r.entry = entry_of(cfg.ctx, cfg.tag);
    if (r.entry < 0) $fatal(1, "no entry of context %0d tag %0h to expect", cfg.ctx, cfg.tag);
    expected[r.entry] = 1;
    r.status = status;
    r.detail = (status == ST_OK);
    r.stream_exp = stream_exp;
    r.sat_count = sat_count;
    r.any_order = any_order;
    expect_q.push_back(r);
    foreach (beats[i]) stream_q.push_back(beats[i]);
  endtask

  task automatic expect_only(logic [TagW-1:0] tag, occ_status_e status, int ctx = 0);
    result_t r;
    r.tag   = tag;
    r.entry = entry_of(ctx, tag);
    if (r.entry < 0) $fatal(1, "no entry of context %0d tag %0h to expect", ctx, tag);
    expected[r.entry] = 1;
    r.status = status;
    r.detail = 0;
    r.stream_exp = '0;
    r.sat_count = '0;
    r.any_order = any_order;
    expect_q.push_back(r);
  endtask

  task automatic send_raw(beat_t beats[$]);
    foreach (beats[i]) stream_q.push_back(beats[i]);
  endtask

  // Push, send and check one good occasion
  task automatic good_occasion(logic [TagW-1:0] tag, lra_e lra, int kbar, int streams_log2,
                               int symbols);
    occ_cfg_t cfg = cfg_of(tag, lra, kbar, streams_log2, symbols, 400);
    beat_t beats[$];
    push_desc(tag, lra, kbar, streams_log2, symbols, 400);
    make_packet(beats, cfg);
    send_matched(cfg, beats, ST_OK);
  endtask

  task automatic source_occasion(logic [TagW-1:0] tag, lra_e lra, int kbar, int streams_log2,
                                 int symbols, cov_src_e cov_src);
    occ_cfg_t cfg = cfg_of(tag, lra, kbar, streams_log2, symbols, 400, cov_src);
    beat_t beats[$];
    push_desc(tag, lra, kbar, streams_log2, symbols, 400, cov_src);
    make_guard_packet(beats, cfg);
    send_matched(cfg, beats, ST_OK);
  endtask

  task automatic drain(string label);
    int unsigned limit = cycle + 50_000;
    while ((stream_q.size() != 0 || expect_q.size() != 0 || tvalid || release_pending[0]
            || release_pending[1]) && cycle < limit) begin
      @(posedge clk);
    end
    repeat (20) @(posedge clk);
    if (expect_q.size() != 0 || stream_q.size() != 0) begin
      $fatal(1, "%s: hung with %0d beats and %0d results left", label, stream_q.size(),
             expect_q.size());
    end
    if (write_q.size() != 0 && ignore_writes == 0) begin
      $fatal(1, "%s: %0d expected writes missing", label, write_q.size());
    end
    if (discards != expect_discards) begin
      $fatal(1, "%s: %0d packets discarded, expected %0d", label, discards, expect_discards);
    end
    if (active) begin
      $fatal(1, "%s: ingress still active after the stream drained", label);
    end
    $display("%0d: %s done", cycle, label);
  endtask

  // --------------------------------------------------------------------------
  // Scenarios
  // --------------------------------------------------------------------------

  task automatic reset_all();
    #1ns;
    rst_n = 1'b0;
    stream_q.delete();
    expect_q.delete();
    write_q.delete();
    live = '0;
    waiting = '0;
    foreach (older[i]) older[i] = '0;
    foreach (expected[i]) expected[i] = 0;
    aborted = '0;
    discards = 0;
    expect_discards = 0;
    discards_unknown = 0;
    foreach (discards_ctx[i]) discards_ctx[i] = 0;
    ctx_enable = '1;
    ctx_resetting = '0;
    row_ctx = '0;
    release_pending[0] = 0;
    release_pending[1] = 0;
    release_timer[0] = 0;
    release_timer[1] = 0;
    foreach (entry_cfg[i]) entry_cfg[i] = '0;
  endtask

  task automatic scenario_formats();
    // Exponent in every resource block and full-scale renormalization
    good_occasion(8'h10, LRA_139, 2, 2, 3);
    good_occasion(8'h11, LRA_139, 5, 1, 2);
    good_occasion(8'h12, LRA_839, 2, 1, 2);
    good_occasion(8'h13, LRA_839, 7, 0, 2);
    good_occasion(8'h14, LRA_139, 0, BankSelW, 2);
    drain("formats");
  endtask

  task automatic scenario_sources();
    int kbars[6] = '{0, 2, 5, 1, 7, 25};
    int log2 = (BankSelW > 1) ? 1 : BankSelW;
    // Both sources at the low, middle and high KBAR of each length
    for (int i = 0; i < 6; i++) begin
      lra_e lra = (i < 3) ? LRA_139 : LRA_839;
      for (int source = 0; source < 2; source++) begin
        source_occasion(8'hc0 + 8'(2 * i + source), lra, kbars[i], log2, 2, cov_src_e'(source));
      end
      drain($sformatf("sources kbar %0d", kbars[i]));
    end
    // The sequence source after the preamble-free one reads like release 1.0
    good_occasion(8'hcf, LRA_839, 7, log2, 2);
    drain("sources");
  endtask

  task automatic scenario_malformed();
    occ_cfg_t cfg;
    beat_t beats[$];
    int streams;

    // ROW_RANGE on the stream index
    cfg = cfg_of(8'h20, LRA_139, 2, 1, 2, 400);
    push_desc(8'h20, LRA_139, 2, 1, 2, 400);
    beats.delete();
    make_row(beats, 8'h20, LRA_139, 0, 0, 36);
    make_row(beats, 8'h20, LRA_139, 2, 0, 36);
    make_row(beats, 8'h20, LRA_139, 1, 0, 36);
    beats[beats.size()-1].last = 1;
    send_matched(cfg, beats, ST_OK);
    good_occasion(8'h21, LRA_139, 2, 1, 1);

    // ROW_RANGE on the symbol index
    cfg = cfg_of(8'h22, LRA_139, 2, 0, 2, 400);
    push_desc(8'h22, LRA_139, 2, 0, 2, 400);
    beats.delete();
    make_row(beats, 8'h22, LRA_139, 0, 2, 36);
    make_row(beats, 8'h22, LRA_139, 0, 0, 36);
    beats[beats.size()-1].last = 1;
    send_matched(cfg, beats, ST_OK);
    good_occasion(8'h23, LRA_139, 5, 0, 1);

    // ROW_LENGTH: stream changes inside a row
    cfg = cfg_of(8'h24, LRA_139, 2, 1, 1, 400);
    push_desc(8'h24, LRA_139, 2, 1, 1, 400);
    beats.delete();
    make_row(beats, 8'h24, LRA_139, 0, 0, 20);
    make_row(beats, 8'h24, LRA_139, 1, 0, 36);
    beats[beats.size()-1].last = 1;
    send_matched(cfg, beats, ST_OK);
    good_occasion(8'h25, LRA_139, 2, 1, 1);

    // ROW_LENGTH: TLAST inside a row
    cfg = cfg_of(8'h26, LRA_839, 2, 0, 1, 400);
    push_desc(8'h26, LRA_839, 2, 0, 1, 400);
    beats.delete();
    make_row(beats, 8'h26, LRA_839, 0, 0, 100);
    beats[beats.size()-1].last = 1;
    send_matched(cfg, beats, ST_OK);
    good_occasion(8'h27, LRA_839, 7, 0, 1);

    // ROW_DUP
    cfg = cfg_of(8'h28, LRA_139, 2, 1, 2, 400);
    push_desc(8'h28, LRA_139, 2, 1, 2, 400);
    beats.delete();
    make_row(beats, 8'h28, LRA_139, 1, 1, 36);
    make_row(beats, 8'h28, LRA_139, 0, 1, 36);
    make_row(beats, 8'h28, LRA_139, 1, 1, 36);
    make_row(beats, 8'h28, LRA_139, 0, 0, 36);
    beats[beats.size()-1].last = 1;
    send_matched(cfg, beats, ST_OK);
    good_occasion(8'h29, LRA_139, 2, 1, 2);

    // OVERRUN: every row received, TLAST lost, more beats of the same tag
    cfg = cfg_of(8'h2a, LRA_139, 2, 0, 2, 400);
    push_desc(8'h2a, LRA_139, 2, 0, 2, 400);
    beats.delete();
    make_row(beats, 8'h2a, LRA_139, 0, 0, 36);
    make_row(beats, 8'h2a, LRA_139, 0, 1, 36);
    make_row(beats, 8'h2a, LRA_139, 0, 1, 36);
    beats[beats.size()-1].last = 1;
    send_matched(cfg, beats, ST_OK);
    good_occasion(8'h2b, LRA_139, 2, 0, 2);

    // OVERRUN ahead of ROW_RANGE and of TLAST inside a row
    cfg = cfg_of(8'h2e, LRA_139, 2, 0, 2, 400);
    push_desc(8'h2e, LRA_139, 2, 0, 2, 400);
    beats.delete();
    make_row(beats, 8'h2e, LRA_139, 0, 0, 36);
    make_row(beats, 8'h2e, LRA_139, 0, 1, 36);
    make_row(beats, 8'h2e, LRA_139, 1, 0, 36);
    beats[beats.size()-1].last = 1;
    send_matched(cfg, beats, ST_OK);
    cfg = cfg_of(8'h2f, LRA_139, 2, 0, 2, 400);
    push_desc(8'h2f, LRA_139, 2, 0, 2, 400);
    beats.delete();
    make_row(beats, 8'h2f, LRA_139, 0, 0, 36);
    make_row(beats, 8'h2f, LRA_139, 0, 1, 36);
    make_row(beats, 8'h2f, LRA_139, 0, 0, 1);
    beats[beats.size()-1].last = 1;
    send_matched(cfg, beats, ST_OK);

    // ROWS_MISSING
    cfg = cfg_of(8'h2c, LRA_139, 2, 1, 2, 400);
    push_desc(8'h2c, LRA_139, 2, 1, 2, 400);
    beats.delete();
    make_row(beats, 8'h2c, LRA_139, 0, 0, 36);
    make_row(beats, 8'h2c, LRA_139, 1, 1, 36);
    beats[beats.size()-1].last = 1;
    send_matched(cfg, beats, ST_OK);
    good_occasion(8'h2d, LRA_139, 2, 1, 2);
    drain("malformed");

    // TRUNCATED: lost TLAST, then a good packet with the next tag
    cfg = cfg_of(8'h30, LRA_139, 2, 1, 1, 400);
    push_desc(8'h30, LRA_139, 2, 1, 1, 400);
    beats.delete();
    make_packet(beats, cfg);
    beats[beats.size()-1].last = 0;
    send_matched(cfg, beats, ST_TRUNCATED);
    good_occasion(8'h31, LRA_139, 2, 1, 1);

    // TRUNCATED inside a row, the new tag starts the next packet
    cfg = cfg_of(8'h32, LRA_839, 2, 1, 1, 400);
    push_desc(8'h32, LRA_839, 2, 1, 1, 400);
    beats.delete();
    make_row(beats, 8'h32, LRA_839, 1, 0, 50);
    send_matched(cfg, beats, ST_TRUNCATED);
    good_occasion(8'h33, LRA_839, 2, 1, 1);
    drain("truncated");
  endtask

  task automatic scenario_timeout();
    occ_cfg_t cfg;
    beat_t beats[$];
    beat_t rest[$];

    // Stall past the timeout, the rest of the packet is discarded
    cfg = cfg_of(8'h40, LRA_139, 2, 1, 1, 30);
    push_desc(8'h40, LRA_139, 2, 1, 1, 30);
    beats.delete();
    make_packet(beats, cfg);
    for (int i = 40; i < beats.size(); i++) rest.push_back(beats[i]);
    beats = beats[0:39];
    send_matched(cfg, beats, ST_TIMEOUT);
    rest[0].gap   = 60;
    ignore_writes = 0;
    send_raw(rest);
    good_occasion(8'h41, LRA_139, 2, 1, 1);

    // A gap just below the timeout is harmless
    cfg = cfg_of(8'h42, LRA_139, 2, 0, 1, 30);
    push_desc(8'h42, LRA_139, 2, 0, 1, 30);
    beats.delete();
    make_packet(beats, cfg);
    beats[10].gap = 20;
    send_matched(cfg, beats, ST_OK);
    drain("timeout");
  endtask

  task automatic scenario_tags();
    occ_cfg_t cfg;
    beat_t beats[$];
    beat_t extra[$];

    // Unmatched tag with nothing waiting
    cfg = cfg_of(8'h50, LRA_139, 2, 0, 1, 400);
    beats.delete();
    make_packet(beats, cfg);
    send_raw(beats);
    expect_discards++;
    good_occasion(8'h51, LRA_139, 2, 0, 1);

    // Corrupted tag while a descriptor waits: it stays waiting
    push_desc(8'h52, LRA_139, 2, 1, 1, 400);
    cfg = cfg_of(8'hd2, LRA_139, 2, 1, 1, 400);
    beats.delete();
    make_packet(beats, cfg);
    send_raw(beats);
    expect_discards++;
    cfg = cfg_of(8'h52, LRA_139, 2, 1, 1, 400);
    beats.delete();
    make_packet(beats, cfg);
    send_matched(cfg, beats, ST_OK);

    // One corrupted beat inside a packet: truncated, then two discards
    cfg = cfg_of(8'h53, LRA_139, 2, 1, 1, 400);
    push_desc(8'h53, LRA_139, 2, 1, 1, 400);
    beats.delete();
    make_packet(beats, cfg);
    for (int i = 41; i < beats.size(); i++) extra.push_back(beats[i]);
    extra[0].tag = 8'h99;
    beats = beats[0:40];
    send_matched(cfg, beats, ST_TRUNCATED);
    send_raw(extra);
    expect_discards += 2;
    good_occasion(8'h54, LRA_139, 2, 1, 1);
    drain("tags");

    // Swapped order: the first descriptor misses its data, its late packet
    // is discarded, and the flow continues
    push_desc(8'h60, LRA_139, 2, 0, 1, 400);
    cfg = cfg_of(8'h61, LRA_139, 2, 0, 1, 400);
    push_desc(8'h61, LRA_139, 2, 0, 1, 400);
    expect_only(8'h60, ST_MISSING_DATA);
    beats.delete();
    make_packet(beats, cfg);
    send_matched(cfg, beats, ST_OK);
    cfg = cfg_of(8'h60, LRA_139, 2, 0, 1, 400);
    beats.delete();
    make_packet(beats, cfg);
    send_raw(beats);
    expect_discards++;
    good_occasion(8'h62, LRA_139, 2, 0, 1);
    drain("swapped order");

    // Several missing descriptors completed one per cycle
    push_desc(8'h70, LRA_139, 2, 0, 1, 400);
    push_desc(8'h71, LRA_139, 2, 0, 1, 400);
    expect_only(8'h70, ST_MISSING_DATA);
    expect_only(8'h71, ST_MISSING_DATA);
    good_occasion(8'h72, LRA_139, 2, 0, 1);
    drain("missing burst");
  endtask

  task automatic scenario_abort();
    occ_cfg_t cfg;
    beat_t beats[$];
    int open_entry;

    // Abort of a waiting descriptor before any beat
    push_desc(8'h80, LRA_139, 2, 0, 1, 400);
    push_desc(8'h81, LRA_139, 2, 0, 1, 400);
    repeat (5) @(posedge clk);
    aborted[entry_of(0, 8'h80)] = 1'b1;
    expect_only(8'h80, ST_ABORTED);
    repeat (10) @(posedge clk);
    cfg = cfg_of(8'h80, LRA_139, 2, 0, 1, 400);
    beats.delete();
    make_packet(beats, cfg);
    send_raw(beats);
    expect_discards++;
    cfg = cfg_of(8'h81, LRA_139, 2, 0, 1, 400);
    beats.delete();
    make_packet(beats, cfg);
    send_matched(cfg, beats, ST_OK);
    drain("abort waiting");

    // Abort of an open packet: the rest is dropped without a discard count
    push_desc(8'h82, LRA_139, 2, 1, 2, 400);
    cfg = cfg_of(8'h82, LRA_139, 2, 1, 2, 400);
    beats.delete();
    make_packet(beats, cfg);
    beats[60].gap = 30;
    open_entry = entry_of(0, 8'h82);
    expect_only(8'h82, ST_ABORTED);
    ignore_writes = 1;
    send_raw(beats);
    wait (stream_q.size() < beats.size() - 55);
    aborted[open_entry] = 1'b1;
    wait (stream_q.size() == 0);
    repeat (10) @(posedge clk);
    ignore_writes = 0;
    write_q.delete();
    good_occasion(8'h83, LRA_139, 2, 1, 2);
    drain("abort open");
  endtask

  // Expected discard counts per context, checked after a drain
  task automatic check_discards(string label, int ctx0, int ctx1, int unknown);
    if (discards_ctx[0] != ctx0 || discards_ctx[1] != ctx1 || discards_unknown != unknown) begin
      $fatal(1, "%s: discards %0d and %0d, unknown %0d, expected %0d and %0d, unknown %0d", label,
             discards_ctx[0], discards_ctx[1], discards_unknown, ctx0, ctx1, unknown);
    end
  endtask

  task automatic scenario_contexts();
    occ_cfg_t cfg;
    occ_cfg_t other;
    beat_t beats[$];
    int base0;
    int base1;
    int open_entry;

    base0 = discards_ctx[0];
    base1 = discards_ctx[1];

    // Equal tags in two contexts: each packet takes the descriptor of its
    // own context, in the order the packets arrive
    push_desc(8'hc0, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 0);
    push_desc(8'hc0, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
    cfg = cfg_of(8'hc0, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
    beats.delete();
    make_packet(beats, cfg);
    send_matched(cfg, beats, ST_OK);
    cfg = cfg_of(8'hc0, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 0);
    beats.delete();
    make_packet(beats, cfg);
    send_matched(cfg, beats, ST_OK);
    drain("equal tags in two contexts");

    // MISSING_DATA within the context of the packet only
    push_desc(8'hc1, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 0);
    push_desc(8'hc1, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
    push_desc(8'hc2, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 0);
    expect_only(8'hc1, ST_MISSING_DATA, 0);
    cfg = cfg_of(8'hc2, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 0);
    beats.delete();
    make_packet(beats, cfg);
    send_matched(cfg, beats, ST_OK);
    drain("missing data in one context");
    if (!waiting[entry_of(1, 8'hc1)]) $fatal(1, "descriptor of the other context left waiting");
    cfg = cfg_of(8'hc1, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
    beats.delete();
    make_packet(beats, cfg);
    send_matched(cfg, beats, ST_OK);
    drain("other context after missing data");

    // A packet with a tag that only another context has is discarded and
    // counted in its own context, and the descriptor keeps waiting
    push_desc(8'hc3, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
    cfg = cfg_of(8'hc3, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 0);
    beats.delete();
    make_packet(beats, cfg);
    send_raw(beats);
    expect_discards++;
    drain("tag of another context");
    check_discards("tag of another context", base0 + 1, base1, 0);

    // Disabled context: discarded and counted whatever its tag
    ctx_enable[1] = 1'b0;
    cfg = cfg_of(8'hc3, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
    beats.delete();
    make_packet(beats, cfg);
    send_raw(beats);
    expect_discards++;
    drain("disabled context");
    check_discards("disabled context", base0 + 1, base1 + 1, 0);
    ctx_enable[1] = 1'b1;

    // Resetting context: the same
    ctx_resetting[1] = 1'b1;
    beats.delete();
    make_packet(beats, cfg);
    send_raw(beats);
    expect_discards++;
    drain("resetting context");
    check_discards("resetting context", base0 + 1, base1 + 2, 0);
    ctx_resetting[1] = 1'b0;
    beats.delete();
    make_packet(beats, cfg);
    send_matched(cfg, beats, ST_OK);
    drain("context enabled again");

    // A discard ends at a beat of another context, which is matched
    push_desc(8'hc4, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
    cfg = cfg_of(8'hc4, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 0);
    beats.delete();
    make_packet(beats, cfg);
    beats[beats.size()-1].last = 0;
    send_raw(beats[0:9]);
    expect_discards++;
    cfg = cfg_of(8'hc4, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
    beats.delete();
    make_packet(beats, cfg);
    send_matched(cfg, beats, ST_OK);
    drain("discard ended by a context change");
    check_discards("discard ended by a context change", base0 + 2, base1 + 2, 0);

    // TRUNCATED on a change of context with the same tag: the beat of the
    // other context starts its own packet
    push_desc(8'hc5, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, 0);
    push_desc(8'hc5, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
    cfg = cfg_of(8'hc5, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, 0);
    beats.delete();
    make_packet(beats, cfg);
    beats = beats[0:35];
    send_matched(cfg, beats, ST_TRUNCATED);
    other = cfg_of(8'hc5, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
    beats.delete();
    make_packet(beats, other);
    send_matched(other, beats, ST_OK);
    drain("truncated by a context change");

    // Context number at or above NumContexts
    if (NumContexts < 4) begin
      cfg = cfg_of(8'hc6, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 3);
      beats.delete();
      make_packet(beats, cfg);
      send_raw(beats);
      expect_discards++;
      drain("unknown context");
      check_discards("unknown context", base0 + 2, base1 + 2, 1);
    end

    // Reset of a context with an open packet: the sequencer marks the entry
    // aborted, the occasion ends and the rest is dropped without a count
    push_desc(8'hc7, LRA_139, 2, 1, 2, 400, COV_SEQUENCE, 1);
    cfg = cfg_of(8'hc7, LRA_139, 2, 1, 2, 400, COV_SEQUENCE, 1);
    beats.delete();
    make_packet(beats, cfg);
    beats[60].gap = 30;
    open_entry = entry_of(1, 8'hc7);
    expect_only(8'hc7, ST_ABORTED, 1);
    ignore_writes = 1;
    send_raw(beats);
    wait (stream_q.size() < beats.size() - 55);
    if (!ctx_open[1] || ctx_open[0]) $fatal(1, "open packet not shown for its context");
    ctx_resetting[1] = 1'b1;
    aborted[open_entry] = 1'b1;
    wait (expect_q.size() == 0);
    repeat (4) @(posedge clk);
    if (ctx_open[1]) $fatal(1, "open packet of the reset context not ended");
    wait (stream_q.size() == 0);
    repeat (10) @(posedge clk);
    ctx_resetting[1] = 1'b0;
    ignore_writes = 0;
    write_q.delete();
    drain("reset with an open packet");
    check_discards("reset with an open packet", base0 + 2, base1 + 2, (NumContexts < 4) ? 1 : 0);
  endtask

  // Aborted waiting descriptors in two contexts at once, the second abort
  // swept over a few cycles after the first
  always @(posedge clk) begin
    if (rst_n && domain_en_q && $countones(u_dut.u_queue.abort_wait) > 1) abort_pairs_seen++;
  end

  task automatic scenario_abort_two();
    occ_cfg_t cfg;
    beat_t beats[$];
    int base0;
    int base1;
    int first;
    int second;
    for (int offset = 0; offset < 4; offset++) begin
      base0 = discards_ctx[0];
      base1 = discards_ctx[1];
      push_desc(8'hd0, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 0);
      push_desc(8'hd1, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 0);
      push_desc(8'hd0, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
      repeat (5) @(posedge clk);
      first = entry_of(0, 8'hd0);
      second = entry_of(1, 8'hd0);
      any_order = 1;
      expect_only(8'hd0, ST_ABORTED, 0);
      expect_only(8'hd0, ST_ABORTED, 1);
      any_order = 0;
      @(negedge clk);
      aborted[first] = 1'b1;
      repeat (offset) @(negedge clk);
      aborted[second] = 1'b1;
      wait (expect_q.size() == 0);
      repeat (4) @(posedge clk);
      if (waiting[first] || waiting[second]) begin
        $fatal(1, "abort pair %0d: aborted descriptors still waiting", offset);
      end
      if (!waiting[entry_of(0, 8'hd1)]) begin
        $fatal(1, "abort pair %0d: the next descriptor of context 0 left waiting", offset);
      end

      // The aborted tags no longer match in either context
      cfg = cfg_of(8'hd0, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 0);
      beats.delete();
      make_packet(beats, cfg);
      send_raw(beats);
      expect_discards++;
      cfg = cfg_of(8'hd0, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
      beats.delete();
      make_packet(beats, cfg);
      send_raw(beats);
      expect_discards++;
      cfg = cfg_of(8'hd1, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 0);
      beats.delete();
      make_packet(beats, cfg);
      send_matched(cfg, beats, ST_OK);
      drain($sformatf("abort pair %0d cycles apart", offset));
      check_discards($sformatf("abort pair %0d cycles apart", offset), base0 + 1, base1 + 1,
                     discards_unknown);
    end
    if (abort_pairs_seen == 0) begin
      $fatal(1, "weak coverage: never two aborted waiting descriptors at once");
    end
    $display("cycles with aborted waiting descriptors in two contexts: %0d", abort_pairs_seen);
  endtask

  task automatic scenario_halves();
    // Both halves held: the third packet waits with TREADY low on its first beat
    int stalls_before = first_beat_stalls;
    hold_halves = 1;
    good_occasion(8'h90, LRA_139, 2, 0, 1);
    good_occasion(8'h91, LRA_139, 2, 0, 1);
    good_occasion(8'h92, LRA_139, 2, 0, 1);
    wait (expect_q.size() == 1);
    repeat (300) @(posedge clk);
    if (expect_q.size() != 1 || first_beat_stalls - stalls_before < 250) begin
      $fatal(1, "third packet did not wait for a free half (%0d stalls)",
             first_beat_stalls - stalls_before);
    end
    hold_halves = 0;
    drain("halves");
  endtask

  task automatic scenario_stale();
    int held;
    // A release with the wrong tag, on the held half and on the free one,
    // leaves both owner records as they are
    hold_halves = 1;
    good_occasion(8'hb0, LRA_139, 2, 0, 1);
    wait (expect_q.size() == 0);
    repeat (4) @(posedge clk);
    held = release_pending[1] ? 1 : 0;
    if (!release_pending[held] || half_free[held] || !half_free[1-held]) begin
      $fatal(1, "stale release setup: half %0d not held alone (free %b)", held, half_free);
    end
    for (int h = 0; h < 2; h++) begin
      @(negedge clk);
      stale_release = 1'b1;
      stale_half = h;
      @(negedge clk);
      stale_release = 1'b0;
      if (half_free[held] || !half_free[1-held]) begin
        $fatal(1, "stale release on half %0d changed the owner records (free %b)", h, half_free);
      end
    end
    hold_halves = 0;
    drain("stale release");
  endtask

  // A first beat accepted long before a context reset waits at the slice
  // output, because it follows a packet that lost its TLAST and the result
  // of that packet cannot leave the full result register. It is matched
  // only while the context is resetting, so its packet is discarded and
  // counted exactly once, and neither descriptor of the context gets a
  // result (specification 5.6).
  task automatic scenario_held_first_beat();
    occ_cfg_t cfg;
    beat_t beats[$];
    int missing_entry;
    int held_entry;
    int base0;
    int base1;
    base0 = discards_ctx[0];
    base1 = discards_ctx[1];
    hold_results = 1;
    good_occasion(8'he0, LRA_139, 2, 0, 1);
    wait (done_valid);
    push_desc(8'he3, LRA_139, 2, 0, 1, 400);
    cfg = cfg_of(8'he3, LRA_139, 2, 0, 1, 400);
    beats.delete();
    make_packet(beats, cfg);
    beats[beats.size()-1].last = 0;
    send_matched(cfg, beats, ST_TRUNCATED);
    push_desc(8'he1, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
    push_desc(8'he2, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
    missing_entry = entry_of(1, 8'he1);
    held_entry = entry_of(1, 8'he2);
    cfg = cfg_of(8'he2, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
    beats.delete();
    make_packet(beats, cfg);
    send_raw(beats);
    wait (u_dut.beat_valid_q && u_dut.beat_user_q.ctx == context_t'(1));
    repeat (50) @(posedge clk);
    if (!(u_dut.beat_valid_q && u_dut.beat_user_q.ctx == context_t'(1)) || beats_sent < 1) begin
      $fatal(1, "held first beat setup: the first beat of context 1 is not held");
    end
    // Context reset as the pool shows it: RESETTING and no waiting entry
    @(negedge clk);
    ctx_resetting[1] = 1'b1;
    waiting[missing_entry] = 1'b0;
    waiting[held_entry] = 1'b0;
    hold_results = 0;
    wait (stream_q.size() == 0);
    repeat (20) @(posedge clk);
    ctx_resetting[1] = 1'b0;
    live[missing_entry] = 1'b0;
    live[held_entry] = 1'b0;
    check_discards("first beat accepted 50 cycles before the reset", base0, base1 + 1,
                   discards_unknown);
    expect_discards++;
    drain("first beat accepted before the reset");
  endtask

  // An abort of a waiting descriptor of context 1 while a packet of context 0
  // is open. The ABORTED result is decided at the abort and must leave ahead
  // of the open packet's result, within a few cycles.
  task automatic scenario_abort_while_open();
    occ_cfg_t cfg;
    beat_t beats[$];
    int waiting_entry;
    int abort_cycle;
    for (int round = 0; round < 3; round++) begin
      push_desc(8'h84, LRA_839, 2, 1, 2, 400, COV_SEQUENCE, 0);
      push_desc(8'h85, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
      waiting_entry = entry_of(1, 8'h85);
      expect_only(8'h85, ST_ABORTED, 1);
      cfg = cfg_of(8'h84, LRA_839, 2, 1, 2, 400, COV_SEQUENCE, 0);
      beats.delete();
      make_packet(beats, cfg);
      beats[100].gap = 40;
      beats[300].gap = 40;
      send_matched(cfg, beats, ST_OK);
      wait (stream_q.size() < beats.size() - 100 - 200 * round);
      @(negedge clk);
      if (!ctx_open[0]) $fatal(1, "abort while open, round %0d: packet not open", round);
      aborted[waiting_entry] = 1'b1;
      abort_cycle = cycle;
      wait (expect_q.size() == 1);
      if (cycle - abort_cycle > 8 || !ctx_open[0]) begin
        $fatal(1, "abort while open, round %0d: ABORTED result %0d cycles after the abort", round,
               cycle - abort_cycle);
      end
      $display("abort while open, round %0d: ABORTED result %0d cycles after the abort", round,
               cycle - abort_cycle);
      drain($sformatf("abort while open, round %0d", round));
    end
  endtask

  // A closed packet of context 0 whose result waits behind a full result
  // register, and an abort of a waiting descriptor of context 1 decided
  // while it waits. The ABORTED result was decided after the packet, so it
  // must leave after the packet's result.
  task automatic scenario_abort_behind_packet();
    occ_cfg_t cfg;
    beat_t beats[$];
    int waiting_entry;
    int base_results;
    @(negedge clk);
    hold_results = 1;
    good_occasion(8'h86, LRA_139, 2, 0, 1);
    wait (done_valid);
    base_results = results_seen;

    // Packet result held behind the register
    push_desc(8'h87, LRA_139, 2, 1, 2, 400, COV_SEQUENCE, 0);
    push_desc(8'h88, LRA_139, 2, 0, 1, 400, COV_SEQUENCE, 1);
    waiting_entry = entry_of(1, 8'h88);
    cfg = cfg_of(8'h87, LRA_139, 2, 1, 2, 400, COV_SEQUENCE, 0);
    beats.delete();
    make_packet(beats, cfg);
    send_matched(cfg, beats, ST_OK);
    wait (u_dut.pend_q);
    repeat (10) @(posedge clk);

    // Abort decided while the packet result waits
    @(negedge clk);
    if (!u_dut.pend_q || !waiting[waiting_entry]) begin
      $fatal(1, "abort behind packet: the packet result is not waiting");
    end
    aborted[waiting_entry] = 1'b1;
    expect_only(8'h88, ST_ABORTED, 1);
    repeat (20) @(posedge clk);
    if (expect_q.size() != 3 || !u_dut.pend_q) begin
      $fatal(1, "abort behind packet: %0d results left while the path is held", expect_q.size());
    end

    @(negedge clk);
    hold_results = 0;
    drain("abort behind packet");
    if (results_seen - base_results != 3) begin
      $fatal(1, "abort behind packet: %0d results, expected 3", results_seen - base_results);
    end
  endtask

  // TIMEOUT N against a gap of N-1 and of N cycles with TVALID low between
  // two beats of a row. The rest of a timed-out packet is discarded.
  task automatic scenario_timeout_gaps();
    int timeouts[6] = '{1, 2, 3, 4, 7, 16};
    occ_cfg_t cfg;
    beat_t beats[$];
    beat_t rest[$];
    foreach (timeouts[i]) begin
      int limit = timeouts[i];
      if (limit > 1) begin
        cfg = cfg_of(8'h45, LRA_139, 2, 0, 1, limit);
        push_desc(8'h45, LRA_139, 2, 0, 1, limit);
        beats.delete();
        make_packet(beats, cfg);
        beats[10].gap = limit - 1;
        send_matched(cfg, beats, ST_OK);
        drain($sformatf("TIMEOUT %0d, gap %0d", limit, limit - 1));
      end
      cfg = cfg_of(8'h46, LRA_139, 2, 0, 1, limit);
      push_desc(8'h46, LRA_139, 2, 0, 1, limit);
      beats.delete();
      rest.delete();
      make_packet(beats, cfg);
      for (int b = 10; b < beats.size(); b++) rest.push_back(beats[b]);
      beats = beats[0:9];
      send_matched(cfg, beats, ST_TIMEOUT);
      rest[0].gap = limit;
      send_raw(rest);
      good_occasion(8'h47, LRA_139, 2, 0, 1);
      drain($sformatf("TIMEOUT %0d, gap %0d", limit, limit));
    end
  endtask

  // One stream and one symbol of LRA 139 with TVALID low for gap cycles
  // ahead of beat place. With a gap of TIMEOUT cycles the occasion is
  // dropped at the last beat before the gap, and the rest of the packet is
  // discarded without a count.
  task automatic gap_packet(logic [TagW-1:0] tag, int limit, int place, int gap);
    occ_cfg_t cfg;
    beat_t beats[$];
    beat_t rest[$];
    cfg = cfg_of(tag, LRA_139, 2, 0, 1, limit);
    push_desc(tag, LRA_139, 2, 0, 1, limit);
    make_packet(beats, cfg);
    beats[place].gap = gap;
    if (gap < limit) begin
      send_matched(cfg, beats, ST_OK);
    end else begin
      for (int b = place; b < beats.size(); b++) rest.push_back(beats[b]);
      beats = beats[0:place-1];
      send_matched(cfg, beats, ST_TIMEOUT);
      send_raw(rest);
    end
  endtask

  // TIMEOUT N against gaps of N - 1 and N cycles right after the first beat,
  // ahead of the last beat, and right after a first beat that follows a
  // packet without TLAST. A packet is open from the acceptance of its first
  // beat.
  task automatic scenario_timeout_first_beat();
    int timeouts[5] = '{1, 2, 3, 16, 1000};
    int places[2] = '{1, 35};
    occ_cfg_t cfg;
    beat_t beats[$];
    foreach (timeouts[i]) begin
      int limit = timeouts[i];
      for (int gap = limit - 1; gap <= limit; gap++) begin
        if (gap == 0) continue;
        foreach (places[p]) begin
          gap_packet(8'h48, limit, places[p], gap);
          drain($sformatf("TIMEOUT %0d, gap %0d ahead of beat %0d", limit, gap, places[p]));
        end

        // Behind a packet that lost its TLAST
        cfg = cfg_of(8'h4a, LRA_139, 2, 0, 1, 400);
        push_desc(8'h4a, LRA_139, 2, 0, 1, 400);
        beats.delete();
        make_packet(beats, cfg);
        beats = beats[0:19];
        send_matched(cfg, beats, ST_TRUNCATED);
        gap_packet(8'h4b, limit, 1, gap);
        drain($sformatf("TIMEOUT %0d, gap %0d after a tag change", limit, gap));
      end

      // Gap of TIMEOUT cycles behind the second beat after a tag change.
      // TREADY is low in its first cycle, which the count leaves out.
      cfg = cfg_of(8'h4c, LRA_139, 2, 0, 1, 400);
      push_desc(8'h4c, LRA_139, 2, 0, 1, 400);
      beats.delete();
      make_packet(beats, cfg);
      beats = beats[0:19];
      send_matched(cfg, beats, ST_TRUNCATED);
      cfg = cfg_of(8'h4d, LRA_139, 2, 0, 1, limit);
      push_desc(8'h4d, LRA_139, 2, 0, 1, limit);
      beats.delete();
      make_packet(beats, cfg);
      beats[2].gap = limit;
      send_matched(cfg, beats, ST_OK);
      drain($sformatf("TIMEOUT %0d, gap %0d behind the second beat after a tag change", limit,
                      limit));
    end
  endtask

  // k waiting descriptors skipped by the packet of the next one, with the
  // result path stalled behind an earlier occasion. The packet streams
  // without TREADY falling, and the MISSING_DATA results leave ahead of its
  // own, in push order.
  task automatic scenario_missing_stream();
    occ_cfg_t cfg;
    beat_t beats[$];
    int unsigned limit;
    for (int k = 1; k <= 8; k++) begin
      @(negedge clk);
      hold_results = 1;
      good_occasion(8'h20, LRA_139, 2, 0, 1);
      wait (done_valid);
      for (int i = 0; i < k; i++) begin
        push_desc(8'h30 + 8'(i), LRA_139, 2, 0, 1, 400);
        expect_only(8'h30 + 8'(i), ST_MISSING_DATA);
      end
      cfg = cfg_of(8'h3f, LRA_139, 2, 1, 2, 400);
      push_desc(8'h3f, LRA_139, 2, 1, 2, 400);
      beats.delete();
      make_packet(beats, cfg);
      send_matched(cfg, beats, ST_OK);
      packet_stalls = 0;
      limit = cycle + 4 * beats.size() + 200;
      while (stream_q.size() != 0 && cycle < limit) @(posedge clk);
      if (stream_q.size() != 0 || packet_stalls != 0) begin
        $fatal(1, "%0d skipped: TREADY low in %0d cycles inside the packet, %0d beats left", k,
               packet_stalls, stream_q.size());
      end
      @(negedge clk);
      hold_results = 0;
      drain($sformatf("%0d descriptors skipped", k));
    end
  endtask

  // One beat with TLAST whose packet fails a check at that beat, then a good
  // packet of the same context. The drop must end at the beat it was
  // decided on, or the next first beat is never taken.
  task automatic one_beat_packet(ref beat_t beats[$], input logic [TagW-1:0] tag, input int ctx,
                                 input int stream, input int symbol);
    beats.delete();
    row_ctx = context_t'(ctx);
    make_row(beats, tag, LRA_139, stream, symbol, 1);
    beats[0].last = 1;
    row_ctx = '0;
  endtask

  task automatic scenario_one_beat_drop();
    occ_cfg_t cfg;
    beat_t beats[$];
    int ctx;
    int base[2];
    int base_unknown;

    for (int c = 0; c < 2; c++) begin
      ctx = (NumContexts > 1) ? c : 0;

      // ROW_RANGE on the stream index
      push_desc(8'h37, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, ctx);
      cfg = cfg_of(8'h37, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, ctx);
      one_beat_packet(beats, 8'h37, ctx, 3, 0);
      send_matched(cfg, beats, ST_OK);
      push_desc(8'h38, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, ctx);
      cfg = cfg_of(8'h38, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, ctx);
      beats.delete();
      make_packet(beats, cfg);
      send_matched(cfg, beats, ST_OK);
      drain($sformatf("one-beat ROW_RANGE on the stream, context %0d", ctx));

      // ROW_RANGE on the symbol index
      push_desc(8'h39, LRA_839, 2, 0, 2, 400, COV_SEQUENCE, ctx);
      cfg = cfg_of(8'h39, LRA_839, 2, 0, 2, 400, COV_SEQUENCE, ctx);
      beats.delete();
      row_ctx = context_t'(ctx);
      make_row(beats, 8'h39, LRA_839, 0, 2, 1);
      row_ctx = '0;
      beats[0].last = 1;
      send_matched(cfg, beats, ST_OK);
      push_desc(8'h3a, LRA_139, 5, 0, 1, 400, COV_SEQUENCE, ctx);
      cfg = cfg_of(8'h3a, LRA_139, 5, 0, 1, 400, COV_SEQUENCE, ctx);
      beats.delete();
      make_packet(beats, cfg);
      send_matched(cfg, beats, ST_OK);
      drain($sformatf("one-beat ROW_RANGE on the symbol, context %0d", ctx));

      // ROW_LENGTH on TLAST in the first beat of a row
      push_desc(8'h3b, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, ctx);
      cfg = cfg_of(8'h3b, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, ctx);
      one_beat_packet(beats, 8'h3b, ctx, 1, 0);
      send_matched(cfg, beats, ST_OK);
      push_desc(8'h3c, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, ctx);
      cfg = cfg_of(8'h3c, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, ctx);
      beats.delete();
      make_packet(beats, cfg);
      send_matched(cfg, beats, ST_OK);
      drain($sformatf("one-beat ROW_LENGTH, context %0d", ctx));

      // Tag of the second waiting descriptor: MISSING_DATA for the first,
      // then the one beat is matched and fails
      push_desc(8'h3d, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, ctx);
      push_desc(8'h3e, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, ctx);
      expect_only(8'h3d, ST_MISSING_DATA, ctx);
      cfg = cfg_of(8'h3e, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, ctx);
      one_beat_packet(beats, 8'h3e, ctx, 3, 0);
      send_matched(cfg, beats, ST_OK);
      push_desc(8'h3f, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, ctx);
      cfg = cfg_of(8'h3f, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, ctx);
      beats.delete();
      make_packet(beats, cfg);
      send_matched(cfg, beats, ST_OK);
      drain($sformatf("one-beat packet out of tag order, context %0d", ctx));
    end

    // Discards at the first beat, each one beat with TLAST and followed by a
    // good packet of the same context
    if (NumContexts > 1) begin
      base[0] = discards_ctx[0];
      base[1] = discards_ctx[1];
      base_unknown = discards_unknown;

      // No waiting descriptor with the tag
      push_desc(8'h40, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, 1);
      one_beat_packet(beats, 8'h41, 1, 0, 0);
      send_raw(beats);
      expect_discards++;
      cfg = cfg_of(8'h40, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, 1);
      beats.delete();
      make_packet(beats, cfg);
      send_matched(cfg, beats, ST_OK);
      drain("one-beat packet with an unknown tag");
      check_discards("one-beat packet with an unknown tag", base[0], base[1] + 1, base_unknown);

      // Disabled context
      push_desc(8'h42, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, 1);
      ctx_enable[1] = 1'b0;
      one_beat_packet(beats, 8'h42, 1, 0, 0);
      send_raw(beats);
      expect_discards++;
      wait (stream_q.size() == 0);
      repeat (10) @(posedge clk);
      ctx_enable[1] = 1'b1;
      cfg = cfg_of(8'h42, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, 1);
      beats.delete();
      make_packet(beats, cfg);
      send_matched(cfg, beats, ST_OK);
      drain("one-beat packet of a disabled context");
      check_discards("one-beat packet of a disabled context", base[0], base[1] + 2, base_unknown);

      // Resetting context
      push_desc(8'h43, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, 1);
      ctx_resetting[1] = 1'b1;
      one_beat_packet(beats, 8'h43, 1, 0, 0);
      send_raw(beats);
      expect_discards++;
      wait (stream_q.size() == 0);
      repeat (10) @(posedge clk);
      ctx_resetting[1] = 1'b0;
      cfg = cfg_of(8'h43, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, 1);
      beats.delete();
      make_packet(beats, cfg);
      send_matched(cfg, beats, ST_OK);
      drain("one-beat packet of a resetting context");
      check_discards("one-beat packet of a resetting context", base[0], base[1] + 3, base_unknown);

      // Context number at or above NumContexts
      if (NumContexts < 4) begin
        one_beat_packet(beats, 8'h44, 3, 0, 0);
        send_raw(beats);
        expect_discards++;
        push_desc(8'h44, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, 1);
        cfg = cfg_of(8'h44, LRA_139, 2, 1, 1, 400, COV_SEQUENCE, 1);
        beats.delete();
        make_packet(beats, cfg);
        send_matched(cfg, beats, ST_OK);
        drain("one-beat packet of an unknown context");
        check_discards("one-beat packet of an unknown context", base[0], base[1] + 3,
                       base_unknown + 1);
      end
    end
  endtask

  // The first beat of context 0 right behind a one-beat packet of the
  // context, with a context reset that the pool shows from the second cycle
  // after the access phase of CMD.RESET. The one beat is dropped for TLAST
  // inside a row or discarded for its tag. A first beat after TLAST is
  // judged in the cycle after it is accepted, so it is discarded and counted
  // only with the access phase before its acceptance (specification 5.6).
  task automatic first_beat_reset(bit unknown_tag, int offset);
    occ_cfg_t cfg;
    beat_t beats[$];
    int next_entry;
    int base0;
    int base1;
    int base_unknown;
    int counted;
    bit discarded;
    string label;
    label = $sformatf("reset access phase %0d cycles from the first beat behind a one-beat drop",
                      offset);
    if (unknown_tag) label = {label, " for the tag"};
    base0 = discards_ctx[0];
    base1 = discards_ctx[1];
    base_unknown = discards_unknown;
    counted = 0;

    if (unknown_tag) begin
      one_beat_packet(beats, 8'h7f, 0, 0, 0);
      send_raw(beats);
      counted++;
    end else begin
      push_desc(8'h70, LRA_139, 2, 0, 1, 400);
      cfg = cfg_of(8'h70, LRA_139, 2, 0, 1, 400);
      one_beat_packet(beats, 8'h70, 0, 0, 0);
      send_matched(cfg, beats, ST_OK);
    end
    push_desc(8'h71, LRA_139, 2, 0, 1, 400);
    next_entry = entry_of(0, 8'h71);
    cfg = cfg_of(8'h71, LRA_139, 2, 0, 1, 400);
    beats.delete();
    make_packet(beats, cfg);
    ignore_writes = 1;
    send_raw(beats);

    // Accepted in cycle t and judged in t + 1, reset seen from t + offset + 2
    do @(posedge clk); while (!(tvalid && tready && tuser.tag == 8'h71));
    repeat (offset + 1) @(posedge clk);
    @(negedge clk);
    discarded = (1 >= offset + 2);
    ctx_resetting[0] = 1'b1;
    // An advance already on its way to the pool wins
    for (int e = 0; e < QueueDepth; e++) begin
      if (live[e] && entry_cfg[e].ctx == context_t'(0)
          && !(data_adv && data_adv_entry == entry_t'(e))) begin
        waiting[e] = 1'b0;
      end
    end
    if (discarded) begin
      counted++;
    end else begin
      aborted[next_entry] = 1'b1;
      expect_only(8'h71, ST_ABORTED);
    end

    wait (stream_q.size() == 0);
    repeat (20) @(posedge clk);
    ctx_resetting[0] = 1'b0;
    if (discarded) live[next_entry] = 1'b0;
    check_discards(label, base0 + counted, base1, base_unknown);
    expect_discards += counted;
    drain(label);
    ignore_writes = 0;
    write_q.delete();
  endtask

  task automatic scenario_first_beat_reset();
    for (int unknown_tag = 0; unknown_tag < 2; unknown_tag++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        first_beat_reset(unknown_tag != 0, offset);
      end
    end
  endtask

  task automatic scenario_reset();
    occ_cfg_t cfg;
    beat_t beats[$];

    // Reset in mid-packet
    good_occasion(8'ha0, LRA_839, 2, 1, 2);
    wait (stream_q.size() < 400);
    @(negedge clk);
    reset_all();
    ignore_writes = 1;
    repeat (3) @(posedge clk);

    // A beat is offered in the first cycle after reset
    push_desc(8'ha1, LRA_139, 2, 1, 1, 400);
    cfg = cfg_of(8'ha1, LRA_139, 2, 1, 1, 400);
    make_packet(beats, cfg);
    @(negedge clk);
    rst_n = 1'b1;
    ignore_writes = 0;
    send_matched(cfg, beats, ST_OK);
    tvalid = 1'b1;
    tdata = beats[0].data;
    tuser.stream = beats[0].stream;
    tuser.symbol = beats[0].symbol;
    tuser.exponent = beats[0].exponent;
    tuser.tag = beats[0].tag;
    tuser.ctx = beats[0].ctx;
    tlast = beats[0].last;
    drain("reset");
  endtask

  // --------------------------------------------------------------------------
  // Main sequence
  // --------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "tb_lnt_ingress";
    end
    cycle = 0;
    beats_sent = 0;
    results_seen = 0;
    writes_seen = 0;
    ignore_writes = 0;
    hold_halves = 0;
    random_ready = 1;
    gap_percent = 20;
    first_beat_stalls = 0;
    packet_stalls = 0;
    stale_release = 0;
    stale_half = 0;
    saturated_seen = 0;
    renorm_seen = 0;
    guard_shift_seen = 0;
    guard_exp_seen = 0;
    any_order = 0;
    abort_pairs_seen = 0;
    reset_all();
    hold_results = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);

    if ($test$plusargs("held_first_beat")) begin
      scenario_held_first_beat();
      $display("PASS %s", test_name);
      $finish;
    end

    if ($test$plusargs("abort_while_open")) begin
      random_ready = 0;
      scenario_abort_while_open();
      scenario_abort_behind_packet();
      $display("PASS %s", test_name);
      $finish;
    end

    if ($test$plusargs("timeout_gaps")) begin
      gap_percent = 0;
      scenario_timeout_gaps();
      $display("PASS %s", test_name);
      $finish;
    end

    if ($test$plusargs("timeout_first_beat")) begin
      gap_percent = 0;
      scenario_timeout_first_beat();
      $display("PASS %s", test_name);
      $finish;
    end

    if ($test$plusargs("first_beat_reset")) begin
      gap_percent = 0;
      scenario_first_beat_reset();
      $display("PASS %s", test_name);
      $finish;
    end

    if ($test$plusargs("missing_stream")) begin
      gap_percent = 0;
      scenario_missing_stream();
      $display("PASS %s", test_name);
      $finish;
    end

    if ($test$plusargs("one_beat_drop")) begin
      scenario_one_beat_drop();
      gap_percent = 30;
      scenario_one_beat_drop();
      $display("PASS %s", test_name);
      $finish;
    end

    scenario_formats();
    scenario_sources();
    gap_percent   = 0;
    packet_stalls = 0;
    scenario_formats();
    scenario_sources();
    if (packet_stalls != 0) $fatal(1, "%0d stalls inside packets at full rate", packet_stalls);
    gap_percent = 30;
    scenario_malformed();
    scenario_timeout();
    scenario_tags();
    scenario_abort();
    scenario_contexts();
    scenario_abort_two();
    scenario_halves();
    scenario_stale();
    scenario_one_beat_drop();
    scenario_reset();
    gap_percent = 5;
    scenario_malformed();

    if (saturated_seen < 10 || renorm_seen < 100) begin
      $fatal(1, "weak coverage: %0d saturated and %0d renormalized beats", saturated_seen,
             renorm_seen);
    end
    if (guard_shift_seen < 100 || guard_exp_seen < 4) begin
      $fatal(1,
             "weak coverage: %0d beats shifted by a guard part, %0d stream exponents set by guards",
             guard_shift_seen, guard_exp_seen);
    end
    $display("beats %0d writes %0d results %0d discards checked", beats_sent, writes_seen,
             results_seen);
    $display("%0d beats shifted by a guard part, %0d stream exponents set by guard words",
             guard_shift_seen, guard_exp_seen);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
