// ============================================================================
// tb_lnt_clk_gate.sv : clock gate testbench
// ============================================================================

module tb_lnt_clk_gate #(
    parameter int unsigned Cycles = 20_000
);

  localparam time ClockPeriod = 10ns;
  localparam time HalfPeriod = ClockPeriod / 2;

  logic clk = 1'b0;
  string test_name;
  int unsigned cycle;

  always #(HalfPeriod) clk = ~clk;

  // --------------------------------------------------------------------------
  // Enables changing at any time
  // --------------------------------------------------------------------------

  logic async_enable = 1'b0;
  logic async_test_enable = 1'b0;
  logic async_clk;
  logic async_expected;
  int unsigned async_pulses;
  int unsigned async_high_changes;
  time gated_rise_time;

  lnt_clk_gate u_async (
      .clk_i    (clk),
      .en_i     (async_enable),
      .test_en_i(async_test_enable),
      .clk_o    (async_clk)
  );

  // Enable and test enable toggle at random times, also while the clock is high
  initial begin
    forever begin
      #(1ns * $urandom_range(1, 13) + 100ps);
      async_enable = ~async_enable;
      async_high_changes += clk;
    end
  end

  initial begin
    forever begin
      #(1ns * $urandom_range(20, 200) + 300ps);
      async_test_enable = ~async_test_enable;
    end
  end

  // Enable value at the end of the low phase
  always @(negedge clk) begin
    #(HalfPeriod - 1ps);
    async_expected = async_enable || async_test_enable;
  end

  // Edges of the gated clock only at edges of the input clock, which rises
  // at odd multiples of the half period
  always @(posedge async_clk) begin
    if (cycle > 1 && $time % ClockPeriod != HalfPeriod) begin
      $fatal(1, "gated clock rose at %0t without an input clock edge", $time);
    end
    gated_rise_time = $time;
    async_pulses++;
  end

  always @(negedge async_clk) begin
    if (cycle > 1 && ($time % ClockPeriod != 0 || $time - gated_rise_time != HalfPeriod)) begin
      $fatal(1, "gated clock fell at %0t, pulse width %0t", $time, $time - gated_rise_time);
    end
  end

  // Pulse present exactly when the latched enable was set
  always @(posedge clk) begin
    #1ps;
    if (cycle > 1 && async_clk !== async_expected) begin
      $fatal(1, "cycle %0d: gated clock %b, enable at latch close %b", cycle, async_clk,
             async_expected);
    end
  end

  // --------------------------------------------------------------------------
  // Enable from a flop on the input clock
  // --------------------------------------------------------------------------

  logic sync_enable_q = 1'b0;
  logic sync_clk;
  logic [15:0] source_q = '0;
  logic [15:0] sink_q;
  logic [15:0] sink_expected;
  int unsigned sync_pulses;

  lnt_clk_gate u_sync (
      .clk_i    (clk),
      .en_i     (sync_enable_q),
      .test_en_i(1'b0),
      .clk_o    (sync_clk)
  );

  always_ff @(posedge clk) begin
    sync_enable_q <= ($urandom_range(2) != 0);
    source_q      <= source_q + 16'd1;
  end

  // Gated flop must capture the value from before the edge
  always_ff @(posedge sync_clk) begin
    sink_q <= source_q;
  end

  always @(posedge clk) begin
    if (sync_enable_q) begin
      sink_expected = source_q;
      sync_pulses++;
    end
    #1ps;
    if (cycle > 1 && sink_q !== sink_expected) begin
      $fatal(1, "cycle %0d: gated flop holds %h, expected %h", cycle, sink_q, sink_expected);
    end
  end

  // --------------------------------------------------------------------------
  // Run control
  // --------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "tb_lnt_clk_gate";
    end
    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
    end
    if (async_pulses < Cycles / 4 || async_pulses > Cycles * 9 / 10 || async_high_changes < 1000 ||
        sync_pulses < Cycles / 2) begin
      $fatal(1, "weak coverage: pulses %0d and %0d, enable changes while high %0d", async_pulses,
             sync_pulses, async_high_changes);
    end
    $display("PASS %s", test_name);
    $finish;
  end

  // Watchdog
  initial begin
    #(ClockPeriod * 2 * Cycles);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

endmodule
