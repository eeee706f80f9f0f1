// ============================================================================
// tb_lnt_cov.sv : covariance accumulator unit testbench
// ============================================================================

module tb_lnt_cov;

  import lnt_prach_pkg::*;

  parameter int unsigned NumStreams = 16;

  localparam int unsigned MaxEntries = 136;
  localparam longint Watchdog = 3_000_000;
  localparam int unsigned FlushLimit = 64;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic       clk;
  logic       rst_n;
  logic       start;
  occ_ctx_t   ctx;
  logic       flush;
  logic       busy;
  logic       done;
  buf_req_t   buf_req   [NumStreams];
  buf_word_t  buf_rdata [NumStreams];
  logic       rdd_valid;
  logic       rdd_ready;
  rdd_entry_t rdd;

  lnt_cov #(
      .NumStreams(NumStreams)
  ) dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .start_i    (start),
      .ctx_i      (ctx),
      .flush_i    (flush),
      .busy_o     (busy),
      .done_o     (done),
      .buf_req_o  (buf_req),
      .buf_rdata_i(buf_rdata),
      .rdd_valid_o(rdd_valid),
      .rdd_ready_i(rdd_ready),
      .rdd_o      (rdd)
  );

  // --------------------------------------------------------------------------
  // Clock, cycle counter and watchdog
  // --------------------------------------------------------------------------
  longint cycle = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  // --------------------------------------------------------------------------
  // Bank model
  // --------------------------------------------------------------------------
  // One cycle read latency, data held until the next read of that bank
  buf_word_t bank_mem[NumStreams][BankDepth];
  int        reads;

  always @(posedge clk) begin
    for (int b = 0; b < NumStreams; b++) begin
      if (buf_req[b].en) begin
        if (buf_req[b].we) begin
          $fatal(1, "bank %0d written by the covariance reader", b);
        end
        if (buf_req[b].addr >= BankAddrW'(BankDepth)) begin
          $fatal(1, "bank %0d address %0d out of range", b, buf_req[b].addr);
        end
        buf_rdata[b] <= bank_mem[b][buf_req[b].addr];
        reads <= reads + 1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Case storage
  // --------------------------------------------------------------------------
  int fd;
  int num_cases;
  int case_id;
  int log2n;
  int lra;
  int kbar;
  int symbols;
  int load;
  int ready_percent;
  int flush_at;
  int cov_src;
  int stream_exp[16];
  int exp_exponent;
  int num_entries;
  int expected[MaxEntries][4];

  function automatic void read_int(output int value);
    int code;
    code = $fscanf(fd, "%d", value);
    if (code != 1) begin
      $fatal(1, "case file truncated");
    end
  endfunction

  task automatic load_case();
    int words;
    int bank;
    int addr;
    int value;
    buf_word_t word;
    read_int(case_id);
    read_int(log2n);
    read_int(lra);
    read_int(kbar);
    read_int(symbols);
    read_int(load);
    read_int(ready_percent);
    read_int(flush_at);
    read_int(cov_src);
    for (int a = 0; a < 16; a++) begin
      read_int(stream_exp[a]);
    end

    // guard and unused words hold noise, so any leak shows up in the sums
    for (int b = 0; b < NumStreams; b++) begin
      for (int w = 0; w < BankDepth; w++) begin
        bank_mem[b][w] = {$urandom(), $urandom(), $urandom(), $urandom()};
      end
    end
    read_int(words);
    for (int w = 0; w < words; w++) begin
      read_int(bank);
      read_int(addr);
      word = '0;
      read_int(value);
      word.exponent = WordExpW'(value);
      for (int j = 0; j < SamplesPerBeat; j++) begin
        read_int(value);
        word.sample[j].i = MantW'(value);
        read_int(value);
        word.sample[j].q = MantW'(value);
      end
      bank_mem[bank][addr] = word;
    end
    read_int(exp_exponent);
    read_int(num_entries);
    for (int e = 0; e < num_entries; e++) begin
      for (int f = 0; f < 4; f++) begin
        read_int(expected[e][f]);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus and checks
  // --------------------------------------------------------------------------
  task automatic start_case();
    ctx = '0;
    ctx.cfg.streams_log2 = 3'(log2n);
    ctx.cfg.lra = (lra != 0) ? LRA_839 : LRA_139;
    ctx.cfg.kbar = KbarW'(kbar);
    ctx.cfg.symbols = SymbolW'(symbols);
    ctx.cfg.load = LoadW'(load);
    ctx.cfg.cov_src = (cov_src != 0) ? COV_FREE : COV_SEQUENCE;
    for (int a = 0; a < 16; a++) begin
      ctx.stream_exp[a] = WordExpW'(stream_exp[a]);
    end
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    ctx   = '0;
  endtask

  task automatic collect(output longint first_cycle);
    int e;
    int got_re;
    int got_im;
    e = 0;
    first_cycle = 0;
    @(posedge clk);
    #0.1;
    while (e < num_entries) begin
      rdd_ready = ($urandom_range(99) < ready_percent);
      @(negedge clk);
      if (rdd_valid && first_cycle == 0) begin
        first_cycle = cycle;
      end
      if (rdd_valid && rdd_ready) begin
        got_re = int'(rdd.value.re);
        got_im = int'(rdd.value.im);
        if (rdd.row !== StreamW'(expected[e][0]) || rdd.col !== StreamW'(expected[e][1]) ||
            rdd.value.re !== RddW'(expected[e][2]) || rdd.value.im !== RddW'(expected[e][3]) ||
            rdd.exponent !== RddExpW'(exp_exponent) || rdd.last !== (e == num_entries - 1)) begin
          $fatal(
              1,
              "case %0d entry %0d: got (%0d,%0d) %0d %0d exp %0d last %0b, expected (%0d,%0d) %0d %0d exp %0d",
              case_id, e, rdd.row, rdd.col, got_re, got_im, rdd.exponent, rdd.last, expected[e][0],
              expected[e][1], expected[e][2], expected[e][3], exp_exponent);
        end
        e++;
      end
      @(posedge clk);
      #0.1;
    end
    rdd_ready = 1'b0;
  endtask

  task automatic wait_done();
    int waited;
    waited = 0;
    while (!done) begin
      @(posedge clk);
      #0.1;
      waited++;
      if (waited > 8) begin
        $fatal(1, "case %0d: done_o missing after the last entry", case_id);
      end
    end
    @(posedge clk);
    #0.1;
    if (busy || rdd_valid) begin
      $fatal(1, "case %0d: still busy after done_o", case_id);
    end
  endtask

  task automatic flush_run();
    int waited;
    start_case();
    repeat (flush_at) @(posedge clk);
    #0.1;
    flush = 1'b1;
    @(posedge clk);
    #0.1;
    flush  = 1'b0;
    waited = 0;
    while (busy) begin
      @(posedge clk);
      #0.1;
      waited++;
      if (waited > FlushLimit) begin
        $fatal(1, "case %0d: busy_o still high %0d cycles after flush", case_id, FlushLimit);
      end
    end
    repeat (100) begin
      @(posedge clk);
      #0.1;
      if (rdd_valid) begin
        $fatal(1, "case %0d: output after flush", case_id);
      end
    end
  endtask

  initial begin
    string  case_path;
    longint start_cycle;
    longint first_cycle;
    string  source_name;
    if (!$value$plusargs("cases=%s", case_path)) begin
      $fatal(1, "missing +cases=");
    end
    fd = $fopen(case_path, "r");
    if (fd == 0) begin
      $fatal(1, "cannot open %s", case_path);
    end
    rst_n = 1'b0;
    start = 1'b0;
    flush = 1'b0;
    ctx = '0;
    rdd_ready = 1'b0;
    reads = 0;
    for (int b = 0; b < NumStreams; b++) begin
      buf_rdata[b] = '0;
    end
    repeat (5) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    read_int(num_cases);
    for (int c = 0; c < num_cases; c++) begin
      load_case();
      if (flush_at > 0) begin
        flush_run();
      end
      reads = 0;
      start_cycle = cycle;
      start_case();
      collect(first_cycle);
      wait_done();
      source_name = (cov_src != 0) ? "free" : "sequence";
      $display(
          "case %0d: %s source, %0d streams, LRA %0d, kbar %0d, %0d symbols: %0d cycles to first entry, %0d to done, %0d read cycles",
          case_id, source_name, 1 << log2n, (lra != 0) ? 839 : 139, kbar, symbols,
          first_cycle - start_cycle, cycle - start_cycle, reads);
    end
    $display("PASS lnt_cov_n%0d", NumStreams);
    $finish;
  end

endmodule
