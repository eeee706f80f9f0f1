// ============================================================================
// tb_fv_lnt_shift_plan.sv : random stimulus for the plan item protocol harness
// ============================================================================

module tb_fv_lnt_shift_plan
  import lnt_prach_pkg::*;
#(
    parameter int unsigned Cycles = 400_000
);

  localparam time ClockPeriod = 10ns;

  logic                      clk = 1'b0;
  logic                      rst_n = 1'b0;
  logic                      start;
  logic                      type_b;
  logic     [      LraW-1:0] ncs;
  logic     [ PreambleW-1:0] preambles;
  logic     [RootCountW-1:0] roots;
  entry_t                    entry;
  logic                      flush;
  logic                      du_valid;
  root_du_t                  du;
  logic                      plan_ready;
  logic                      item_ready;

  always #(ClockPeriod / 2) clk = ~clk;

  fv_lnt_shift_plan u_fv (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .start_i     (start),
      .type_b_i    (type_b),
      .ncs_i       (ncs),
      .preambles_i (preambles),
      .roots_i     (roots),
      .entry_i     (entry),
      .flush_i     (flush),
      .du_valid_i  (du_valid),
      .du_i        (du),
      .plan_ready_i(plan_ready),
      .item_ready_i(item_ready)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // Small NCS give many zones, large ones none
  task automatic drive();
    start = chance(20);
    type_b = 1'($urandom);
    ncs = chance(70) ? LraW'($urandom_range(60, MinRestrictedNcs)) :
        LraW'($urandom_range(LraLong, MinRestrictedNcs));
    preambles = PreambleW'($urandom_range(MaxPreambles, 1));
    roots = chance(50) ? RootCountW'($urandom_range(4, 1)) :
        RootCountW'($urandom_range(MaxRoots, 1));
    entry = entry_t'($urandom);
    flush = chance(1) && chance(30);
    du_valid = chance(40);
    du.du = DuW'($urandom_range(LraLong / 2, 1));
    du.negative = 1'($urandom);
    plan_ready = chance(50);
    item_ready = chance(60);
  endtask

  initial begin
    int unsigned items;
    int unsigned zones;
    int unsigned ends;
    int unsigned tails;
    items = 0;
    zones = 0;
    ends  = 0;
    tails = 0;
    drive();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1;
      items += int'(u_fv.item_fire);
      zones += int'(u_fv.item_fire && u_fv.item.kind == PLAN_ZONE);
      ends += int'(u_fv.item_fire && u_fv.item.kind == PLAN_END);
      tails += int'(u_fv.plan_fire && u_fv.plan.last);
      // A rare reset lands at any point of a plan
      rst_n <= !(chance(1) && chance(5));
      drive();
    end

    if (zones < 1000 || ends < 100 || tails < 100) begin
      $fatal(1, "too quiet: %0d items, %0d zones, %0d ends, %0d tails", items, zones, ends, tails);
    end
    $display("PASS tb_fv_lnt_shift_plan (%0d items, %0d zones, %0d ends, %0d tails)", items, zones,
             ends, tails);
    $finish;
  end

endmodule
