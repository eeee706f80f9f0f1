// ============================================================================
// tb_lnt_prach.sv : top-level testbench driven by host and beat scripts
// ============================================================================

`timescale 1ns / 1ps

module tb_lnt_prach #(
    parameter int unsigned NUM_STREAMS  = 16,
    parameter int unsigned NUM_CONTEXTS = 4,
    parameter int unsigned AXI_ADDR_W   = 40
);

  localparam realtime ClockHalf = 1.176ns;
  localparam int unsigned MaxRecords = 65;
  localparam int unsigned NumDomains = 13;

  // ==========================================================================
  // Register pages
  // ==========================================================================

  typedef logic [14:0] apb_addr_t;
  typedef logic [11:0] offset_t;

  localparam int unsigned NumPages = NUM_CONTEXTS + 1;
  localparam int unsigned PageBytes = 'h1000;

  localparam offset_t RegId = 12'h000;
  localparam offset_t RegCtrl = 12'h008;
  localparam offset_t RegCmd = 12'h00C;
  localparam offset_t RegStatus = 12'h010;
  localparam offset_t RegIrqStatus = 12'h014;
  localparam offset_t RegIrqEnable = 12'h018;
  localparam offset_t RegPushResult = 12'h01C;
  localparam offset_t RegIrqSummary = 12'h01C;
  localparam offset_t RegRingProd = 12'h04C;
  localparam offset_t RegRingCons = 12'h050;
  localparam offset_t RegWaddr = 12'h070;
  localparam offset_t RegWdata = 12'h074;
  localparam offset_t RegWstatus = 12'h07C;

  localparam int unsigned CmdPush = 0;
  localparam int unsigned CmdResume = 2;
  localparam int unsigned CmdReset = 3;
  localparam int unsigned StatusResetting = 10;

  // page 0 is global, context c is page c + 1
  function automatic apb_addr_t page_addr(input int page, input offset_t offset);
    return apb_addr_t'(page * PageBytes) | apb_addr_t'(offset);
  endfunction

  function automatic apb_addr_t ctx_addr(input int ctx, input offset_t offset);
    return page_addr(ctx + 1, offset);
  endfunction

  function automatic int page_of(input apb_addr_t addr);
    return int'(addr[14:12]);
  endfunction

  function automatic bit is_ctx_reg(input apb_addr_t addr, input offset_t offset);
    return page_of(addr) >= 1 && page_of(addr) <= NUM_CONTEXTS && addr[11:0] == offset;
  endfunction

  // Host scripts give the whole paddr_i value in four hex digits. A shorter
  // address is left from the map without pages and is refused.
  function automatic apb_addr_t host_addr(input string token);
    logic [31:0] value;
    value = token.atohex();
    if (token.len() != 4 || value > 32'h7FFF)
      $fatal(1, "host address %s is not a 15-bit address in four digits", token);
    return value[14:0];
  endfunction

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  realtime last_edge = 0;

  always #(ClockHalf) clk = ~clk;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    last_edge = $realtime;
  end

  logic                  s_axis_tvalid;
  logic                  s_axis_tready;
  logic [         127:0] s_axis_tdata;
  logic [          23:0] s_axis_tuser;
  logic                  s_axis_tlast;
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [          14:0] paddr;
  logic [          31:0] pwdata;
  logic [           3:0] pstrb;
  logic [           2:0] pprot;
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
  logic                  m_axi_awready;
  logic [         127:0] m_axi_wdata;
  logic [          15:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_wready;
  logic [           3:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  m_axi_bvalid;
  logic                  m_axi_bready;
  logic                  irq;

  lnt_prach_top #(
      .NUM_STREAMS (NUM_STREAMS),
      .NUM_CONTEXTS(NUM_CONTEXTS),
      .AXI_ADDR_W  (AXI_ADDR_W)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .test_en_i      (1'b0),
      .s_axis_tvalid_i(s_axis_tvalid),
      .s_axis_tready_o(s_axis_tready),
      .s_axis_tdata_i (s_axis_tdata),
      .s_axis_tuser_i (s_axis_tuser),
      .s_axis_tlast_i (s_axis_tlast),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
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
      .m_axi_awready_i(m_axi_awready),
      .m_axi_wdata_o  (m_axi_wdata),
      .m_axi_wstrb_o  (m_axi_wstrb),
      .m_axi_wlast_o  (m_axi_wlast),
      .m_axi_wvalid_o (m_axi_wvalid),
      .m_axi_wready_i (m_axi_wready),
      .m_axi_bid_i    (m_axi_bid),
      .m_axi_bresp_i  (m_axi_bresp),
      .m_axi_bvalid_i (m_axi_bvalid),
      .m_axi_bready_o (m_axi_bready),
      .irq_o          (irq)
  );

  tb_ru_source source (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tvalid_o(s_axis_tvalid),
      .tready_i(s_axis_tready),
      .tdata_o (s_axis_tdata),
      .tuser_o (s_axis_tuser),
      .tlast_o (s_axis_tlast)
  );

  tb_axi_mem #(
      .AddrWidth(AXI_ADDR_W),
      .Rings    (NUM_CONTEXTS)
  ) memory (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (m_axi_awid),
      .awaddr_i (m_axi_awaddr),
      .awlen_i  (m_axi_awlen),
      .awsize_i (m_axi_awsize),
      .awburst_i(m_axi_awburst),
      .awcache_i(m_axi_awcache),
      .awprot_i (m_axi_awprot),
      .awvalid_i(m_axi_awvalid),
      .awready_o(m_axi_awready),
      .wdata_i  (m_axi_wdata),
      .wstrb_i  (m_axi_wstrb),
      .wlast_i  (m_axi_wlast),
      .wvalid_i (m_axi_wvalid),
      .wready_o (m_axi_wready),
      .bid_o    (m_axi_bid),
      .bresp_o  (m_axi_bresp),
      .bvalid_o (m_axi_bvalid),
      .bready_i (m_axi_bready)
  );

  // ==========================================================================
  // Port assertions
  // ==========================================================================

  // Checked without a disable because no port may accept a transfer in reset.
  assert property (@(posedge clk) !rst_n |-> !s_axis_tready && !pready && !m_axi_awvalid &&
                   !m_axi_wvalid && !m_axi_bready && !irq)
  else $fatal(1, "a port is active in reset");

  // The logic behind the ports leaves reset at the second edge after rst_ni
  // rises, so both edges must still see every port quiet.
  logic ports_quiet;
  assign ports_quiet = !s_axis_tready && !pready && !m_axi_awvalid && !m_axi_wvalid &&
      !m_axi_bready && !irq;

  assert property (@(posedge clk) $rose(rst_n) |-> ports_quiet)
  else $fatal(1, "a port is active at the first edge after reset");

  assert property (@(posedge clk) $rose(rst_n) |=> ports_quiet)
  else $fatal(1, "a port is active at the second edge after reset");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready |=>
                   m_axi_awvalid && $stable(
      m_axi_awaddr
  ) && $stable(
      m_axi_awlen
  ))
  else $fatal(1, "AW changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready |=>
                   m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else $fatal(1, "W changed before its handshake");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axis_tready, pready, m_axi_awvalid, m_axi_wvalid, m_axi_bready, irq}
  ))
  else $fatal(1, "control output unknown");

  assert property (@(posedge clk) disable iff (!rst_n) psel && penable && pready |-> !$isunknown(
      {pslverr, pwrite ? 32'd0 : prdata}
  ))
  else $fatal(1, "APB response unknown");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> !$isunknown(
      {m_axi_awaddr, m_axi_awlen}
  ))
  else $fatal(1, "AW payload unknown");

  assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid |-> !$isunknown(
      {m_axi_wdata, m_axi_wlast}
  ))
  else $fatal(1, "W payload unknown");

  bit trace_beats = 0;
  initial trace_beats = $test$plusargs("trace_beats");
  always @(posedge clk) begin
    if (trace_beats && rst_n && s_axis_tvalid && $sampled(s_axis_tready))
      $display(
          "beat %0d context %0d stream %0d symbol %0d tag %0d exp %0d last %0d",
          cycle,
          s_axis_tuser[23:22],
          s_axis_tuser[3:0],
          s_axis_tuser[7:4],
          s_axis_tuser[15:8],
          s_axis_tuser[19:16],
          s_axis_tlast
      );
  end

  // Detector jobs, flushes and pending bits
  // The pending bits are read inside the detector, because no port shows them.
  // A netlist keeps none of these names, so its run leaves the trace out.
`ifndef LNT_NETLIST
  bit trace_jobs = 0;
  logic [lnt_prach_pkg::QueueDepth-1:0] traced_pending = '0;
  initial trace_jobs = $test$plusargs("trace_jobs");
  always @(posedge clk) begin
    if (trace_jobs && rst_n) begin
      if ($sampled(dut.corr_start))
        $display("corr start %0d entry %0d", cycle, $sampled(dut.corr_ctx.cfg.entry));
      if ($sampled(dut.job_valid && dut.job_ready))
        $display("job in %0d entry %0d ctx %0d status %0d", cycle, $sampled(dut.job.cfg.entry),
                 $sampled(dut.job.cfg.ctx), $sampled(dut.job.status));
      if ($sampled(dut.det_flush))
        $display("det flush %0d entry %0d", cycle, $sampled(dut.det_flush_entry));
      if ($sampled(dut.report_start || dut.report_drop))
        $display("job out %0d entry %0d %s", cycle, $sampled(dut.report_start_entry),
                 $sampled(dut.report_start) ? "start" : "drop");
      if ($sampled(dut.u_det.pending_q) != traced_pending)
        $display("pending %0d %04h", cycle, $sampled(dut.u_det.pending_q));
      traced_pending <= $sampled(dut.u_det.pending_q);
    end
  end
