// ============================================================================
// tb_fv_lnt_plan_chan.sv : random stimulus for the plan channel harness
// ============================================================================

module tb_fv_lnt_plan_chan
  import lnt_prach_pkg::*;
#(
    parameter int unsigned Cycles         = 200_000,
    parameter int unsigned Checks         = 3,
    parameter int unsigned SmallEntryBits = QueueIdxW,
    parameter string       Name           = "tb_fv_lnt_plan_chan"
);

  localparam time ClockPeriod = 10ns;
  localparam int unsigned Harnesses = 2;

  // Harness 0 has the job slots and queue entries of the detector, harness 1
  // the job slots of the proof. With two entry bits harness 1 reuses entries
  // as often as the proof does.
  localparam int unsigned EntryBits[Harnesses] = '{QueueIdxW, SmallEntryBits};

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       new_occ       [Harnesses];
  logic       [QueueIdxW-1:0] new_entry     [Harnesses];
  logic                       new_restricted[Harnesses];
  logic                       new_good      [Harnesses];
  logic                       abort         [Harnesses];
  logic                       early_flush   [Harnesses];
  logic                       corr_start    [Harnesses];
  logic                       read_done     [Harnesses];
  logic                       gap           [Harnesses];
  logic                       head          [Harnesses];
  logic                       tail          [Harnesses];
  plan_item_t                 item          [Harnesses];
  logic                       job_push      [Harnesses];
  logic                       header        [Harnesses];
  logic                       pop           [Harnesses];
  logic                       root_close    [Harnesses];
  logic                       last_root     [Harnesses];
  logic                       acc_open      [Harnesses];
  logic                       release_plan  [Harnesses];
  logic                       release_bank  [Harnesses];

  always #(ClockPeriod / 2) clk = ~clk;

  fv_lnt_plan_chan #(
      .JobSlots(4),
      .EntryBits(QueueIdxW),
      .Checks(Checks)
  ) u_full (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .new_i           (new_occ[0]),
      .new_entry_i     (new_entry[0]),
      .new_restricted_i(new_restricted[0]),
      .new_good_i      (new_good[0]),
      .abort_i         (abort[0]),
      .early_flush_i   (early_flush[0]),
      .corr_start_i    (corr_start[0]),
      .read_done_i     (read_done[0]),
      .gap_i           (gap[0]),
      .head_i          (head[0]),
      .tail_i          (tail[0]),
      .item_i          (item[0]),
      .job_push_i      (job_push[0]),
      .header_i        (header[0]),
      .pop_i           (pop[0]),
      .root_close_i    (root_close[0]),
      .last_root_i     (last_root[0]),
      .acc_open_i      (acc_open[0]),
      .release_i       (release_plan[0]),
      .release_bank_i  (release_bank[0])
  );

  fv_lnt_plan_chan #(
      .JobSlots(2),
      .EntryBits(SmallEntryBits),
      .Checks(Checks)
  ) u_small (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .new_i           (new_occ[1]),
      .new_entry_i     (new_entry[1][SmallEntryBits-1:0]),
      .new_restricted_i(new_restricted[1]),
      .new_good_i      (new_good[1]),
      .abort_i         (abort[1]),
      .early_flush_i   (early_flush[1]),
      .corr_start_i    (corr_start[1]),
      .read_done_i     (read_done[1]),
      .gap_i           (gap[1]),
      .head_i          (head[1]),
      .tail_i          (tail[1]),
      .item_i          (item[1]),
      .job_push_i      (job_push[1]),
      .header_i        (header[1]),
      .pop_i           (pop[1]),
      .root_close_i    (root_close[1]),
      .last_root_i     (last_root[1]),
      .acc_open_i      (acc_open[1]),
      .release_i       (release_plan[1]),
      .release_bank_i  (release_bank[1])
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  // Inputs change just after the clock edge
  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  task automatic drive(int h);
    new_occ[h]        = chance(20);
    new_entry[h]      = QueueIdxW'($urandom_range((1 << EntryBits[h]) - 1));
    new_restricted[h] = chance(60);
    new_good[h]       = chance(80);
    abort[h]          = chance(3);
    early_flush[h]    = chance(50);
    corr_start[h]     = chance(30);
    read_done[h]      = chance(10);
    gap[h]            = chance(30);
    head[h]           = chance(70);
    tail[h]           = chance(15);
    item[h]           = plan_item_t'({$urandom, $urandom, $urandom});
    item[h].zones     = ZoneW'($urandom_range(MaxZones, 1));
    item[h].roots     = RootCountW'($urandom_range(3));
    job_push[h]       = chance(30);
    header[h]         = chance(30);
    pop[h]            = chance(30);
    root_close[h]     = chance(20);
    last_root[h]      = chance(40);
    acc_open[h]       = chance(20);
    release_plan[h]   = chance(30);
    release_bank[h]   = 1'($urandom);
  endtask

  initial begin
    int unsigned taken  [Harnesses];
    int unsigned dropped[Harnesses];
    int unsigned aborts [Harnesses];
    for (int h = 0; h < Harnesses; h++) begin
      taken[h]   = 0;
      dropped[h] = 0;
      aborts[h]  = 0;
      drive(h);
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1;
      taken[0] += int'(u_full.taken);
      taken[1] += int'(u_small.taken);
      dropped[0] += int'(u_full.dropped);
      dropped[1] += int'(u_small.dropped);
      aborts[0] += int'(u_full.abort);
      aborts[1] += int'(u_small.abort);
      // A rare reset lands at any point of a plan
      if (chance(1) && $urandom_range(49) == 0) begin
        rst_n <= 1'b0;
      end else begin
        rst_n <= 1'b1;
      end
      drive(0);
      drive(1);
    end

    for (int h = 0; h < Harnesses; h++) begin
      if (taken[h] < 1000 || dropped[h] < 100 || aborts[h] < 100) begin
        $fatal(1, "harness %0d too quiet: %0d taken, %0d dropped, %0d aborts", h, taken[h],
               dropped[h], aborts[h]);
      end
    end
    $display("PASS %s (%0d and %0d items taken, %0d and %0d dropped, %0d and %0d aborts)", Name,
             taken[0], taken[1], dropped[0], dropped[1], aborts[0], aborts[1]);
    $finish;
  end

endmodule
