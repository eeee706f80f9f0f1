// ============================================================================
// tb_lnt_rpt.sv : report writer testbench with AXI4 memory model
// ============================================================================

module tb_lnt_rpt;

  import lnt_prach_pkg::*;

  localparam int unsigned AddrW = 40;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam logic [AddrW-1:0] UnmappedBase = 40'hF0_0000_0000;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [RecordW-1:0] rec_t;

  typedef struct {
    int unsigned len;
    int unsigned status;
  } report_t;

  typedef struct {
    addr_t       addr;
    int unsigned beats;
  } burst_t;

  typedef struct {
    logic [1:0]  resp;
    int unsigned delay;
  } resp_t;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  logic busy;
  logic rec_valid;
  logic rec_ready;
  record_t rec;
  logic ring_enable;
  addr_t ring_base;
  logic [RingIdxW-1:0] ring_size;
  logic [RingIdxW-1:0] ring_cons;
  logic ring_reload;
  logic resume;
  logic [RingIdxW-1:0] ring_prod;
  logic ring_full;
  logic halted;
  logic bus_error;
  logic report_done;
  occ_status_e report_status;
  logic [AxiIdW-1:0] awid;
  addr_t awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic awvalid;
  logic awready;
  logic [AxiDataW-1:0] wdata;
  logic [AxiStrbW-1:0] wstrb;
  logic wlast;
  logic wvalid;
  logic wready;
  logic [AxiIdW-1:0] bid;
  logic [1:0] bresp;
  logic bvalid;
  logic bready;

  initial clk = 1'b0;
  always #1 clk = !clk;

  lnt_rpt #(
      .AxiAddrW(AddrW)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .busy_o         (busy),
      .rec_valid_i    (rec_valid),
      .rec_ready_o    (rec_ready),
      .rec_i          (rec),
      .ring_enable_i  (ring_enable),
      .ring_base_i    (ring_base),
      .ring_size_i    (ring_size),
      .ring_cons_i    (ring_cons),
      .ring_reload_i  (ring_reload),
      .resume_i       (resume),
      .ring_prod_o    (ring_prod),
      .ring_full_o    (ring_full),
      .halted_o       (halted),
      .bus_error_o    (bus_error),
      .report_done_o  (report_done),
      .report_status_o(report_status),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready)
  );

  // --------------------------------------------------------------------------
  // Shared testbench state
  // --------------------------------------------------------------------------

  int unsigned cycle;
  int unsigned aw_stall;
  int unsigned w_stall;
  int unsigned b_stall;
  int unsigned src_gap;
  bit consumer_hold;
  int unsigned consumer_rate;
  int unsigned burst_count;
  int unsigned error_burst;
  logic [1:0] error_resp;
  int unsigned errors_seen;
  int unsigned bus_error_pulses;
  int unsigned reports_done;
  int unsigned max_outstanding;
  int unsigned outstanding;
  int unsigned full_cycles;
  int unsigned page_splits;
  int unsigned ring_wraps;
  int unsigned model_prod;
  bit check_prod;
  bit cons_reset;
  int unsigned consumer_pause;
  bit slow_consumer;
  bit b_hold;
  int unsigned issue_errors;
  int unsigned aw_after_error;
  bit error_seen;
  bit debug;

  rec_t src_q[$];
  bit src_last_q[$];
  rec_t expect_q[$];
  report_t report_q[$];
  logic [RecordW-1:0] mem[logic [AddrW-5:0]];

  function automatic int unsigned ring_index(addr_t addr);
    return int'((addr - ring_base) >> 4);
  endfunction

  function automatic int unsigned mod_size(longint value);
    longint size = longint'(ring_size);
    value = value % size;
    if (value < 0) value += size;
    return int'(value);
  endfunction

  task automatic fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    $fatal(1, "tb_lnt_rpt failed");
  endtask

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog expired");
    if (ring_full) full_cycles <= full_cycles + 1;
  end

  // --------------------------------------------------------------------------
  // Report source
  // --------------------------------------------------------------------------

  task automatic make_report(int unsigned len);
    rec_t header;
    report_t report;
    report.len = len;
    report.status = (len == 1) ? $urandom_range(9) : 0;
    header = {$urandom, $urandom, $urandom, $urandom};
    header[3:0] = 4'(REC_HEADER);
    header[7:4] = 4'(report.status);
    header[38:32] = 7'(len - 1);
    src_q.push_back(header);
    src_last_q.push_back(len == 1);
    expect_q.push_back(header);
    for (int unsigned r = 1; r < len; r++) begin
      rec_t detection = {$urandom, $urandom, $urandom, $urandom};
      detection[3:0] = 4'(REC_DETECTION);
      src_q.push_back(detection);
      src_last_q.push_back(r == len - 1);
      expect_q.push_back(detection);
    end
    report_q.push_back(report);
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
      rec <= '0;
    end else if (!rec_valid || rec_ready) begin
      if (rec_valid) begin
        void'(src_q.pop_front());
        void'(src_last_q.pop_front());
      end
      if (src_q.size() != 0 && $urandom_range(99) >= src_gap) begin
        rec_valid <= 1'b1;
        rec.data  <= src_q[0];
        rec.last  <= src_last_q[0];
      end else begin
        rec_valid <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // AXI4 memory model
  // --------------------------------------------------------------------------

  burst_t aw_q[$];
  logic [AxiDataW:0] w_q[$];
  resp_t b_q[$];
  int unsigned beat_index;
  int unsigned b_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready <= 1'b0;
      bvalid <= 1'b0;
      bresp <= '0;
      bid <= '0;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      beat_index = 0;
      b_wait = 0;
      outstanding = 0;
    end else begin
      // Address channel
      if (awvalid && awready) begin
        automatic burst_t burst;
        automatic longint span;
        burst.addr  = awaddr;
        burst.beats = int'(awlen) + 1;
        if (awsize != 3'd4 || awburst != 2'b01 || awcache != 4'b0011 || awid != '0 ||
            awprot != '0) begin
          fail("address channel attributes");
        end
        if (awlen > 8'd15) fail("burst longer than 16 beats");
        if ((awaddr & 40'hFFF) + 40'(burst.beats * 16) > 40'h1000) fail("burst crosses 4 KB");
        if (awaddr[3:0] != '0) fail("unaligned burst");
        span = longint'(awaddr) - longint'(ring_base);
        if (span < 0 || span + burst.beats * 16 > longint'(ring_size) * 16) begin
          fail($sformatf("burst %h outside the ring", awaddr));
        end
        if (ring_index(awaddr) + burst.beats == ring_size) ring_wraps++;
        if (((awaddr + 40'(burst.beats * 16)) & 40'hFFF) == 0 && ring_index(
                awaddr
            ) + burst.beats != ring_size) begin
          page_splits++;
        end
        aw_q.push_back(burst);
        if (debug)
          $display("[%0d] AW %h idx %0d beats %0d", cycle, awaddr, ring_index(awaddr), burst.beats);
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      awready <= $urandom_range(99) >= aw_stall;

      // Data channel
      if (wvalid && wready) begin
        if (wstrb != '1) fail("partial write strobes");
        w_q.push_back({wlast, wdata});
      end
      wready <= $urandom_range(99) >= w_stall;

      // Write beats into memory once the address is known
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        automatic burst_t burst = aw_q[0];
        automatic logic [AxiDataW:0] beat = w_q.pop_front();
        automatic addr_t addr = burst.addr + 40'(beat_index * 16);
        automatic bit last = beat_index == burst.beats - 1;
        automatic bit error = (burst_count == error_burst) || (burst.addr >= UnmappedBase);
        automatic int unsigned offset = mod_size(longint'(ring_index(addr)) - model_prod);
        automatic int unsigned room = mod_size(longint'(ring_cons) - model_prod - 1);
        if (beat[AxiDataW] != last) fail("WLAST on the wrong beat");
        if (offset >= room) fail($sformatf("record written into unconsumed space at %0d", offset));
        if (!error) mem[addr[AddrW-1:4]] = beat[AxiDataW-1:0];
        beat_index++;
        if (last) begin
          automatic resp_t response;
          response.resp = (burst.addr >= UnmappedBase) ? 2'b11 :
              (burst_count == error_burst) ? error_resp : 2'b00;
          response.delay = $urandom_range(3);
          b_q.push_back(response);
          void'(aw_q.pop_front());
          beat_index = 0;
          burst_count++;
        end
      end

      // Response channel
      if (bvalid && bready) begin
        if (bresp != 2'b00) errors_seen++;
        outstanding--;
        bvalid <= 1'b0;
      end
      if (!bvalid || bready) begin
        if (!b_hold && b_q.size() != 0 && b_wait >= b_q[0].delay && $urandom_range(
                99
            ) >= b_stall) begin
          automatic resp_t response = b_q.pop_front();
          bvalid <= 1'b1;
          bresp  <= response.resp;
          b_wait = 0;
        end else begin
          bvalid <= 1'b0;
          b_wait++;
        end
      end
    end
  end

  // Error responses that arrive while the writer still issues bursts of the
  // same report, and addresses accepted after an error
  always @(posedge clk) begin
    if (rst_n && bvalid && bready && bresp != 2'b00) begin
      error_seen = 1'b1;
      if (dut.state_q == dut.S_ISSUE) issue_errors++;
    end
    if (rst_n && awvalid && awready && error_seen) aw_after_error++;
  end

  // --------------------------------------------------------------------------
  // Consumer and commit checks
  // --------------------------------------------------------------------------

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_prod <= 1'b0;
    end else begin
      if (check_prod && ring_prod != RingIdxW'(model_prod)) begin
        fail($sformatf("producer index %0d, expected %0d", ring_prod, model_prod));
      end
      check_prod <= 1'b0;
      if (report_done) begin
        automatic report_t report;
        if (report_q.size() == 0) fail("report done without a report");
        report = report_q.pop_front();
        if (report_status != occ_status_e'(report.status)) fail("report status");
        model_prod = mod_size(longint'(model_prod) + report.len);
        check_prod <= 1'b1;
        reports_done++;
        if (debug)
          $display(
              "[%0d] commit len %0d prod %0d cons %0d", cycle, report.len, model_prod, ring_cons
          );
      end
      if (bus_error) bus_error_pulses++;
      if (debug && (bus_error || resume || ring_reload || cons_reset)) begin
        $display("[%0d] bus_error %0d resume %0d reload %0d cons_reset %0d prod %0d cons %0d",
                 cycle, bus_error, resume, ring_reload, cons_reset, ring_prod, ring_cons);
      end
    end
  end

  // The consumer reads every committed record and compares it with the
  // expected record stream, which checks order and addresses together.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_cons <= '0;
      consumer_pause = 0;
    end else if (cons_reset) begin
      ring_cons <= '0;
      consumer_pause = 0;
    end else if (consumer_pause != 0) begin
      consumer_pause--;
    end else if (!consumer_hold && ring_cons != ring_prod && $urandom_range(
            99
        ) < consumer_rate) begin
      automatic addr_t addr = ring_base + 40'(ring_cons) * 16;
      if (!mem.exists(addr[AddrW-1:4])) fail($sformatf("record %0d never written", ring_cons));
      if (expect_q.size() == 0) fail("more records than expected");
      if (mem[addr[AddrW-1:4]] != expect_q[0]) begin
        fail($sformatf("record %0d is %h, expected %h", ring_cons, mem[addr[AddrW-1:4]], expect_q[0]
             ));
      end
      void'(expect_q.pop_front());
      mem.delete(addr[AddrW-1:4]);
      ring_cons <= RingIdxW'(mod_size(longint'(ring_cons) + 1));
      // Pauses let the writer see a settled consumer index
      if (slow_consumer) consumer_pause = 300;
      else if ($urandom_range(3) == 0) consumer_pause = $urandom_range(40, 5);
    end
  end

  // --------------------------------------------------------------------------
  // Sequences
  // --------------------------------------------------------------------------

  task automatic configure(addr_t base, int unsigned size);
    bit hold = consumer_hold;
    consumer_hold = 1'b1;
    ring_enable <= 1'b0;
    cons_reset = 1'b1;
    @(posedge clk);
    cons_reset = 1'b0;
    ring_base <= base;
    ring_size <= RingIdxW'(size);
    @(posedge clk);
    ring_enable <= 1'b1;
    ring_reload <= 1'b1;
    model_prod = 0;
    @(posedge clk);
    ring_reload <= 1'b0;
    @(posedge clk);
    consumer_hold = hold;
  endtask

  task automatic wait_drained();
    int unsigned limit = cycle + 400_000;
    while (src_q.size() != 0 || report_q.size() != 0 || expect_q.size() != 0 || busy) begin
      @(posedge clk);
      if (cycle > limit) fail("drain timed out");
    end
  endtask

  task automatic random_reports(int unsigned count, int unsigned max_len);
    for (int unsigned n = 0; n < count; n++) begin
      make_report($urandom_range(max_len, 1));
    end
  endtask

  task automatic set_stalls(int unsigned aw, int unsigned w, int unsigned b, int unsigned gap);
    aw_stall = aw;
    w_stall  = w;
    b_stall  = b;
    src_gap  = gap;
  endtask

  task automatic error_case(logic [1:0] resp, bit relocate, addr_t new_base, int unsigned new_size);
    int unsigned errors_before = bus_error_pulses;
    int unsigned done_before = reports_done;
    int unsigned prod_before;
    wait_drained();
    prod_before = model_prod;
    error_resp  = resp;
    error_burst = burst_count + 2;
    make_report(65);
    make_report(20);
    while (!halted) @(posedge clk);
    if (bus_error_pulses != errors_before + 1) fail("one bus error pulse expected");
    if (ring_prod != RingIdxW'(prod_before)) fail("producer index moved on an error");
    if (reports_done != done_before) fail("report committed despite an error");
    repeat (20) @(posedge clk);
    if (!halted || outstanding != 0) fail("halt with responses outstanding");
    error_burst = '1;
    if (relocate) begin
      // Host drains the old ring, then moves it while halted
      consumer_hold = 1'b1;
      @(posedge clk);
      ring_base   <= new_base;
      ring_size   <= RingIdxW'(new_size);
      ring_reload <= 1'b1;
      @(posedge clk);
      ring_reload <= 1'b0;
      repeat (3) @(posedge clk);
      if (ring_prod != RingIdxW'(prod_before)) fail("producer index reloaded before resume");
      mem.delete();
      cons_reset = 1'b1;
      @(posedge clk);
      cons_reset = 1'b0;
      model_prod = 0;
    end
    resume <= 1'b1;
    @(posedge clk);
    resume <= 1'b0;
    @(posedge clk);
    consumer_hold = 1'b0;
    wait_drained();
  endtask

  // Four bursts of a long report are outstanding and the fifth waits for a
  // response, which is an error. The writer then issues nothing more, drains
  // and halts, and the resume writes the whole report again.
  task automatic error_while_issuing();
    int unsigned done_before;
    wait_drained();
    configure(40'h00_0002_0000, 500);
    set_stalls(0, 0, 0, 0);
    done_before = reports_done;
    b_hold = 1'b1;
    error_resp = 2'b10;
    error_burst = burst_count;
    error_seen = 1'b0;
    aw_after_error = 0;
    make_report(65);
    while (!(outstanding == 4 && dut.state_q == dut.S_ISSUE)) @(posedge clk);
    repeat (10) @(posedge clk);
    if (outstanding != 4 || dut.state_q != dut.S_ISSUE) fail("fifth burst did not wait");
    b_hold = 1'b0;
    while (!halted) @(posedge clk);
    if (issue_errors == 0) fail("error response did not meet the issuing writer");
    if (aw_after_error != 0) fail("address issued after an error response");
    if (outstanding != 0) fail("halt with responses outstanding");
    if (reports_done != done_before || ring_prod != '0) fail("report committed despite an error");
    error_burst = '1;
    resume <= 1'b1;
    @(posedge clk);
    resume <= 1'b0;
    wait_drained();
    if (reports_done != done_before + 1) fail("report lost after the resume");
    $display("error while issuing: %0d error responses met the issuing writer", issue_errors);
  endtask

  string test_name;

  initial begin
    cycle = 0;
    debug = $test$plusargs("debug");
    rst_n = 1'b0;
    ring_enable = 1'b0;
    ring_base = '0;
    ring_size = '0;
    ring_reload = 1'b0;
    resume = 1'b0;
    consumer_hold = 1'b0;
    cons_reset = 1'b0;
    slow_consumer = 1'b0;
    b_hold = 1'b0;
    issue_errors = 0;
    error_seen = 1'b0;
    aw_after_error = 0;
    consumer_rate = 60;
    error_burst = '1;
    error_resp = 2'b10;
    burst_count = 0;
    set_stalls(30, 30, 30, 30);
    repeat (5) @(posedge clk);
    if (rec_ready || awvalid || wvalid || bready) fail("handshake outputs active in reset");
    rst_n <= 1'b1;
    @(posedge clk);

    // Ring of 66 records straddling a 4 KB page
    configure(40'h12_0000_0E00, 66);
    random_reports(60, 65);
    wait_drained();
    $display("ring66: %0d reports, %0d wraps, %0d page splits, %0d full cycles", reports_done,
             ring_wraps, page_splits, full_cycles);
    if (ring_wraps == 0 || page_splits == 0) fail("ring66 missed the wrap or page cases");

    // Ring of 1000 records with heavy stalls and a consumer that stops
    configure(40'h00_FFFF_F400, 1000);
    set_stalls(60, 50, 60, 10);
    consumer_hold = 1'b1;
    random_reports(40, 65);
    while (!ring_full) @(posedge clk);
    repeat (200) @(posedge clk);
    if (!ring_full) fail("ring full not held");
    // One record at a time, so that the writer sees every room value settled
    slow_consumer = 1'b1;
    consumer_hold = 1'b0;
    repeat (9000) @(posedge clk);
    slow_consumer = 1'b0;
    consumer_rate = 90;
    wait_drained();
    $display("ring1000: %0d reports, %0d full cycles, %0d outstanding at most", reports_done,
             full_cycles, max_outstanding);

    // Fast slave to reach four outstanding bursts
    set_stalls(0, 0, 80, 0);
    random_reports(30, 65);
    wait_drained();
    if (max_outstanding != 4) fail($sformatf("at most %0d bursts outstanding", max_outstanding));

    // Many short reports queue up behind a slow response channel
    set_stalls(0, 0, 95, 0);
    random_reports(40, 3);
    while (!(dut.report_valid && !dut.report_space)) @(posedge clk);
    wait_drained();

    // SLVERR, resume in place
    set_stalls(20, 20, 20, 10);
    error_case(2'b10, 1'b0, '0, 0);
    random_reports(5, 65);
    wait_drained();

    // DECERR on a chosen burst, relocate and resume
    error_case(2'b11, 1'b1, 40'h34_5678_9000, 500);
    random_reports(10, 65);
    wait_drained();

    error_while_issuing();
    set_stalls(20, 20, 20, 10);

    // Ring placed in an unmapped region, then moved back
    configure(UnmappedBase + 40'h100, 200);
    make_report(30);
    while (!halted) @(posedge clk);
    consumer_hold = 1'b1;
    ring_base   <= 40'h00_0000_0FF0;
    ring_size   <= 20'd300;
    ring_reload <= 1'b1;
    @(posedge clk);
    ring_reload <= 1'b0;
    mem.delete();
    cons_reset = 1'b1;
    @(posedge clk);
    cons_reset = 1'b0;
    model_prod = 0;
    resume <= 1'b1;
    @(posedge clk);
    resume <= 1'b0;
    @(posedge clk);
    consumer_hold = 1'b0;
    wait_drained();
    if (errors_seen < 3) fail("error responses missing");

    // Reset in the middle of a burst, memory model reset as well
    set_stalls(50, 50, 50, 0);
    random_reports(10, 65);
    while (!(wvalid && outstanding >= 2)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    src_q.delete();
    src_last_q.delete();
    expect_q.delete();
    report_q.delete();
    mem.delete();
    ring_enable <= 1'b0;
    repeat (2) @(posedge clk);
    if (rec_ready || awvalid || wvalid || bready) fail("handshake outputs active in reset");
    rst_n <= 1'b1;
    @(posedge clk);
    if (ring_prod != '0 || halted || busy) fail("state after reset");
    configure(40'h00_0001_0000, 66);
    set_stalls(30, 30, 30, 20);
    random_reports(20, 65);
    wait_drained();

    $display("%0d reports, %0d bus errors, %0d cycles", reports_done, bus_error_pulses, cycle);
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "tb_lnt_rpt";
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
