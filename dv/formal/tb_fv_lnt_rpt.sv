// ============================================================================
// tb_fv_lnt_rpt.sv : random stimulus for the lnt_rpt formal harness
// ============================================================================

module tb_fv_lnt_rpt
  import lnt_prach_pkg::*;
#(
    parameter int unsigned AxiAddrW = 28,
    parameter int unsigned Cycles   = 40_000
);

  localparam time ClockPeriod = 10ns;
  localparam int unsigned Harnesses = 2;
  localparam int unsigned Bound = 2 * MaxReportRecords + 32;

  logic                  clk = 1'b0;
  logic                  rst_n = 1'b0;
  logic                  rec_valid    [Harnesses];
  entry_t                rec_entry    [Harnesses];
  logic   [ RecordW-1:0] rec_data     [Harnesses];
  logic                  rec_last     [Harnesses];
  logic                  ring_enable  [Harnesses];
  logic   [AxiAddrW-1:0] ring_base    [Harnesses];
  logic   [RingIdxW-1:0] ring_size    [Harnesses];
  logic   [RingIdxW-1:0] consume      [Harnesses];
  logic                  resume       [Harnesses];
  logic                  awready      [Harnesses];
  logic                  wready       [Harnesses];
  logic                  bvalid       [Harnesses];
  logic   [         1:0] bresp        [Harnesses];
  logic                  pick         [Harnesses];

  logic   [         6:0] target       [Harnesses];

  always #(ClockPeriod / 2) clk = ~clk;

  // Harness 0 sees a random memory with errors and a slow host, harness 1
  // a memory that answers at once, under the progress bound
  fv_lnt_rpt #(
      .AxiAddrW(AxiAddrW)
  ) u_random (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rec_valid_i  (rec_valid[0]),
      .rec_entry_i  (rec_entry[0]),
      .rec_data_i   (rec_data[0]),
      .rec_last_i   (rec_last[0]),
      .ring_enable_i(ring_enable[0]),
      .ring_base_i  (ring_base[0]),
      .ring_size_i  (ring_size[0]),
      .consume_i    (consume[0]),
      .resume_i     (resume[0]),
      .awready_i    (awready[0]),
      .wready_i     (wready[0]),
      .bvalid_i     (bvalid[0]),
      .bresp_i      (bresp[0]),
      .pick_i       (pick[0])
  );

  fv_lnt_rpt #(
      .AxiAddrW  (AxiAddrW),
      .Responsive(1'b1),
      .Bound     (Bound)
  ) u_responsive (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .rec_valid_i  (rec_valid[1]),
      .rec_entry_i  (rec_entry[1]),
      .rec_data_i   (rec_data[1]),
      .rec_last_i   (rec_last[1]),
      .ring_enable_i(ring_enable[1]),
      .ring_base_i  (ring_base[1]),
      .ring_size_i  (ring_size[1]),
      .consume_i    (consume[1]),
      .resume_i     (resume[1]),
      .awready_i    (awready[1]),
      .wready_i     (wready[1]),
      .bvalid_i     (bvalid[1]),
      .bresp_i      (bresp[1]),
      .pick_i       (pick[1])
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  // Inputs change just after the clock edge, from the harness state of that
  // cycle, so that the port contracts hold
  // A report goes into a free entry, detection records first and the header
  // last with their count
  task automatic drive_record(int h, logic [6:0] index, entry_t fill_entry,
                              logic [QueueDepth-1:0] busy);
    int unsigned free_count;
    int unsigned choice;
    rec_data[h]  = {$urandom, $urandom, $urandom, $urandom};
    rec_entry[h] = fill_entry;
    rec_last[h]  = 1'b0;
    if (index == '0) begin
      free_count = 0;
      for (int e = 0; e < QueueDepth; e++) begin
        free_count += int'(!busy[e]);
      end
      rec_valid[h] = free_count != 0 && ($urandom_range(3) != 0);
      if (free_count != 0) begin
        choice = $urandom_range(free_count - 1);
        for (int e = 0; e < QueueDepth; e++) begin
          if (!busy[e]) begin
            if (choice == 0) begin
              rec_entry[h] = entry_t'(e);
            end
            choice--;
          end
        end
      end
    end else begin
      rec_valid[h] = ($urandom_range(3) != 0);
    end
    if (index == '0) begin
      target[h] = ($urandom_range(3) == 0) ? 7'($urandom_range(MaxReportRecords - 1)) :
          7'($urandom_range(3));
    end
    if (index == target[h]) begin
      rec_last[h]        = 1'b1;
      rec_data[h][3:0]   = REC_HEADER;
      rec_data[h][7:4]   = 4'($urandom_range(9));
      rec_data[h][38:32] = index;
    end
  endtask

  task automatic drive();
    drive_record(0, u_random.rec_index_q, u_random.fill_entry_q, u_random.entry_busy_q);
    ring_enable[0] = ($urandom_range(19) != 0);
    consume[0] = ($urandom_range(3) == 0) ? RingIdxW'($urandom_range(u_random.unread)) : '0;
    resume[0] = u_random.halted && ($urandom_range(15) == 0);
    awready[0] = ($urandom_range(2) != 0);
    wready[0] = ($urandom_range(3) != 0);
    bvalid[0] = u_random.aw_open != '0 && u_random.w_open != '0 && ($urandom_range(2) != 0);
    bresp[0] = ($urandom_range(99) == 0) ? 2'($urandom_range(3, 2)) : 2'b00;
    pick[0] = ($urandom_range(3) == 0);

    drive_record(1, u_responsive.rec_index_q, u_responsive.fill_entry_q, u_responsive.entry_busy_q);
    ring_enable[1] = 1'b1;
    consume[1]     = u_responsive.unread;
    resume[1]      = 1'b0;
    awready[1]     = 1'b1;
    wready[1]      = 1'b1;
    bvalid[1]      = u_responsive.aw_open != '0 && u_responsive.w_open != '0;
    bresp[1]       = 2'b00;
    pick[1]        = ($urandom_range(3) == 0);
  endtask

  initial begin
    int unsigned commits [Harnesses];
    int unsigned tracked;
    for (int h = 0; h < Harnesses; h++) begin
      ring_size[h]   = RingIdxW'($urandom_range(MinRingRecords + 200, MinRingRecords));
      ring_base[h]   = AxiAddrW'($urandom_range(4095)) << 4;
      rec_valid[h]   = 1'b0;
      rec_entry[h]   = '0;
      rec_data[h]    = '0;
      rec_last[h]    = 1'b0;
      ring_enable[h] = 1'b0;
      consume[h]     = '0;
      resume[h]      = 1'b0;
      awready[h]     = 1'b0;
      wready[h]      = 1'b0;
      bvalid[h]      = 1'b0;
      bresp[h]       = '0;
      pick[h]        = 1'b0;
      commits[h]     = 0;
    end
    tracked = 0;
    drive();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1;
      if (u_random.invariant != '1 || u_responsive.invariant != '1) begin
        $display("invariant bits %b %b at cycle %0d", u_random.invariant, u_responsive.invariant,
                 cycle);
      end
      commits[0] += int'(u_random.commit);
      commits[1] += int'(u_responsive.commit);
      tracked += int'(u_random.tracked_done) + int'(u_responsive.tracked_done);
      drive();
    end

    if (commits[0] == 0 || commits[1] == 0 || tracked == 0) begin
      $fatal(1, "no report committed (%0d, %0d, %0d tracked)", commits[0], commits[1], tracked);
    end
    $display("PASS tb_fv_lnt_rpt (%0d and %0d commits, %0d tracked)", commits[0], commits[1],
             tracked);
    $finish;
  end

endmodule
