// ============================================================================
// tb_lnt_gls_reset.sv : netlist reset from unknown state
// ============================================================================

`timescale 1ns / 1ps

module tb_lnt_gls_reset #(
    parameter int unsigned NUM_STREAMS = 4,
    parameter int unsigned AXI_ADDR_W  = 40
);

  localparam realtime ClockHalf = 1.176ns;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RunCycles = 64;
  localparam int unsigned ControlCount = 7;

  // ==========================================================================
  // Clock and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n;

  always #(ClockHalf) clk = ~clk;

  logic                  s_axis_tready;
  logic [          31:0] prdata;
  logic                  pready;
  logic                  pslverr;
  logic [           3:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic                  m_axi_awvalid;
  logic [         127:0] m_axi_wdata;
  logic [          15:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_bready;
  logic                  irq;

  // Every input is held idle, so only the reset can make the outputs known
  lnt_prach_top #(
      .NUM_STREAMS(NUM_STREAMS),
      .AXI_ADDR_W (AXI_ADDR_W)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (1'b0),
      .s_axis_tvalid_i(1'b0),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i ('0),
      .s_axis_tuser_i ('0),
      .s_axis_tlast_i (1'b0),
      .psel_i         (1'b0),
      .penable_i      (1'b0),
      .pwrite_i       (1'b0),
      .paddr_i        ('0),
      .pwdata_i       ('0),
      .pstrb_i        ('0),
      .pprot_i        ('0),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axi_awid_o   (m_axi_awid),
      .m_axi_awaddr_o (m_axi_awaddr),
      .m_axi_awlen_o  (m_axi_awlen),
      .m_axi_awsize_o (m_axi_awsize),
      .m_axi_awburst_o(m_axi_awburst),
      .m_axi_awcache_o(m_axi_awcache),
      .m_axi_awprot_o (m_axi_awprot),
      .m_axi_awvalid_o(m_axi_awvalid),
      .m_axi_awready_i(1'b0),
      .m_axi_wdata_o  (m_axi_wdata),
      .m_axi_wstrb_o  (m_axi_wstrb),
      .m_axi_wlast_o  (m_axi_wlast),
      .m_axi_wvalid_o (m_axi_wvalid),
      .m_axi_wready_i (1'b0),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  ('0),
      .m_axi_bvalid_i (1'b0),
      .m_axi_bready_o (m_axi_bready),
      .irq_o          (irq)
  );

  // ==========================================================================
  // Checks
  // ==========================================================================

  logic [ControlCount-1:0] control;
  assign control = {s_axis_tready, pready, pslverr, m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq};

  int unsigned errors = 0;

  task automatic check_known(input string phase, input int unsigned cycle);
    if ($isunknown(control)) begin
      errors++;
      $display(
          "FAIL %s cycle %0d: tready %b pready %b pslverr %b awvalid %b wvalid %b bready %b irq %b",
          phase, cycle, s_axis_tready, pready, pslverr, m_axi_awvalid, m_axi_wvalid, m_axi_bready,
          irq);
    end
  endtask

  // Reset is asserted at the first edge with every flop unknown, checked from
  // the second edge, and then released on a falling edge
  initial begin
    rst_n = 1'b0;
    for (int unsigned cycle = 0; cycle < ResetCycles; cycle++) begin
      @(posedge clk);
      #0.1ns;
      if (cycle > 0) check_known("reset", cycle);
    end
    @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < RunCycles; cycle++) begin
      @(posedge clk);
      #0.1ns;
      check_known("run", cycle);
    end
    if (errors == 0) begin
      $display("PASS gls_reset_small");
    end else begin
      $display("FAIL gls_reset_small: %0d cycles with an unknown control output", errors);
    end
    $finish;
  end

endmodule
