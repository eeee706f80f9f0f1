// ============================================================================
// tb_lnt_chol.sv : Cholesky engine unit testbench
// ============================================================================

module tb_lnt_chol;

  import lnt_prach_pkg::*;

  parameter int unsigned NumStreams = 16;

  localparam int unsigned MaxEntries = 136;
  localparam int unsigned Watchdog = 2_000_000;
  localparam int unsigned FlushLimit = 64;

  // --------------------------------------------------------------------------
  // Device under test
  // --------------------------------------------------------------------------
  logic           clk;
  logic           rst_n;
  logic           start;
  occ_ctx_t       ctx;
  logic           flush;
  logic           busy;
  logic           done;
  logic           rdd_valid;
  logic           rdd_ready;
  rdd_entry_t     rdd;
  logic           factor_valid;
  logic           factor_ready;
  factor_entry_t  factor;
  factor_status_t status;
  logic           pivot_fail;

  lnt_chol #(
      .NumStreams(NumStreams)
  ) dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .start_i       (start),
      .ctx_i         (ctx),
      .flush_i       (flush),
      .busy_o        (busy),
      .done_o        (done),
      .rdd_valid_i   (rdd_valid),
      .rdd_ready_o   (rdd_ready),
      .rdd_i         (rdd),
      .factor_valid_o(factor_valid),
      .factor_ready_i(factor_ready),
      .factor_o      (factor),
      .status_o      (status),
      .pivot_fail_o  (pivot_fail)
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
    if (cycle > longint'(Watchdog)) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  // --------------------------------------------------------------------------
  // Case storage
  // --------------------------------------------------------------------------
  int         fd;
  int         out_fd;
  int         num_cases;
  int         case_id;
  int         log2n;
  int         retry_load;
  int         bypass;
  int         load;
  int         num_rdd;
  rdd_entry_t rdd_list           [MaxEntries];
  int         exp_retry;
  int         exp_fallback;
  int         exp_fails;
  int         exp_rdd_exp;
  int         num_factor;
  int         exp_factor         [MaxEntries] [7];
  int         fail_count;
  longint     last_rdd_cycle;
  longint     first_factor_cycle;
  int         ready_percent;
  int         valid_percent;

  function automatic void read_int(output int value);
    int code;
    code = $fscanf(fd, "%d", value);
    if (code != 1) begin
      $fatal(1, "case file truncated");
    end
  endfunction

  task automatic load_case();
    int value[6];
    read_int(case_id);
    read_int(log2n);
    read_int(retry_load);
    read_int(bypass);
    read_int(load);
    read_int(num_rdd);
    for (int e = 0; e < num_rdd; e++) begin
      for (int f = 0; f < 6; f++) begin
        read_int(value[f]);
      end
      rdd_list[e].row      = StreamW'(value[0]);
      rdd_list[e].col      = StreamW'(value[1]);
      rdd_list[e].last     = value[2][0];
      rdd_list[e].exponent = RddExpW'(value[3]);
      rdd_list[e].value.re = RddW'(value[4]);
      rdd_list[e].value.im = RddW'(value[5]);
    end
    read_int(exp_retry);
    read_int(exp_fallback);
    read_int(exp_fails);
    read_int(exp_rdd_exp);
    read_int(num_factor);
    for (int e = 0; e < num_factor; e++) begin
      for (int f = 0; f < 7; f++) begin
        read_int(exp_factor[e][f]);
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Stimulus and checks
  // --------------------------------------------------------------------------
  task automatic start_case();
    ctx = '0;
    ctx.cfg.streams_log2 = 3'(log2n);
    ctx.cfg.load = LoadW'(load);
    ctx.cfg.retry_load = LoadW'(retry_load);
    ctx.cfg.irc_bypass = bypass[0];
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    ctx   = '0;
  endtask

  task automatic drive_rdd(input int count);
    int   e;
    logic accepted;
    e = 0;
    @(posedge clk);
    #0.1;
    rdd_valid = 1'b0;
    while (e < count) begin
      if (!rdd_valid) begin
        rdd_valid = ($urandom_range(99) < valid_percent);
      end
      rdd = rdd_valid ? rdd_list[e] : '0;
      @(negedge clk);
      accepted = rdd_valid && rdd_ready;
      @(posedge clk);
      #0.1;
      if (accepted) begin
        last_rdd_cycle = cycle;
        e++;
        rdd_valid = 1'b0;
      end
    end
    rdd_valid = 1'b0;
    rdd = '0;
  endtask

  task automatic collect_factor();
    int e;
    e = 0;
    @(posedge clk);
    #0.1;
    while (e < num_factor) begin
      factor_ready = ($urandom_range(99) < ready_percent);
      @(negedge clk);
      if (factor_valid && factor_ready) begin
        if (e == 0) begin
          first_factor_cycle = cycle;
          if (status.retry !== exp_retry[0] || status.fallback !== exp_fallback[0] ||
              status.rdd_exp !== RddExpW'(exp_rdd_exp)) begin
            $fatal(1, "case %0d status retry %0b fallback %0b exp %0d, expected %0d %0d %0d",
                   case_id, status.retry, status.fallback, status.rdd_exp, exp_retry, exp_fallback,
                   exp_rdd_exp);
          end
        end
        if (factor.diag !== exp_factor[e][0][0] || factor.row !== StreamW'(exp_factor[e][1]) ||
            factor.col !== StreamW'(exp_factor[e][2]) || factor.last !== exp_factor[e][3][0] ||
            factor.exponent !== FactorExpW'(exp_factor[e][4]) ||
            factor.value.re !== RddW'(exp_factor[e][5]) ||
            factor.value.im !== RddW'(exp_factor[e][6])) begin
          $fatal(
              1,
              "case %0d entry %0d: got diag %0b (%0d,%0d) last %0b exp %0d value %0d %0d, expected %0d (%0d,%0d) %0d %0d %0d %0d",
              case_id, e, factor.diag, factor.row, factor.col, factor.last, factor.exponent,
              factor.value.re, factor.value.im, exp_factor[e][0], exp_factor[e][1],
              exp_factor[e][2], exp_factor[e][3], exp_factor[e][4], exp_factor[e][5],
              exp_factor[e][6]);
        end
        $fdisplay(out_fd, "%0d %0d %0d %0d %0d %0d", factor.diag, factor.row, factor.col,
                  factor.exponent, $unsigned(factor.value.re), $unsigned(factor.value.im));
        e++;
      end
      @(posedge clk);
      #0.1;
    end
    factor_ready = 1'b0;
  endtask

  task automatic wait_done();
    int waited;
    waited = 0;
    while (!done) begin
      @(posedge clk);
      #0.1;
      waited++;
      if (waited > 4) begin
        $fatal(1, "case %0d: done_o missing after the last entry", case_id);
      end
    end
    @(posedge clk);
    #0.1;
    if (busy) begin
      $fatal(1, "case %0d: busy_o still high after done_o", case_id);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && pivot_fail) begin
      fail_count <= fail_count + 1;
    end
  end

  // Flush in the middle of the factorization, then check the unit is idle and silent
  task automatic flush_case();
    int waited;
    start_case();
    drive_rdd(num_rdd);
    repeat (40) @(posedge clk);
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
        $fatal(1, "flush: busy_o still high after %0d cycles", FlushLimit);
      end
    end
    repeat (200) begin
      @(posedge clk);
      #0.1;
      if (factor_valid || rdd_ready) begin
        $fatal(1, "flush: unit active after flush");
      end
    end
  endtask

  function automatic string test_name();
    return $sformatf("lnt_chol_n%0d", NumStreams);
  endfunction

  initial begin
    string case_path;
    string out_path;
    int rejected;
    if (!$value$plusargs("cases=%s", case_path)) begin
      $fatal(1, "missing +cases=");
    end
    if (!$value$plusargs("out=%s", out_path)) begin
      $fatal(1, "missing +out=");
    end
    fd = $fopen(case_path, "r");
    out_fd = $fopen(out_path, "w");
    if (fd == 0 || out_fd == 0) begin
      $fatal(1, "cannot open case or output file");
    end
    rst_n = 1'b0;
    start = 1'b0;
    flush = 1'b0;
    ctx = '0;
    rdd_valid = 1'b0;
    rdd = '0;
    factor_ready = 1'b0;
    fail_count = 0;
    repeat (5) @(posedge clk);
    #0.1;
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    read_int(num_cases);
    for (int c = 0; c < num_cases; c++) begin
      load_case();
      last_rdd_cycle = 0;

      // the first case is also run once with a flush in the middle
      if (c == 0) begin
        valid_percent = 100;
        flush_case();
        last_rdd_cycle = 0;
      end

      valid_percent = (c % 3 == 0) ? 100 : 60;
      ready_percent = (c % 3 == 0) ? 100 : 50 + 10 * (c % 4);
      fail_count = 0;
      start_case();
      // the stream is consumed in bypass too, so the covariance exponent is still reported
      fork
        drive_rdd(num_rdd);
        collect_factor();
      join
      wait_done();
      if (fail_count != exp_fails) begin
        $fatal(1, "case %0d: %0d failed attempts, expected %0d", case_id, fail_count, exp_fails);
      end
      $fdisplay(out_fd, "case %0d cycles %0d attempts %0d", case_id,
                first_factor_cycle - last_rdd_cycle, exp_fails + 1 - exp_fallback);
      $display(
          "case %0d n=%0d attempts=%0d retry=%0d fallback=%0d cycles from last Rdd to first factor entry: %0d",
          case_id, 1 << log2n, (bypass != 0) ? 0 : exp_retry + 1, exp_retry, exp_fallback,
          first_factor_cycle - last_rdd_cycle);
    end
    $fclose(out_fd);
    $display("PASS %s", test_name());
    $finish;
  end

endmodule
