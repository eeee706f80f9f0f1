// ============================================================================
// tb_lnt_top_smoke.sv : occasions of two contexts through the top level
// ============================================================================

module tb_lnt_top_smoke #(
    parameter int unsigned NUM_STREAMS = 16,
    parameter int unsigned Cycles      = 400_000
);

  localparam time ClockPeriod = 10ns;
  localparam int unsigned AddrW = 40;
  localparam logic [AddrW-1:0] RingBase = 40'h80_0000_0000;
  localparam int unsigned RingSize = 128;
  localparam logic [7:0] Tag = 8'h5a;
  localparam int unsigned Occasions = 3;
  localparam logic [7:0] WalkTag = 8'h77;
  // Context 0 is used throughout, and context 1 sends one occasion whose tag
  // context 0 also has queued
  localparam logic [14:0] Global = 15'h0000;
  localparam logic [14:0] Page0 = 15'h1000;
  localparam logic [14:0] Page1 = 15'h2000;
  localparam logic [AddrW-1:0] RingBase1 = RingBase + 40'h1_0000;

  // Reset falls before the first clock edge, so every flop is cleared by it
  // and no assertion samples the state before reset
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  initial #1ns rst_n = 1'b0;
  always #(ClockPeriod / 2) clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------

  logic             tvalid = 1'b0;
  logic             tready;
  logic [    127:0] tdata = '0;
  logic [     23:0] tuser = '0;
  logic             tlast = 1'b0;
  logic             psel = 1'b0;
  logic             penable = 1'b0;
  logic             pwrite = 1'b0;
  logic [     14:0] paddr = '0;
  logic [     31:0] pwdata = '0;
  logic [     31:0] prdata;
  logic             pready;
  logic             pslverr;
  logic [      3:0] awid;
  logic [AddrW-1:0] awaddr;
  logic [      7:0] awlen;
  logic [      2:0] awsize;
  logic [      1:0] awburst;
  logic [      3:0] awcache;
  logic [      2:0] awprot;
  logic             awvalid;
  logic             awready;
  logic [    127:0] wdata;
  logic [     15:0] wstrb;
  logic             wlast;
  logic             wvalid;
  logic             wready;
  logic [      1:0] bresp;
  logic             bvalid;
  logic             bready;
  logic             irq;

  lnt_prach_top #(
      .NUM_STREAMS(NUM_STREAMS),
      .AXI_ADDR_W (AddrW)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (1'b0),
      .s_axis_tvalid_i(tvalid),
      .s_axis_tready_o(tready),
      .s_axis_tdata_i (tdata),
      .s_axis_tuser_i (tuser),
      .s_axis_tlast_i (tlast),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hf),
      .pprot_i        (3'b000),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_bid_i    (4'd0),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .irq_o          (irq)
  );

  initial begin
    repeat (Cycles) @(posedge clk);
    $fatal(1, "watchdog expired");
  end

  // --------------------------------------------------------------------------
  // Memory model: one burst at a time, OKAY responses
  // --------------------------------------------------------------------------

  logic [127:0] memory[logic [AddrW-1:0]];
  logic [AddrW-1:0] burst_addr;
  int unsigned bursts = 0;
  bit burst_open = 0;

  assign awready = !burst_open && !bvalid;
  assign wready  = burst_open;
  assign bresp   = 2'b00;

  always @(posedge clk) begin
    if (!rst_n) begin
      burst_open <= 0;
      bvalid <= 1'b0;
    end else begin
      if (awvalid && awready) begin
        burst_addr <= awaddr;
        burst_open <= 1;
      end
      if (wvalid && wready) begin
        memory[burst_addr] = wdata;
        burst_addr <= burst_addr + 16;
        if (wlast) begin
          burst_open <= 0;
          bvalid <= 1'b1;
          bursts++;
        end
      end
      if (bvalid && bready) bvalid <= 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // APB host, driven on the falling edge
  // --------------------------------------------------------------------------

  task automatic apb(input bit write, input logic [14:0] addr, input logic [31:0] data,
                     output logic [31:0] rdata);
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    do @(posedge clk); while (!pready);
    rdata = prdata;
    if (pslverr) $fatal(1, "PSLVERR at address %h", addr);
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic write_reg(logic [14:0] addr, logic [31:0] data);
    logic [31:0] unused;
    apb(1'b1, addr, data, unused);
  endtask

  task automatic read_reg(logic [14:0] addr, output logic [31:0] data);
    apb(1'b0, addr, '0, data);
  endtask

  // --------------------------------------------------------------------------
  // Stream source
  // --------------------------------------------------------------------------

  task automatic send_occasion(logic [7:0] tag, int streams, int symbols, int beats = 36,
                               int ctx = 0);
    for (int row = 0; row < streams * symbols; row++) begin
      for (int t = 0; t < beats; t++) begin
        @(negedge clk);
        tvalid = 1'b1;
        for (int k = 0; k < 8; k++) tdata[16*k+:16] = 16'($signed($urandom_range(4000)) - 2000);
        tuser = {2'(ctx), 2'b00, 4'(t / 3 % 4), tag, 4'(row / streams), 4'(row % streams)};
        tlast = (row == streams * symbols - 1) && (t == beats - 1);
        do @(posedge clk); while (!tready);
      end
    end
    @(negedge clk);
    tvalid = 1'b0;
    tlast  = 1'b0;
  endtask

  // --------------------------------------------------------------------------
  // Main sequence
  // --------------------------------------------------------------------------

  initial begin
    string test_name;
    logic [31:0] data;
    logic [127:0] header;
    int unsigned count;
    int unsigned prod;
    int unsigned index;
    if (!$value$plusargs("test_name=%s", test_name)) test_name = "tb_lnt_top_smoke";

    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (5) @(posedge clk);

    read_reg(Global + 15'h000, data);
    if (data != 32'h4c4e5450) $fatal(1, "ID %h", data);
    read_reg(Global + 15'h004, data);
    if (data[12:8] != 5'(NUM_STREAMS)) $fatal(1, "CAPS %h", data);

    // Rings and enables of contexts 0 and 1
    write_reg(Global + 15'h008, 32'h1);
    write_reg(Page0 + 15'h040, RingBase[31:0]);
    write_reg(Page0 + 15'h044, 32'(RingBase[AddrW-1:32]));
    write_reg(Page0 + 15'h048, RingSize);
    write_reg(Page0 + 15'h050, 0);
    write_reg(Page0 + 15'h018, 32'hff);
    write_reg(Page0 + 15'h008, 32'h3);
    write_reg(Page1 + 15'h040, RingBase1[31:0]);
    write_reg(Page1 + 15'h044, 32'(RingBase1[AddrW-1:32]));
    write_reg(Page1 + 15'h048, RingSize);
    write_reg(Page1 + 15'h050, 0);
    write_reg(Page1 + 15'h008, 32'h3);

    // Four streams, two symbols, LRA 139, one root, pushed for every occasion
    // and for one more that is aborted while it waits for data
    for (int n = 0; n <= Occasions + 1; n++) begin
      logic [14:0] page;
      page = (n == Occasions + 1) ? Page1 : Page0;
      write_reg(page + 15'h020, {
                3'd0, 4'd2, 4'd1, 4'd2, 3'd2, 5'd2, 1'b0, 8'(Tag + ((n == Occasions + 1) ? 1 : n))
                });
      write_reg(page + 15'h024, {1'b0, 7'd8, 7'd8, 10'd13, 7'd1});
      write_reg(page + 15'h028, {12'd0, 4'd2, 16'h0400});
      write_reg(page + 15'h02c, {1'b0, 15'd64, 1'b0, 15'd64});
      write_reg(page + 15'h100, 32'd25 + 32'(n));
      write_reg(page + 15'h00c, 32'h1);
      read_reg(page + 15'h01c, data);
      if (!data[0]) $fatal(1, "push rejected, PUSH_RESULT %h", data);
    end

    // The occasion of context 1 arrives first and takes its own descriptor,
    // although context 0 waits for the same tag
    send_occasion(8'(Tag + 1), 4, 2, 36, 1);

    // Back to back, the third waits for a free half
    // The first is aborted while it is in processing
    for (int n = 0; n < Occasions; n++) begin
      send_occasion(8'(Tag + n), 4, 2);
      if (n == 0) begin
        repeat (100) @(posedge clk);
        write_reg(Page0 + 15'h00c, {16'd0, Tag, 8'h02});
      end
    end

    // The last descriptor is the oldest unreported one once the others are done
    do begin
      repeat (50) @(posedge clk);
      read_reg(Page0 + 15'h010, data);
    end while (data[8:4] != 5'd1);
    write_reg(Page0 + 15'h00c, {16'd0, 8'(Tag + Occasions), 8'h02});

    // Reports committed in push order
    do begin
      repeat (50) @(posedge clk);
      read_reg(Global + 15'h010, data);
    end while (!data[0]);
    read_reg(Page0 + 15'h04c, data);
    prod  = data;
    index = 0;
    for (int n = 0; n <= Occasions; n++) begin
      logic [AddrW-1:0] addr;
      addr   = RingBase + AddrW'(16 * index);
      header = memory.exists(addr) ? memory[addr] : 'x;
      count  = header[38:32];
      if (header[3:0] != 4'd1 || header[15:8] != 8'(Tag + n) || header[31:16] != 16'(n)
          || header[7:4] != ((n == 0 || n == Occasions) ? 4'd9 : 4'd0)) begin
        $fatal(1, "report %0d header %h", n, header);
      end
      $display("report %0d: header %h, %0d detections", n, header, count);
      index += count + 1;
    end
    if (prod != index) $fatal(1, "producer %0d for %0d records", prod, index);
    read_reg(Page0 + 15'h014, data);
    if (!data[0] || !irq) $fatal(1, "report interrupt missing, IRQ_STATUS %h", data);
    if (data[4]) $fatal(1, "an abort missed, IRQ_STATUS %h", data);

    // The report of context 1 is alone in its own ring, with sequence number 0
    read_reg(Page1 + 15'h04c, data);
    header = memory.exists(RingBase1) ? memory[RingBase1] : 'x;
    if (header[3:0] != 4'd1 || header[7:4] != 4'd0 || header[15:8] != 8'(Tag + 1)
        || header[31:16] != 16'd0 || data != 32'(header[38:32]) + 1) begin
      $fatal(1, "context 1 report %h, producer %0d", header, data);
    end
    $display("context 1 report: header %h", header);
    $display("idle after cycle %0d, %0d bursts", cycle, bursts);

    // Restricted set of type A with NCS 839, where no root has a shift: the
    // walk correlates nothing and the report is a header alone
    write_reg(Page0 + 15'h014, 32'hff);
    write_reg(Page0 + 15'h020, {2'd1, 1'b0, 4'd1, 4'd1, 4'd1, 3'd2, 5'd2, 1'b1, WalkTag});
    write_reg(Page0 + 15'h024, {1'b0, 7'd4, 7'd0, 10'd839, 7'd2});
    write_reg(Page0 + 15'h100, 32'd25);
    write_reg(Page0 + 15'h104, 32'd470);
    write_reg(Page0 + 15'h00c, 32'h1);
    read_reg(Page0 + 15'h01c, data);
    if (!data[0]) $fatal(1, "restricted push rejected, PUSH_RESULT %h", data);
    send_occasion(WalkTag, 4, 1, 216);
    do begin
      repeat (50) @(posedge clk);
      read_reg(Global + 15'h010, data);
    end while (!data[0]);
    read_reg(Page0 + 15'h04c, data);
    if (data != prod + 1) $fatal(1, "producer %0d after a header-only report at %0d", data, prod);
    header = memory.exists(RingBase + AddrW'(16 * prod)) ? memory[RingBase+AddrW'(16*prod)] : 'x;
    if (header[3:0] != 4'd1 || header[7:4] != 4'd0 || header[15:8] != WalkTag
        || header[31:16] != 16'(Occasions + 1) || header[38:32] != 7'd0 || !header[44]
        || header[47:46] != 2'd0 || header[63:61] != 3'd0 || header[79:78] != 2'd0
        || header[109:80] != '0 || header[111:110] != 2'd1 || header[127:112] != 16'd0) begin
      $fatal(1, "header-only report %h", header);
    end
    $display("walk without a correlated root: header %h", header);

    // Every domain is off again once the block is idle
    repeat (20) @(posedge clk);
    if (u_dut.dom_en != '0) $fatal(1, "domains %b still clocked when idle", u_dut.dom_en);
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
