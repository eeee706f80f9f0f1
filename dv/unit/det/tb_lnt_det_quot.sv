// ============================================================================
// tb_lnt_det_quot.sv : exhaustive check of the quotient by 839
// ============================================================================

module tb_lnt_det_quot;

  import lnt_prach_pkg::*;

  localparam time ClockPeriod = 10ns;
  localparam int unsigned Latency = 3;
  localparam int unsigned Values = 1 << 20;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic valid = 1'b0;
  logic [19:0] value = '0;
  logic out_valid;
  logic [9:0] quot;
  logic [LraW-1:0] rem;

  int unsigned sent[$];
  int unsigned checked = 0;
  int unsigned ghost_checked = 0;
  int unsigned zone_checked = 0;

  always #(ClockPeriod / 2) clk = ~clk;

  lnt_det_quot u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .valid_i(valid),
      .value_i(value),
      .valid_o(out_valid),
      .quot_o (quot),
      .rem_o  (rem)
  );

  always @(posedge clk) begin
    if (out_valid) begin
      int unsigned x;
      x = sent.pop_front();
      if (quot != 10'(x / LraLong) || rem != LraW'(x % LraLong)) begin
        $fatal(1, "x %0d: quotient %0d remainder %0d, want %0d %0d", x, quot, rem,
               x / LraLong, x % LraLong);
      end
      checked++;
    end
  end

  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    for (int unsigned x = 0; x < Values; x++) begin
      valid <= 1'b1;
      value <= 20'(x);
      sent.push_back(x);
      @(posedge clk);
      // Gaps keep the operands held between values
      if (x % 4099 == 0) begin
        valid <= 1'b0;
        repeat (2) @(posedge clk);
      end
    end
    valid <= 1'b0;
    repeat (Latency + 2) @(posedge clk);
    if (checked != Values) $fatal(1, "%0d of %0d results", checked, Values);
    for (int du = 1; du <= 419; du++) begin
      int unsigned one;
      int unsigned two;
      one = (du * 1024 + 419) / LraLong;
      two = (du * 2048 + 419) / LraLong;
      // round(k du N / L) by real arithmetic, away from the exact half
      if (one != int'($floor(real'(du) * 1024.0 / 839.0 + 0.5)) ||
          two != int'($floor(real'(du) * 2048.0 / 839.0 + 0.5))) begin
        $fatal(1, "ghost offset of du %0d", du);
      end
      ghost_checked++;
    end
    for (int d = 0; d < LraLong; d++) begin
      if ((d * 1024 + 838) / LraLong != int'($ceil(real'(d) * 1024.0 / 839.0))) begin
        $fatal(1, "zone start of D %0d", d);
      end
      zone_checked++;
    end
    $display("tb_lnt_det_quot: %0d dividends, %0d shift distances, %0d zone starts", checked,
             ghost_checked, zone_checked);
    $display("PASS det_quot");
    $finish;
  end

endmodule
