// ============================================================================
// tb_lnt_shift_plan.sv : shift planner unit testbench
// ============================================================================

`timescale 1ns / 1ps

module tb_lnt_shift_plan;

  import lnt_prach_pkg::*;

  localparam longint unsigned Watchdog = 40_000_000;
  localparam int unsigned StallCycles = 2_000;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = !clk_i;

  // --------------------------------------------------------------------------
  // DUT
  // --------------------------------------------------------------------------

  logic                        start;
  cs_set_e                     cs_set;
  logic       [      LraW-1:0] ncs;
  logic       [ PreambleW-1:0] preambles;
  logic       [RootCountW-1:0] roots;
  entry_t                      entry;
  logic                        flush;
  logic                        du_valid;
  logic                        du_ready;
  root_du_t                    du;
  logic                        plan_valid;
  logic                        plan_ready;
  root_plan_t                  plan;
  logic                        item_valid;
  logic                        item_ready;
  plan_item_t                  item;
  logic                        busy;

  lnt_shift_plan dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .cs_set_i    (cs_set),
      .ncs_i       (ncs),
      .preambles_i (preambles),
      .roots_i     (roots),
      .entry_i     (entry),
      .flush_i     (flush),
      .du_valid_i  (du_valid),
      .du_ready_o  (du_ready),
      .du_i        (du),
      .plan_valid_o(plan_valid),
      .plan_ready_i(plan_ready),
      .plan_o      (plan),
      .item_valid_o(item_valid),
      .item_ready_i(item_ready),
      .item_o      (item),
      .busy_o      (busy)
  );

  // --------------------------------------------------------------------------
  // Expected walk
  // --------------------------------------------------------------------------

  int              fd;
  int              du_list       [$];
  int              neg_list      [$];
  root_plan_t      plan_list     [$];
  plan_item_t      item_list     [$];
  int unsigned     du_rate;
  int unsigned     plan_rate;
  int unsigned     item_rate;
  bit              checking;

  longint unsigned cycle = 0;
  longint unsigned du_cycle;
  longint unsigned latency_sum;
  longint unsigned latency_count;
  longint unsigned latency_max;
  longint unsigned roots_seen;
  longint unsigned items_seen;
  longint unsigned idle_count;
  int unsigned     du_sent;
  int unsigned     plans_seen;
  int unsigned     items_got;
  bit              end_seen;
  bit              plan_wait;

  // --------------------------------------------------------------------------
  // Channels with random gaps and backpressure
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      plan_ready <= 1'b0;
      item_ready <= 1'b0;
    end else begin
      plan_ready <= ($urandom_range(0, 99) < plan_rate);
      item_ready <= ($urandom_range(0, 99) < item_rate);
    end
  end

  // One du per walked root, offered with random gaps and held until taken
  always_ff @(posedge clk_i) begin
    if (!rst_ni || start || flush || !checking) begin
      du_valid <= 1'b0;
      du_sent  <= 0;
    end else if (du_valid && du_ready) begin
      du_valid <= 1'b0;
      du_sent  <= du_sent + 1;
    end else if (!du_valid && du_sent < du_list.size() && $urandom_range(0, 99) < du_rate) begin
      du_valid    <= 1'b1;
      du.du       <= DuW'(du_list[du_sent]);
      du.negative <= neg_list[du_sent] != 0;
    end
  end

  always_ff @(posedge clk_i) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) $fatal(1, "watchdog expired");
    if (rst_ni && du_valid && du_ready) begin
      du_cycle  <= cycle;
      plan_wait <= 1'b1;
    end
    if (rst_ni && plan_valid && plan_wait) begin
      plan_wait     <= 1'b0;
      latency_sum   <= latency_sum + (cycle - du_cycle);
      latency_count <= latency_count + 1;
      if (cycle - du_cycle > latency_max) latency_max <= cycle - du_cycle;
    end
    if (rst_ni && checking && plan_valid && plan_ready) begin
      if (plans_seen >= plan_list.size()) $fatal(1, "plan beyond the end of the walk");
      if (plan != plan_list[plans_seen]) begin
        $fatal(1, "root %0d (du %0d, NCS %0d, set %0d): plan %p, expected %p", plans_seen,
               du_list[plans_seen], ncs, cs_set, plan, plan_list[plans_seen]);
      end
      plans_seen <= plans_seen + 1;
      roots_seen <= roots_seen + 1;
    end
    if (rst_ni && checking && item_valid && item_ready) begin
      if (items_got >= item_list.size()) $fatal(1, "item beyond the end of the walk");
      if (item != item_list[items_got]) begin
        $fatal(1, "item %0d (NCS %0d, set %0d, %0d plans): %p, expected %p", items_got, ncs,
               cs_set, plans_seen, item, item_list[items_got]);
      end
      // A root's items follow its plan
      if (item.kind == PLAN_ROOT && int'(item.root) >= plans_seen) begin
        $fatal(1, "items of root %0d before its plan", item.root);
      end
      items_got  <= items_got + 1;
      items_seen <= items_seen + 1;
      if (item.kind == PLAN_END) end_seen <= 1'b1;
    end
    if (rst_ni && !checking && (plan_valid || item_valid || du_ready)) begin
      $fatal(1, "planner active outside a walk");
    end
    if (start) begin
      plans_seen <= 0;
      items_got  <= 0;
      end_seen   <= 1'b0;
      plan_wait  <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------

  task automatic read_walk(output int flush_after);
    int value[9];
    int du_count;
    int item_count;
    int code;
    code = $fscanf(
        fd,
        "%d %d %d %d %d %d %d %d",
        value[0],
        value[1],
        value[2],
        value[3],
        value[4],
        flush_after,
        du_count,
        item_count
    );
    if (code != 8) $fatal(1, "bad walk line");
    cs_set = cs_set_e'(value[0]);
    ncs = LraW'(value[1]);
    preambles = PreambleW'(value[2]);
    roots = RootCountW'(value[3]);
    entry = entry_t'(value[4]);
    du_list.delete();
    neg_list.delete();
    plan_list.delete();
    item_list.delete();
    for (int r = 0; r < du_count; r++) begin
      root_plan_t expected;
      code = $fscanf(fd, "%d %d %d %d", value[0], value[1], value[2], value[3]);
      if (code != 4) $fatal(1, "bad root line");
      du_list.push_back(value[0]);
      neg_list.push_back(value[1]);
      expected.zones = ZoneW'(value[2]);
      expected.last  = value[3] != 0;
      plan_list.push_back(expected);
    end
    for (int i = 0; i < item_count; i++) begin
      plan_item_t expected;
      code = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d",
          value[0],
          value[1],
          value[2],
          value[3],
          value[4],
          value[5],
          value[6],
          value[7],
          value[8]
      );
      if (code != 9) $fatal(1, "bad item line");
      expected            = '0;
      expected.kind       = plan_kind_e'(value[0]);
      expected.entry      = entry;
      expected.root       = RootCountW'(value[1]);
      expected.roots      = RootCountW'(value[2]);
      expected.base       = PreambleW'(value[3]);
      expected.zones      = ZoneW'(value[4]);
      expected.du         = DuW'(value[5]);
      expected.negative   = value[6] != 0;
      expected.start      = LraW'(value[7]);
      expected.walk_short = value[8] != 0;
      item_list.push_back(expected);
    end
  endtask

  initial begin
    string path;
    int walks;
    int code;
    int flushes;
    start = 0;
    flush = 0;
    checking = 0;
    du = '0;
    cs_set = CS_UNRESTRICTED;
    ncs = '0;
    preambles = '0;
    roots = '0;
    entry = '0;
    du_rate = 100;
    plan_rate = 100;
    item_rate = 100;
    latency_sum = 0;
    latency_count = 0;
    latency_max = 0;
    roots_seen = 0;
    items_seen = 0;
    flushes = 0;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    code = $fscanf(fd, "%d", walks);
    repeat (4) @(negedge clk_i);
    rst_ni = 1;
    repeat (2) @(negedge clk_i);

    // The unrestricted set leaves the planner idle
    cs_set = CS_UNRESTRICTED;
    start  = 1;
    @(negedge clk_i);
    start = 0;
    repeat (4) @(negedge clk_i);
    if (busy) $fatal(1, "planner started for the unrestricted set");

    for (int w = 0; w < walks; w++) begin
      int flush_after;
      read_walk(flush_after);
      // Full rate on some walks, random gaps and backpressure on the others
      if (w % 4 == 0) begin
        du_rate   = 100;
        plan_rate = 100;
        item_rate = 100;
      end else begin
        du_rate   = $urandom_range(20, 100);
        plan_rate = $urandom_range(20, 100);
        item_rate = $urandom_range(10, 100);
      end
      checking = 1;
      start = 1;
      @(negedge clk_i);
      start = 0;
      if (flush_after != 0) begin
        repeat (flush_after) @(negedge clk_i);
        if (!end_seen) begin
          flush = 1;
          @(negedge clk_i);
          flush = 0;
          if (busy || plan_valid || item_valid || du_ready) $fatal(1, "planner active after flush");
          flushes++;
        end
        while (busy) @(negedge clk_i);
        checking = 0;
        @(negedge clk_i);
        continue;
      end
      idle_count = 0;
      while (!end_seen) begin
        @(negedge clk_i);
        idle_count++;
        if (idle_count > StallCycles * (du_list.size() + item_list.size() + 1)) begin
          $fatal(1, "walk %0d stalled after %0d plans and %0d items", w, plans_seen, items_got);
        end
      end
      @(negedge clk_i);
      if (busy) $fatal(1, "busy after the end item");
      if (plans_seen != plan_list.size() || items_got != item_list.size()) begin
        $fatal(1, "walk %0d: %0d plans and %0d items, expected %0d and %0d", w, plans_seen,
               items_got, plan_list.size(), item_list.size());
      end
      if (du_sent != du_list.size()) $fatal(1, "walk %0d took %0d roots", w, du_sent);
      checking = 0;
      @(negedge clk_i);
    end
    $display("%0d walks (%0d flushed), %0d plans, %0d items checked", walks, flushes, roots_seen,
             items_seen);
    $display("plan latency from du to plan: mean %0d, worst %0d cycles",
             latency_sum / (latency_count == 0 ? 1 : latency_count), latency_max);
    $display("PASS tb_lnt_shift_plan");
    $finish;
  end

endmodule
