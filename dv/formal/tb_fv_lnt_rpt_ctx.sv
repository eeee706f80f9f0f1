// ============================================================================
// tb_fv_lnt_rpt_ctx.sv : random stimulus for the two-context writer harness
// ============================================================================

module tb_fv_lnt_rpt_ctx
  import lnt_prach_pkg::*;
#(
    parameter int unsigned AxiAddrW = 28,
    parameter int unsigned Cycles   = 60_000,
    parameter int unsigned Drain    = 4_000
);

  localparam time ClockPeriod = 10ns;
  localparam int unsigned Latency = 3;
  localparam int unsigned Entries = QueueDepth;
  // One report of context 1 in hand and the report of context 0, each of up
  // to 65 beats that wait Latency cycles at most, with room for the pipeline
  localparam int unsigned Bound = 2 * (MaxReportRecords * (Latency + 1) + 40);
  localparam int unsigned QuietBound = 8;

  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  logic                               rec_valid;
  entry_t                             rec_entry;
  logic                               rec_ctx;
  logic   [RecordW-1:0]               rec_data;
  logic                               rec_last;
  logic                               fill_flush;
  logic   [        1:0]               ring_enable;
  logic   [        1:0]               ring_resume;
  logic   [        1:0][AxiAddrW-1:0] ring_base;
  logic   [        1:0][RingIdxW-1:0] ring_size;
  logic   [        1:0][RingIdxW-1:0] consume;
  logic   [        1:0]               resetting;
  logic                               awready;
  logic                               wready;
  logic                               bvalid;
  logic   [        1:0]               bresp;
  logic   [        6:0]               target;
  logic                               draining;

  always #(ClockPeriod / 2) clk = ~clk;

  fv_lnt_rpt_ctx #(
      .AxiAddrW  (AxiAddrW),
      .Checks    (7),
      .EntryLimit(Entries),
      .Latency   (Latency),
      .Bound     (Bound),
      .QuietBound(QuietBound)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rec_valid_i  (rec_valid),
      .rec_entry_i  (rec_entry),
      .rec_ctx_i    (rec_ctx),
      .rec_data_i   (rec_data),
      .rec_last_i   (rec_last),
      .fill_flush_i (fill_flush),
      .ring_enable_i(ring_enable),
      .ring_resume_i(ring_resume),
      .ring_base_i  (ring_base),
      .ring_size_i  (ring_size),
      .consume_i    (consume),
      .resetting_i  (resetting),
      .awready_i    (awready),
      .wready_i     (wready),
      .bvalid_i     (bvalid),
      .bresp_i      (bresp)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  // Inputs change just after the clock edge, from the harness state of that
  // cycle, so that the port contracts hold
  task automatic drive_record();
    logic [6:0] index;
    int unsigned free_count;
    int unsigned choice;
    index      = u_harness.rec_index_q;
    rec_data   = {$urandom, $urandom, $urandom, $urandom};
    rec_last   = 1'b0;
    rec_valid  = 1'b0;
    fill_flush = 1'b0;
    if (index != '0) begin
      rec_entry = u_harness.fill_entry_q;
      rec_ctx   = u_harness.fill_ctx_q;
      if (resetting[rec_ctx] && $urandom_range(3) == 0) begin
        fill_flush = 1'b1;
        return;
      end
      rec_valid = ($urandom_range(3) != 0);
    end else begin
      rec_ctx = ($urandom_range(2) == 0);
      free_count = 0;
      for (int e = 0; e < Entries; e++) begin
        free_count += int'(!u_harness.entry_busy_q[e]);
      end
      rec_valid = !draining && free_count != 0 && !resetting[rec_ctx] && ($urandom_range(3) != 0);
      if (free_count != 0) begin
        choice = $urandom_range(free_count - 1);
        for (int e = 0; e < Entries; e++) begin
          if (!u_harness.entry_busy_q[e]) begin
            if (choice == 0) begin
              rec_entry = entry_t'(e);
            end
            choice--;
          end
        end
      end
      target = ($urandom_range(3) == 0) ? 7'($urandom_range(MaxReportRecords - 1)) :
          7'($urandom_range(3));
    end
    if (index == target) begin
      rec_last        = 1'b1;
      rec_data[3:0]   = REC_HEADER;
      rec_data[7:4]   = 4'($urandom_range(9));
      rec_data[38:32] = index;
    end
  endtask

  int unsigned resets[2];

  // Ring 1 goes through long spells without reads, so that it fills
  logic starve_1;

  task automatic drive_rings();
    if ($urandom_range(999) == 0) begin
      starve_1 = !starve_1;
    end
    for (int c = 0; c < 2; c++) begin
      logic [RingIdxW-1:0] unread;
      unread = u_harness.unread[c];
      ring_enable[c] = draining || c == 0 || ($urandom_range(299) != 0 && ring_enable[c]) ||
          $urandom_range(49) == 0;
      consume[c] = '0;
      if (draining || (!(c == 1 && starve_1) && $urandom_range(3) == 0)) begin
        consume[c] = draining ? unread : RingIdxW'($urandom_range(unread));
      end
      ring_resume[c] = u_harness.ring_state[c].halted && !resetting[c]
          && (draining || $urandom_range(15) == 0);
    end
  endtask

  // A context reset ends once its context is quiet and the detector has
  // left its report
  task automatic drive_resets();
    for (int c = 0; c < 2; c++) begin
      if (!resetting[c]) begin
        resetting[c] = !draining && ($urandom_range(1999) == 0);
        resets[c] += int'(resetting[c]);
      end else if (u_harness.quiet[c] && !(u_harness.filling && u_harness.fill_ctx_q == 1'(c))
          && $urandom_range(
              7
          ) == 0) begin
        resetting[c] = 1'b0;
      end
    end
  endtask

  // The memory waits at most Latency cycles on any channel, and only bursts
  // of context 1 can meet an error
  task automatic drive_memory();
    logic open;
    open = u_harness.aw_open != '0 && u_harness.w_open != '0;
    awready = draining || ($urandom_range(2) != 0) || 32'(u_harness.aw_wait_q) + 1 >= Latency;
    wready = draining || ($urandom_range(3) != 0) || 32'(u_harness.w_wait_q) + 1 >= Latency;
    bvalid = open &&
        (draining || ($urandom_range(2) != 0) || 32'(u_harness.b_wait_q) + 1 >= Latency);
    bresp = (!draining && u_harness.open_ctx_q && $urandom_range(49) == 0) ?
        2'($urandom_range(3, 2)) : 2'b00;
  endtask

  task automatic drive();
    drive_resets();
    drive_record();
    drive_rings();
    drive_memory();
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------

  initial begin
    int unsigned commits   [2];
    int unsigned halts;
    int unsigned blocked;
    int unsigned wait_max;
    int unsigned quiet_max;
    ring_size[0] = RingIdxW'($urandom_range(MinRingRecords + 200, MinRingRecords));
    ring_size[1] = RingIdxW'($urandom_range(MinRingRecords + 200, MinRingRecords));
    ring_base[0] = AxiAddrW'($urandom_range(4095)) << 4;
    ring_base[1] = ring_base[0] + (AxiAddrW'(ring_size[0]) << 4) +
        (AxiAddrW'($urandom_range(255)) << 4);
    rec_valid = 1'b0;
    rec_entry = '0;
    rec_ctx = 1'b0;
    rec_data = '0;
    rec_last = 1'b0;
    fill_flush = 1'b0;
    ring_enable = '0;
    ring_resume = '0;
    consume = '0;
    resetting = '0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bresp = '0;
    target = '0;
    draining = 1'b0;
    starve_1 = 1'b0;
    commits = '{0, 0};
    resets = '{0, 0};
    halts = 0;
    blocked = 0;
    wait_max = 0;
    quiet_max = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles + Drain; cycle++) begin
      @(posedge clk);
      #1;
      draining = cycle >= Cycles;
      for (int c = 0; c < 2; c++) begin
        commits[c] += int'(u_harness.ring_state[c].report_done);
        quiet_max = (32'(u_harness.quiet_wait_q[c]) > quiet_max) ? 32'(u_harness.quiet_wait_q[c]) :
            quiet_max;
      end
      halts += int'(u_harness.ring_state[1].bus_error);
      blocked += int'(u_harness.ready_0 && u_harness.blocked_1 && u_harness.head_kept[1]
          && u_harness.ring_state[0].report_done);
      wait_max = (32'(u_harness.wait_q) > wait_max) ? 32'(u_harness.wait_q) : wait_max;
      drive();
    end

    // Every kept report is committed once the sources stop and the rings
    // drain
    if (u_harness.entry_kept_q != '0) begin
      $fatal(1, "reports left uncommitted: %b", u_harness.entry_kept_q);
    end
    if (commits[0] == 0 || commits[1] == 0 || resets[0] == 0 || resets[1] == 0 || halts == 0
        || blocked == 0) begin
      $fatal(1, "stimulus too weak: commits %0d %0d, resets %0d %0d, halts %0d, blocked %0d",
             commits[0], commits[1], resets[0], resets[1], halts, blocked);
    end
    $display(
        "PASS tb_fv_lnt_rpt_ctx (%0d and %0d commits, %0d and %0d resets, %0d halts, %0d passes, wait %0d of %0d, quiet %0d of %0d)",
        commits[0], commits[1], resets[0], resets[1], halts, blocked, wait_max, Bound, quiet_max,
        QuietBound);
    $finish;
  end

endmodule
