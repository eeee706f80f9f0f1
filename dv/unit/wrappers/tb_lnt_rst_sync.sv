// ============================================================================
// tb_lnt_rst_sync.sv : reset synchronizer testbench
// ============================================================================

module tb_lnt_rst_sync #(
    parameter int unsigned Resets = 500
);

  localparam time ClockPeriod = 10ns;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic test_mode = 1'b0;
  logic rst_sync_n;
  string test_name;
  int unsigned bypass_checks;

  always #(ClockPeriod / 2) clk = ~clk;

  lnt_rst_sync u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_mode_i(test_mode),
      .rst_no     (rst_sync_n)
  );

  // Output low while the input is low, checked continuously
  always @(rst_n or rst_sync_n) begin
    #1ps;
    if (!test_mode && !rst_n && rst_sync_n !== 1'b0) begin
      $fatal(1, "output released at %0t while the input reset is asserted", $time);
    end
  end

  initial begin
    int unsigned edges;

    if (!$value$plusargs("test_name=%s", test_name)) begin
      test_name = "tb_lnt_rst_sync";
    end

    // Power-on reset before the first clock edge
    #1ns;
    rst_n = 1'b0;

    for (int unsigned index = 0; index < Resets; index++) begin
      // Assert at a random point, then release away from the edge
      #(1ns * ($urandom_range(1, 4) + 5 * $urandom_range(1)));
      rst_n = 1'b0;
      #1ps;
      if (rst_sync_n !== 1'b0) begin
        $fatal(1, "reset %0d: output not asserted immediately", index);
      end
      repeat ($urandom_range(1, 3)) @(posedge clk);
      @(negedge clk);
      #(1ns * $urandom_range(1, 3));
      rst_n = 1'b1;

      // Release on the second rising edge
      for (edges = 0; edges < 4; edges++) begin
        @(posedge clk);
        #1ps;
        if (rst_sync_n !== (edges >= 1)) begin
          $fatal(1, "reset %0d: output %b after %0d edges", index, rst_sync_n, edges + 1);
        end
      end

      // Bypass in test mode
      if ($urandom_range(3) == 0) begin
        test_mode = 1'b1;
        repeat (4) begin
          #(1ns * $urandom_range(1, 7));
          rst_n = ~rst_n;
          #1ps;
          if (rst_sync_n !== rst_n) begin
            $fatal(1, "reset %0d: test mode output %b, input %b", index, rst_sync_n, rst_n);
          end
          bypass_checks++;
        end
        rst_n = 1'b1;
        @(negedge clk);
        test_mode = 1'b0;
        repeat (3) @(posedge clk);
      end
    end

    if (bypass_checks < Resets / 2) begin
      $fatal(1, "weak coverage: %0d bypass checks", bypass_checks);
    end
    $display("PASS %s", test_name);
    $finish;
  end

  // Watchdog
  initial begin
    #(ClockPeriod * 20 * Resets);
    $fatal(1, "watchdog expired");
  end

endmodule
