// ============================================================================
// tb_fv_lnt_seq_rpt.sv : random stimulus for the report order harness
// ============================================================================

module tb_fv_lnt_seq_rpt
  import lnt_prach_pkg::*;
#(
    parameter int unsigned Cycles = 200_000
);

  localparam int unsigned DrainCycles = 5_000;

  localparam time ClockPeriod = 10ns;
  localparam int unsigned Harnesses = 2;
  localparam int unsigned Units = 5;

  // Harness 0 is the full-size build, harness 1 the size of the proof
  localparam int unsigned NumStreams[Harnesses] = '{16, 4};
  localparam int unsigned TagBits[Harnesses] = '{TagW, 2};

  logic                       clk = 1'b0;
  logic                       rst_n = 1'b0;
  logic                       push           [Harnesses];
  logic           [ TagW-1:0] push_tag       [Harnesses];
  logic           [ TagW-1:0] stale_tag      [Harnesses];
  logic                       abort          [Harnesses];
  logic           [ TagW-1:0] abort_tag      [Harnesses];
  logic                       ctx_reset      [Harnesses];
  logic           [      1:0] ingress_op     [Harnesses];
  logic                       ingress_half   [Harnesses];
  logic                       ingress_good   [Harnesses];
  logic                       ingress_aborted[Harnesses];
  logic                       ingress_active [Harnesses];
  logic           [Units-1:0] unit_busy      [Harnesses];
  logic           [Units-1:0] unit_done      [Harnesses];
  logic                       read_done      [Harnesses];
  logic                       factor_valid   [Harnesses];
  logic                       factor_last    [Harnesses];
  factor_status_t             factor_status  [Harnesses];
  logic                       factor_ready   [Harnesses];
  wexp_t                      white_exp_max  [Harnesses];
  logic                       white_sat      [Harnesses];
  domain_mask_t               other_req      [Harnesses];
  logic                       det_take       [Harnesses];
  logic                       det_offer      [Harnesses];
  logic           [      6:0] det_count      [Harnesses];
  logic                       det_drop       [Harnesses];
  logic                       ring_enable    [Harnesses];
  logic                       resume         [Harnesses];
  logic                       awready        [Harnesses];
  logic                       wready         [Harnesses];
  logic                       bvalid         [Harnesses];
  logic           [      1:0] bresp          [Harnesses];

  always #(ClockPeriod / 2) clk = ~clk;

  fv_lnt_seq_rpt #(
      .NumStreams (16),
      .Lanes      (2),
      .AxiAddrW   (40),
      .QueueLimit (QueueDepth),
      .TagBits    (TagW),
      .ReportLimit(MaxReportRecords),
      .RingBase   ('h7_2000),
      .RingSize   (MinRingRecords + 141)
  ) u_full (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .push_i           (push[0]),
      .push_tag_i       (push_tag[0]),
      .stale_tag_i      (stale_tag[0]),
      .abort_i          (abort[0]),
      .abort_tag_i      (abort_tag[0]),
      .ctx_reset_i      (ctx_reset[0]),
      .ingress_op_i     (ingress_op[0]),
      .ingress_half_i   (ingress_half[0]),
      .ingress_good_i   (ingress_good[0]),
      .ingress_aborted_i(ingress_aborted[0]),
      .ingress_active_i (ingress_active[0]),
      .unit_busy_i      (unit_busy[0]),
      .unit_done_i      (unit_done[0]),
      .corr_read_done_i (read_done[0]),
      .factor_valid_i   (factor_valid[0]),
      .factor_last_i    (factor_last[0]),
      .factor_status_i  (factor_status[0]),
      .factor_ready_i   (factor_ready[0]),
      .white_exp_max_i  (white_exp_max[0]),
      .white_sat_i      (white_sat[0]),
      .other_req_i      (other_req[0]),
      .det_take_i       (det_take[0]),
      .det_offer_i      (det_offer[0]),
      .det_count_i      (det_count[0]),
      .det_drop_i       (det_drop[0]),
      .ring_enable_i    (ring_enable[0]),
      .resume_i         (resume[0]),
      .awready_i        (awready[0]),
      .wready_i         (wready[0]),
      .bvalid_i         (bvalid[0]),
      .bresp_i          (bresp[0])
  );

  fv_lnt_seq_rpt u_small (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .push_i           (push[1]),
      .push_tag_i       (push_tag[1][1:0]),
      .stale_tag_i      (stale_tag[1]),
      .abort_i          (abort[1]),
      .abort_tag_i      (abort_tag[1]),
      .ctx_reset_i      (ctx_reset[1]),
      .ingress_op_i     (ingress_op[1]),
      .ingress_half_i   (ingress_half[1]),
      .ingress_good_i   (ingress_good[1]),
      .ingress_aborted_i(ingress_aborted[1]),
      .ingress_active_i (ingress_active[1]),
      .unit_busy_i      (unit_busy[1]),
      .unit_done_i      (unit_done[1]),
      .corr_read_done_i (read_done[1]),
      .factor_valid_i   (factor_valid[1]),
      .factor_last_i    (factor_last[1]),
      .factor_status_i  (factor_status[1]),
      .factor_ready_i   (factor_ready[1]),
      .white_exp_max_i  (white_exp_max[1]),
      .white_sat_i      (white_sat[1]),
      .other_req_i      (other_req[1]),
      .det_take_i       (det_take[1]),
      .det_offer_i      (det_offer[1]),
      .det_count_i      (det_count[1]),
      .det_drop_i       (det_drop[1]),
      .ring_enable_i    (ring_enable[1]),
      .resume_i         (resume[1]),
      .awready_i        (awready[1]),
      .wready_i         (wready[1]),
      .bvalid_i         (bvalid[1]),
      .bresp_i          (bresp[1])
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  // Inputs change just after the clock edge, from the harness state of that
  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // The drain stops new work and lets the ring and memory run freely, so
  // every descriptor left must end with a commit or a drop
  task automatic drive(int h, logic [TagW-1:0] queued_tag, logic drain);
    push[h]            = chance(10) && !drain;
    push_tag[h]        = TagW'($urandom_range((1 << TagBits[h]) - 1));
    stale_tag[h]       = TagW'($urandom);
    abort[h]           = chance(2) && !drain;
    ctx_reset[h]       = $urandom_range(999) < 2 && !drain;
    abort_tag[h]       = chance(80) ? queued_tag : TagW'($urandom_range((1 << TagBits[h]) - 1));
    ingress_op[h]      = 2'($urandom_range(3));
    ingress_half[h]    = 1'($urandom);
    ingress_good[h]    = chance(80);
    ingress_aborted[h] = chance(30);
    ingress_active[h]  = chance(50);
    unit_busy[h]       = Units'($urandom) & Units'($urandom) & Units'($urandom);
    unit_done[h]       = Units'($urandom) & Units'($urandom);
    read_done[h]       = chance(40);
    factor_valid[h]    = chance(50);
    factor_last[h]     = chance(30);
    factor_status[h]   = factor_status_t'($urandom);
    factor_ready[h]    = chance(50);
    white_exp_max[h]   = wexp_t'($urandom);
    white_sat[h]       = chance(10);
    other_req[h]       = domain_mask_t'($urandom);
    det_take[h]        = chance(60);
    det_offer[h]       = chance(60);
    det_count[h]       = chance(50) ? 7'd0 : 7'($urandom_range(MaxReportRecords));
    det_drop[h]        = chance(40);
    ring_enable[h]     = chance(95) || drain;
    resume[h]          = chance(5) || drain;
    awready[h]         = chance(70);
    wready[h]          = chance(75);
    bvalid[h]          = chance(60);
    bresp[h]           = (chance(1) && !drain) ? 2'($urandom_range(3, 1)) : 2'b00;
  endtask

  initial begin
    int unsigned commits[Harnesses];
    int unsigned kills  [Harnesses];
    int unsigned hits   [Harnesses];
    logic [QueueDepth-1:0] full_aborted;
    logic [1:0] small_aborted;
    int unsigned halts  [Harnesses];
    int unsigned resets [Harnesses];
    int unsigned drops  [Harnesses];
    logic was_resetting[Harnesses];
    full_aborted  = '0;
    small_aborted = '0;
    for (int h = 0; h < Harnesses; h++) begin
      commits[h] = 0;
      kills[h]   = 0;
      hits[h]    = 0;
      halts[h]   = 0;
      resets[h]  = 0;
      drops[h]   = 0;
      was_resetting[h] = 1'b0;
      drive(h, '0, 1'b0);
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1;
      commits[0] += int'(u_full.report_done);
      commits[1] += int'(u_small.report_done);
      kills[0] += $countones(u_full.u_seq.kill);
      kills[1] += $countones(u_small.u_seq.kill);
      hits[0] += $countones(u_full.aborted_q & ~full_aborted);
      hits[1] += $countones(u_small.aborted_q & ~small_aborted);
      full_aborted  = u_full.aborted_q;
      small_aborted = u_small.aborted_q;
      halts[0] += int'(u_full.bus_error);
      halts[1] += int'(u_small.bus_error);
      resets[0] += int'(u_full.resetting_q && !was_resetting[0]);
      resets[1] += int'(u_small.resetting_q && !was_resetting[1]);
      was_resetting[0] = u_full.resetting_q;
      was_resetting[1] = u_small.resetting_q;
      drops[0] += int'(u_full.report_drop);
      drops[1] += int'(u_small.report_drop);
      drive(0, u_full.entry_cfg[QueueIdxW'(u_full.started_q)+QueueIdxW'($urandom_range(1))].tag,
            cycle >= Cycles - DrainCycles);
      drive(1, u_small.entry_cfg[QueueIdxW'(u_small.started_q)+QueueIdxW'($urandom_range(1))].tag,
            cycle >= Cycles - DrainCycles);
    end

    for (int h = 0; h < Harnesses; h++) begin
      if (commits[h] < 100 || hits[h] == 0 || halts[h] == 0 || resets[h] == 0 || drops[h] == 0) begin
        $fatal(
            1,
            "harness %0d too quiet: %0d commits, %0d aborts, %0d bus errors, %0d resets, %0d drops",
            h, commits[h], hits[h], halts[h], resets[h], drops[h]);
      end
    end
    if (kills[0] + kills[1] == 0) begin
      $fatal(1, "no occasion aborted in processing");
    end
    if (u_full.count != '0 || u_full.pending_q != '0 || u_small.count != '0
        || u_small.pending_q != '0) begin
      $fatal(1, "descriptors left after the drain: %0d and %0d queued, %h and %h pending",
             u_full.count, u_small.count, u_full.pending_q, u_small.pending_q);
    end
    $display(
        "PASS tb_fv_lnt_seq_rpt (%0d and %0d commits, %0d and %0d aborts, %0d kills, %0d bus errors, %0d resets, %0d drops)",
        commits[0], commits[1], hits[0], hits[1], kills[0] + kills[1], halts[0] + halts[1],
        resets[0] + resets[1], drops[0] + drops[1]);
    $finish;
  end

endmodule
