// ============================================================================
// tb_lnt_white.sv : combiner and whitener testbench with a bank model
// ============================================================================

`include "lnt_assert.svh"

module tb_lnt_white #(
    parameter int unsigned NumStreams = 16
);

  import lnt_prach_pkg::*;

  // --------------------------------------------------------------------------
  // Case files and options
  // --------------------------------------------------------------------------
  localparam int unsigned MemWords = NumStreams * BankDepth;
  localparam int unsigned CfgWords = 12 + MaxStreams;
  localparam int unsigned MaxFactor = 136;
  localparam int unsigned MaxRexp = MaxGroups * MaxStreams;
  localparam int unsigned FlushLimit = 64;

  logic [WordW-1:0] init_mem[MemWords];
  logic [WordW-1:0] expect_mem[MemWords];
  logic [31:0] cfg_words[CfgWords];
  logic [$bits(factor_entry_t)-1:0] factor_words[MaxFactor];
  logic [7:0] expect_rexp[MaxRexp];

  string case_dir;
  string dump_file;
  string test_name;
  int stall_percent;
  int flush_at;
  int max_cycles;
  int seed;
  int wb_hold;

  // --------------------------------------------------------------------------
  // Clock, reset and cycle count
  // --------------------------------------------------------------------------
  logic clk_i;
  logic rst_ni;
  longint cycle;

  initial clk_i = 1'b0;
  always #1 clk_i = !clk_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > longint'(max_cycles)) begin
        $fatal(1, "watchdog: %0d cycles", cycle);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Units
  // --------------------------------------------------------------------------
  logic start;
  logic flush;
  occ_ctx_t ctx;
  factor_status_t factor_status;
  logic comb_busy;
  logic comb_done;
  logic white_busy;
  logic white_done;
  buf_req_t buf_req[NumStreams];
  buf_word_t buf_rdata[NumStreams];
  logic comb_beat_valid;
  logic comb_beat_ready;
  logic white_beat_valid;
  logic white_beat_ready;
  comb_meta_t beat_meta;
  iq15_t beat_data[NumStreams][SamplesPerBeat];
  logic white_wb_valid;
  logic white_wb_ready;
  logic comb_wb_valid;
  logic comb_wb_ready;
  buf_req_t wb_req[NumStreams];
  logic factor_valid;
  logic factor_ready;
  factor_entry_t factor;
  rexp_wr_t rexp_wr;
  wexp_t white_exp_max;
  logic white_sat;
  logic beat_gate;
  logic wb_gate;
  comb_meta_t comb_meta;
  iq15_t comb_data[NumStreams][SamplesPerBeat];
  buf_req_t white_wb_req[NumStreams];

  lnt_comb #(
      .NumStreams(NumStreams)
  ) u_comb (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .ctx_i       (ctx),
      .flush_i     (flush),
      .busy_o      (comb_busy),
      .done_o      (comb_done),
      .buf_req_o   (buf_req),
      .buf_rdata_i (buf_rdata),
      .beat_valid_o(comb_beat_valid),
      .beat_ready_i(comb_beat_ready),
      .beat_meta_o (comb_meta),
      .beat_data_o (comb_data),
      .wb_valid_i  (comb_wb_valid),
      .wb_ready_o  (comb_wb_ready),
      .wb_req_i    (wb_req)
  );

  lnt_white #(
      .NumStreams(NumStreams)
  ) u_white (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start),
      .ctx_i          (ctx),
      .flush_i        (flush),
      .busy_o         (white_busy),
      .done_o         (white_done),
      .factor_valid_i (factor_valid),
      .factor_ready_o (factor_ready),
      .factor_i       (factor),
      .factor_status_i(factor_status),
      .beat_valid_i   (white_beat_valid),
      .beat_ready_o   (white_beat_ready),
      .beat_meta_i    (beat_meta),
      .beat_data_i    (beat_data),
      .wb_valid_o     (white_wb_valid),
      .wb_ready_i     (white_wb_ready),
      .wb_req_o       (white_wb_req),
      .rexp_wr_o      (rexp_wr),
      .white_exp_max_o(white_exp_max),
      .white_sat_o    (white_sat)
  );

  // --------------------------------------------------------------------------
  // Register slices with random stalls on both links
  // --------------------------------------------------------------------------
  logic beat_full_q;
  logic wb_full_q;
  logic wb_hold_active;
  int   wb_hold_count;
  int   wb_stalls;

  always_ff @(posedge clk_i) begin
    beat_gate <= ($urandom_range(99) >= stall_percent);
    wb_gate   <= ($urandom_range(99) >= stall_percent);
  end

  assign comb_beat_ready  = beat_gate && (!beat_full_q || white_beat_ready);
  assign white_beat_valid = beat_full_q;
  assign white_wb_ready   = wb_gate && !wb_hold_active && (!wb_full_q || comb_wb_ready);
  assign comb_wb_valid    = wb_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_full_q <= 1'b0;
      wb_full_q   <= 1'b0;
    end else if (flush) begin
      beat_full_q <= 1'b0;
      wb_full_q   <= 1'b0;
    end else begin
      if (comb_beat_valid && comb_beat_ready) begin
        beat_full_q <= 1'b1;
        beat_meta   <= comb_meta;
        beat_data   <= comb_data;
      end else if (white_beat_ready) begin
        beat_full_q <= 1'b0;
      end
      if (white_wb_valid && white_wb_ready) begin
        wb_full_q <= 1'b1;
        wb_req    <= white_wb_req;
      end else if (comb_wb_ready) begin
        wb_full_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Directed write-back stall
  // --------------------------------------------------------------------------
  // The first wb_hold cycles with a write-back pending are refused
  assign wb_hold_active = white_wb_valid && (wb_hold_count < wb_hold);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_hold_count <= 0;
      wb_stalls     <= 0;
    end else begin
      if (wb_hold_active) begin
        wb_hold_count <= wb_hold_count + 1;
      end
      if (white_wb_valid && !white_wb_ready) begin
        wb_stalls <= wb_stalls + 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Bank model
  // --------------------------------------------------------------------------
  logic [WordW-1:0] mem[MemWords];
  logic mem_load;

  always_ff @(posedge clk_i) begin
    if (mem_load) begin
      mem <= init_mem;
    end else begin
      for (int bank = 0; bank < NumStreams; bank++) begin
        if (buf_req[bank].en) begin
          if (buf_req[bank].we) begin
            mem[bank*BankDepth+int'(buf_req[bank].addr)] <= buf_req[bank].wdata;
          end else begin
            buf_rdata[bank] <= mem[bank*BankDepth+int'(buf_req[bank].addr)];
          end
        end
      end
    end
  end

  for (genvar bank = 0; bank < NumStreams; bank++) begin : gen_bank
    `LNT_ASSERT_CLK(BankAddr_A, buf_req[bank].en |-> int'(buf_req[bank].addr) < BankDepth, clk_i,
                    rst_ni)
  end

  // --------------------------------------------------------------------------
  // Row exponent monitor
  // --------------------------------------------------------------------------
  int rexp_seen [MaxRexp];
  int rexp_rows;

  always_ff @(posedge clk_i) begin
    if (mem_load) begin
      for (int row = 0; row < MaxRexp; row++) begin
        rexp_seen[row] <= 0;
      end
    end else if (rst_ni && rexp_wr.we && !flush) begin
      if (int'(rexp_wr.row) >= rexp_rows) begin
        $fatal(1, "row exponent for row %0d outside %0d rows", rexp_wr.row, rexp_rows);
      end
      if (rexp_seen[rexp_wr.row] != 0) begin
        $fatal(1, "row exponent for row %0d written twice", rexp_wr.row);
      end
      if (rexp_wr.exponent != wexp_t'(expect_rexp[rexp_wr.row])) begin
        $fatal(1, "row %0d exponent %0d, expected %0d", rexp_wr.row, rexp_wr.exponent,
               expect_rexp[rexp_wr.row]);
      end
      rexp_seen[rexp_wr.row] <= 1;
    end
  end

  // --------------------------------------------------------------------------
  // Factor driver
  // --------------------------------------------------------------------------
  int   factor_count;
  int   factor_index;
  logic factor_run;
  logic factor_restart;

  assign factor = factor_entry_t'(factor_words[factor_index]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      factor_index <= 0;
      factor_run   <= 1'b0;
      factor_valid <= 1'b0;
    end else if (factor_restart) begin
      factor_index <= 0;
      factor_run   <= 1'b1;
      factor_valid <= 1'b0;
    end else if (flush) begin
      factor_run   <= 1'b0;
      factor_valid <= 1'b0;
    end else if (factor_run) begin
      if (factor_valid && factor_ready) begin
        factor_index <= factor_index + 1;
        factor_valid <= (factor_index + 1 < factor_count) && ($urandom_range(99) >= stall_percent);
        if (factor_index + 1 == factor_count) begin
          factor_run <= 1'b0;
        end
      end else if (!factor_valid) begin
        factor_valid <= ($urandom_range(99) >= stall_percent);
      end
    end else begin
      factor_valid <= 1'b0;
    end
  end

  `LNT_ASSERT_CLK(FactorStable_A,
                  factor_valid && !factor_ready |=> factor_valid && $stable(factor), clk_i, rst_ni)

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  task automatic load_case();
    $readmemh({case_dir, "/cfg.hex"}, cfg_words);
    $readmemh({case_dir, "/mem.hex"}, init_mem);
    $readmemh({case_dir, "/expmem.hex"}, expect_mem);
    $readmemh({case_dir, "/factor.hex"}, factor_words);
    $readmemh({case_dir, "/rexp.hex"}, expect_rexp);
    ctx = '0;
    ctx.cfg.streams_log2 = 3'(cfg_words[0]);
    ctx.cfg.symbols = SymbolW'(cfg_words[1]);
    ctx.cfg.ncoh = SymbolW'(cfg_words[2]);
    ctx.cfg.groups = SymbolW'(cfg_words[3]);
    ctx.cfg.lra = lra_e'(cfg_words[4][0]);
    ctx.cfg.kbar = KbarW'(cfg_words[5]);
    ctx.cfg.irc_bypass = cfg_words[6][0];
    for (int stream = 0; stream < MaxStreams; stream++) begin
      ctx.stream_exp[stream] = WordExpW'(cfg_words[12+stream]);
    end
    factor_status = '0;
    factor_status.fallback = cfg_words[7][0];
    factor_count = int'(cfg_words[8]);
    rexp_rows = int'(cfg_words[11]);
  endtask

  task automatic run_occasion(input int flush_after, output longint cycles);
    longint start_cycle;
    int settle;
    mem_load <= 1'b1;
    @(posedge clk_i);
    mem_load <= 1'b0;
    @(posedge clk_i);
    start <= 1'b1;
    factor_restart <= 1'b1;
    start_cycle = cycle;
    @(posedge clk_i);
    start <= 1'b0;
    factor_restart <= 1'b0;
    if (flush_after > 0) begin
      repeat (flush_after) @(posedge clk_i);
      flush <= 1'b1;
      @(posedge clk_i);
      flush <= 1'b0;
      settle = 0;
      while (comb_busy || white_busy) begin
        @(posedge clk_i);
        settle++;
        if (comb_beat_valid || white_wb_valid || rexp_wr.we) begin
          $fatal(1, "output valid after flush");
        end
        if (settle > FlushLimit) begin
          $fatal(1, "flush not finished within %0d cycles", FlushLimit);
        end
      end
      $display("flush settled in %0d cycles", settle);
      cycles = 0;
      return;
    end
    fork
      begin
        while (!white_done) @(posedge clk_i);
        cycles = cycle - start_cycle;
      end
      begin
        while (!comb_done) @(posedge clk_i);
      end
    join
    @(posedge clk_i);
    if (white_busy || comb_busy) begin
      $fatal(1, "busy after done");
    end
  endtask

  task automatic check_results();
    int errors;
    errors = 0;
    for (int word = 0; word < MemWords; word++) begin
      if (mem[word] !== expect_mem[word]) begin
        if (errors < 10) begin
          $display("bank %0d addr %0d: got %032h expected %032h", word / BankDepth,
                   word % BankDepth, mem[word], expect_mem[word]);
        end
        errors++;
      end
    end
    for (int row = 0; row < rexp_rows; row++) begin
      if (rexp_seen[row] == 0) begin
        $display("row exponent %0d never written", row);
        errors++;
      end
    end
    if (white_exp_max != wexp_t'(cfg_words[9])) begin
      $display("largest exponent %0d expected %0d", white_exp_max, cfg_words[9]);
      errors++;
    end
    if (white_sat != cfg_words[10][0]) begin
      $display("saturation flag %0d expected %0d", white_sat, cfg_words[10][0]);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "%0d mismatches", errors);
    end
  endtask

  initial begin
    longint cycles;
    if (!$value$plusargs("case=%s", case_dir)) begin
      $fatal(1, "+case=<dir> missing");
    end
    if (!$value$plusargs("name=%s", test_name)) test_name = case_dir;
    if (!$value$plusargs("stall=%d", stall_percent)) stall_percent = 0;
    if (!$value$plusargs("flush_at=%d", flush_at)) flush_at = 0;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("wb_hold=%d", wb_hold)) wb_hold = 0;
    void'($urandom(seed));
    rst_ni = 1'b0;
    start = 1'b0;
    flush = 1'b0;
    mem_load = 1'b0;
    factor_restart = 1'b0;
    load_case();
    repeat (3) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    if (flush_at > 0) begin
      run_occasion(flush_at, cycles);
    end
    run_occasion(0, cycles);
    check_results();
    if (wb_stalls < wb_hold) begin
      $fatal(1, "%0d write-back stall cycles, %0d requested", wb_stalls, wb_hold);
    end
    $display("write-back stall cycles %0d", wb_stalls);
    $display("cycles %0d", cycles);
    if ($value$plusargs("dump=%s", dump_file)) begin
      $writememh(dump_file, mem);
    end
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
