// ============================================================================
// tb_lnt_fifo.sv : FIFO testbench against a queue model
// ============================================================================

module tb_lnt_fifo #(
    parameter int unsigned Depth  = 4,
    parameter int unsigned Width  = 16,
    parameter int unsigned Cycles = 40_000
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam time ClockPeriod = 10ns;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic flush;
  logic in_valid;
  logic in_ready;
  logic [Width-1:0] in_data;
  logic out_valid;
  logic out_ready;
  logic [Width-1:0] out_data;
  logic [CountWidth-1:0] count;

  logic [Width-1:0] model_queue[$];
  bit model_ready;
  string test_name;
  int unsigned cycle;
  int unsigned pushes;
  int unsigned pops;
  int unsigned full_stalls;
  int unsigned flushes;
  int unsigned resets;
  int unsigned early_attempts;

  always #(ClockPeriod / 2) clk = ~clk;

  lnt_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------

  initial begin
    repeat (Cycles + 1000) @(posedge clk);
    $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  // --------------------------------------------------------------------------
  // Reset in mid-traffic
  // --------------------------------------------------------------------------

  // Reset is asserted at a random point inside a cycle, away from both edges,
  // and spans at least one rising edge.
  initial begin
    #(ClockPeriod * 3 + 3ns);
    rst_n = 1'b1;
    forever begin
      repeat (200 + $urandom_range(2000)) @(posedge clk);
      #(1ns * ($urandom_range(1, 4) + 5 * $urandom_range(1)));
      rst_n = 1'b0;
      resets++;
      repeat (1 + $urandom_range(3)) @(posedge clk);
      @(negedge clk);
      #1ns;
      rst_n = 1'b1;
    end
  end

  always @(negedge rst_n) begin
    model_queue.delete();
    model_ready = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Stimulus and checks
  // --------------------------------------------------------------------------

  task automatic check_outputs();
    if (out_valid !== (model_queue.size() != 0)) begin
      $fatal(1, "cycle %0d: out_valid %b, model holds %0d", cycle, out_valid, model_queue.size());
    end
    if (in_ready !== model_ready) begin
      $fatal(1, "cycle %0d: in_ready %b, expected %b", cycle, in_ready, model_ready);
    end
    if (count !== CountWidth'(model_queue.size())) begin
      $fatal(1, "cycle %0d: count %0d, expected %0d", cycle, count, model_queue.size());
    end
    if (model_queue.size() != 0 && out_data !== model_queue[0]) begin
      $fatal(1, "cycle %0d: out_data %h, expected %h", cycle, out_data, model_queue[0]);
    end
  endtask

  initial begin
    int unsigned valid_percent;
    int unsigned ready_percent;
    bit push;
    bit pop;

    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "tb_lnt_fifo";
    end
    flush     = 1'b0;
    in_valid  = 1'b0;
    out_ready = 1'b0;
    in_data   = '0;

    for (cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);

      // New traffic profile every 500 cycles, from drain-bound to fill-bound
      if (cycle % 500 == 0) begin
        valid_percent = $urandom_range(10, 100);
        ready_percent = $urandom_range(10, 100);
      end

      if (rst_n) begin
        check_outputs();
      end else if (in_ready !== 1'b0 || out_valid !== 1'b0) begin
        $fatal(1, "cycle %0d: handshake active in reset", cycle);
      end

      flush     = ($urandom_range(199) == 0);
      in_valid  = ($urandom_range(99) < valid_percent);
      out_ready = ($urandom_range(99) < ready_percent);
      in_data   = Width'($urandom);

      // Offer a beat in reset and in the first cycle after it
      if (!rst_n) begin
        flush    = 1'b0;
        in_valid = 1'b1;
        early_attempts++;
      end

      @(posedge clk);
      if (!rst_n) begin
        continue;
      end

      // Inputs and ready were stable since the falling edge
      push = in_valid && in_ready;
      pop  = out_valid && out_ready;
      full_stalls += (in_valid && !in_ready);
      if (flush) begin
        flushes++;
        model_queue.delete();
      end else begin
        if (pop) begin
          void'(model_queue.pop_front());
          pops++;
        end
        if (push) begin
          model_queue.push_back(in_data);
          pushes++;
        end
      end
      model_ready = (model_queue.size() < Depth);
    end

    // Coverage floor
    if (pushes < Cycles / 10 || pops < Cycles / 10 || full_stalls < 100 || flushes < 20 ||
        resets < 5) begin
      $fatal(1, "weak coverage: pushes %0d pops %0d full stalls %0d flushes %0d resets %0d",
             pushes, pops, full_stalls, flushes, resets);
    end
    $display("pushes %0d pops %0d full stalls %0d flushes %0d resets %0d", pushes, pops,
             full_stalls, flushes, resets);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
