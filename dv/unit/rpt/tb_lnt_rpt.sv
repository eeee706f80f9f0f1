// ============================================================================
// tb_lnt_rpt.sv : report writer testbench with AXI4 memory model
// ============================================================================

module tb_lnt_rpt;

  import lnt_prach_pkg::*;

  localparam int unsigned AddrW = 40;
  localparam int unsigned Contexts = 4;
  localparam int unsigned WatchdogCycles = 3_000_000;
  localparam int unsigned WindowCycles = 40;
  localparam int unsigned RoomCycles = 30;
  localparam logic [AddrW-1:0] UnmappedBase = 40'hF0_0000_0000;

  typedef logic [AddrW-1:0] addr_t;
  typedef logic [RecordW-1:0] rec_t;

  typedef struct {
    int unsigned ctx;
    int unsigned entry;
    int unsigned len;
    int unsigned status;
    rec_t        records[$];
  } report_t;

  typedef struct {
    addr_t       addr;
    int unsigned beats;
    int unsigned ring;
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
  store_rec_t rec;
  ring_cfg_t ring_cfg[Contexts];
  addr_t ring_base[Contexts];
  ring_state_t ring_state[Contexts];
  logic [Contexts-1:0] resetting;
  logic [Contexts-1:0] reset_pulse;
  logic [Contexts-1:0] reset_view;
  logic [Contexts-1:0] quiet;
  logic commit;
  entry_t commit_entry;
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
      .AxiAddrW   (AddrW),
      .NumContexts(Contexts)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .busy_o         (busy),
      .rec_valid_i    (rec_valid),
      .rec_ready_o    (rec_ready),
      .rec_i          (rec),
      .ring_cfg_i     (ring_cfg),
      .ring_base_i    (ring_base),
      .ring_state_o   (ring_state),
      .ctx_resetting_i(resetting),
      .ctx_reset_i    (reset_pulse),
      .ctx_quiet_o    (quiet),
      .commit_o       (commit),
      .commit_entry_o (commit_entry),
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

  // The register file pulses the reset in the cycle after the access phase,
  // and the queue side holds it from the cycle after that. The register view
  // counts the context as resetting from the pulse.
  assign reset_view = resetting | reset_pulse;

  // --------------------------------------------------------------------------
  // Shared testbench state
  // --------------------------------------------------------------------------

  int unsigned cycle;
  int unsigned aw_stall;
  int unsigned w_stall;
  int unsigned b_stall;
  int unsigned src_gap;
  bit w_hold;
  bit b_hold;
  int unsigned burst_count;
  int unsigned error_burst;
  logic [1:0] error_resp;
  int unsigned errors_seen;
  int unsigned outstanding;
  int unsigned outstanding_of[Contexts];
  int unsigned resp_ring_q[$];
  bit done_q[Contexts];
  int unsigned max_outstanding;
  int unsigned page_splits;
  int unsigned ring_wraps;
  int unsigned reports_done;
  int unsigned commits_of[Contexts];
  int unsigned bus_errors_of[Contexts];
  int unsigned full_cycles_of[Contexts];
  int unsigned model_prod[Contexts];
  bit consumer_hold[Contexts];
  bit cons_clear[Contexts];
  int unsigned consumer_rate;
  int unsigned resp_delay;
  bit strict_order;
  int unsigned order_checked;
  bit debug;
  bit prod_at_report;
  bit aw_after_w;
  bit w_after_aw;
  bit consumer_steady;

  // Events of a context in the cycle of its reset pulse, or the cycle before
  int unsigned edge_addresses;
  int unsigned edge_beats;
  int unsigned edge_responses;
  int unsigned edge_errors;
  int unsigned edge_errors_before;
  int unsigned edge_commits;
  int unsigned edge_commits_before;
  int unsigned edge_halts;
  int unsigned edge_halted_reloads;
  int unsigned edge_consumer_writes;
  int unsigned edge_full;
  logic [Contexts-1:0] error_resp_q;

  // Report source and the reports in flight
  report_t pending_q[$];
  store_rec_t src_q[$];
  bit entry_used[QueueDepth];
  report_t held[QueueDepth];
  int unsigned complete_q[$];
  int unsigned complete_of[Contexts][$];
  rec_t expect_of[Contexts][$];
  logic [RecordW-1:0] mem[logic [AddrW-5:0]];

  function automatic int unsigned ring_of(addr_t addr);
    for (int c = 0; c < Contexts; c++) begin
      if (addr >= ring_base[c] && addr < ring_base[c] + 40'(ring_cfg[c].size) * 16) return c;
    end
    return Contexts;
  endfunction

  function automatic int unsigned mod_size(int unsigned c, longint value);
    longint size = longint'(ring_cfg[c].size);
    value = value % size;
    if (value < 0) value += size;
    return int'(value);
  endfunction

  task automatic fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    $fatal(1, "tb_lnt_rpt failed");
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) fail("watchdog expired");
    for (int c = 0; c < Contexts; c++) begin
      if (ring_state[c].ring_full) full_cycles_of[c]++;
    end
  end

  // --------------------------------------------------------------------------
  // Report source
  // --------------------------------------------------------------------------

  // Records of a report enter the store as the detector sends them: the
  // detection records at index 1 to D, then the header at index 0
  task automatic make_report(int unsigned ctx, int unsigned len);
    report_t report;
    rec_t header;
    report.ctx = ctx;
    report.entry = QueueDepth;
    report.len = len;
    report.status = (len == 1) ? $urandom_range(9) : 0;
    header = {$urandom, $urandom, $urandom, $urandom};
    header[3:0] = 4'(REC_HEADER);
    header[7:4] = 4'(report.status);
    header[38:32] = 7'(len - 1);
    report.records.push_back(header);
    for (int unsigned r = 1; r < len; r++) begin
      rec_t detection = {$urandom, $urandom, $urandom, $urandom};
      detection[3:0] = 4'(REC_DETECTION);
      report.records.push_back(detection);
    end
    pending_q.push_back(report);
  endtask

  // A report takes a free entry when its first record is queued
  always @(posedge clk) begin
    if (rst_n && pending_q.size() != 0) begin
      for (int e = 0; e < QueueDepth; e++) begin
        if (!entry_used[e]) begin
          automatic report_t report = pending_q.pop_front();
          automatic store_rec_t record;
          report.entry = e;
          entry_used[e] = 1'b1;
          held[e] = report;
          for (int unsigned r = 1; r <= report.len; r++) begin
            record.entry = entry_t'(e);
            record.ctx   = context_t'(report.ctx);
            record.index = (r == report.len) ? '0 : PreambleW'(r);
            record.data  = report.records[r%report.len];
            record.last  = (r == report.len);
            src_q.push_back(record);
          end
          break;
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= 1'b0;
      rec <= '0;
    end else begin
      if (rec_valid && rec_ready) begin
        if (rec.last && !reset_view[rec.ctx]) begin
          complete_q.push_back(int'(rec.entry));
          complete_of[rec.ctx].push_back(int'(rec.entry));
          foreach (held[rec.entry].records[r])
          expect_of[rec.ctx].push_back(held[rec.entry].records[r]);
        end
        void'(src_q.pop_front());
      end
      if (src_q.size() != 0 && $urandom_range(99) >= src_gap) begin
        rec_valid <= 1'b1;
        rec <= src_q[0];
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
  logic awready_q;
  logic wready_q;
  logic w_ahead_q;
  int unsigned w_credit;

  // A memory may wait for the data of a burst before it takes the address,
  // so AWREADY is high only while WVALID is high or beats wait for their
  // address (w_ahead_q). It may also take data only for a burst whose
  // address it has (w_credit).
  assign awready = awready_q && (!aw_after_w || wvalid || w_ahead_q);
  assign wready  = wready_q && (!w_after_aw || w_credit != 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awready_q <= 1'b0;
      wready_q <= 1'b0;
      w_ahead_q <= 1'b0;
      w_credit <= 0;
      bvalid <= 1'b0;
      bresp <= '0;
      bid <= '0;
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      resp_ring_q.delete();
      error_resp_q <= '0;
      beat_index = 0;
      b_wait = 0;
      outstanding = 0;
      foreach (outstanding_of[c]) outstanding_of[c] = 0;
    end else begin
      // Address channel
      if (awvalid && awready) begin
        automatic burst_t burst;
        burst.addr  = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.ring  = ring_of(awaddr);
        if (awsize != 3'd4 || awburst != 2'b01 || awcache != 4'b0011 || awid != '0 ||
            awprot != '0) begin
          fail("address channel attributes");
        end
        if (awlen > 8'd15) fail("burst longer than 16 beats");
        if ((awaddr & 40'hFFF) + 40'(burst.beats * 16) > 40'h1000) fail("burst crosses 4 KB");
        if (awaddr[3:0] != '0) fail("unaligned burst");
        if (burst.ring == Contexts) fail($sformatf("burst %h outside every ring", awaddr));
        if (ring_of(awaddr + 40'(burst.beats * 16 - 16)) != burst.ring)
          fail("burst leaves its ring");
        if ((awaddr - ring_base[burst.ring]) / 16 + 40'(burst.beats) == 40'(ring_cfg[burst.ring].size))
          ring_wraps++;
        if (((awaddr + 40'(burst.beats * 16)) & 40'hFFF) == 0) page_splits++;
        aw_q.push_back(burst);
        resp_ring_q.push_back(burst.ring);
        outstanding_of[burst.ring]++;
        if (debug)
          $display("[%0d] AW %h ring %0d beats %0d", cycle, awaddr, burst.ring, burst.beats);
        outstanding++;
        if (outstanding > max_outstanding) max_outstanding = outstanding;
      end
      awready_q <= $urandom_range(99) >= aw_stall;
      w_credit  <= w_credit + int'(awvalid && awready) - int'(wvalid && wready && wlast);

      // Data channel
      if (wvalid && wready) begin
        if (wstrb != '1) fail("partial write strobes");
        w_q.push_back({wlast, wdata});
      end
      wready_q <= !w_hold && $urandom_range(99) >= w_stall;

      // Write beats into memory once the address is known
      while (aw_q.size() != 0 && w_q.size() != 0) begin
        automatic burst_t burst = aw_q[0];
        automatic logic [AxiDataW:0] beat = w_q.pop_front();
        automatic addr_t addr = burst.addr + 40'(beat_index * 16);
        automatic bit last = beat_index == burst.beats - 1;
        automatic bit error = (burst_count == error_burst) || (burst.addr >= UnmappedBase);
        automatic int unsigned ring = burst.ring;
        automatic
        int unsigned
        offset = mod_size(
            ring, longint'((addr - ring_base[ring]) / 16) - model_prod[ring]
        );
        automatic
        int unsigned
        room = mod_size(
            ring, longint'(ring_cfg[ring].cons) - model_prod[ring] - 1
        );
        if (beat[AxiDataW] != last) fail("WLAST on the wrong beat");
        if (!reset_view[ring] && offset >= room) begin
          fail($sformatf("record written into unconsumed space of ring %0d at %0d", ring, offset));
        end
        if (!error) mem[addr[AddrW-1:4]] = beat[AxiDataW-1:0];
        beat_index++;
        if (last) begin
          automatic resp_t response;
          response.resp = (burst.addr >= UnmappedBase) ? 2'b11 :
              (burst_count == error_burst) ? error_resp : 2'b00;
          response.delay = $urandom_range(resp_delay);
          b_q.push_back(response);
          void'(aw_q.pop_front());
          beat_index = 0;
          burst_count++;
        end
      end
      w_ahead_q <= w_q.size() != 0;

      // Response channel
      error_resp_q <= '0;
      if (bvalid && bready) begin
        automatic int unsigned ring = resp_ring_q.pop_front();
        if (bresp != 2'b00) errors_seen++;
        if (reset_pulse[ring]) begin
          edge_responses++;
          if (bresp != 2'b00) edge_errors++;
        end
        if (bresp != 2'b00) error_resp_q[ring] <= 1'b1;
        outstanding--;
        outstanding_of[ring]--;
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

  // No burst of a context starts, no report of it commits and its ring does
  // not report full from the cycle after the reset pulse on. An address
  // already waiting for AWREADY is allowed to complete.
  logic aw_wait_q;
  logic [Contexts-1:0] view_q;
  int unsigned drops_before_burst;
  int unsigned pulses_at_plan;
  int unsigned pulses_at_issue;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_wait_q <= 1'b0;
      view_q    <= '0;
    end else begin
      if (awvalid && !aw_wait_q && ring_of(awaddr) < Contexts && view_q[ring_of(awaddr)]) begin
        fail($sformatf("burst %h of resetting context %0d issued", awaddr, ring_of(awaddr)));
      end
      for (int c = 0; c < Contexts; c++) begin
        if (ring_state[c].report_done && view_q[c]) fail("commit of a resetting context");
        if (ring_state[c].bus_error && view_q[c]) fail("bus error set by a resetting context");
        if (ring_state[c].ring_full && view_q[c]) fail("ring full set by a resetting context");
      end
      aw_wait_q <= awvalid && !awready;
      view_q    <= reset_view;
      if (dut.drop_now && dut.state_q == dut.S_PLAN && dut.plan_index_q == '0) begin
        drops_before_burst++;
      end

      // Pulses that meet a later burst of the report in hand being planned
      // or decided
      if (reset_pulse != '0 && dut.state_q != dut.S_IDLE && reset_pulse[dut.sel_ctx_q] &&
          dut.plan_index_q != '0) begin
        if (dut.state_q == dut.S_PLAN) pulses_at_plan++;
        if (dut.state_q == dut.S_ISSUE) pulses_at_issue++;
      end
    end
  end

  // Writer events that meet the reset pulse of their context
  logic [Contexts-1:0] done_before_q;
  logic [Contexts-1:0] halted_before_q;
  logic [Contexts-1:0] reload_before_q;
  logic [RingIdxW-1:0] cons_before_q[Contexts];

  always @(posedge clk) begin
    if (!rst_n) begin
      done_before_q   <= '0;
      halted_before_q <= '0;
      reload_before_q <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        if (reset_pulse[c]) begin
          if (awvalid && awready && ring_of(awaddr) == c) edge_addresses++;
          if (wvalid && wready && outstanding_of[c] != 0) edge_beats++;
          if (error_resp_q[c]) edge_errors_before++;
          if (ring_state[c].report_done) edge_commits++;
          if (done_before_q[c]) edge_commits_before++;
          if (ring_state[c].halted && !halted_before_q[c]) edge_halts++;
          if (ring_state[c].halted && reload_before_q[c]) edge_halted_reloads++;
          if (ring_cfg[c].cons != cons_before_q[c]) edge_consumer_writes++;
          if (ring_state[c].ring_full) edge_full++;
        end
        done_before_q[c]   <= ring_state[c].report_done;
        halted_before_q[c] <= ring_state[c].halted;
        reload_before_q[c] <= ring_cfg[c].reload;
        cons_before_q[c]   <= ring_cfg[c].cons;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Commit checks
  // --------------------------------------------------------------------------

  // Reports of a context commit in the order they completed. While every
  // ring has room and none is halted, reports of all contexts commit in the
  // order they completed, which is the processing order.
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        if (ring_state[c].report_done) begin
          automatic int unsigned e = commit_entry;
          if (!commit) fail("report done without a commit");
          if (held[e].ctx != c) fail("commit on the ring of another context");
          if (complete_of[c].size() == 0 || complete_of[c][0] != e) begin
            fail($sformatf("context %0d committed entry %0d out of order", c, e));
          end
          void'(complete_of[c].pop_front());
          if (strict_order) begin
            if (complete_q.size() == 0 || complete_q[0] != e)
              fail($sformatf("entry %0d passed an older report", e));
            order_checked++;
          end
          foreach (complete_q[i]) begin
            if (complete_q[i] == e) begin
              complete_q.delete(i);
              break;
            end
          end
          if (ring_state[c].report_status != occ_status_e'(held[e].status)) fail("report status");
          model_prod[c] = mod_size(c, longint'(model_prod[c]) + held[e].len);
          // The host sees the new producer index in the cycle in which
          // IRQ_STATUS.REPORT is set, which is the cycle of report_done (5.3)
          if (prod_at_report && !reset_view[c] && ring_state[c].prod != RingIdxW'(model_prod[c]))
          begin
            fail($sformatf(
                 "producer %0d of ring %0d in the report cycle, expected %0d",
                 ring_state[c].prod,
                 c,
                 model_prod[c]
                 ));
          end
          entry_used[e] = 1'b0;
          commits_of[c]++;
          reports_done++;
          if (debug) $display("[%0d] commit ctx %0d entry %0d len %0d", cycle, c, e, held[e].len);
        end
        if (ring_state[c].bus_error) bus_errors_of[c]++;
      end
      if (commit && !(|{ring_state[0].report_done, ring_state[1].report_done,
                        ring_state[2].report_done, ring_state[3].report_done})) begin
        fail("commit without a report done");
      end
    end
  end

  // A complete report keeps its context busy while its ring is enabled, also
  // in the cycles between two reports of the context (4.2). The store takes
  // a few cycles to show a report as complete, so the check starts 4 cycles
  // after the last record was accepted.
  localparam int unsigned BusyLatency = 4;
  int unsigned complete_age[Contexts];

  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        if (complete_of[c].size() != 0 && ring_cfg[c].enable && !reset_view[c]) begin
          if (complete_age[c] >= BusyLatency && !ring_state[c].busy) begin
            fail($sformatf("context %0d not busy with a complete report", c));
          end
          complete_age[c] <= complete_age[c] + 1;
        end else begin
          complete_age[c] <= 0;
        end
      end
    end
  end

  // The producer index follows the model one cycle after a commit
  always @(posedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < Contexts; c++) begin
        done_q[c] <= ring_state[c].report_done;
        if (done_q[c] && !reset_view[c] && ring_state[c].prod != RingIdxW'(model_prod[c])) begin
          fail($sformatf(
               "producer %0d of ring %0d, expected %0d", ring_state[c].prod, c, model_prod[c]));
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Consumers
  // --------------------------------------------------------------------------

  // Each consumer reads every committed record of its ring and compares it
  // with the records coded for its context, which checks order and address
  for (genvar c = 0; c < Contexts; c++) begin : gen_consumer
    int unsigned pause;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ring_cfg[c].cons <= '0;
        pause = 0;
      end else if (reset_view[c] || cons_clear[c]) begin
        ring_cfg[c].cons <= '0;
      end else if (pause != 0) begin
        pause--;
      end else if (!consumer_hold[c] && ring_cfg[c].cons != ring_state[c].prod && $urandom_range(
              99
          ) < consumer_rate) begin
        automatic addr_t addr = ring_base[c] + 40'(ring_cfg[c].cons) * 16;
        if (!mem.exists(addr[AddrW-1:4]))
          fail($sformatf("ring %0d record %0d never written", c, ring_cfg[c].cons));
        if (expect_of[c].size() == 0) fail($sformatf("more records than expected in ring %0d", c));
        if (mem[addr[AddrW-1:4]] != expect_of[c][0]) begin
          fail($sformatf(
               "ring %0d record %0d is %h, expected %h",
               c,
               ring_cfg[c].cons,
               mem[addr[AddrW-1:4]],
               expect_of[c][0]
               ));
        end
        void'(expect_of[c].pop_front());
        mem.delete(addr[AddrW-1:4]);
        ring_cfg[c].cons <= RingIdxW'(mod_size(c, longint'(ring_cfg[c].cons) + 1));
        if (!consumer_steady && $urandom_range(3) == 0) pause = $urandom_range(40, 5);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Sequences
  // --------------------------------------------------------------------------

  task automatic configure(int unsigned c, addr_t base, int unsigned size);
    bit hold = consumer_hold[c];
    consumer_hold[c] = 1'b1;
    ring_cfg[c].enable <= 1'b0;
    cons_clear[c] = 1'b1;
    @(posedge clk);
    cons_clear[c] = 1'b0;
    ring_base[c] <= base;
    ring_cfg[c].size <= RingIdxW'(size);
    @(posedge clk);
    ring_cfg[c].enable <= 1'b1;
    ring_cfg[c].reload <= 1'b1;
    model_prod[c] = 0;
    @(posedge clk);
    ring_cfg[c].reload <= 1'b0;
    @(posedge clk);
    consumer_hold[c] = hold;
  endtask

  task automatic pulse_resume(int unsigned c);
    ring_cfg[c].resume <= 1'b1;
    @(posedge clk);
    ring_cfg[c].resume <= 1'b0;
    @(posedge clk);
  endtask

  function automatic bit drained();
    if (pending_q.size() != 0 || src_q.size() != 0 || complete_q.size() != 0 || busy) return 1'b0;
    for (int c = 0; c < Contexts; c++) begin
      if (expect_of[c].size() != 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_drained();
    int unsigned limit = cycle + 400_000;
    while (!drained()) begin
      @(posedge clk);
      if (cycle > limit) fail("drain timed out");
    end
  endtask

  task automatic set_stalls(int unsigned aw, int unsigned w, int unsigned b, int unsigned gap);
    aw_stall = aw;
    w_stall  = w;
    b_stall  = b;
    src_gap  = gap;
  endtask

  task automatic random_reports(int unsigned count, int unsigned max_len, int unsigned contexts);
    for (int unsigned n = 0; n < count; n++) begin
      make_report($urandom_range(contexts - 1), $urandom_range(max_len, 1));
    end
  endtask

  // Context reset of c as the register file and the queue side drive it: the
  // pulse with the ring disabled, then RESETTING until the writer is quiet
  task automatic context_reset(int unsigned c, int unsigned hold_cycles);
    int unsigned limit = cycle + 100_000;
    reset_pulse[c] <= 1'b1;
    ring_cfg[c].enable <= 1'b0;
    @(posedge clk);
    reset_pulse[c] <= 1'b0;
    resetting[c]   <= 1'b1;
    @(posedge clk);
    // A record of the resetting context is dropped by the store
    make_report(c, 3);
    repeat (hold_cycles) @(posedge clk);
    while (!quiet[c] || pending_q.size() != 0 || src_q.size() != 0) begin
      @(posedge clk);
      if (cycle > limit) fail("context reset never quiet");
    end
    if (outstanding_of[c] != 0) fail("quiet with a burst of the context outstanding");
    if (ring_state[c].prod != '0 || ring_state[c].halted || ring_state[c].busy) begin
      fail("ring state not cleared by the context reset");
    end
    // A relocation left pending would clear the index at the next resume
    if (dut.reload_pending_q[c]) fail("pending relocation kept by the context reset");
    // The queue side frees the entries of the context
    foreach (held[e]) begin
      if (entry_used[e] && held[e].ctx == c) entry_used[e] = 1'b0;
    end
    complete_of[c].delete();
    for (int i = complete_q.size() - 1; i >= 0; i--) begin
      if (held[complete_q[i]].ctx == c) complete_q.delete(i);
    end
    expect_of[c].delete();
    mem.delete();
    model_prod[c] = 0;
    resetting[c] <= 1'b0;
    @(posedge clk);
  endtask

  // Context 1 reset a given number of cycles after its ring is enabled with
  // one report of the given length complete in the store. With relocate set,
  // a halted ring is reloaded in the cycle before the reset pulse.
  task automatic reset_after_enable(int unsigned len, int unsigned offset, bit relocate = 1'b0);
    configure(1, 40'h00_0010_0000, 66);
    ring_cfg[1].enable <= 1'b0;
    make_report(1, len);
    while (complete_of[1].size() == 0) @(posedge clk);
    repeat (4) @(posedge clk);
    ring_cfg[1].enable <= 1'b1;
    repeat (offset) @(posedge clk);
    if (relocate && ring_state[1].halted) begin
      ring_cfg[1].reload <= 1'b1;
      @(posedge clk);
      ring_cfg[1].reload <= 1'b0;
    end
    context_reset(1, 4);
  endtask

  // Context reset pulse on every cycle of a window that starts at the enable
  // of a ring whose report waits in the store and spans the decisions of its
  // bursts
  task automatic reset_window();
    configure(0, 40'h00_0001_0000, 3000);
    set_stalls(0, 0, 0, 0);
    pulses_at_plan  = 0;
    pulses_at_issue = 0;
    for (int unsigned offset = 0; offset < WindowCycles; offset++) begin
      reset_after_enable(65, offset);
      make_report(0, 20);
      wait_drained();
    end
    if (pulses_at_plan == 0 || pulses_at_issue == 0) begin
      fail("no reset pulse met the planning and the decision of a later burst");
    end
    configure(1, 40'h00_0010_0000, 66);
    set_stalls(30, 30, 30, 20);
    random_reports(20, 65, 2);
    wait_drained();
    $display("reset window: %0d pulses at the planning and %0d at the decision of a later burst",
             pulses_at_plan, pulses_at_issue);
  endtask

  // Context reset pulse on every cycle from the ring enable of a waiting
  // report to past its commit, with OKAY responses and with a SLVERR on the
  // first burst, then on every cycle of the consumer reads that free room
  // for a report behind a full ring
  task automatic reset_edges();
    configure(0, 40'h00_0001_0000, 3000);
    set_stalls(0, 0, 0, 0);
    resp_delay = 0;
    error_resp = 2'b10;
    for (int unsigned kind = 0; kind < 2; kind++) begin
      for (int unsigned offset = 0; offset < WindowCycles; offset++) begin
        error_burst = (kind == 0) ? '1 : burst_count;
        reset_after_enable(20, offset, kind == 1);
        error_burst = '1;
        make_report(0, 5);
        wait_drained();
      end
    end

    consumer_rate   = 100;
    consumer_steady = 1'b1;
    for (int unsigned offset = 0; offset < RoomCycles; offset++) begin
      configure(1, 40'h00_0010_0000, 66);
      consumer_hold[1] = 1'b1;
      make_report(1, 40);
      make_report(1, 40);
      while (!ring_state[1].ring_full) @(posedge clk);
      consumer_hold[1] = 1'b0;
      repeat (offset) @(posedge clk);
      context_reset(1, 4);
      make_report(0, 5);
      wait_drained();
    end
    consumer_steady = 1'b0;
    consumer_rate   = 60;
    resp_delay      = 3;

    configure(1, 40'h00_0010_0000, 66);
    set_stalls(30, 30, 30, 20);
    random_reports(20, 65, 2);
    wait_drained();
    $display("reset edges: pulse with %0d addresses, %0d beats, %0d responses, %0d SLVERR,",
             edge_addresses, edge_beats, edge_responses, edge_errors);
    $display("  %0d commits, %0d first halted cycles, %0d consumer writes, %0d full rings;",
             edge_commits, edge_halts, edge_consumer_writes, edge_full);
    $display("  in the cycle before: %0d SLVERR, %0d commits, %0d reloads while halted",
             edge_errors_before, edge_commits_before, edge_halted_reloads);
    if (edge_addresses == 0 || edge_beats == 0 || edge_responses == 0 || edge_errors == 0 ||
        edge_commits == 0 || edge_halts == 0 || edge_consumer_writes == 0 || edge_full == 0 ||
        edge_errors_before == 0 || edge_commits_before == 0 || edge_halted_reloads == 0) begin
      fail("a writer event never met the reset pulse of its context");
    end
  endtask

  task automatic pass();
    string test_name;
    $display("%0d reports, %0d error responses, %0d cycles", reports_done, errors_seen, cycle);
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "tb_lnt_rpt";
    $display("PASS %s", test_name);
    $finish;
  endtask

  int unsigned seed;

  initial begin
    int unsigned count_before;
    int unsigned errors_before;
    int unsigned responses_before;
    cycle = 0;
    debug = $test$plusargs("debug");
    prod_at_report = $test$plusargs("prod_at_report");
    w_after_aw = $test$plusargs("w_after_aw");
    aw_after_w = w_after_aw || $test$plusargs("aw_after_w");
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_n = 1'b0;
    resetting = '0;
    reset_pulse = '0;
    for (int c = 0; c < Contexts; c++) begin
      ring_cfg[c].enable = 1'b0;
      ring_cfg[c].size = '0;
      ring_cfg[c].reload = 1'b0;
      ring_cfg[c].resume = 1'b0;
      ring_base[c] = '0;
      consumer_hold[c] = 1'b0;
      cons_clear[c] = 1'b0;
      model_prod[c] = 0;
    end
    w_hold = 1'b0;
    b_hold = 1'b0;
    consumer_rate = 60;
    resp_delay = 3;
    error_burst = '1;
    error_resp = 2'b10;
    burst_count = 0;
    strict_order = 1'b0;
    set_stalls(30, 30, 30, 30);
    repeat (5) @(posedge clk);
    if (rec_ready || awvalid || wvalid || bready) fail("handshake outputs active in reset");
    rst_n <= 1'b1;
    @(posedge clk);

    if ($test$plusargs("reset_window")) begin
      reset_window();
      pass();
    end

    if ($test$plusargs("reset_edges")) begin
      reset_edges();
      pass();
    end

    // One context, ring of 66 records across a 4 KB page
    configure(0, 40'h12_0000_0E00, 66);
    random_reports(60, 65, 1);
    wait_drained();
    $display("ring66: %0d reports, %0d wraps, %0d page splits, %0d full cycles", reports_done,
             ring_wraps, page_splits, full_cycles_of[0]);
    if (ring_wraps == 0 || page_splits == 0) fail("ring66 missed the wrap or page cases");

    // Four contexts with roomy rings commit in the processing order
    configure(0, 40'h00_0001_0000, 3000);
    configure(1, 40'h00_0010_0000, 3000);
    configure(2, 40'h00_0020_0F00, 500);
    configure(3, 40'h01_0000_0000, 3000);
    consumer_rate = 95;
    set_stalls(85, 10, 40, 0);
    strict_order = 1'b1;
    random_reports(120, 20, 4);
    wait_drained();
    strict_order = 1'b0;
    $display("order: %0d commits checked against the processing order", order_checked);
    if (order_checked < 100) fail("too few commits in the order check");

    // Fast slave to reach four outstanding bursts
    set_stalls(0, 0, 80, 0);
    random_reports(30, 65, 4);
    wait_drained();
    if (max_outstanding != 4) fail($sformatf("at most %0d bursts outstanding", max_outstanding));

    // The ring of context 1 is full and context 0 goes on
    configure(1, 40'h00_0030_0000, 66);
    set_stalls(20, 20, 20, 10);
    consumer_hold[1] = 1'b1;
    for (int n = 0; n < 4; n++) make_report(1, 30);
    while (!ring_state[1].ring_full) @(posedge clk);
    count_before = commits_of[0];
    for (int n = 0; n < 8; n++) make_report(0, $urandom_range(65, 1));
    while (commits_of[0] != count_before + 8) @(posedge clk);
    if (!ring_state[1].ring_full) fail("ring 1 no longer full");
    consumer_hold[1] = 1'b0;
    wait_drained();
    $display("ring full: context 0 wrote 8 reports past the full ring of context 1");

    // Context 1 halts on a SLVERR and context 0 goes on, then resume
    error_resp  = 2'b10;
    error_burst = burst_count;
    make_report(1, 40);
    make_report(1, 5);
    while (!ring_state[1].halted) @(posedge clk);
    if (bus_errors_of[1] != 1) fail("one bus error of context 1 expected");
    error_burst  = '1;
    count_before = commits_of[0];
    for (int n = 0; n < 6; n++) make_report(0, $urandom_range(65, 1));
    while (commits_of[0] != count_before + 6) @(posedge clk);
    if (!ring_state[1].halted || commits_of[1] == 0 && complete_of[1].size() != 2) begin
      fail("halted ring lost its reports");
    end
    if (!ring_state[1].busy) fail("halted context not busy");
    pulse_resume(1);
    wait_drained();
    $display("halt: context 0 wrote 6 reports while ring 1 was halted, resume wrote ring 1");

    // DECERR of a ring in an unmapped region, moved while halted
    configure(2, UnmappedBase + 40'h100, 200);
    make_report(2, 30);
    make_report(3, 10);
    while (!ring_state[2].halted) @(posedge clk);
    ring_base[2] <= 40'h00_0040_0FF0;
    ring_cfg[2].size <= 20'd300;
    ring_cfg[2].reload <= 1'b1;
    @(posedge clk);
    ring_cfg[2].reload <= 1'b0;
    repeat (3) @(posedge clk);
    mem.delete();
    model_prod[2] = 0;

    // The other rings go on while the moved ring waits for its resume
    count_before  = commits_of[0];
    for (int n = 0; n < 3; n++) make_report(0, $urandom_range(65, 1));
    for (int n = 0; n < 20000 && commits_of[0] != count_before + 3; n++) @(posedge clk);
    if (commits_of[0] != count_before + 3) fail("ring 0 stopped while ring 2 waited to resume");
    if (!ring_state[2].halted) fail("moved ring 2 left its halt without a resume");
    pulse_resume(2);
    wait_drained();
    if (ring_state[2].prod != RingIdxW'(30)) fail("relocated ring 2 producer index");

    // Context reset with reports waiting in the store behind a full ring
    consumer_hold[3] = 1'b1;
    configure(3, 40'h01_0000_0000, 66);
    for (int n = 0; n < 4; n++) make_report(3, 40);
    while (!ring_state[3].ring_full) @(posedge clk);
    context_reset(3, 10);
    consumer_hold[3] = 1'b0;
    configure(3, 40'h01_0000_0000, 66);
    random_reports(10, 65, 4);
    wait_drained();
    $display("reset in store: context 3 dropped its waiting reports");

    // Context reset with bursts issued under a stalled WREADY
    set_stalls(0, 0, 0, 0);
    count_before = commits_of[0];
    w_hold = 1'b1;
    make_report(1, 65);
    make_report(0, 12);
    while (outstanding < 2) @(posedge clk);
    fork
      context_reset(1, 40);
      begin
        repeat (30) @(posedge clk);
        if (quiet[1]) fail("quiet before the issued bursts completed");
        w_hold = 1'b0;
      end
    join
    configure(1, 40'h00_0010_0000, 3000);
    wait_drained();
    if (commits_of[0] != count_before + 1) fail("context 0 report lost by the reset of context 1");
    $display("reset with bursts: issued bursts of context 1 completed silently");

    // Context reset with a SLVERR among the collected responses. Ring 0 is
    // left as it was and keeps working afterwards.
    set_stalls(0, 0, 0, 0);
    count_before = ring_state[0].prod;
    errors_before = bus_errors_of[2];
    b_hold = 1'b1;
    error_resp = 2'b10;
    error_burst = burst_count + 1;
    make_report(2, 65);
    while (outstanding < 3) @(posedge clk);
    responses_before = errors_seen;
    fork
      context_reset(2, 20);
      begin
        repeat (10) @(posedge clk);
        b_hold = 1'b0;
      end
    join
    error_burst = '1;
    if (errors_seen != responses_before + 1) fail("no SLVERR among the collected responses");
    if (bus_errors_of[2] != errors_before || ring_state[2].halted)
      fail("SLVERR of a resetting context set status");
    if (ring_state[0].prod != RingIdxW'(count_before) || ring_state[0].halted)
      fail("ring 0 touched");
    configure(2, 40'h00_0020_0F00, 500);
    random_reports(20, 65, 4);
    wait_drained();
    $display("reset with SLVERR: no status, ring 0 unchanged");

    // Reset in the middle of a burst
    set_stalls(50, 50, 50, 0);
    random_reports(10, 65, 4);
    while (!(wvalid && outstanding >= 2)) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    pending_q.delete();
    src_q.delete();
    complete_q.delete();
    for (int c = 0; c < Contexts; c++) begin
      complete_of[c].delete();
      expect_of[c].delete();
      ring_cfg[c].enable <= 1'b0;
    end
    foreach (entry_used[e]) entry_used[e] = 1'b0;
    mem.delete();
    repeat (2) @(posedge clk);
    if (rec_ready || awvalid || wvalid || bready) fail("handshake outputs active in reset");
    rst_n <= 1'b1;
    @(posedge clk);
    for (int c = 0; c < Contexts; c++) begin
      if (ring_state[c].prod != '0 || ring_state[c].halted) fail("state after reset");
    end
    if (busy) fail("busy after reset");
    configure(0, 40'h00_0001_0000, 66);
    configure(1, 40'h00_0010_0000, 66);
    set_stalls(30, 30, 30, 20);
    random_reports(20, 65, 2);
    wait_drained();

    // Context reset in the cycles around the pick of a report of the
    // context, before and after its first burst
    set_stalls(0, 0, 0, 0);
    drops_before_burst = 0;
    for (int unsigned offset = 0; offset < 8; offset++) begin
      reset_after_enable(40, offset);
    end
    if (drops_before_burst == 0) fail("no context reset between the pick and the first burst");
    configure(1, 40'h00_0010_0000, 66);
    set_stalls(30, 30, 30, 20);
    random_reports(20, 65, 2);
    wait_drained();
    $display("reset at the pick: %0d resets met a picked report before its first burst",
             drops_before_burst);

    pass();
  end

endmodule