`endif

  bit trace_axi = 0;
  initial trace_axi = $test$plusargs("trace_axi");
  always @(posedge clk) begin
    if (trace_axi && rst_n && ($sampled(
            m_axi_awvalid
        ) || $sampled(
            m_axi_wvalid
        ) || $sampled(
            m_axi_bvalid
        )))
      $display(
          "port %0d aw %b%b w %b%b%b b %b%b",
          cycle,
          $sampled(
              m_axi_awvalid
          ),
          $sampled(
              m_axi_awready
          ),
          $sampled(
              m_axi_wvalid
          ),
          $sampled(
              m_axi_wready
          ),
          $sampled(
              m_axi_wlast
          ),
          $sampled(
              m_axi_bvalid
          ),
          $sampled(
              m_axi_bready
          )
      );
  end

  // ==========================================================================
  // Cover points
  // ==========================================================================

  // Looks inside the design for the busy flag of the Cholesky engine. A push
  // accepted beyond the packets received is an occasion queued behind every
  // occasion in processing.
  logic chol_busy;
  bit next_queued = 0;
  bit rst_n_q = 0;
  bit chol_busy_q = 0;
  int unsigned chol_reset_hits = 0;

  assign chol_busy = dut.chol_busy;

  always @(posedge clk) next_queued <= pushes_accepted > source.last_beat_cycle.size();

  cover property (@(posedge clk) $fell(rst_n) && $past(chol_busy) && $past(next_queued));

  // Cover actions run only in coverage builds, so the count that a test checks
  // is kept here.
  always @(posedge clk) begin
    if (rst_n_q && !rst_n && chol_busy_q && next_queued) chol_reset_hits++;
    rst_n_q <= rst_n;
    chol_busy_q <= chol_busy;
  end

  // cycle in which the Cholesky busy flag last rose
  longint unsigned chol_rise_cycle = 0;

  always @(posedge clk) if (chol_busy && !chol_busy_q) chol_rise_cycle <= cycle;

  // ==========================================================================
  // APB4 host
  // ==========================================================================

  // Inputs are sampled before the edge and driven 100 ps after it, so that no
  // DUT clock, gated or not, sees a change in the cycle it was made.
  clocking apb_cb @(posedge clk);
    default input #1step;
    input pready, prdata, pslverr, irq;
  endclocking

  localparam realtime DriveSkew = 100ps;
  logic [7:0] irq_enable_shadow[NumPages];
  realtime apb_free_at = -1.0;

  semaphore apb_lock = new(1);
  bit push_pending[NUM_CONTEXTS];
  int unsigned pushes_accepted = 0;

  initial begin
    foreach (irq_enable_shadow[p]) irq_enable_shadow[p] = '0;
    foreach (push_pending[c]) push_pending[c] = 0;
  end

  function automatic bit other_irq_enabled(input int page);
    foreach (irq_enable_shadow[p]) if (p != page && irq_enable_shadow[p] != '0) return 1;
    return 0;
  endfunction

  // percentage of transfers started right after the previous one
  int unsigned apb_back_to_back = 30;

  // wait states allowed on the next transfer, two only for the one after reset
  int unsigned apb_wait_limit = 0;

  initial begin
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // Call with the lock held. A transfer that starts when the previous one has
  // just completed may follow it back to back.
  task automatic apb_transfer(input bit write, input apb_addr_t addr, input logic [31:0] wdata,
                              output logic [31:0] rdata, output bit error,
                              input logic [3:0] strobe = 4'hF);
    int unsigned waits;
    bit weight_read;
    int page;
    int ctx;
    page = page_of(addr);
    ctx  = page - 1;
    if ($realtime != apb_free_at || $urandom_range(99, 0) >= apb_back_to_back) begin
      @(apb_cb);
      #(DriveSkew);
    end
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? strobe : 4'h0;
    pprot   = 3'($urandom_range(7, 0));
    @(apb_cb);
    #(DriveSkew);
    penable = 1'b1;
    waits = 0;
    // a weight read takes the weight from memory with one or two wait states
    weight_read = !write && is_ctx_reg(addr, RegWdata);
    forever begin
      @(apb_cb);
      if (apb_cb.pready) break;
      waits++;
      if (waits > apb_wait_limit + (weight_read ? 2 : 0))
        $fatal(1, "APB %s of %h: %0d wait states", write ? "write" : "read", addr, waits);
    end
    if (weight_read && waits < 1 && !apb_cb.pslverr)
      $fatal(1, "WDATA read completed without a wait state");
    apb_wait_limit = 0;
    rdata = apb_cb.prdata;
    error = apb_cb.pslverr;

    // The interrupt line follows IRQ_STATUS and IRQ_ENABLE. It is judged
    // exactly while no other page has an enabled bit.
    if (!write && addr[11:0] == RegIrqStatus && page < NumPages && !error) begin
      if (other_irq_enabled(page) ? (|(rdata[7:0] & irq_enable_shadow[page]) && !apb_cb.irq) :
          apb_cb.irq != |(rdata[7:0] & irq_enable_shadow[page]))
        $fatal(
            1,
            "irq_o %0d with IRQ_STATUS %h and IRQ_ENABLE %h of page %0d",
            apb_cb.irq,
            rdata[7:0],
            irq_enable_shadow[page],
            page
        );
    end
    if (!write && addr == page_addr(0, RegIrqSummary) && !error &&
        apb_cb.irq != (rdata[8] || |rdata[NUM_CONTEXTS-1:0]))
      $fatal(1, "irq_o %0d with IRQ_SUMMARY %h", apb_cb.irq, rdata);
    if (write && addr[11:0] == RegIrqEnable && page < NumPages && !error && strobe[0])
      irq_enable_shadow[page] = wdata[7:0];

    // accepted pushes, counted from the result read that follows every push
    if (write && is_ctx_reg(addr, RegCmd) && !error && strobe[0] && wdata[CmdPush])
      push_pending[ctx] = 1;
    if (!write && is_ctx_reg(addr, RegPushResult) && !error && push_pending[ctx]) begin
      push_pending[ctx] = 0;
      if (rdata[0]) pushes_accepted++;
    end
    #(DriveSkew);
    psel    = 1'b0;
    penable = 1'b0;
    apb_free_at = $realtime;
  endtask

  task automatic apb_write(input apb_addr_t addr, input logic [31:0] data, output bit error,
                           input logic [3:0] strobe = 4'hF);
    logic [31:0] unused;
    bit command;
    apb_lock.get(1);
    apb_transfer(1'b1, addr, data, unused, error, strobe);
    command = is_ctx_reg(addr, RegCmd) && !error && strobe[0];
    if (command && data[CmdReset]) memory.close_ring(page_of(addr) - 1, m_axi_awvalid);
    else if (command && data[CmdResume]) memory.resume(page_of(addr) - 1);
    apb_lock.put(1);
  endtask

  task automatic apb_read(input apb_addr_t addr, output logic [31:0] data, output bit error);
    apb_lock.get(1);
    apb_transfer(1'b0, addr, 32'd0, data, error);
    apb_lock.put(1);
  endtask

  // ==========================================================================
  // Expected reports
  // ==========================================================================

  typedef struct {
    int section;
    int ctx;
    int epoch;
    int ordinal;
    int order;
    int count;
    int alt_count;
    int packet;
    logic [127:0] records[];
    logic [127:0] alt_records[];
  } report_t;

  report_t expected[$];
  int section_start[$];
  int current_section = 0;
  int section_seen = 0;
  int section_skipped = 0;
  int total_seen = 0;
  // expected reports that a reset cut off
  int total_skipped = 0;

  // next expected entry and context reset epoch of every context in the section
  int expect_next[NUM_CONTEXTS];
  int ctx_epoch[NUM_CONTEXTS];
  int ctx_section_seen[NUM_CONTEXTS];

  // S starts a section after rst_ni and T c the next epoch of context c
  // after its context reset. E and A give one report, with its context and
  // its place in the processing order when the case has several contexts.
  function automatic int word_count(input string line);
    int words = 0;
    bit in_word = 0;
    for (int i = 0; i < line.len(); i++) begin
      if (line[i] == " " || line[i] == "\t" || line[i] == "\n" || line[i] == "\r") in_word = 0;
      else if (!in_word) begin
        in_word = 1;
        words++;
      end
    end
    return words;
  endfunction

  task automatic load_expected(input string path);
    int fd;
    string line;
    string op;
    int section;
    int fields;
    int epoch[NUM_CONTEXTS];
    int ordinal[NUM_CONTEXTS];
    logic [127:0] word;
    section = -1;
    foreach (epoch[c]) begin
      epoch[c]   = 0;
      ordinal[c] = 0;
    end
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      report_t r;
      int      ctx;
      int      order;
      if ($sscanf(line, "%s", op) != 1) continue;
      if (op == "X") break;
      if (op == "S") begin
        section++;
        section_start.push_back(expected.size());
        foreach (epoch[c]) epoch[c] = 0;
        continue;
      end
      if (op == "T") begin
        if ($sscanf(line, "T %d", ctx) != 1 || ctx < 0 || ctx >= NUM_CONTEXTS)
          $fatal(1, "bad expect line: %s", line);
        epoch[ctx]++;
        continue;
      end
      ctx = 0;
      order = -1;
      r.section = section;
      r.alt_count = 0;
      fields = word_count(line);
      if (op == "E" && (fields == 3 || fields == 5))
        void'($sscanf(line, "E %d %d %d %d", r.count, r.packet, ctx, order));
      else if (op == "A" && (fields == 4 || fields == 6))
        void'($sscanf(line, "A %d %d %d %d %d", r.count, r.alt_count, r.packet, ctx, order));
      else $fatal(1, "bad expect line: %s", line);
      if (ctx < 0 || ctx >= NUM_CONTEXTS) $fatal(1, "expected report of context %0d", ctx);
      r.ctx = ctx;
      r.order = order;
      r.epoch = epoch[ctx];
      r.ordinal = ordinal[ctx]++;
      r.records = new[r.count];
      r.alt_records = new[r.alt_count];
      for (int i = 0; i < r.count; i++) begin
        void'($fgets(line, fd));
        void'($sscanf(line, "%h", word));
        r.records[i] = word;
      end
      for (int i = 0; i < r.alt_count; i++) begin
        void'($fgets(line, fd));
        void'($sscanf(line, "%h", word));
        r.alt_records[i] = word;
      end
      expected.push_back(r);
    end
    section_start.push_back(expected.size());
    $fclose(fd);
    section_begin();
  endtask

  task automatic section_begin();
    foreach (expect_next[c]) begin
      expect_next[c] = section_start[current_section];
      ctx_epoch[c] = 0;
      ctx_section_seen[c] = 0;
    end
    section_seen = 0;
    section_skipped = 0;
  endtask

  // Next expected report of a context in its present epoch, or -1
  function automatic int next_expected(input int ctx);
    for (int i = expect_next[ctx]; i < section_start[current_section+1]; i++) begin
      if (expected[i].ctx != ctx || expected[i].epoch < ctx_epoch[ctx]) continue;
      if (expected[i].epoch > ctx_epoch[ctx]) return -1;
      return i;
    end
    return -1;
  endfunction

  // A context reset drops what is left of the context's present epoch.
  function automatic void skip_epoch(input int ctx);
    int skipped = 0;
    for (int i = expect_next[ctx]; i < section_start[current_section+1]; i++)
    if (expected[i].ctx == ctx && expected[i].epoch == ctx_epoch[ctx]) skipped++;
    section_skipped += skipped;
    total_skipped += skipped;
    ctx_epoch[ctx]++;
    $display("context %0d reset: %0d expected reports cut off", ctx, skipped);
  endfunction

  // ==========================================================================
  // Report scoreboard
  // ==========================================================================

  // ring of every context as the host sees it
  longint unsigned ring_base[NUM_CONTEXTS];
  int unsigned ring_size[NUM_CONTEXTS];
  int unsigned parsed[NUM_CONTEXTS];
  int unsigned consumed[NUM_CONTEXTS];
  int unsigned last_prod[NUM_CONTEXTS];
  bit consumer_stall[NUM_CONTEXTS];
  int unsigned consumer_delay[NUM_CONTEXTS];
  int unsigned releasable[NUM_CONTEXTS];
  int unsigned release_index[NUM_CONTEXTS][$];
  longint unsigned release_due[NUM_CONTEXTS][$];

  bit poll_pause = 0;
  bit ring_paused[NUM_CONTEXTS];
  int mismatches = 0;
  bit keep_going = 0;
  int dump_fd = 0;

  // one line per committed report that has a packet
  typedef struct {
    int ctx;
    int ordinal;
    int report;
    int packet;
    int tag;
    longint unsigned cycles;
    longint unsigned line_rate_cycles;
  } latency_t;

  latency_t latency[$];
  longint unsigned latency_limit[int];

  // packets timed from their line-rate last beat, with the packet they follow
  int line_rate_after[int];

  // start of every report with a place in the processing order
  typedef struct {
    int      section;
    int      ctx;
    int      ordinal;
    int      order;
    realtime start;
  } start_t;

  start_t report_starts[$];
  bit ctx_used[NUM_CONTEXTS];

  initial begin
    foreach (ring_base[c]) begin
      ring_base[c] = 0;
      ring_size[c] = 0;
      parsed[c] = 0;
      consumed[c] = 0;
      last_prod[c] = 0;
      consumer_stall[c] = 0;
      consumer_delay[c] = 0;
      releasable[c] = 0;
      ring_paused[c] = 0;
      ctx_used[c] = 0;
    end
  end

  function automatic string hex128(logic [127:0] v);
    return $sformatf("%032h", v);
  endfunction

  function automatic longint unsigned record_addr(input int ctx, input int unsigned slot);
    return ring_base[ctx] + 16 * (slot % ring_size[ctx]);
  endfunction

  task automatic compare_report(input int ctx, input int unsigned start,
                                input longint unsigned seen_cycle, output int unsigned length);
    logic [127:0] got[MaxRecords];
    report_t exp;
    bit match_main;
    bit match_alt;
    string outcome;
    int index;
    latency_t entry;
    start_t report_start;

    got[0] = memory.peek(record_addr(ctx, start));
    length = 1 + int'(got[0][38:32]);
    if (got[0][3:0] != 4'd1)
      $fatal(1, "record at slot %0d of context %0d is no header: %s", start, ctx, hex128(got[0]));
    if (length > MaxRecords) $fatal(1, "report of %0d records", length);
    for (int i = 1; i < length; i++) got[i] = memory.peek(record_addr(ctx, start + i));

    index = next_expected(ctx);
    if (index < 0)
      $fatal(1, "unexpected report %0d of context %0d: %s", total_seen, ctx, hex128(got[0]));
    exp = expected[index];
    expect_next[ctx] = index + 1;

    match_main = (length == exp.count);
    for (int i = 0; i < length && match_main; i++) match_main = (got[i] === exp.records[i]);
    match_alt = (exp.alt_count != 0) && (length == exp.alt_count);
    for (int i = 0; i < length && match_alt; i++) match_alt = (got[i] === exp.alt_records[i]);
    if (exp.alt_count != 0) begin
      outcome = match_main ? "first" : match_alt ? "alternative" : "neither";
      $display("report %0d context %0d tag %0d took the %0s outcome", total_seen, ctx,
               int'(got[0][15:8]), outcome);
    end

    if (!match_main && !match_alt) begin
      $display("MISMATCH report %0d (section %0d, context %0d report %0d)", total_seen,
               current_section, ctx, exp.ordinal);
      for (int i = 0; i < length || i < exp.count; i++) begin
        $display("  record %2d  got %s  expected %s", i, i < length ? hex128(got[i]) : "-",
                 i < exp.count ? hex128(exp.records[i]) : "-");
      end
      if (exp.alt_count != 0) begin
        for (int i = 0; i < exp.alt_count; i++)
        $display("  record %2d  alternative %s", i, hex128(exp.alt_records[i]));
      end
      mismatches++;
      if (!keep_going) $fatal(1, "report %0d differs from the model", total_seen);
    end

    if (dump_fd != 0) begin
      $fdisplay(dump_fd, "R %0d %0d", total_seen, length);
      for (int i = 0; i < length; i++) $fdisplay(dump_fd, "%s", hex128(got[i]));
    end

    if (exp.packet >= 0 && (match_main || keep_going)) begin
      if (exp.packet >= source.last_beat_cycle.size())
        $fatal(1, "report %0d committed before its packet ended", total_seen);
      if (source.packet_context[exp.packet] != ctx)
        $fatal(1, "report %0d of context %0d belongs to packet %0d of context %0d", total_seen,
               ctx, exp.packet, source.packet_context[exp.packet]);
      entry.ctx = ctx;
      entry.ordinal = exp.ordinal;
      entry.report = total_seen;
      entry.packet = exp.packet;
      entry.tag = int'(got[0][15:8]);
      entry.cycles = seen_cycle - source.last_beat_cycle[exp.packet];
      entry.line_rate_cycles = seen_cycle - line_rate_last_beat(exp.packet);
      latency.push_back(entry);
    end

    // the report starts with the last address handshake at its header slot
    if (exp.order >= 0) begin
      report_start.section = current_section;
      report_start.ctx = ctx;
      report_start.ordinal = exp.ordinal;
      report_start.order = exp.order;
      report_start.start = memory.start_time(record_addr(ctx, start));
      if (report_start.start < 0.0)
        $fatal(1, "report %0d of context %0d has no burst at its header slot", exp.ordinal, ctx);
      report_starts.push_back(report_start);
    end
    service_seen(ctx, index, start, length);
    ctx_used[ctx] = 1;
    section_seen++;
    ctx_section_seen[ctx]++;
    total_seen++;
  endtask

  task automatic scoreboard_step(input int ctx);
    logic [31:0] prod;
    bit error;
    int unsigned length;
    longint unsigned seen_cycle;
    int unsigned size;

    size = ring_size[ctx];
    apb_read(ctx_addr(ctx, RegRingProd), prod, error);
    seen_cycle = cycle;
    if (error) $fatal(1, "RING_PROD read error in context %0d", ctx);
    if (size != 0 && prod[19:0] != last_prod[ctx]) begin
      if (prod[19:0] >= size)
        $fatal(1, "RING_PROD %0d beyond ring size %0d in context %0d", prod, size, ctx);
      while (parsed[ctx] != prod[19:0]) begin
        compare_report(ctx, parsed[ctx], seen_cycle, length);
        if (((prod[19:0] + size - parsed[ctx]) % size) < length)
          $fatal(1, "report of %0d records overruns RING_PROD %0d from %0d in context %0d",
                 length, prod, parsed[ctx], ctx);
        parsed[ctx] = (parsed[ctx] + length) % size;
      end
      last_prod[ctx] = prod[19:0];
      memory.unread_count[ctx] = (parsed[ctx] + size - consumed[ctx]) % size;
      release_index[ctx].push_back(parsed[ctx]);
      release_due[ctx].push_back(seen_cycle + consumer_delay[ctx]);
    end

    // A slow consumer frees the records of a report only after its delay
    while (release_due[ctx].size() != 0 && release_due[ctx][0] <= cycle) begin
      void'(release_due[ctx].pop_front());
      releasable[ctx] = release_index[ctx].pop_front();
    end
    if (!consumer_stall[ctx] && consumed[ctx] != releasable[ctx]) begin
      apb_write(ctx_addr(ctx, RegRingCons), releasable[ctx], error);
      if (error) $fatal(1, "RING_CONS write error in context %0d", ctx);
      consumed[ctx] = releasable[ctx];
      memory.unread_first[ctx] = consumed[ctx];
      memory.unread_count[ctx] = (parsed[ctx] + size - consumed[ctx]) % size;
    end
  endtask

  bit poller_busy = 0;

  int poller_ring = -1;

  // Rings are read in turn, so a ring that the host has stalled never holds
  // back the reports of another.
  initial begin
    bit polled;
    @(posedge rst_n);
    forever begin
      polled = 0;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (!poll_pause && !ring_paused[c] && ring_size[c] != 0) begin
          poller_busy = 1;
          poller_ring = c;
          scoreboard_step(c);
          poller_busy = 0;
          poller_ring = -1;
          polled = 1;
        end
      end
      if (!polled) @(posedge clk);
    end
  end

  task automatic ring_setup(input int ctx, input longint unsigned base, input int unsigned size);
    ring_base[ctx] = base;
    ring_size[ctx] = size;
    parsed[ctx] = 0;
    consumed[ctx] = 0;
    last_prod[ctx] = 0;
    memory.ring_base[ctx] = base;
    memory.ring_size[ctx] = size;
    memory.unread_first[ctx] = 0;
    memory.unread_count[ctx] = 0;
    memory.open_ring(ctx);
    releasable[ctx] = 0;
    release_index[ctx].delete();
    release_due[ctx].delete();
  endtask

  // The ring stays in the memory for the bursts still on the bus, but the
  // host stops reading it.
  task automatic ring_forget(input int ctx);
    ring_size[ctx] = 0;
    parsed[ctx] = 0;
    consumed[ctx] = 0;
    last_prod[ctx] = 0;
    releasable[ctx] = 0;
    release_index[ctx].delete();
    release_due[ctx].delete();
  endtask

  task automatic pause_poller();
    poll_pause = 1;
    while (poller_busy) @(posedge clk);
  endtask

  task automatic pause_ring(input int ctx);
    ring_paused[ctx] = 1;
    while (poller_ring == ctx) @(posedge clk);
  endtask

  // Line-rate last beat of a packet: the last beat of the packet it follows,
  // then one beat per cycle
  function automatic longint unsigned line_rate_last_beat(input int packet);
    longint unsigned at;
    if (!line_rate_after.exists(packet)) return source.last_beat_cycle[packet];
    at = source.last_beat_cycle[line_rate_after[packet]];
    for (int k = line_rate_after[packet] + 1; k <= packet; k++) at += source.packet_beats[k];
    return at;
  endfunction

  // ==========================================================================
  // Weight writes around a lock release
  // ==========================================================================

  localparam int LockCommit = 0;
  localparam int LockDrop = 1;
  localparam int LockAbort = 2;
  localparam int LockPush = 3;
  localparam int LockProcessing = 4;
  localparam int LockMissingData = 5;
  localparam int LockRowRange = 6;
  localparam int LockRowLength = 7;
  localparam int LockRowLengthLast = 8;
  localparam int LockRowDup = 9;
  localparam int LockOverrun = 10;
  localparam int LockTruncated = 11;
  localparam int LockTimeout = 12;
  localparam int LockAbortOpen = 13;
  localparam int LockMissingPair = 14;
  localparam int LockAbortJudged = 15;

  // A timeout counted while the first beat waits in the input register
  // behind a beam packet cut without TLAST, a dropped beam packet or a
  // direct packet cut without TLAST
  localparam int LockWaitBeam = 16;
  localparam int LockWaitDrop = 17;
  localparam int LockWaitDirect = 18;

  // An abort near the judging cycle of a first beat is checked in groups
  // numbered LockJudgedGroup + 16 x gap + offset + 8, where the offset is
  // the access phase of the abort less the judging cycle as measured.
  localparam int LockJudgedGroup = 100;
  localparam int JudgedLead = 12;
  localparam int JudgedLatencyGuess = 2;

  // transfer kinds of one sweep chain
  localparam int SlotWrite = 0;
  localparam int SlotStatus = 1;
  localparam int SlotProbe = 2;
  localparam int SlotRelease = 3;

  // Handshakes that a sweep is timed from, each with the cycle it was taken in
  longint unsigned w_beats = 0;
  longint unsigned w_last_cycle = 0;
  longint unsigned b_last_cycle = 0;
  longint unsigned tlast_beats = 0;
  longint unsigned tlast_cycle = 0;
  longint unsigned irq_rise_cycle = 0;
  bit irq_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_beats <= 0;
      tlast_beats <= 0;
      irq_seen <= 0;
    end else begin
      if ($sampled(m_axi_wvalid && m_axi_wready)) begin
        w_beats <= w_beats + 1;
        w_last_cycle <= cycle;
      end
      if ($sampled(m_axi_bvalid && m_axi_bready)) b_last_cycle <= cycle;
      if ($sampled(s_axis_tvalid && s_axis_tready && s_axis_tlast)) begin
        tlast_beats <= tlast_beats + 1;
        tlast_cycle <= cycle;
      end
      if ($sampled(irq) && !irq_seen) irq_rise_cycle <= cycle;
      irq_seen <= $sampled(irq);
    end
  end

  // one weight write of a sweep and the reads around it
  typedef struct {
    int kind;
    int offset;
    int shift;
    bit error;
  } lock_write_t;

  typedef struct {
    int kind;
    int offset;
    int shift;
    bit spec_register;
    bit value;
  } lock_probe_t;

  lock_write_t lock_writes[$];
  lock_probe_t lock_probes[$];

  // first beat of an abort sweep near its judging cycle
  int judged_latency[int];
  bit judged_seen = 0;
  longint unsigned judged_accept_cycle = 0;

  function automatic string lock_kind_name(input int kind);
    case (kind)
      LockCommit: return "commit";
      LockDrop: return "drop";
      LockAbort: return "abort";
      LockPush: return "refused push";
      LockProcessing: return "abort in processing";
      LockMissingData: return "MISSING_DATA";
      LockRowRange: return "ROW_RANGE";
      LockRowLength: return "ROW_LENGTH";
      LockRowLengthLast: return "ROW_LENGTH at TLAST";
      LockRowDup: return "ROW_DUP";
      LockOverrun: return "OVERRUN";
      LockTruncated: return "TRUNCATED";
      LockTimeout: return "TIMEOUT";
      LockAbortOpen: return "abort of an open packet";
      LockMissingPair: return "two MISSING_DATA";
      LockAbortJudged: return "abort near the judging cycle";
      LockWaitBeam: return "TIMEOUT held behind a cut beam packet";
      LockWaitDrop: return "TIMEOUT held behind a dropped beam packet";
      LockWaitDirect: return "TIMEOUT held behind a cut direct packet";
      default:
      if (kind >= LockJudgedGroup)
        return $sformatf("abort %0d from the judging cycle, gap %0d",
                         (kind - LockJudgedGroup) % 16 - 8, (kind - LockJudgedGroup) / 16);
      else return $sformatf("kind %0d", kind);
    endcase
  endfunction

  // Returns DriveSkew after the edge that starts the given cycle.
  task automatic at_cycle(input longint unsigned target);
    if (cycle > target) $fatal(1, "sweep transfer for cycle %0d is late at cycle %0d", target, cycle);
    while (cycle < target) begin
      @(posedge clk);
      #(DriveSkew);
    end
  endtask

  // Transfer whose setup phase is the given cycle. The next one may have its
  // setup phase two cycles later.
  task automatic timed_transfer(input longint unsigned setup, input bit write,
                                input apb_addr_t addr, input logic [31:0] wdata,
                                output logic [31:0] rdata, output bit error);
    at_cycle(setup);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? 4'hF : 4'h0;
    pprot   = 3'd0;
    @(posedge clk);
    #(DriveSkew);
    penable = 1'b1;
    @(apb_cb);
    if (!apb_cb.pready) $fatal(1, "sweep transfer to %h set up in cycle %0d waited", addr, setup);
    rdata = apb_cb.prdata;
    error = apb_cb.pslverr;
    #(DriveSkew);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  // Sorted by hand, because the simulator orders negative values last in
  // sort() and in the keys of an associative array.
  function automatic void insert_sorted(ref int values[$], input int value);
    int place;
    place = 0;
    while (place < values.size() && values[place] < value) place++;
    values.insert(place, value);
  endfunction

  function automatic bit slot_free(input int slots[$], input int offset, input bit external);
    if (external && offset < 1) return 0;
    foreach (slots[i]) if (offset - slots[i] < 2 && slots[i] - offset < 2) return 0;
    return 1;
  endfunction

  // One occasion of a sweep. The write to WDATA at the last beam of a port is
  // set up offset cycles after the reference: the last W beat of the report
  // (commit), the TLAST beat of a cut packet (drop), the beat that drops the
  // occasion or the last beat before a timeout (other drops), or the CMD
  // write that aborts or pushes, which this task issues itself. Reads of
  // WSTATUS and of RING_PROD or PUSH_RESULT two and four cycles on either side
  // place the release, and the weights read back afterwards must match the
  // PSLVERR.
  task automatic lock_try(input int kind, input longint unsigned key, input int offset,
                          input int wset, input logic [31:0] target, input logic [31:0] value,
                          input logic [31:0] old_last, input logic [31:0] old_first,
                          input bit ready_before);
    longint unsigned reference;
    int slots[$];
    int slot_kinds[$];
    int order[$];
    offset_t probe_addr;
    logic [31:0] data;
    logic [31:0] expected;
    logic [31:0] next_addr;
    bit error;
    bit external;
    bit write_error;
    int shift;
    int waited;
    lock_probe_t probe;
    lock_probe_t probes[$];
    lock_write_t entry;
    int deltas[4] = '{-2, 2, -4, 4};
    int judged_offset;
    int judged_gap;
    int judged_group;
    int judged_hold;
    longint unsigned judged_release;
    longint unsigned judged_beats;

    if (target[3:0] != 4'(NUM_STREAMS - 1) || target[9:4] == 6'd63)
      $fatal(1, "sweep target %h is not the last beam of a port below 63", target);
    next_addr = (target & ~32'hF) + 32'h10;
    external = (kind == LockCommit || kind == LockDrop || lock_from_beat(kind));
    probe_addr = kind == LockCommit ? RegRingProd : kind == LockPush ? RegPushResult : RegWstatus;

    pause_poller();
    apb_lock.get(1);
    @(posedge clk);
    #(DriveSkew);

    // reference
    if (kind == LockCommit) begin
      while (w_beats < key) begin
        @(posedge clk);
        #(DriveSkew);
      end
      if (w_beats != key) $fatal(1, "W beat %0d passed before the sweep saw it", key);
      reference = w_last_cycle;
    end else if (kind == LockDrop) begin
      while (tlast_beats < key) begin
        @(posedge clk);
        #(DriveSkew);
      end
      if (tlast_beats != key) $fatal(1, "TLAST beat %0d passed before the sweep saw it", key);
      reference = tlast_cycle;
    end else if (lock_from_beat(kind)) begin
      lock_wait_beat(key, reference);
    end else if (kind == LockAbortJudged) begin
      reference = cycle + JudgedLead;
    end else begin
      reference = cycle + 6;
    end

    // The held first beat is released so that the abort's setup phase lands
    // the requested number of cycles after its acceptance, with the latency
    // from release to acceptance that the last run at this offset took.
    if (kind == LockAbortJudged) begin
      judged_hold   = int'((key >> 8) & 16'hFFFF);
      judged_offset = int'((key >> 24) & 8'hFF) - 8;
      judged_gap    = int'((key >> 32) & 8'hFF);
      if (!judged_latency.exists(judged_offset)) judged_latency[judged_offset] = JudgedLatencyGuess;
      judged_release = longint'(reference) - judged_offset - judged_latency[judged_offset];
      judged_beats = stream_beats;
      judged_seen = 0;
      fork
        begin
          automatic longint unsigned count = judged_beats;
          while (stream_beats == count) begin
            @(posedge clk);
            #(DriveSkew);
          end
          judged_accept_cycle = stream_beat_cycle;
          judged_seen = 1;
        end
      join_none
      timed_release(judged_release, judged_hold);
    end

    // chain of transfers, two cycles apart at least
    if (!external) begin
      slots.push_back(0);
      slot_kinds.push_back(SlotRelease);
    end
    if (!slot_free(slots, offset, external))
      $fatal(1, "sweep write at offset %0d collides with the reference", offset);
    slots.push_back(offset);
    slot_kinds.push_back(SlotWrite);
    foreach (deltas[i]) begin
      if (slot_free(slots, offset + deltas[i], external)) begin
        slots.push_back(offset + deltas[i]);
        slot_kinds.push_back(i < 2 ? SlotProbe : SlotStatus);
      end
    end
    foreach (slots[i]) insert_sorted(order, slots[i]);

    foreach (order[n]) begin
      int index;
      int slot_kind;
      foreach (slots[i]) if (slots[i] == order[n]) index = i;
      slot_kind = slot_kinds[index];
      case (slot_kind)
        SlotRelease: begin
          timed_transfer(reference, 1'b1, ctx_addr(0, RegCmd),
                         kind == LockPush ? 32'h1 : 32'(2 | ((key & 8'hFF) << 8)), data, error);
          if (error) $fatal(1, "CMD write of the sweep: PSLVERR");
        end
        SlotWrite: begin
          timed_transfer(longint'(reference) + order[n], 1'b1, ctx_addr(0, RegWdata), value, data,
                         write_error);
        end
        default: begin
          timed_transfer(longint'(reference) + order[n], 1'b0,
                         ctx_addr(0, slot_kind == SlotStatus ? RegWstatus : probe_addr), 32'h0, data,
                         error);
          if (error) $fatal(1, "sweep read: PSLVERR");
          probe.kind = kind;
          probe.offset = order[n];
          probe.spec_register = (slot_kind == SlotProbe && probe_addr != RegWstatus);
          // high while the lock is set, or while the commit or refusal is not yet shown
          if (!probe.spec_register) probe.value = data[2+wset];
          else if (kind == LockCommit) probe.value = (data[19:0] != 20'(key % ring_size[0]));
          else probe.value = (data[15:0] != key[15:0]);
          probes.push_back(probe);
        end
      endcase
    end
    apb_free_at = $realtime;
    apb_lock.put(1);

    // measured offset of the abort from the judging cycle
    if (kind == LockAbortJudged) begin
      waited = 0;
      while (!judged_seen) begin
        @(posedge clk);
        if (++waited > 100_000) $fatal(1, "the held first beat was never accepted");
      end
      judged_latency[judged_offset] = int'(longint'(judged_accept_cycle) - longint'(judged_release));
      judged_group = int'(longint'(reference) - longint'(judged_accept_cycle));
      $display("LOCK %s: source released %0d, first beat accepted %0d, abort set up %0d,",
               lock_kind_name(kind), judged_release, judged_accept_cycle, reference,
               " offset %0d (%0d asked), gap %0d", judged_group, judged_offset, judged_gap);
      if (judged_group < -8 || judged_group > 7)
        $fatal(1, "abort %0d cycles from the judging cycle is outside the groups", judged_group);
      judged_group = LockJudgedGroup + 16 * judged_gap + judged_group + 8;
      foreach (probes[i]) probes[i].kind = judged_group;
    end

    // Cycles of a commit sweep count from the report's last write response,
    // found once the interrupt shows the commit.
    shift = 0;
    if (kind == LockCommit) begin
      waited = 0;
      while (!(irq_seen && irq_rise_cycle > reference)) begin
        @(posedge clk);
        if (++waited > 100_000) $fatal(1, "no interrupt from the report commit");
      end
      shift = int'(longint'(b_last_cycle) - longint'(reference));
      $display("LOCK %s reference %0d, write response at %0d, irq_o rise at %0d", lock_kind_name(
               kind), reference, shift, int'(longint'(irq_rise_cycle) - longint'(reference)));
    end else if (kind == LockTimeout || lock_held_count(kind)) begin
      lock_expiry_shift(key, reference, shift);
    end
    foreach (probes[i]) begin
      probes[i].shift = shift;
      lock_probes.push_back(probes[i]);
      $display("LOCK %s read of %s at offset %0d: %0d", lock_kind_name(probes[i].kind),
               probes[i].spec_register ? "the commit register" : "WSTATUS.LOCK", probes[i].offset,
               probes[i].value);
    end
    entry.kind = kind == LockAbortJudged ? judged_group : kind;
    entry.offset = offset;
    entry.shift = shift;
    entry.error = write_error;
    lock_writes.push_back(entry);
    $display("LOCK %s write at offset %0d: PSLVERR %0d", lock_kind_name(entry.kind), offset,
             write_error);

    // read back
    apb_read(ctx_addr(0, RegWaddr), data, error);
    expected = write_error ? target : next_addr;
    if (data != expected)
      $fatal(1, "WADDR %h after a write with PSLVERR %0d, expected %h", data, write_error, expected);
    apb_read(ctx_addr(0, RegWstatus), data, error);
    if (data[wset] != (write_error && ready_before))
      $fatal(1, "WSTATUS %h after a write with PSLVERR %0d", data, write_error);
    apb_write(ctx_addr(0, RegWaddr), target & ~32'hF, error);
    apb_read(ctx_addr(0, RegWdata), data, error);
    expected = write_error ? old_first : 32'h0;
    if (data != expected)
      $fatal(1, "beam 0 of the port reads %h after a write with PSLVERR %0d, expected %h", data,
             write_error, expected);
    apb_write(ctx_addr(0, RegWaddr), target, error);
    apb_read(ctx_addr(0, RegWdata), data, error);
    expected = write_error ? old_last : value;
    if (data != expected)
      $fatal(1, "the written weight reads %h after a write with PSLVERR %0d, expected %h", data,
             write_error, expected);
    poll_pause = 0;
  endtask

  // State of a register bit per cycle, taken over every occasion of a
  // sweep. It must agree between occasions and fall exactly once, and the
  // last cycle in which it is high is returned.
  task automatic lock_edge(input int kind, input bit spec_register, input string name,
                           input int first, output int last_high);
    int state[int];
    int cycles[$];
    int at;
    int first_low;
    bit any_high;
    bit any_low;
    string line;
    any_high = 0;
    any_low = 0;
    last_high = 0;
    first_low = 0;
    foreach (lock_probes[i]) begin
      if (lock_probes[i].kind != kind || lock_probes[i].spec_register != spec_register) continue;
      at = lock_probes[i].offset - lock_probes[i].shift;
      if (at < first) continue;
      if (state.exists(at) && state[at] != int'(lock_probes[i].value))
        $fatal(1, "%s sweep: %s differs between occasions in cycle %0d", lock_kind_name(kind),
               name, at);
      state[at] = int'(lock_probes[i].value);
    end
    line = "";
    foreach (state[index]) insert_sorted(cycles, index);
    foreach (cycles[n]) line = {line, $sformatf(" %0d:%0d", cycles[n], state[cycles[n]])};
    foreach (state[index]) begin
      if (state[index] != 0 && (!any_high || index > last_high)) begin
        last_high = index;
        any_high  = 1;
      end
      if (state[index] == 0 && (!any_low || index < first_low)) begin
        first_low = index;
        any_low   = 1;
      end
    end
    $display("LOCKCHECK %s %s per cycle:%s", lock_kind_name(kind), name, line);
    if (!any_high || !any_low)
      $fatal(1, "%s sweep: %s never changes inside the sweep", lock_kind_name(kind), name);
    if (first_low < last_high)
      $fatal(1, "%s sweep: %s is high again in cycle %0d after being low in cycle %0d",
             lock_kind_name(kind), name, last_high, first_low);
    if (first_low != last_high + 1)
      $fatal(1, "%s sweep: %s falls between cycles %0d and %0d, not resolved to one cycle",
             lock_kind_name(kind), name, last_high, first_low);
  endtask

  // Release cycles of the table of section 4.3, counted from the reference
  // of the sweep. A drop is released anywhere in a range as the beam
  // datapath drains, from the cycle the idle count reaches TIMEOUT for a
  // timeout and from the deciding beat otherwise. A timeout counted while
  // the first beat waits behind a packet ended without TLAST has a longer
  // range. A commit is tied to RING_PROD rather than to the write response,
  // so its cycle is read from the probes.
  localparam int TimeoutReleaseFirst = 4;
  localparam int TimeoutReleaseLast = 16;
  localparam int DropReleaseFirst = 5;
  localparam int DropReleaseLast = 18;
  localparam int HeldReleaseLast = 21;

  task automatic lock_release_range(input int kind, output int first, output int last);
    if (kind >= LockJudgedGroup) begin
      first = 3;
      last  = 3;
      return;
    end
    case (kind)
      LockPush: first = 2;
      LockAbort, LockProcessing, LockAbortOpen: first = 3;
      LockMissingData: first = 5;
      LockMissingPair: first = 6;
      LockTimeout: first = TimeoutReleaseFirst;
      LockWaitBeam, LockWaitDrop, LockWaitDirect: first = TimeoutReleaseFirst;
      default: first = DropReleaseFirst;
    endcase
    case (kind)
      LockTimeout: last = TimeoutReleaseLast;
      LockWaitBeam, LockWaitDrop, LockWaitDirect: last = HeldReleaseLast;
      LockDrop, LockRowRange, LockRowLength, LockRowLengthLast, LockRowDup, LockOverrun,
          LockTruncated:
      last = DropReleaseLast;
      default: last = first;
    endcase
  endtask

  // sweeps that disagree with the table, failed at the end of the script
  int lock_failures = 0;

  // Every write of a sweep against the release range of the table. A write
  // decoded in the release cycle is refused, so a write set up in the first
  // cycle of the range or earlier must be refused and one set up after the
  // last cycle must be taken. Between them either outcome is allowed, and the
  // sweep must hold a write in the first cycle and in the one after the last.
  // For a single release cycle the last refused write and the first taken one
  // must then be adjacent. Cycles count from the last write response of the
  // report for a commit, from the cycle in which the idle count reaches
  // TIMEOUT for a timeout, and from the reference of the sweep otherwise.
  task automatic lock_check(input int kind, input int need_before, input int need_at,
                            input int need_after);
    int lock_last;
    int spec_last;
    int first;
    int release_first;
    int release_last;
    int at;
    int last_refused;
    int first_accepted;
    int writes_before;
    int writes_at;
    int writes_after;
    int faults;
    bit reached_first;
    bit reached_next;
    bit any_refused;
    bit any_accepted;
    string refused_text;
    string accepted_text;

    // A push locks its set from its access phase, and the set is free before it.
    first = -1000;
    if (kind == LockPush) begin
      first = 1;
      foreach (lock_probes[i])
      if (lock_probes[i].kind == kind && !lock_probes[i].spec_register &&
          lock_probes[i].offset < 1 && lock_probes[i].value)
        $fatal(1, "refused push sweep: WSTATUS.LOCK set in cycle %0d before the push",
               lock_probes[i].offset);
    end
    lock_release_range(kind, release_first, release_last);
    if (kind == LockCommit) begin
      // A read of RING_PROD set up in the commit cycle still returns the old index.
      lock_edge(kind, 1, "RING_PROD before the commit", first, spec_last);
      if (spec_last < 0)
        $fatal(1, "commit sweep: RING_PROD advanced before the last write response");
      release_first = spec_last;
      release_last  = spec_last;
    end else if (kind == LockPush) begin
      // PUSH_RESULT shows the refusal from the second cycle after the access phase.
      lock_edge(kind, 1, "PUSH_RESULT before the refusal", first, spec_last);
      if (spec_last != 2)
        $fatal(1, "refused push sweep: PUSH_RESULT changes after cycle %0d, not 2", spec_last);
    end

    // writes against the release range
    faults = 0;
    writes_before = 0;
    writes_at = 0;
    writes_after = 0;
    reached_first = 0;
    reached_next = 0;
    any_refused = 0;
    any_accepted = 0;
    last_refused = 0;
    first_accepted = 0;
    foreach (lock_writes[i]) begin
      if (lock_writes[i].kind != kind) continue;
      at = lock_writes[i].offset - lock_writes[i].shift;
      if (lock_writes[i].error && (!any_refused || at > last_refused)) begin
        last_refused = at;
        any_refused  = 1;
      end
      if (!lock_writes[i].error && (!any_accepted || at < first_accepted)) begin
        first_accepted = at;
        any_accepted   = 1;
      end
      if ((at <= release_first && !lock_writes[i].error) ||
          (at > release_last && lock_writes[i].error)) begin
        $display("LOCKCHECK %s FAIL: write in cycle %0d, PSLVERR %0d, release in %0d to %0d",
                 lock_kind_name(kind), at, lock_writes[i].error, release_first, release_last);
        faults++;
      end
      if (at < release_first) writes_before++;
      else if (at <= release_last) writes_at++;
      else writes_after++;
      if (at == release_first) reached_first = 1;
      if (at == release_last + 1) reached_next = 1;
    end
    refused_text  = any_refused ? $sformatf("%0d", last_refused) : "none";
    accepted_text = any_accepted ? $sformatf("%0d", first_accepted) : "none";
    $display("LOCKCHECK %s: release in %0d to %0d, last write refused %s, first accepted %s",
             lock_kind_name(kind), release_first, release_last, refused_text, accepted_text);
    if (!reached_first || !reached_next) begin
      $display("LOCKCHECK %s FAIL: the sweep has no write in cycle %0d or %0d",
               lock_kind_name(kind), release_first, release_last + 1);
      faults++;
    end
    // The held kinds sweep several TIMEOUT values, each released in its own
    // cycle of the range.
    if (!lock_held_count(kind) && any_refused && any_accepted &&
        first_accepted <= last_refused) begin
      $display("LOCKCHECK %s FAIL: a write in cycle %0d is taken before one refused in %0d",
               lock_kind_name(kind), first_accepted, last_refused);
      faults++;
    end
    if (writes_before < need_before || writes_at < need_at || writes_after < need_after) begin
      $display("LOCKCHECK %s FAIL: writes before, in, after range %0d %0d %0d, need %0d %0d %0d",
               lock_kind_name(kind), writes_before, writes_at, writes_after, need_before, need_at,
               need_after);
      faults++;
    end

    // WSTATUS.LOCK is read as a write is decoded, so it is last set in the release cycle.
    if (release_first == release_last) begin
      lock_edge(kind, 0, "WSTATUS.LOCK", first, lock_last);
      if (lock_last != release_first) begin
        $display("LOCKCHECK %s FAIL: WSTATUS.LOCK is last set in cycle %0d, not %0d",
                 lock_kind_name(kind), lock_last, release_first);
        faults++;
      end
    end else begin
      foreach (lock_probes[i]) begin
        if (lock_probes[i].kind != kind || lock_probes[i].spec_register) continue;
        at = lock_probes[i].offset - lock_probes[i].shift;
        if ((at <= release_first && !lock_probes[i].value) ||
            (at > release_last && lock_probes[i].value)) begin
          $display("LOCKCHECK %s FAIL: WSTATUS.LOCK %0d in cycle %0d, release in %0d to %0d",
                   lock_kind_name(kind), lock_probes[i].value, at, release_first, release_last);
          faults++;
        end
      end
    end
    if (faults != 0) lock_failures++;
  endtask

  // ==========================================================================
  // Sweeps timed from an accepted beat
  // ==========================================================================

  longint unsigned stream_beats = 0;
  longint unsigned stream_beat_cycle = 0;
  int idle_limit = 0;
  int idle_count = 0;
  longint unsigned idle_expiry_cycle = 0;
  longint unsigned idle_expiry_beats = 0;

  // Cycles with TREADY high and TVALID low since the last accepted beat, as
  // the beam-mode TIMEOUT check counts them
  always @(posedge clk) begin
    if (!rst_n) begin
      stream_beats <= 0;
      idle_count   <= 0;
    end else if ($sampled(s_axis_tvalid && s_axis_tready)) begin
      stream_beats <= stream_beats + 1;
      stream_beat_cycle <= cycle;
      idle_count <= 0;
    end else if ($sampled(s_axis_tready && !s_axis_tvalid)) begin
      idle_count <= idle_count + 1;
      if (idle_count + 1 == idle_limit) begin
        idle_expiry_cycle <= cycle;
        idle_expiry_beats <= stream_beats;
      end
    end
  end

  function automatic bit lock_from_beat(input int kind);
    return (kind >= LockMissingData && kind <= LockTimeout) || kind == LockMissingPair ||
        (kind >= LockWaitBeam && kind <= LockWaitDirect);
  endfunction

  // held first beats whose sweep counts from the expiry at the ports
  function automatic bit lock_held_count(input int kind);
    return kind >= LockWaitBeam && kind <= LockWaitDirect;
  endfunction

  // The key holds the number of the beat since reset in bits 31:0 and, for
  // a timeout, the TIMEOUT value above them.
  task automatic lock_wait_beat(input longint unsigned key, output longint unsigned reference);
    longint unsigned beat;
    beat = key & 64'hFFFF_FFFF;
    idle_limit = int'(key >> 32);
    while (stream_beats < beat) begin
      @(posedge clk);
      #(DriveSkew);
    end
    if (stream_beats != beat) $fatal(1, "beat %0d passed before the sweep saw it", beat);
    reference = stream_beat_cycle;
  endtask

  // A timeout sweep is written from its last beat and judged from the cycle
  // in which the idle count at the ports reaches TIMEOUT.
  task automatic lock_expiry_shift(input longint unsigned key, input longint unsigned reference,
                                   output int shift);
    longint unsigned beat;
    int waited;
    beat   = key & 64'hFFFF_FFFF;
    waited = 0;
    while (!(idle_expiry_beats == beat && idle_expiry_cycle > reference)) begin
      @(posedge clk);
      if (++waited > 100_000) $fatal(1, "no TIMEOUT expiry at the ports after beat %0d", beat);
    end
    shift = int'(longint'(idle_expiry_cycle) - longint'(reference));
    idle_limit = 0;
    $display("LOCK %s reference %0d, idle count reaches %0d at %0d", lock_kind_name(LockTimeout),
             reference, int'(key >> 32), shift);
  endtask

  // ==========================================================================
  // Transfers at fixed cycles
  // ==========================================================================

  // TLOCK stops the poller and holds the bus until TFREE, so that TW, TR and
  // TSIG happen exactly in the cycles they name. A CMD write with RESET needs
  // CTXRESET c DEFER before TLOCK and CTXWAIT c after TFREE. A cycle written
  // +n counts from the fourth cycle after TLOCK holds the bus.
  bit timed_held = 0;
  longint unsigned timed_base = 0;

  task automatic timed_hold();
    if (timed_held) $fatal(1, "TLOCK while the bus is already held");
    pause_poller();
    apb_lock.get(1);
    timed_held = 1;
    timed_base = cycle + 4;
    $display("TIMED LOCK %0d", timed_base);
  endtask

  function automatic longint unsigned timed_cycle(input string token);
    if (token.len() > 1 && token[0] == "+")
      return timed_base + token.substr(1, token.len() - 1).atoi();
    return token.atoi();
  endfunction

  task automatic timed_free();
    if (!timed_held) $fatal(1, "TFREE without TLOCK");
    apb_free_at = $realtime;
    timed_held  = 0;
    apb_lock.put(1);
    poll_pause = 0;
  endtask

  // expect_error 2 leaves PSLVERR unchecked
  task automatic timed_write(input longint unsigned setup, input apb_addr_t addr,
                             input logic [31:0] data, input int expect_error);
    logic [31:0] unused;
    bit error;
    int ctx;
    if (!timed_held) $fatal(1, "TW outside TLOCK");
    ctx = page_of(addr) - 1;
    if (is_ctx_reg(addr, RegCmd) && data[CmdReset]) begin
      if (!reset_armed[ctx] || !reset_deferred[ctx])
        $fatal(1, "timed CMD.RESET of context %0d without CTXRESET %0d DEFER", ctx, ctx);
    end
    timed_transfer(setup, 1'b1, addr, data, unused, error);
    $display("TIMED W %0d %h %h %0d", setup, addr, data, error);
    if (expect_error != 2 && error != expect_error[0])
      $fatal(
          1,
          "timed write %h of %h in cycle %0d: PSLVERR %0d, expected %0d",
          addr,
          data,
          setup,
          error,
          expect_error
      );
    if (!is_ctx_reg(addr, RegCmd) || error) return;
    if (data[CmdPush]) push_pending[ctx] = 1;
    if (data[CmdReset]) begin
      memory.close_ring(ctx, m_axi_awvalid);
      reset_command_time[ctx] = $realtime - 2 * ClockHalf;
      reset_armed[ctx] = 0;
      reset_pending[ctx] = 1;
      $display("context %0d reset: access phase in cycle %0d", ctx, setup + 1);
    end else if (data[CmdResume]) memory.resume(ctx);
  endtask

  // The source key is released in its cycle beside the transfers that follow.
  task automatic timed_release(input longint unsigned at, input int key);
    if (cycle > at) $fatal(1, "timed release of key %0d for cycle %0d is late", key, at);
    fork
      begin
        automatic longint unsigned when = at;
        automatic int released = key;
        while (cycle < when) begin
          @(posedge clk);
          #(DriveSkew);
        end
        source.release_key[released] = 1;
        $display("TIMED SIG %0d %0d", when, released);
      end
    join_none
  endtask

  task automatic timed_read(input longint unsigned setup, input apb_addr_t addr,
                            input logic [31:0] expected, input logic [31:0] mask);
    logic [31:0] value;
    bit error;
    if (!timed_held) $fatal(1, "TR outside TLOCK");
    timed_transfer(setup, 1'b0, addr, 32'h0, value, error);
    $display("TIMED R %0d %h %h %0d", setup, addr, value, error);
    if (error) $fatal(1, "timed read %h in cycle %0d: PSLVERR", addr, setup);
    if ((value & mask) != expected)
      $fatal(
          1,
          "timed read %h in cycle %0d: %h, expected %h under mask %h",
          addr,
          setup,
          value,
          expected,
          mask
      );
  endtask

  // TBEAT n moves the base of +n cycles to the cycle in which beat n since
  // reset was accepted, so that the transfers after it are timed from a beat.
  task automatic timed_beat(input longint unsigned beat);
    if (!timed_held) $fatal(1, "TBEAT outside TLOCK");
    lock_wait_beat(beat, timed_base);
    $display("TIMED BEAT %0d %0d", beat, timed_base);
  endtask

  // TPOLL reads one register back to back from the current cycle until it
  // matches. The base of +n cycles is then the first free setup cycle after
  // the matching read.
  task automatic timed_poll(input apb_addr_t addr, input logic [31:0] expected,
                            input logic [31:0] mask);
    logic [31:0] value;
    bit error;
    longint unsigned setup;
    int polls;
    if (!timed_held) $fatal(1, "TPOLL outside TLOCK");
    setup = cycle;
    polls = 0;
    forever begin
      timed_transfer(setup, 1'b0, addr, 32'h0, value, error);
      $display("TIMED R %0d %h %h %0d", setup, addr, value, error);
      if (error) $fatal(1, "timed poll of %h in cycle %0d: PSLVERR", addr, setup);
      setup += 2;
      if ((value & mask) == expected) break;
      if (++polls > 4096) $fatal(1, "timed poll of %h: no match in %0d reads", addr, polls);
    end
    timed_base = setup;
    $display("TIMED POLL %0d", timed_base);
  endtask

  // ==========================================================================
  // Host script
  // ==========================================================================

  longint unsigned max_cycles = 5_000_000;
  int unsigned overlap_offsets = 0;
  int unsigned overlap_inside = 0;
  bit trace_host = 0;
  bit tready_report = 0;

  always @(posedge clk) begin
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // beats accepted since the last TLAST
  longint unsigned open_beats = 0;

  always @(posedge clk) begin
    if (!rst_n) open_beats <= 0;
    else if ($sampled(s_axis_tvalid && s_axis_tready))
      open_beats <= $sampled(s_axis_tlast) ? 0 : open_beats + 1;
  end

  // The first transfer after reset has its setup phase in the first cycle:
  // mode 0 writes the global CTRL, 1 reads ID, 2 writes the read-only ID, 3
  // reads the global STATUS, 4 writes a weight of context 0 through WDATA and
  // 5 reads one. With open_min above zero the reset must cut a packet of
  // which at least open_min beats were taken.
  task automatic do_reset(input int cycles, input int mode = 0, input int open_min = 0);
    logic [31:0] data;
    bit error;
    bit first_write;
    apb_addr_t first_addr;
    logic [31:0] first_data;
    int unsigned apb_back_to_back_saved;
    pause_poller();
    apb_lock.get(1);
    #(ClockHalf / 2);
    source.reset_epoch++;
    rst_n = 1'b0;
    foreach (irq_enable_shadow[p]) irq_enable_shadow[p] = '0;
    foreach (push_pending[c]) push_pending[c] = 0;
    pushes_accepted = 0;
    psel = 1'b0;
    penable = 1'b0;
    #1;
    if (s_axis_tready || pready || m_axi_awvalid || m_axi_wvalid || m_axi_bready || irq)
      $fatal(1, "a port is active right after reset assertion");
    $display("reset asserted at cycle %0d with %0d beats of an open packet taken, TVALID %0d",
             cycle, open_beats, s_axis_tvalid);
    if (open_beats < longint'(open_min))
      $fatal(1, "reset with %0d beats of an open packet taken, %0d needed", open_beats, open_min);
    repeat (cycles) @(apb_cb);
    #(DriveSkew);

    // Setup phase in the first cycle after reset.
    rst_n = 1'b1;
    $display("reset released at cycle %0d", cycle);
    apb_free_at = $realtime;
    apb_back_to_back_saved = apb_back_to_back;
    apb_back_to_back = 100;
    apb_wait_limit = 2;
    case (mode)
      1: {first_write, first_addr, first_data} = {1'b0, page_addr(0, RegId), 32'h4C4E5450};
      2: {first_write, first_addr, first_data} = {1'b1, page_addr(0, RegId), 32'hFFFFFFFF};
      3: {first_write, first_addr, first_data} = {1'b0, page_addr(0, RegStatus), 32'h1};
      4: {first_write, first_addr, first_data} = {1'b1, ctx_addr(0, RegWdata), 32'h7FFF8001};
      5: {first_write, first_addr, first_data} = {1'b0, ctx_addr(0, RegWdata), 32'h0};
      default: {first_write, first_addr, first_data} = {1'b1, page_addr(0, RegCtrl), 32'h1};
    endcase
    apb_transfer(first_write, first_addr, first_write ? first_data : 32'h0, data, error);
    apb_back_to_back = apb_back_to_back_saved;
    if (error != (mode == 2)) $fatal(1, "first transfer after reset: PSLVERR %0d", error);
    if (!first_write && data != first_data)
      $fatal(1, "first read of %h after reset: %h, expected %h", first_addr, data, first_data);
    if (mode != 0) begin
      apb_transfer(1'b1, page_addr(0, RegCtrl), 32'h1, data, error);
      if (error) $fatal(1, "global CTRL write after reset failed");
    end
    apb_transfer(1'b1, ctx_addr(0, RegCtrl), 32'h1, data, error);
    if (error) $fatal(1, "CTRL write of context 0 after reset failed");
    apb_transfer(1'b0, page_addr(0, RegCtrl), 32'h0, data, error);
    if (error || data != 32'h1) $fatal(1, "global CTRL reads %h after reset write", data);
    apb_transfer(1'b0, ctx_addr(0, RegCtrl), 32'h0, data, error);
    if (error || data != 32'h1) $fatal(1, "CTRL of context 0 reads %h after reset write", data);
    apb_transfer(1'b0, page_addr(0, RegId), 32'h0, data, error);
    if (error || data != 32'h4C4E5450) $fatal(1, "ID reads %h after reset", data);
    apb_lock.put(1);

    total_skipped += section_start[current_section+1] - section_start[current_section] -
        section_seen - section_skipped;
    current_section++;
    section_begin();
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      ring_setup(c, 0, 0);
      ring_paused[c] = 0;
      reset_armed[c] = 0;
      reset_pending[c] = 0;
    end
    line_rate_after.delete();
    poll_pause = 0;
  endtask

  // Context reset: CTXRESET closes the context's section, and the CMD write
  // that follows is made here. The first STATUS read follows the access phase
  // back to back and must show RESETTING. STATUS is then polled back to back
  // until RESETTING falls, and the reset state is read without an idle cycle.
  // The read that first shows RESETTING low has its setup phase in the first
  // or the second cycle after the fall. With CTXRESET c DEFER the poll waits
  // for CTXWAIT c, so the script can release a hold on the bus in between.
  bit reset_armed[NUM_CONTEXTS];
  bit reset_deferred[NUM_CONTEXTS];
  bit reset_pending[NUM_CONTEXTS];
  realtime reset_command_time[NUM_CONTEXTS];
  longint unsigned reset_high_cycle[NUM_CONTEXTS];

  initial begin
    foreach (reset_armed[c]) begin
      reset_armed[c] = 0;
      reset_deferred[c] = 0;
      reset_pending[c] = 0;
    end
  end

  task automatic ctx_reset_close(input int ctx, input bit deferred);
    if (reset_pending[ctx]) $fatal(1, "CTXRESET %0d while its previous reset awaits CTXWAIT", ctx);
    pause_ring(ctx);
    ring_forget(ctx);
    skip_epoch(ctx);
    ctx_section_seen[ctx] = 0;
    ring_paused[ctx] = 0;
    reset_armed[ctx] = 1;
    reset_deferred[ctx] = deferred;
  endtask

  // burst of the ring whose response has not returned
  function automatic bit ring_outstanding(input int ctx);
    foreach (memory.aw_queue[i]) if (memory.aw_queue[i].ring == ctx) return 1;
    foreach (memory.b_queue[i]) if (memory.b_queue[i].ring == ctx) return 1;
    return 0;
  endfunction

  // One STATUS read of a resetting context, with the bound of RESETTING
  // counted from the later of the access phase and the last write response
  // of the context's ring. The bound does not run while a burst of the ring
  // still waits for its data or response. Call with the lock held.
  task automatic ctx_reset_status(input int ctx, output logic [31:0] data,
                                  output longint unsigned setup_cycle);
    bit error;
    realtime since;
    setup_cycle = cycle;
    if (ring_outstanding(ctx)) since = 0;
    else
      since = $realtime - (memory.last_resp_time[ctx] > reset_command_time[ctx] ?
                           memory.last_resp_time[ctx] : reset_command_time[ctx]);
    apb_transfer(1'b0, ctx_addr(ctx, RegStatus), 32'h0, data, error);
    if (error) $fatal(1, "STATUS read of context %0d: PSLVERR", ctx);
    if (data[StatusResetting]) reset_high_cycle[ctx] = setup_cycle;
    if (data[StatusResetting] && since > 128 * 2 * ClockHalf)
      $fatal(1, "context %0d: RESETTING high in cycle %0d, beyond 128 cycles", ctx, setup_cycle);
  endtask

  task automatic ctx_reset_command(input int ctx, input logic [31:0] command,
                                   input bit expect_error);
    logic [31:0] data;
    bit error;
    longint unsigned setup_cycle;
    int unsigned apb_back_to_back_saved;

    if (!reset_armed[ctx]) $fatal(1, "CMD.RESET of context %0d without CTXRESET", ctx);
    reset_armed[ctx] = 0;
    apb_lock.get(1);
    apb_transfer(1'b1, ctx_addr(ctx, RegCmd), command, data, error);
    if (error != expect_error)
      $fatal(1, "CMD write %h of context %0d: PSLVERR %0d", command, ctx, error);
    memory.close_ring(ctx, m_axi_awvalid);
    reset_command_time[ctx] = $realtime - 2 * ClockHalf;
    $display("context %0d reset: access phase in cycle %0d", ctx, cycle - 1);

    apb_back_to_back_saved = apb_back_to_back;
    apb_back_to_back = 100;
    apb_free_at = $realtime;
    ctx_reset_status(ctx, data, setup_cycle);
    if (!data[StatusResetting])
      $fatal(1, "context %0d: STATUS.RESETTING low in the first read after CMD.RESET", ctx);
    if (edge_armed[ctx]) ctx_edge_run(ctx);
    else if (reset_deferred[ctx]) reset_pending[ctx] = 1;
    else ctx_reset_finish(ctx);
    apb_back_to_back = apb_back_to_back_saved;
    apb_lock.put(1);
  endtask

  // Poll until RESETTING falls, then read the reset state. Call with the
  // lock held and back-to-back transfers on.
  task automatic ctx_reset_finish(input int ctx);
    logic [31:0] data;
    bit error;
    longint unsigned setup_cycle;
    do ctx_reset_status(ctx, data, setup_cycle); while (data[StatusResetting]);
    $display("context %0d reset: RESETTING read high in cycle %0d and low in cycle %0d", ctx,
             reset_high_cycle[ctx], setup_cycle);
    if (ring_outstanding(ctx))
      $fatal(1, "context %0d: RESETTING low with a burst of its ring outstanding", ctx);

    // An error response to a burst issued before the reset halts the ring in
    // the memory model. Clear it here, because the reset leaves HALTED at 0.
    memory.halted[ctx] = 0;

    // reset state
    if ((data & 32'h0000_07F6) != 32'h0)
      $fatal(1, "context %0d: STATUS %h when RESETTING falls", ctx, data);
    apb_transfer(1'b0, ctx_addr(ctx, RegRingProd), 32'h0, data, error);
    if (error || data != 32'h0) $fatal(1, "context %0d: RING_PROD %h after its reset", ctx, data);
    apb_transfer(1'b0, ctx_addr(ctx, RegRingCons), 32'h0, data, error);
    if (error || data != 32'h0) $fatal(1, "context %0d: RING_CONS %h after its reset", ctx, data);
    apb_transfer(1'b0, ctx_addr(ctx, RegCtrl), 32'h0, data, error);
    if (error || data[1]) $fatal(1, "context %0d: CTRL %h after its reset", ctx, data);
    apb_transfer(1'b0, ctx_addr(ctx, RegWstatus), 32'h0, data, error);
    if (error || data[3:2] != 2'b00) $fatal(1, "context %0d: WSTATUS %h after its reset", ctx, data);
  endtask

  // With CTXWAIT c POLLED the script has seen RESETTING fall in a timed
  // poll and may have pushed since, so the reset state is not read again.
  task automatic ctx_reset_wait(input int ctx, input bit polled = 0);
    int unsigned apb_back_to_back_saved;
    if (!reset_pending[ctx]) $fatal(1, "CTXWAIT %0d without a deferred reset of the context", ctx);
    reset_pending[ctx] = 0;
    if (polled) begin
      if (ring_outstanding(ctx))
        $fatal(1, "context %0d: a burst of its ring outstanding after its reset", ctx);
      memory.halted[ctx] = 0;
      return;
    end
    apb_lock.get(1);
    apb_back_to_back_saved = apb_back_to_back;
    apb_back_to_back = 100;
    ctx_reset_finish(ctx);
    apb_back_to_back = apb_back_to_back_saved;
    apb_lock.put(1);
  endtask

  // ==========================================================================
  // Transfer at the end of a context reset
  // ==========================================================================

  // CTXEDGE c addr data arms the next CMD.RESET of context c. After the first
  // STATUS read, the host either polls STATUS back to back from an offset of
  // +ctx_edge_offset cycles and places the transfer right after the first
  // read that shows RESETTING low (mode probe, the default), or places the
  // transfer with its access phase in cycle +ctx_edge_cycle (mode at). Every
  // transfer here has fixed PPROT and no wait-state draw, because a draw from
  // the shared generator would change the later stimulus of a replay.
  bit edge_armed[NUM_CONTEXTS];
  apb_addr_t edge_addr[NUM_CONTEXTS];
  logic [31:0] edge_data[NUM_CONTEXTS];

  initial foreach (edge_armed[c]) edge_armed[c] = 0;

  // One transfer with its setup phase in cycle setup_cycle. Call with the
  // lock held, 100 ps after a clock edge.
  task automatic edge_transfer(input longint unsigned setup_cycle, input bit write,
                               input apb_addr_t addr, input logic [31:0] wdata,
                               output logic [31:0] rdata, output bit error,
                               output longint unsigned access_cycle);
    if (cycle > setup_cycle)
      $fatal(
          1, "CTXEDGE: setup phase wanted in cycle %0d, already in cycle %0d", setup_cycle, cycle
      );
    while (cycle < setup_cycle) begin
      @(apb_cb);
      #(DriveSkew);
    end
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = wdata;
    pstrb   = write ? 4'hF : 4'h0;
    pprot   = 3'b000;
    @(apb_cb);
    #(DriveSkew);
    penable = 1'b1;
    access_cycle = cycle;
    @(apb_cb);
    if (!apb_cb.pready) $fatal(1, "CTXEDGE: wait state on the transfer to %h", addr);
    rdata = apb_cb.prdata;
    error = apb_cb.pslverr;
    #(DriveSkew);
    psel    = 1'b0;
    penable = 1'b0;
    apb_free_at = $realtime;
  endtask

  task automatic ctx_edge_run(input int ctx);
    string mode;
    int offset;
    longint unsigned wanted;
    longint unsigned access_cycle;
    logic [31:0] data;
    bit error;
    realtime since;
    edge_armed[ctx] = 0;
    if (!$value$plusargs("ctx_edge_mode=%s", mode)) mode = "probe";
    if (mode == "probe") begin
      if (!$value$plusargs("ctx_edge_offset=%d", offset)) offset = 0;
      wanted = cycle + longint'(offset);
      do begin
        // bound of RESETTING as in ctx_reset_status
        if (ring_outstanding(ctx)) since = 0;
        else
          since = $realtime - (memory.last_resp_time[ctx] > reset_command_time[ctx] ?
                               memory.last_resp_time[ctx] : reset_command_time[ctx]);
        edge_transfer(wanted, 1'b0, ctx_addr(ctx, RegStatus), 32'h0, data, error, access_cycle);
        if (error) $fatal(1, "CTXEDGE: STATUS read of context %0d: PSLVERR", ctx);
        if (data[StatusResetting] && since > 128 * 2 * ClockHalf)
          $fatal(
              1,
              "context %0d: RESETTING high in cycle %0d, beyond 128 cycles",
              ctx,
              access_cycle - 1
          );
        wanted = cycle;
      end while (data[StatusResetting]);
      $display(
          "CTXEDGE context %0d offset %0d: RESETTING first read low with access phase in cycle %0d",
          ctx, offset, access_cycle);
    end else if (mode == "at") begin
      if (!$value$plusargs("ctx_edge_cycle=%d", wanted))
        $fatal(1, "CTXEDGE: mode at without +ctx_edge_cycle");
      wanted = wanted - 1;
    end else $fatal(1, "CTXEDGE: unknown mode %s", mode);

    edge_transfer(wanted, 1'b1, edge_addr[ctx], edge_data[ctx], data, error, access_cycle);
    if (error) $fatal(1, "CTXEDGE: write %h of %h: PSLVERR", edge_addr[ctx], edge_data[ctx]);
    if (is_ctx_reg(edge_addr[ctx], RegCmd) && edge_data[ctx][CmdPush]) push_pending[ctx] = 1;
    if (is_ctx_reg(edge_addr[ctx], RegIrqEnable)) irq_enable_shadow[ctx+1] = edge_data[ctx][7:0];
    $display("CTXEDGE context %0d: write %h of %h with access phase in cycle %0d", ctx,
             edge_addr[ctx], edge_data[ctx], access_cycle);

    // the reset has ended by the cycle after the transfer
    @(apb_cb);
    #(DriveSkew);
    if (ring_outstanding(ctx))
      $fatal(1, "context %0d: a burst of its ring outstanding after its reset", ctx);
    memory.halted[ctx] = 0;
  endtask

  task automatic run_host(input string path);
    int fd;
    string line;
    string op;
    string token;
    apb_addr_t addr;
    logic [31:0] wadr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] value;
    longint unsigned base;
    int count;
    int limit;
    int key;
    int kind;
    int ctx;
    int fields;
    bit error;
    realtime since;
    longint unsigned worst;
    longint unsigned accept_cycles;
    string text;
    int window_low;
    int window_high;
    longint signed overlap;
    longint unsigned start;
    bit in_window;

    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    while ($fgets(
        line, fd
    ) != 0) begin
      if ($sscanf(line, "%s", op) != 1) continue;
      if (trace_host && op != "#") $write("host %0d %s", cycle, line);
      ctx = 0;
      case (op)
        "#": ;
        "W", "WE": begin
          void'($sscanf(line, "%s %s %h", op, token, data));
          addr = host_addr(token);
          if (is_ctx_reg(addr, RegCmd) && data[CmdReset]) begin
            ctx_reset_command(page_of(addr) - 1, data, op == "WE");
            continue;
          end
          apb_write(addr, data, error);
          if (error != (op == "WE"))
            $fatal(1, "write %h of %h: PSLVERR %0d, expected %0d", addr, data, error, op == "WE");
        end
        "WS": begin
          void'($sscanf(line, "WS %s %h %h", token, data, mask));
          addr = host_addr(token);
          apb_write(addr, data, error, mask[3:0]);
          if (error) $fatal(1, "write %h of %h with strobes %h: PSLVERR", addr, data, mask[3:0]);
        end
        "R": begin
          void'($sscanf(line, "R %s %h %h", token, data, mask));
          addr = host_addr(token);
          apb_read(addr, value, error);
          if (error) $fatal(1, "read %h: PSLVERR", addr);
          if (mask == 0) $display("read %h = %h", addr, value);
          if ((value & mask) != data)
            $fatal(1, "read %h: %h, expected %h under mask %h", addr, value, data, mask);
        end
        "RE": begin
          void'($sscanf(line, "RE %s", token));
          addr = host_addr(token);
          apb_read(addr, value, error);
          if (!error) $fatal(1, "read %h: no PSLVERR", addr);
        end
        "POLL": begin
          void'($sscanf(line, "POLL %s %h %h", token, data, mask));
          addr = host_addr(token);
          do begin
            apb_read(addr, value, error);
            repeat (8) @(posedge clk);
          end while ((value & mask) != data);
        end
        "AT": begin
          // a slot start already past means the previous slot overran
          void'($sscanf(line, "AT %d", count));
          if (cycle > longint'(count))
            $fatal(1, "slot starting at cycle %0d reached late at cycle %0d", count, cycle);
          while (cycle < longint'(count)) @(posedge clk);
        end
        "WAIT": begin
          void'($sscanf(line, "WAIT %d", count));
          repeat (count) @(posedge clk);
        end
        "SIGNAL": begin
          void'($sscanf(line, "SIGNAL %d", key));
          source.release_key[key] = 1;
        end
        "WAITSRC": begin
          void'($sscanf(line, "WAITSRC %d", key));
          while (!source.mark_reached[key]) @(posedge clk);
        end
        "WAITREP": begin
          // reports of the section, of every context or of the one given
          void'($sscanf(line, "WAITREP %d %d", count, ctx));
          if (word_count(line) == 3) while (ctx_section_seen[ctx] < count) @(posedge clk);
          else while (section_seen < count) @(posedge clk);
        end
        "STALL": begin
          void'($sscanf(line, "STALL %d %d", count, ctx));
          consumer_stall[ctx] = (count != 0);
        end
        "RING": begin
          // new geometry, polled again from RINGGO once the ring is enabled
          void'($sscanf(line, "RING %h %d %d", base, count, ctx));
          pause_ring(ctx);
          ring_setup(ctx, base, count);
        end
        "RINGGO": begin
          void'($sscanf(line, "RINGGO %d", ctx));
          ring_paused[ctx] = 0;
        end
        "PAUSE": begin
          void'($sscanf(line, "PAUSE %d", ctx));
          pause_ring(ctx);
        end
        "DRAINCONS": begin
          // every report seen so far released to the design
          void'($sscanf(line, "DRAINCONS %d", ctx));
          while (consumed[ctx] != parsed[ctx] || release_due[ctx].size() != 0) @(posedge clk);
        end
        "CONSDELAY": begin
          void'($sscanf(line, "CONSDELAY %d %d", count, ctx));
          consumer_delay[ctx] = count;
        end
        "WAITSRCT": begin
          // a mark that the design may hold back, with a time limit
          void'($sscanf(line, "WAITSRCT %d %d", key, count));
          repeat (count) begin
            if (source.mark_reached[key]) break;
            @(posedge clk);
          end
          if (source.mark_reached[key]) $display("mark %0d reached by cycle %0d", key, cycle);
          else $display("mark %0d not reached by cycle %0d", key, cycle);
        end
        "OVERLAP": begin
          // Last beat of packet count against that of packet key, judged against
          // a window of offsets. The later occasion starts its covariance 12
          // cycles after its last beat, and the Cholesky flag is sampled there.
          void'($sscanf(line, "OVERLAP %d %d %d %d", key, count, window_low, window_high));
          while (source.last_beat_cycle.size() <= count) @(posedge clk);
          overlap = longint'(source.last_beat_cycle[count]) - longint'(source.last_beat_cycle[key]);
          start = source.last_beat_cycle[count] + 12;
          if (cycle > start) $fatal(1, "OVERLAP: packet %0d started before it was seen", count);
          while (cycle < start) @(posedge clk);
          in_window = overlap >= window_low && overlap <= window_high;
          overlap_offsets++;
          if (in_window) overlap_inside++;
          if (!chol_busy) text = "idle";
          else if (chol_rise_cycle < source.last_beat_cycle[count])
            text = $sformatf("busy from %0d", longint'(chol_rise_cycle - source.last_beat_cycle[key]));
          else text = "busy with the later packet";
          $display("OVERLAP packet %0d last beat %0d cycles after packet %0d, window %0d to %0d %s",
                   count, overlap, key, window_low, window_high, in_window ? "inside" : "outside");
          $display("OVERLAP Cholesky flag at the start of packet %0d: %s", count, text);
        end
        "OVERLAPMIN": begin
          void'($sscanf(line, "OVERLAPMIN %d", count));
          $display("OVERLAP %0d of %0d offsets inside the window", overlap_inside, overlap_offsets);
          if (overlap_inside < count)
            $fatal(1, "OVERLAP: %0d offsets inside the window, %0d needed", overlap_inside, count);
        end
        "WAITCHOL": begin
          while (!chol_busy) @(posedge clk);
          $display("Cholesky busy at cycle %0d", cycle);
        end
        "COVERED": begin
          void'($sscanf(line, "COVERED %s", text));
          if (text != "chol_reset") $fatal(1, "unknown cover point %s", text);
          if (chol_reset_hits == 0)
            $fatal(
                1, "cover point not reached: reset in the Cholesky with the next occasion queued"
            );
          $display("cover chol_reset reached %0d times", chol_reset_hits);
        end
        "MEMERR": begin
          void'($sscanf(line, "MEMERR %d %h %h %d", key, base, mask, count));
          memory.error_base[key] = base;
          memory.error_size[key] = mask;
          memory.error_resp[key] = count[1:0];
        end
        "MEMSTALL": begin
          void'($sscanf(line, "MEMSTALL %d %d %d %d", ctx, count, limit, key));
          memory.set_ring_stall(ctx, count, limit, key);
        end
        "WHOLD": begin
          void'($sscanf(line, "WHOLD %d", count));
          memory.w_hold = (count != 0);
        end
        "WAITAW": begin
          // an address handshake of the ring sampled after this cycle began
          void'($sscanf(line, "WAITAW %d", ctx));
          since = last_edge;
          while (memory.last_aw_time[ctx] <= since + DriveSkew / 2) @(posedge clk);
        end
        "LATLIMIT": begin
          // own latency limit of one report, counted over the whole run
          void'($sscanf(line, "LATLIMIT %d %d", key, count));
          latency_limit[key] = count;
        end
        "LINERATE": begin
          void'($sscanf(line, "LINERATE %d %d", key, count));
          for (int k = key + 1; k <= count; k++) line_rate_after[k] = key;
        end
        "CTXRESET": begin
          text = "";
          void'($sscanf(line, "CTXRESET %d %s", ctx, text));
          if (text != "" && text != "DEFER") $fatal(1, "bad host line: %s", line);
          ctx_reset_close(ctx, text == "DEFER");
        end
        "CTXEDGE": begin
          void'($sscanf(line, "CTXEDGE %d %s %h", ctx, token, data));
          edge_addr[ctx]  = host_addr(token);
          edge_data[ctx]  = data;
          edge_armed[ctx] = 1;
        end
        "CTXWAIT": begin
          text = "";
          void'($sscanf(line, "CTXWAIT %d %s", ctx, text));
          if (text != "" && text != "POLLED") $fatal(1, "bad host line: %s", line);
          ctx_reset_wait(ctx, text == "POLLED");
        end
        "B2B": begin
          // share of transfers started right after the previous one, in percent
          void'($sscanf(line, "B2B %d", count));
          apb_back_to_back = count;
        end
        "ACCEPT": begin
          // packets first to last accepted within limit cycles of the first offer
          void'($sscanf(line, "ACCEPT %d %d %d", key, count, limit));
          while (source.last_beat_cycle.size() <= count) @(posedge clk);
          accept_cycles = source.last_beat_cycle[count] - source.first_offer_cycle[key] + 1;
          $display("ACCEPT packets %0d to %0d in %0d cycles from the first offer, limit %0d", key,
                   count, accept_cycles, limit);
          $display("ACCEPT packets %0d to %0d in %0d cycles from the first beat", key, count,
                   source.last_beat_cycle[count] - source.first_beat_cycle[key] + 1);
          for (int i = key; i <= count; i++)
          $display(
              "ACCEPT packet %0d first offer %0d first beat %0d last beat %0d",
              i,
              source.first_offer_cycle[i],
              source.first_beat_cycle[i],
              source.last_beat_cycle[i]
          );
          if (accept_cycles > longint'(limit))
            $fatal(
                1, "packets %0d to %0d took %0d cycles, above %0d", key, count, accept_cycles, limit
            );
        end
        "LOCK": begin
          void'($sscanf(line, "LOCK %d %h %d %d %h %h %h %h %d", kind, base, count, key, wadr,
                        data, mask, value, limit));
          lock_try(kind, base, count, key, wadr, data, mask, value, limit != 0);
        end
        "LOCKCHECK": begin
          void'($sscanf(line, "LOCKCHECK %d %d %d %d", kind, key, count, limit));
          lock_check(kind, key, count, limit);
        end
        "WAITIDLE": begin
          count = 0;
          while (!dut.idle) begin
            @(posedge clk);
            count++;
            if (count > 1_000_000) $fatal(1, "block did not become idle");
          end
          repeat (8) @(posedge clk);
        end
        "POWER": begin
          // watch the domain enables; an enable outside the mask fails the window
          void'($sscanf(line, "POWER %d %h %s", key, mask, text));
          if (key != 0) power_start(mask[NumDomains-1:0]);
          else power_stop(text);
        end
        "RESET": begin
          key   = 0;
          limit = 0;
          void'($sscanf(line, "RESET %d %d %d", count, key, limit));
          do_reset(count, key, limit);
        end
        "END": begin
          void'($sscanf(line, "END %d %d", count, limit));
          foreach (reset_pending[c])
          if (reset_pending[c]) $fatal(1, "deferred reset of context %0d never waited for", c);
          while (total_seen + total_skipped < count) @(posedge clk);
          repeat (200) @(posedge clk);
          pause_poller();
          repeat (4) @(posedge clk);
          for (int c = 0; c < NUM_CONTEXTS; c++) begin
            if (ring_size[c] == 0) continue;
            apb_read(ctx_addr(c, RegRingProd), value, error);
            if (value[19:0] != parsed[c])
              $fatal(1, "extra report in context %0d after the last expected one", c);
          end
          check_latency(limit, worst);
          check_order();
          check_service();
          $display("reports %0d, records checked, worst latency %0d cycles, %0d cycles",
                   total_seen, worst, cycle);
          if (total_skipped != 0) $display("reports cut off by reset %0d", total_skipped);
          if (tready_report) begin
            $display("TREADY low %0d cycles in total", source.stall_total);
            foreach (source.packet_stall[i])
            $display("TREADY packet %0d low %0d cycles", i, source.packet_stall[i]);
          end
          if (mismatches != 0) $fatal(1, "%0d reports differ from the model", mismatches);
          if (lock_failures != 0)
            $fatal(1, "%0d lock sweeps disagree with the releases of section 4.3",
                   lock_failures);
          $fclose(fd);
          return;
        end
        // transfers at fixed cycles
        "TLOCK": timed_hold();
        "TFREE": timed_free();
        "TW": begin
          void'($sscanf(line, "TW %s %s %h %d", text, token, data, count));
          timed_write(timed_cycle(text), host_addr(token), data, count);
        end
        "TR": begin
          void'($sscanf(line, "TR %s %s %h %h", text, token, data, mask));
          timed_read(timed_cycle(text), host_addr(token), data, mask);
        end
        "TSIG": begin
          void'($sscanf(line, "TSIG %s %d", text, key));
          timed_release(timed_cycle(text), key);
        end
        "TBEAT": begin
          void'($sscanf(line, "TBEAT %d", base));
          timed_beat(base);
        end
        "TPOLL": begin
          void'($sscanf(line, "TPOLL %s %h %h", token, data, mask));
          timed_poll(host_addr(token), data, mask);
        end
        default: $fatal(1, "bad host line: %s", line);
      endcase
    end
    $fatal(1, "host script ended without END");
  endtask

  // ==========================================================================
  // Latency and commit order
  // ==========================================================================

  function automatic bit several_contexts();
    int used = 0;
    foreach (ctx_used[c]) used += ctx_used[c];
    return used > 1;
  endfunction

  task automatic check_latency(input int limit, output longint unsigned worst);
    longint unsigned cycles;
    bit line_rate;
    bit measured;
    worst = 0;
    foreach (latency[i]) begin
      // a packet behind the line-rate reference is timed from there alone
      line_rate = line_rate_after.exists(latency[i].packet);
      cycles = line_rate ? latency[i].line_rate_cycles : latency[i].cycles;
      if (line_rate)
        $display("LATENCY report %0d context %0d tag %0d cycles %0d from the line-rate last beat, %0d from the last beat",
                 latency[i].report, latency[i].ctx, latency[i].tag, cycles, latency[i].cycles);
      else if (several_contexts())
        $display("LATENCY report %0d context %0d tag %0d cycles %0d", latency[i].report,
                 latency[i].ctx, latency[i].tag, cycles);
      else
        $display("LATENCY report %0d tag %0d cycles %0d", latency[i].report, latency[i].tag,
                 cycles);
      if (cycles > worst) worst = cycles;
      if (limit > 0 && cycles > limit)
        $fatal(1, "report %0d latency %0d above %0d cycles", latency[i].report, cycles, limit);
      if (latency_limit.exists(latency[i].report)) begin
        $display("LATENCY report %0d limit %0d cycles", latency[i].report,
                 latency_limit[latency[i].report]);
        if (cycles > latency_limit[latency[i].report])
          $fatal(1, "report %0d latency %0d above its limit of %0d cycles", latency[i].report,
                 cycles, latency_limit[latency[i].report]);
      end
    end
    foreach (latency_limit[index]) begin
      measured = 0;
      foreach (latency[i]) if (latency[i].report == index) measured = 1;
      if (!measured) $fatal(1, "report %0d has a latency limit but no latency", index);
    end
  endtask

  // The reports with a place in the processing order must start on the bus
  // in that order.
  task automatic check_order();
    start_t sorted[$];
    string line;
    int place;
    foreach (report_starts[i]) begin
      place = 0;
      while (place < sorted.size() && sorted[place].start < report_starts[i].start) place++;
      sorted.insert(place, report_starts[i]);
    end
    line = "";
    foreach (sorted[i]) line = {line, $sformatf(" %0d:%0d", sorted[i].ctx, sorted[i].order)};
    if (sorted.size() != 0) $display("ORDER report starts (context:order)%s", line);
    for (int i = 1; i < sorted.size(); i++) begin
      // order numbers restart in every global section
      if (sorted[i].section == sorted[i-1].section && sorted[i].order <= sorted[i-1].order)
        $fatal(1, "report %0d of context %0d (order %0d) started before report %0d of context %0d (order %0d)",
               sorted[i-1].ordinal, sorted[i-1].ctx, sorted[i-1].order, sorted[i].ordinal,
               sorted[i].ctx, sorted[i].order);
    end
  endtask

  // ==========================================================================
  // Writer service rule where rings wait
  // ==========================================================================

  // A report R taken by the writer must not pass a report H of another
  // context that is earlier in the processing order while the ring of H is
  // enabled, not halted and has room for H. The writer holds a report until
  // its last write response, so R was taken between the last response of
  // the report that started before it and the first address of R. H is
  // complete whenever R is, because the detector finishes occasions in the
  // processing order. The ring of H counts as servable only if it was
  // enabled and had room for H with the last consumer index written two
  // cycles before that window, with no disable, context reset or error
  // response until H starts. The model order of every report comes from
  // orders.json when the case writes it, so contexts left out of
  // check_order are judged here as well.
  localparam int RingEventCons = 0;
  localparam int RingEventCtrl = 1;
  localparam int RingEventReset = 2;
  localparam realtime ServiceMargin = 4 * ClockHalf;

  typedef struct {
    int          section;
    int          ctx;
    int          kind;
    logic [31:0] data;
    realtime     at;
  } ring_event_t;

  typedef struct {
    int          section;
    int          ctx;
    int          index;
    int unsigned slot;
    int unsigned length;
    int unsigned size;
    realtime     start;
  } served_t;

  typedef struct {
    int      section;
    int      ring;
    bit      error;
    realtime at;
  } write_resp_t;

  ring_event_t ring_events[$];
  served_t served[$];
  write_resp_t write_resps[$];
  string service_dir;

  initial begin
    if (!$value$plusargs("test_dir=%s", service_dir)) service_dir = "build/verif/top";
    void'($value$plusargs("dir=%s", service_dir));
  end

  always @(posedge clk) begin
    ring_event_t event_entry;
    write_resp_t resp_entry;
    if (rst_n && $sampled(
            psel && penable && pready && pwrite && !pslverr && pstrb[0]
        ) && is_ctx_reg(
            $sampled(paddr), $sampled(paddr[11:0])
        )) begin
      event_entry.section = current_section;
      event_entry.ctx = page_of($sampled(paddr)) - 1;
      event_entry.data = $sampled(pwdata);
      event_entry.at = $realtime;
      event_entry.kind = -1;
      case ($sampled(
          paddr[11:0]
      ))
        RegRingCons: event_entry.kind = RingEventCons;
        RegCtrl: event_entry.kind = RingEventCtrl;
        RegCmd:
        if (event_entry.data[CmdReset] || event_entry.data[CmdResume])
          event_entry.kind = RingEventReset;
        default: ;
      endcase
      if (event_entry.kind >= 0) ring_events.push_back(event_entry);
    end
    // the memory model pops the response after this edge
    if (rst_n && $sampled(m_axi_bvalid && m_axi_bready) && memory.b_queue.size() != 0) begin
      resp_entry.section = current_section;
      resp_entry.ring = memory.b_queue[0].ring;
      resp_entry.error = $sampled(m_axi_bresp != 2'b00);
      resp_entry.at = $realtime;
      write_resps.push_back(resp_entry);
    end
  end

  function automatic void service_seen(input int ctx, input int index, input int unsigned slot,
                                       input int unsigned length);
    served_t entry;
    entry.section = current_section;
    entry.ctx = ctx;
    entry.index = index;
    entry.slot = slot;
    entry.length = length;
    entry.size = ring_size[ctx];
    entry.start = memory.start_time(record_addr(ctx, slot));
    served.push_back(entry);
  endfunction

  // Ring of context ctx able to take report h throughout [from, upto]
  function automatic bit ring_servable(input int section, input int ctx, input realtime from,
                                       input realtime upto, input served_t h);
    bit enabled = 0;
    realtime enabled_at = 0;
    int unsigned cons = 0;
    foreach (ring_events[i]) begin
      if (ring_events[i].section != section || ring_events[i].ctx != ctx) continue;
      if (ring_events[i].at < from - ServiceMargin) begin
        case (ring_events[i].kind)
          RingEventCons: cons = ring_events[i].data[19:0];
          RingEventCtrl: begin
            if (ring_events[i].data[1] && !enabled) enabled_at = ring_events[i].at;
            enabled = ring_events[i].data[1];
          end
          default: enabled = 0;
        endcase
      end else if (ring_events[i].at <= upto) begin
        if (ring_events[i].kind == RingEventReset) return 0;
        if (ring_events[i].kind == RingEventCtrl && !ring_events[i].data[1]) return 0;
      end
    end
    if (!enabled || h.size == 0) return 0;
    foreach (write_resps[i])
    if (write_resps[i].section == section && write_resps[i].ring == ctx && write_resps[i].error &&
        write_resps[i].at >= enabled_at && write_resps[i].at <= upto)
      return 0;
    return (cons + 2 * h.size - h.slot - 1) % h.size >= h.length;
  endfunction

  task automatic check_service();
    int orders[$];
    int fd;
    int value;
    string line;
    string path;
    int judged;
    int servable;
    realtime window;
    int h;
    int previous;
    served_t r;

    // model order of every expected report
    path = {service_dir, "/orders.json"};
    fd   = $fopen(path, "r");
    if (fd != 0) begin
      while ($fgets(line, fd) != 0) if ($sscanf(line, "%d", value) == 1) orders.push_back(value);
      $fclose(fd);
      if (orders.size() != expected.size())
        $fatal(
            1, "%s holds %0d orders for %0d expected reports", path, orders.size(), expected.size()
        );
    end else foreach (expected[i]) orders.push_back(expected[i].order);

    judged   = 0;
    servable = 0;
    foreach (served[k]) begin
      r = served[k];
      if (orders[r.index] < 0 || r.start < 0.0) continue;
      // last response of the report that started before R
      previous = -1;
      foreach (served[p])
      if (p != k && served[p].section == r.section && served[p].start < r.start &&
          (previous < 0 || served[p].start > served[previous].start))
        previous = p;
      window = 0;
      if (previous >= 0) begin
        window = served[previous].start;
        foreach (write_resps[i])
        if (write_resps[i].section == r.section && write_resps[i].ring == served[previous].ctx &&
            write_resps[i].at > window && write_resps[i].at < r.start)
          window = write_resps[i].at;
      end
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        if (c == r.ctx) continue;
        // oldest report of context c not yet started at R
        h = -1;
        foreach (served[q])
        if (served[q].section == r.section && served[q].ctx == c && served[q].start > r.start &&
            (h < 0 || served[q].start < served[h].start))
          h = q;
        if (h < 0 || orders[served[h].index] < 0 || orders[served[h].index] > orders[r.index])
          continue;
        judged++;
        if (!ring_servable(r.section, c, window, served[h].start, served[h])) continue;
        servable++;
        $fatal(
            1,
            "report %0d of context %0d (order %0d) taken while report %0d of context %0d (order %0d) could be served",
            expected[r.index].ordinal, r.ctx, orders[r.index], expected[served[h].index].ordinal,
            c, orders[served[h].index]);
      end
    end
    $display("SERVICE %0d reports, %0d passed an earlier report of another context, none servable",
             served.size(), judged);
  endtask

  initial begin
    string name;
    string dir;
    string case_name;
    string command;
    int shard;
    int per_shard;
    if (!$value$plusargs("test_name=%s", name)) name = "top";
    if (!$value$plusargs("test_dir=%s", dir)) dir = "build/verif/top";
    void'($value$plusargs("dir=%s", dir));

    // vectors from the case description
    if ($value$plusargs("case=%s", case_name)) begin
      command = $sformatf(
          "python3 -m dv.stim.gen_test dv/tests/cases/%s.json --streams %0d --out %s",
          case_name,
          NUM_STREAMS,
          dir
      );
      if ($value$plusargs("shard=%d", shard)) command = $sformatf("%s --shard %0d", command, shard);
      if ($value$plusargs("per_shard=%d", per_shard))
        command = $sformatf("%s --per-shard %0d", command, per_shard);
      if ($system(command) != 0) $fatal(1, "vector generation failed: %s", command);
    end
    source.dir   = dir;
    source.start = 1;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("apb_b2b=%d", apb_back_to_back));
    // debug only: lets a run continue past a known DUT assertion
    if ($test$plusargs("dut_assert_off")) $assertoff(0, dut);
    load_expected({dir, "/expect.txt"});
    trace_host = $test$plusargs("trace_host");
    tready_report = $test$plusargs("tready_report");
    // reports that differ fail the test at its end, so that timing figures are still printed
    keep_going = $test$plusargs("keep_going");
    if ($test$plusargs("dump")) dump_fd = $fopen({dir, "/records.txt"}, "w");
    // Falling edge after time zero, so that the asynchronous reset is seen.
    #(ClockHalf / 4);
    rst_n = 1'b0;
    repeat (10) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);
    run_host({dir, "/host.txt"});
    if (dump_fd != 0) $fclose(dump_fd);

    // decisions against the float model, listed but not judged on one shard
    if ($test$plusargs("agreement")) begin
      if ($system({"python3 -m dv.stim.detection_report ", dir}) != 0)
        $fatal(1, "detection report failed");
    end
    if ($test$plusargs("idle_power")) check_idle_enables();
    $display("PASS %s", name);
    $finish;
  end

  // ==========================================================================
  // Clock enables in a window of the host script
  // ==========================================================================

  // Looks inside the design for the domain enables. Every cycle of the window
  // counts the cycles of each enable, and an enable outside the allowed mask
  // is an error. With +power_ffs=<file> of flop counts per domain (the always-on
  // count first, then domains 0 to 12, from make power-ffs) the share of flops
  // behind a disabled enable, averaged over the window, is checked against 95%.
  bit power_active = 0;
  logic [NumDomains-1:0] power_mask;
  longint unsigned power_cycles;
  longint unsigned power_on[NumDomains];
  longint unsigned power_bad;
  longint unsigned power_bad_first;
  real power_gated_sum;
  real power_gated_worst;

  longint unsigned power_ffs[NumDomains+1];
  bit power_ffs_known = 0;

  initial begin
    string path;
    string line;
    int fd;
    int count;
    longint unsigned value;
    if ($value$plusargs("power_ffs=%s", path)) begin
      fd = $fopen(path, "r");
      if (fd == 0) $fatal(1, "cannot open %s", path);
      count = 0;
      while ($fgets(
          line, fd
      ) != 0) begin
        if (line.len() == 0 || line[0] == "#") continue;
        if ($sscanf(line, "%d", value) != 1) continue;
        if (count <= NumDomains) power_ffs[count] = value;
        count++;
      end
      $fclose(fd);
      if (count != NumDomains + 1) $fatal(1, "%s holds %0d flop counts", path, count);
      power_ffs_known = 1;
    end
  end

  task automatic power_start(input logic [NumDomains-1:0] mask);
    power_mask = mask;
    power_cycles = 0;
    power_bad = 0;
    power_gated_sum = 0.0;
    power_gated_worst = 1.0;
    foreach (power_on[d]) power_on[d] = 0;
    power_active = 1;
  endtask

  always @(posedge clk) begin
    if (power_active) begin
      longint unsigned total;
      longint unsigned gated;
      power_cycles++;
      for (int d = 0; d < NumDomains; d++) if (dut.dom_en[d]) power_on[d]++;
      if ((dut.dom_en & ~power_mask) != '0) begin
        if (power_bad == 0) power_bad_first = cycle;
        power_bad++;
      end
      if (power_ffs_known) begin
        total = power_ffs[0];
        gated = 0;
        for (int d = 0; d < NumDomains; d++) begin
          total += power_ffs[d+1];
          if (!dut.dom_en[d]) gated += power_ffs[d+1];
        end
        power_gated_sum += real'(gated) / real'(total);
        if (real'(gated) / real'(total) < power_gated_worst)
          power_gated_worst = real'(gated) / real'(total);
      end
    end
  end

  task automatic power_stop(input string name);
    string line;
    power_active = 0;
    line = "";
    for (int d = 0; d < NumDomains; d++) line = {line, $sformatf(" %0d:%0d", d, power_on[d])};
    $display("POWER %s window %0d cycles, enabled cycles per domain%s", name, power_cycles, line);
    if (power_cycles == 0) $fatal(1, "power window %s is empty", name);
    if (power_ffs_known) begin
      $display(
          "POWER %s flops behind a disabled enable %0.2f%% on average, %0.2f%% in the worst cycle",
          name, 100.0 * power_gated_sum / real'(power_cycles), 100.0 * power_gated_worst);
      if (power_gated_worst < 0.95)
        $fatal(1, "power window %s: below 95%% of flops gated in some cycle", name);
    end
    if (power_bad != 0)
      $fatal(
          1,
          "power window %s: %0d cycles with an enable outside %b, first at cycle %0d",
          name,
          power_bad,
          power_mask,
          power_bad_first
      );
  endtask

  // ==========================================================================
  // Clock enables between occasions
  // ==========================================================================

  // Looks inside the design: with no occasion open or in processing and the
  // report writer idle, every domain enable of the power controller must be
  // off. The flop count behind each enable comes from make power-ffs.
  task automatic check_idle_enables();
    int unsigned waited = 0;
    poll_pause = 1;
    while (!dut.idle) begin
      @(posedge clk);
      waited++;
      if (waited > 100_000) $fatal(1, "block did not become idle");
    end
    repeat (8) @(posedge clk);
    // An unselected APB bus may carry any value, so it must not wake a domain
    apb_lock.get(1);
    pwrite = 1'b1;
    paddr  = page_addr(0, RegCtrl);
    for (int k = 0; k < 256; k++) begin
      @(posedge clk);
      if (dut.dom_en != '0) $fatal(1, "domain enables %b while idle", dut.dom_en);
    end
    pwrite = 1'b0;
    apb_lock.put(1);
    $display("idle: every domain clock enable off for 256 cycles");
  endtask

endmodule
