// ============================================================================
// tb_fv_lnt_fifo.sv : random stimulus for the lnt_fifo formal harness
// ============================================================================

module tb_fv_lnt_fifo #(
    parameter int unsigned Depth  = 3,
    parameter int unsigned Width  = 2,
    parameter int unsigned Cycles = 20_000
);

  localparam time ClockPeriod = 10ns;

  logic             clk = 1'b0;
  logic             rst_n = 1'b0;
  logic             flush;
  logic             in_valid;
  logic [Width-1:0] in_data;
  logic             out_ready;
  logic             pick;

  always #(ClockPeriod / 2) clk = ~clk;

  fv_lnt_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_harness (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .flush_i    (flush),
      .in_valid_i (in_valid),
      .in_data_i  (in_data),
      .out_ready_i(out_ready),
      .pick_i     (pick)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  initial begin
    int unsigned picked;
    flush     = 1'b0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    pick      = 1'b0;
    picked    = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      if (u_harness.tracked_out) begin
        picked++;
      end
      flush     <= ($urandom_range(99) == 0);
      in_valid  <= ($urandom_range(2) != 0);
      in_data   <= Width'($urandom);
      out_ready <= ($urandom_range(2) != 0);
      pick      <= ($urandom_range(3) == 0);
    end

    if (picked == 0) begin
      $fatal(1, "no tracked word left the FIFO");
    end
    $display("PASS tb_fv_lnt_fifo (%0d tracked words)", picked);
    $finish;
  end

endmodule
