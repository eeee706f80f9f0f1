// ============================================================================
// tb_lnt_regs.sv : register file, descriptor queue and power testbench
// ============================================================================

module tb_lnt_regs #(
    parameter int unsigned NumStreams = 16
);

  import lnt_prach_pkg::*;

  localparam int unsigned StreamsLog2 = $clog2(NumStreams);
  localparam int unsigned AddrW = 40;
  localparam int unsigned WatchdogCycles = 400_000;

  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CAPS = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_CMD = 12'h00C;
  localparam logic [11:0] A_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_STATUS = 12'h014;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] A_PUSH_RESULT = 12'h01C;
  localparam logic [11:0] A_DESC0 = 12'h020;
  localparam logic [11:0] A_DESC1 = 12'h024;
  localparam logic [11:0] A_DESC2 = 12'h028;
  localparam logic [11:0] A_DESC3 = 12'h02C;
  localparam logic [11:0] A_CFG = 12'h030;
  localparam logic [11:0] A_TIMEOUT = 12'h034;
  localparam logic [11:0] A_RING_BASE_LO = 12'h040;
  localparam logic [11:0] A_RING_BASE_HI = 12'h044;
  localparam logic [11:0] A_RING_SIZE = 12'h048;
  localparam logic [11:0] A_RING_PROD = 12'h04C;
  localparam logic [11:0] A_RING_CONS = 12'h050;
  localparam logic [11:0] A_DISCARDS = 12'h060;
  localparam logic [11:0] A_WADDR = 12'h070;
  localparam logic [11:0] A_WDATA = 12'h074;
  localparam logic [11:0] A_WCMD = 12'h078;
  localparam logic [11:0] A_WSTATUS = 12'h07C;
  localparam logic [11:0] A_WWRITTEN = 12'h0C0;
  localparam logic [11:0] A_GATED = 12'h080;
  localparam logic [11:0] A_ROOT = 12'h100;

  localparam int unsigned IrqReport = 0;
  localparam int unsigned IrqPushReject = 1;
  localparam int unsigned IrqOccError = 2;
  localparam int unsigned IrqDiscard = 3;
  localparam int unsigned IrqAbortMiss = 4;
  localparam int unsigned IrqBusError = 5;
  localparam int unsigned IrqRingFull = 6;
  localparam int unsigned IrqRingCfg = 7;

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------

  logic clk;
  logic rst_n;
  logic sync_rst_n;
  logic unit_rst_n;

  logic psel;
  logic penable;
  logic pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  logic push;
  occ_cfg_t stage_cfg;
  logic root_we;
  logic [5:0] root_index;
  logic [RootW-1:0] root_value;
  logic push_done;
  logic [3:0] push_reason;
  logic [4:0] queue_count;
  logic enable;
  logic abort;
  logic [TagW-1:0] abort_tag;
  logic abort_miss;
  logic discard;
  logic idle;
  logic ring_enable;
  logic [AddrW-1:0] ring_base;
  logic [RingIdxW-1:0] ring_size;
  logic [RingIdxW-1:0] ring_cons;
  logic ring_reload;
  logic resume;
  logic [RingIdxW-1:0] ring_prod;
  logic reload_clears;
  logic resume_clears;
  logic ring_rewritten;
  logic ring_full;
  logic halted;
  logic bus_error;
  logic report_done;
  occ_status_e report_status;
  logic writer_busy;
  logic [31:0] gated_count[NumDomains];
  logic irq;

  occ_cfg_t entry_cfg[QueueDepth];
  logic [QueueIdxW:0] wr_ptr;
  logic [QueueIdxW:0] data_ptr;
  logic [QueueIdxW:0] rd_ptr;
  logic data_adv;
  logic free;
  logic root_re;
  logic [RootSlotW-1:0] root_slot;
  logic [5:0] root_rindex;
  logic [RootW-1:0] root_rdata;
  occ_status_e ingress_status;
  logic [QueueDepth-1:0] aborted;

  weight_req_t weight_req;
  logic [WeightAddrW-1:0] weight_addr;
  logic [31:0] weight_rdata;
  logic weight_rvalid;
  logic [WeightSets-1:0] weight_ready;
  logic [WeightSets-1:0][MaxPorts-1:0] weight_written;
  logic [WeightSets-1:0] weight_lock;
  logic weight_clk_req;

  domain_mask_t domain_req;
  domain_mask_t domain_en;
  domain_mask_t unit_req;
  logic store_hold;
  logic domain_clk[NumDomains];

  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = !clk;
  end

  logic bank_req;

  // Clock requests as the top level makes them: the bank for the access
  // phase of every write outside the weight registers, the store for every
  // push and root write
  lnt_apb_clk_req u_apb_clk_req (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pready_i    (pready),
      .req_o       (bank_req),
      .weight_req_o(weight_clk_req)
  );

  always_comb begin
    domain_req = unit_req;
    domain_req[DOM_REGS] = bank_req;
    domain_req[DOM_DESC] = push || root_we || store_hold;
`ifdef TB_WEIGHT_BLOCK
    domain_req[DOM_WEIGHT] = unit_req[DOM_WEIGHT] || weight_clk_req;
`endif
  end

  // The register file runs on the external reset and the other units on the
  // synchronized one, with their clock gates open in reset, as in the top level
  lnt_rst_sync u_rst_sync (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .test_mode_i(1'b0),
      .rst_no     (sync_rst_n)
  );

  assign unit_rst_n = sync_rst_n && rst_n;

  lnt_pwr u_pwr (
      .clk_i        (clk),
      .rst_ni       (unit_rst_n),
      .test_en_i    (!unit_rst_n),
      .req_i        (domain_req),
      .clk_o        (domain_clk),
      .en_o         (domain_en),
      .gated_count_o(gated_count)
  );

  lnt_regs #(
      .NumStreams(NumStreams),
      .AxiAddrW  (AddrW)
  ) u_regs (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clk_bank_i      (domain_clk[DOM_REGS]),
      .psel_i          (psel),
      .penable_i       (penable),
      .pwrite_i        (pwrite),
      .paddr_i         (paddr),
      .pwdata_i        (pwdata),
      .pstrb_i         (pstrb),
      .pprot_i         (3'b000),
      .prdata_o        (prdata),
      .pready_o        (pready),
      .pslverr_o       (pslverr),
      .push_o          (push),
      .stage_cfg_o     (stage_cfg),
      .root_we_o       (root_we),
      .root_index_o    (root_index),
      .root_value_o    (root_value),
      .push_done_i     (push_done),
      .push_reason_i   (push_reason),
      .queue_count_i   (queue_count),
      .enable_o        (enable),
      .abort_o         (abort),
      .abort_tag_o     (abort_tag),
      .abort_miss_i    (abort_miss),
      .discard_i       (discard),
      .idle_i          (idle),
      .ring_enable_o   (ring_enable),
      .ring_base_o     (ring_base),
      .ring_size_o     (ring_size),
      .ring_cons_o     (ring_cons),
      .ring_reload_o   (ring_reload),
      .resume_o        (resume),
      .ring_prod_i     (ring_prod),
      .reload_clears_i (reload_clears),
      .resume_clears_i (resume_clears),
      .ring_full_i     (ring_full),
      .halted_i        (halted),
      .bus_error_i     (bus_error),
      .report_done_i   (report_done),
      .report_status_i (report_status),
      .writer_busy_i   (writer_busy),
      .weight_req_o    (weight_req),
      .waddr_i         (weight_addr),
      .weight_rdata_i  (weight_rdata),
      .weight_rvalid_i (weight_rvalid),
      .weight_ready_i  (weight_ready),
      .weight_written_i(weight_written),
      .weight_lock_i   (weight_lock),
      .gated_count_i   (gated_count),
      .irq_o           (irq)
  );

  lnt_desc_q #(
      .NumStreams(NumStreams)
  ) u_desc_q (
      .clk_i           (clk),
      .rst_ni          (unit_rst_n),
      .clk_store_i     (domain_clk[DOM_DESC]),
      .enable_i        (enable),
      .push_i          (push),
      .push_cfg_i      (stage_cfg),
      .root_we_i       (root_we),
      .root_windex_i   (root_index),
      .root_wvalue_i   (root_value),
      .push_done_o     (push_done),
      .push_reason_o   (push_reason),
      .count_o         (queue_count),
      .entry_cfg_o     (entry_cfg),
      .wr_ptr_o        (wr_ptr),
      .data_ptr_o      (data_ptr),
      .rd_ptr_o        (rd_ptr),
      .data_adv_i      (data_adv),
      .free_i          (free),
      .weight_ready_i  (weight_ready),
      .weight_lock_o   (weight_lock),
      .ingress_valid_i (data_adv),
      .ingress_ready_i (1'b1),
      .ingress_status_i(ingress_status),
      .aborted_i       (aborted),
      .root_re_i       (root_re),
      .root_slot_i     (root_slot),
      .root_rindex_i   (root_rindex),
      .root_o          (root_rdata)
  );

  // Weight block with its row load port idle. Builds without it see the
  // weight interface tied off.
`ifdef TB_WEIGHT_BLOCK
  lnt_beam_weights #(
      .NumStreams(NumStreams)
  ) u_weights (
      .clk_i         (domain_clk[DOM_WEIGHT]),
      .rst_ni        (unit_rst_n),
      .req_i         (weight_req),
      .waddr_o       (weight_addr),
      .rdata_o       (weight_rdata),
      .rvalid_o      (weight_rvalid),
      .ready_o       (weight_ready),
      .written_o     (weight_written),
      .load_i        (1'b0),
      .load_set_i    (1'b0),
      .load_port_i   ('0),
      .load_grant_o  (),
      .load_weights_o()
  );
`else
  assign weight_addr = '0;
  assign weight_rdata = '0;
  assign weight_rvalid = 1'b0;
  assign weight_ready = '0;
  assign weight_written = '0;
`endif

  // --------------------------------------------------------------------------
  // Producer index of the report writer
  // --------------------------------------------------------------------------

  // A reload clears the index unless the writer is halted. A ring rewritten
  // while halted is remembered, and the resume then clears the index. The
  // flags tell the register file that the clear happens at the end of the
  // cycle.
  assign reload_clears = !halted;
  assign resume_clears = halted && ring_rewritten;

  always @(posedge clk) begin
    if (!halted) begin
      ring_rewritten <= 1'b0;
    end else if (ring_reload) begin
      ring_rewritten <= 1'b1;
    end
    if ((ring_reload && reload_clears) || (resume && resume_clears)) begin
      ring_prod <= '0;
    end
  end

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------

  int unsigned cycle;
  int unsigned gated_model[NumDomains];
  int unsigned gated_snap[NumDomains];
  int unsigned push_pulses;
  int unsigned abort_pulses;
  int unsigned resume_pulses;
  int unsigned reload_pulses;
  int unsigned prod_reads_on_reload;
  int unsigned prod_reads_on_resume;
  bit random_domains;
  logic [RootW-1:0] roots_of_slot[RootSlots][MaxRoots];

  task automatic fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    $fatal(1, "tb_lnt_regs failed");
  endtask

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      cycle <= cycle;
      for (int d = 0; d < NumDomains; d++) gated_model[d] = 0;
      unit_req <= '0;
    end else begin
      cycle <= cycle + 1;
      if (cycle > WatchdogCycles) fail("watchdog expired");
      if (psel && !penable) gated_snap = gated_model;
      for (int d = 0; d < NumDomains; d++) begin
        if (!domain_en[d]) gated_model[d]++;
      end
      if (push) push_pulses++;
      if (abort) abort_pulses++;
      if (resume) resume_pulses++;
      if (ring_reload) reload_pulses++;
      if (psel && !penable && paddr == A_RING_PROD) begin
        if (ring_reload) prod_reads_on_reload++;
        if (resume) prod_reads_on_resume++;
      end
      if (random_domains) begin
        for (int d = DOM_INGRESS; d < NumDomains; d++) begin
          if ($urandom_range(9) == 0) unit_req[d] <= !unit_req[d];
        end
      end
    end
  end

  // Port outputs of the block change only at a rising clock edge, never
  // with an input between edges
  realtime last_edge = 0;

  always @(posedge clk) last_edge = $realtime;

  always @(pready or prdata or pslverr or irq) begin
    if (rst_n && $realtime != last_edge)
      fail("APB or interrupt output changed between clock edges");
  end

  // Every control output is low while in reset
  logic rst_seen_n;

  always @(negedge clk) begin
    rst_seen_n <= rst_n;
    if (!rst_n && !rst_seen_n && (pready || irq || push || abort || resume || root_we || push_done)) begin
      fail("output active in reset");
    end
  end

  // --------------------------------------------------------------------------
  // APB4 host
  // --------------------------------------------------------------------------

  logic [31:0] last_rdata;
  logic last_err;

  time apb_end = -1;

  // Every transfer runs in one process, so that the transfer code is compiled
  // once instead of at every call. Stimulus changes at falling edges, and a
  // transfer that follows another one directly starts its setup phase without
  // an idle cycle. Only a WDATA read may insert wait states, one or two.
  logic request_write;
  logic [11:0] request_addr;
  logic [31:0] request_data;
  logic [3:0] request_strb;
  int unsigned last_waits;
  event request_start;
  event request_done;

  initial begin
    forever begin
      @(request_start);
      if ($time != apb_end) @(negedge clk);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = request_write;
      paddr = request_addr;
      pwdata = request_write ? request_data : $urandom;
      pstrb = request_write ? request_strb : 4'h0;
      @(negedge clk);
      penable = 1'b1;
      last_waits = 0;
      while (!pready) begin
        if (request_write || request_addr != A_WDATA) fail("PREADY low in the access phase");
        if (last_waits == 2) fail("WDATA read with more than two wait states");
        last_waits++;
        @(negedge clk);
      end
      last_rdata = prdata;
      last_err   = pslverr;
      if ($test$plusargs("debug")) begin
        $display("[%0d] apb w%0d %h err %0d", cycle, request_write, request_addr, pslverr);
      end
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      apb_end = $time;
      ->request_done;
    end
  end

  task automatic apb(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb);
    request_write = write;
    request_addr  = addr;
    request_data  = data;
    request_strb  = strb;
    ->request_start;
    @(request_done);
  endtask

  task automatic wr(logic [11:0] addr, logic [31:0] data, bit expect_err = 0,
                    logic [3:0] strb = 4'hF);
    apb(1'b1, addr, data, strb);
    if (last_err != expect_err) begin
      fail($sformatf("write %h: PSLVERR %0d, expected %0d", addr, last_err, expect_err));
    end
  endtask

  task automatic rd(logic [11:0] addr, output logic [31:0] data, input bit expect_err = 0);
    apb(1'b0, addr, '0, '0);
    if (last_err != expect_err) begin
      fail($sformatf("read %h: PSLVERR %0d, expected %0d", addr, last_err, expect_err));
    end
    data = last_rdata;
  endtask

  task automatic check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    rd(addr, data);
    if ((data & mask) != (expected & mask)) begin
      fail($sformatf("read %h = %h, expected %h", addr, data, expected));
    end
  endtask

  task automatic idle_cycles(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Descriptors
  // --------------------------------------------------------------------------

  function automatic occ_cfg_t base_cfg(logic [7:0] tag);
    occ_cfg_t cfg = '0;
    cfg.tag = tag;
    cfg.lra = LRA_139;
    cfg.kbar = 5'd2;
    cfg.streams_log2 = 3'(StreamsLog2);
    cfg.symbols = 4'd12;
    cfg.ncoh = 4'd3;
    cfg.groups = 4'd4;
    cfg.roots = 7'd4;
    cfg.ncs = 10'd13;
    cfg.shifts = 7'd10;
    cfg.preambles = 7'd40;
    cfg.threshold = 16'h0A00;
    cfg.window = 4'd3;
    cfg.load = 15'd100;
    cfg.retry_load = 15'd2000;
    return cfg;
  endfunction

  task automatic write_desc(occ_cfg_t cfg);
    wr(A_DESC0, {
       cfg.cs_set,
       cfg.cov_src,
       cfg.groups,
       cfg.ncoh,
       cfg.symbols,
       cfg.streams_log2,
       cfg.kbar,
       cfg.lra,
       cfg.tag
       });
    wr(A_DESC1, {1'b0, cfg.preambles, cfg.shifts, cfg.ncs, cfg.roots});
    wr(A_DESC2, {8'd0, cfg.wset, cfg.ports_log2, cfg.window, cfg.threshold});
    wr(A_DESC3, {1'b0, cfg.retry_load, 1'b0, cfg.load});
  endtask

  task automatic write_roots(int unsigned count, int unsigned first);
    for (int unsigned i = 0; i < count; i++) begin
      wr(A_ROOT + 12'(4 * i), 32'(first + i));
    end
  endtask

  // Push and check the result; returns the staging slot that was used
  task automatic do_push(occ_cfg_t cfg, int unsigned reason, int unsigned root_base = 0);
    logic [31:0] data;
    int unsigned slot = u_desc_q.staging_q;
    int unsigned wr_before = wr_ptr;
    write_desc(cfg);
    wr(A_CMD, 32'h1);
    // The result is readable with one idle cycle after the push
    @(negedge clk);
    apb_end = $time;
    check(A_PUSH_RESULT, {16'd0, cfg.tag, 4'(reason), 3'd0, reason == 0});
    rd(A_IRQ_STATUS, data);
    if (data[IrqPushReject] != (reason != 0)) fail("PUSH_REJECT status");
    if (reason != 0) begin
      wr(A_IRQ_STATUS, 32'(1 << IrqPushReject));
      if (wr_ptr != 5'(wr_before)) fail("rejected push moved the queue");
    end else begin
      occ_cfg_t entry = entry_cfg[wr_before%16];
      occ_cfg_t expect_cfg = cfg;
      expect_cfg.seq = entry.seq;
      expect_cfg.root_slot = 5'(slot);
      expect_cfg.irc_bypass = entry.irc_bypass;
      expect_cfg.timeout = entry.timeout;
      if (entry != expect_cfg) fail("entry fields");
      if (wr_ptr != 5'(wr_before + 1)) fail("accepted push did not move the queue");
      for (int unsigned i = 0; i < cfg.roots && i < MaxRoots; i++) begin
        roots_of_slot[slot][i] = RootW'(root_base + i);
      end
    end
  endtask

  task automatic push_reason_case(occ_cfg_t cfg, int unsigned reason, string name);
    do_push(cfg, reason);
    $display("  reject %-10s reason %0d", name, reason);
  endtask

  // Reads the roots of every queued entry through the read port
  task automatic check_entry_roots();
    store_hold = 1'b1;
    idle_cycles(2);
    for (int e = 0; e < int'(queue_count); e++) begin
      occ_cfg_t entry = entry_cfg[(int'(rd_ptr)+e)%16];
      for (int i = 0; i < int'(entry.roots); i++) begin
        root_re = 1'b1;
        root_slot = entry.root_slot;
        root_rindex = 6'(i);
        @(negedge clk);
        root_re = 1'b0;
        @(negedge clk);
        if (root_rdata != roots_of_slot[entry.root_slot][i]) begin
          fail($sformatf(
               "slot %0d root %0d is %0d, expected %0d",
               entry.root_slot,
               i,
               root_rdata,
               roots_of_slot[entry.root_slot][i]
               ));
        end
        @(negedge clk);
      end
    end
    store_hold = 1'b0;
  endtask

  task automatic retire(int unsigned n);
    for (int unsigned k = 0; k < n; k++) begin
      if (data_ptr == wr_ptr) fail("retire without entries");
      data_adv = 1'b1;
      @(negedge clk);
      data_adv = 1'b0;
      free = 1'b1;
      @(negedge clk);
      free = 1'b0;
    end
  endtask

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------

  task automatic test_reset_values();
    check(A_ID, 32'h4C4E_5450);
    check(A_CAPS, {8'd64, 3'd0, 5'd16, 3'd0, 5'(NumStreams), 8'd4});
    check(A_CTRL, 0);
    check(A_CMD, 0);
    check(A_STATUS, 32'h1);
    check(A_IRQ_STATUS, 0);
    check(A_IRQ_ENABLE, 0);
    check(A_PUSH_RESULT, 0);
    check(A_DESC0, 0);
    check(A_DESC1, 0);
    check(A_DESC2, 0);
    check(A_DESC3, 0);
    check(A_CFG, 0);
    check(A_TIMEOUT, 0);
    check(A_RING_BASE_LO, 0);
    check(A_RING_BASE_HI, 0);
    check(A_RING_SIZE, 0);
    check(A_RING_PROD, 0);
    check(A_RING_CONS, 0);
    check(A_DISCARDS, 0);
    for (int n = 0; n < 64; n++) check(A_ROOT + 12'(4 * n), 0);
    $display("PASS reset_values");
  endtask

  task automatic test_slverr();
    logic [31:0] data;
    logic [11:0] unmapped[$] = '{
        12'h038,
        12'h03C,
        12'h054,
        12'h05C,
        12'h064,
        12'h06C,
        12'h0B4,
        12'h0D0,
        12'h0FC,
        12'h200,
        12'h400,
        12'hFFC
    };
    logic [11:0] read_only[$] = '{
        A_ID,
        A_CAPS,
        A_STATUS,
        A_PUSH_RESULT,
        A_RING_PROD,
        A_DISCARDS,
        A_GATED + 12'd12,
        12'h07C,
        12'h0C0,
        12'h0CC
    };
    foreach (unmapped[i]) begin
      rd(unmapped[i], data, 1);
      if (data != 0) fail("error read returned data");
      wr(unmapped[i], '1, 1);
    end
    rd(12'h001, data, 1);
    rd(12'h10A, data, 1);
    wr(12'h009, 32'h3, 1);
    wr(12'h022, 32'hFFFF_FFFF, 1);
    foreach (read_only[i]) wr(read_only[i], '1, 1);
    check(A_ID, 32'h4C4E_5450);
    check(A_CTRL, 0);
    check(A_DESC0, 0);
    // Illegal roots are refused and not stored
    wr(A_ROOT, 0, 1);
    wr(A_ROOT + 12'd4, 839, 1);
    wr(A_ROOT + 12'd8, 1023, 1);
    wr(A_ROOT + 12'd12, 32'h0001_0000, 1);
    wr(A_ROOT + 12'd12, 838, 1, 4'b0000);
    wr(A_ROOT + 12'd16, 838);
    wr(A_ROOT + 12'd20, 1);
    wr(A_ROOT + 12'd24, 32'h0000_0346, 0, 4'b0010);
    idle_cycles(2);
    if (u_desc_q.written_q != 64'h70) begin
      fail($sformatf("root written mask %h after refused roots", u_desc_q.written_q));
    end
    $display("PASS pslverr");
  endtask

  task automatic test_pstrb();
    wr(A_DESC0, 32'h1234_5678);
    wr(A_DESC0, 32'hAABB_CCDD, 0, 4'b0101);
    check(A_DESC0, 32'h12BB_56DD);
    wr(A_DESC0, 32'hFFFF_FFFF, 0, 4'b0000);
    check(A_DESC0, 32'h12BB_56DD);
    wr(A_DESC0, 32'hFFFF_FFFF, 0, 4'b1000);
    check(A_DESC0, 32'hFFBB_56DD);
    wr(A_TIMEOUT, 32'hFFFF_FFFF, 0, 4'b0100);
    check(A_TIMEOUT, 32'h000F_0000);
    wr(A_DESC3, 32'hFFFF_FFFF);
    check(A_DESC3, 32'h7FFF_7FFF);
    wr(A_IRQ_ENABLE, 32'hFFFF_FFFF, 0, 4'b0010);
    check(A_IRQ_ENABLE, 0);
    wr(A_CMD, 32'h7, 0, 4'b0000);
    idle_cycles(3);
    if (push_pulses != 0 || abort_pulses != 0 || resume_pulses != 0)
      fail("strobed-off command ran");
    wr(A_DESC0, 0);
    wr(A_DESC3, 0);
    wr(A_TIMEOUT, 0);
    $display("PASS pstrb");
  endtask

  task automatic test_push_checks();
    occ_cfg_t cfg;
    wr(A_CFG, 1);
    wr(A_TIMEOUT, 32'd1234);
    write_roots(4, 100);
    cfg = base_cfg(8'h11);
    push_reason_case(cfg, 2, "DISABLED");
    wr(A_CTRL, 32'h1);
    cfg.kbar = 6;
    push_reason_case(cfg, 3, "KBAR");
    cfg = base_cfg(8'h12);
    cfg.streams_log2 = 3'(StreamsLog2 + 1);
    push_reason_case(cfg, 4, "STREAMS");
    cfg = base_cfg(8'h13);
    cfg.symbols = 0;
    push_reason_case(cfg, 5, "SYMBOLS");
    cfg = base_cfg(8'h14);
    cfg.symbols = 13;
    cfg.ncoh = 13;
    cfg.groups = 1;
    push_reason_case(cfg, 5, "SYMBOLS");
    cfg = base_cfg(8'h15);
    cfg.ncoh = 0;
    push_reason_case(cfg, 5, "SYMBOLS");
    cfg = base_cfg(8'h16);
    cfg.groups = 3;
    push_reason_case(cfg, 5, "SYMBOLS");
    cfg = base_cfg(8'h17);
    cfg.lra = LRA_839;
    cfg.kbar = 25;
    cfg.symbols = 4;
    cfg.ncoh = 2;
    cfg.groups = 2;
    cfg.ncs = 0;
    cfg.shifts = 1;
    cfg.preambles = 4;
    push_reason_case(cfg, 6, "FIT");
    cfg.kbar = 26;
    push_reason_case(cfg, 3, "KBAR");
    cfg = base_cfg(8'h18);
    cfg.roots = 0;
    push_reason_case(cfg, 7, "ROOTS");
    cfg.roots = 65;
    push_reason_case(cfg, 7, "ROOTS");
    cfg.roots = 5;
    push_reason_case(cfg, 7, "ROOTS");
    cfg = base_cfg(8'h19);
    cfg.shifts = 0;
    push_reason_case(cfg, 8, "SHIFTS");
    cfg.shifts = 1;
    cfg.ncs = 140;
    push_reason_case(cfg, 8, "SHIFTS");
    cfg.shifts = 11;
    cfg.ncs = 13;
    push_reason_case(cfg, 8, "SHIFTS");
    cfg = base_cfg(8'h1A);
    cfg.preambles = 0;
    push_reason_case(cfg, 9, "PREAMBLES");
    cfg.preambles = 41;
    push_reason_case(cfg, 9, "PREAMBLES");
    cfg = base_cfg(8'h1B);
    cfg.load = 16385;
    push_reason_case(cfg, 10, "LOAD");
    cfg.load = 8000;
    cfg.retry_load = 8385;
    push_reason_case(cfg, 10, "LOAD");
    // First reason in table order wins
    cfg = base_cfg(8'h1C);
    cfg.kbar = 31;
    cfg.load = 20000;
    cfg.preambles = 0;
    push_reason_case(cfg, 3, "ORDER");
    cfg.streams_log2 = 7;
    cfg.kbar = 2;
    push_reason_case(cfg, 4, "ORDER");
    // Accepted with the roots written before the rejects
    cfg = base_cfg(8'h20);
    cfg.retry_load = 16284;
    cfg.irc_bypass = 1'b1;
    cfg.timeout = 20'd1234;
    do_push(cfg, 0, 100);
    if (entry_cfg[0].seq != 0 || entry_cfg[0].root_slot != 0) fail("first entry");
    // The accepted push cleared the written mask
    do_push(base_cfg(8'h21), 7);
    write_roots(4, 20);
    do_push(base_cfg(8'h21), 0, 20);
    if (entry_cfg[1].seq != 1 || entry_cfg[1].root_slot != 1) fail("second entry");
    // Long roots are refused for LRA 139 and accepted for LRA 839
    wr(A_ROOT, 32'd139);
    write_roots(1, 139);
    wr(A_ROOT + 12'd4, 32'd5);
    roots_of_slot[u_desc_q.staging_q][1] = 5;
    cfg = base_cfg(8'h22);
    cfg.roots = 2;
    cfg.preambles = 20;
    do_push(cfg, 7);
    wr(A_ROOT, 32'd138);
    do_push(cfg, 0, 138);
    roots_of_slot[entry_cfg[2].root_slot][1] = 5;
    wr(A_ROOT, 32'd838);
    wr(A_ROOT + 12'd4, 32'd139);
    cfg = base_cfg(8'h23);
    cfg.lra = LRA_839;
    cfg.kbar = 25;
    cfg.streams_log2 = 3'(StreamsLog2 - 1);
    cfg.symbols = 4;
    cfg.ncoh = 4;
    cfg.groups = 1;
    cfg.roots = 2;
    cfg.ncs = 0;
    cfg.shifts = 1;
    cfg.preambles = 2;
    do_push(cfg, 0, 0);
    roots_of_slot[entry_cfg[3].root_slot][0] = 838;
    roots_of_slot[entry_cfg[3].root_slot][1] = 139;
    // A full list of 64 roots written in reverse order
    for (int i = 63; i >= 0; i--) wr(A_ROOT + 12'(4 * i), 32'(1 + (37 * i) % 130));
    cfg = base_cfg(8'h24);
    cfg.roots = 64;
    cfg.shifts = 2;
    cfg.preambles = 64;
    do_push(cfg, 0, 0);
    for (int i = 0; i < 64; i++)
      roots_of_slot[entry_cfg[4].root_slot][i] = RootW'(1 + (37 * i) % 130);
    // One shift of NCS equal to LRA spans the sequence exactly
    write_roots(4, 40);
    cfg = base_cfg(8'h25);
    cfg.ncs = 139;
    cfg.shifts = 1;
    cfg.preambles = 4;
    do_push(cfg, 0, 40);
    check_entry_roots();
    $display("PASS push_checks");
  endtask

  task automatic test_queue_full();
    occ_cfg_t cfg;
    int unsigned freed_slot;
    int unsigned staging_before;
    logic [31:0] data;
    // Fill up to 16 entries, each with its own root list
    while (queue_count < 16) begin
      int unsigned base = 1 + (7 * int'(wr_ptr)) % 130;
      write_roots(4, base);
      do_push(base_cfg(8'(8'h40 + wr_ptr)), 0, base);
    end
    check(A_STATUS, {22'd0, 1'b0, 5'd16, 1'b1, 3'b001});
    // A seventeenth root list goes into the staging slot
    staging_before = u_desc_q.staging_q;
    write_roots(4, 70);
    do_push(base_cfg(8'h77), 1);
    if (u_desc_q.staging_q != 5'(staging_before)) fail("staging slot moved on a full queue");
    check_entry_roots();
    // Free and push in the same cycle: the free is applied first
    data_adv = 1'b1;
    @(negedge clk);
    data_adv   = 1'b0;
    freed_slot = entry_cfg[rd_ptr%16].root_slot;
    wr(A_CMD, 32'h1);
    // push_o is high now, and the push is decided in this cycle
    if (!push) fail("push pulse timing");
    free = 1'b1;
    @(negedge clk);
    free = 1'b0;
    idle_cycles(2);
    check(A_PUSH_RESULT, {16'd0, 8'h77, 4'd0, 3'd0, 1'b1});
    if (queue_count != 16) fail("count after free and push");
    if (entry_cfg[(wr_ptr-1)%16].root_slot != 5'(staging_before)) fail("slot handover");
    if (u_desc_q.staging_q != 5'(freed_slot)) fail("freed slot did not become staging");
    for (int i = 0; i < 4; i++) roots_of_slot[staging_before][i] = RootW'(70 + i);
    check_entry_roots();
    // Drain the queue
    while (data_ptr != wr_ptr) retire(1);
    check(A_STATUS, 32'h1);
    wr(A_IRQ_STATUS, '1);
    $display("PASS queue_full");
  endtask

  task automatic test_commands();
    int unsigned push_before = push_pulses;
    logic [31:0] data;
    wr(A_CMD, 32'h0000_A502);
    idle_cycles(1);
    if (abort_pulses != 1 || abort_tag != 8'hA5) fail("abort pulse");
    wr(A_CMD, 32'h4);
    idle_cycles(1);
    if (resume_pulses != 1) fail("resume pulse");
    write_roots(4, 30);
    wr(A_CMD, 32'h1);
    idle_cycles(4);
    if (push_pulses != push_before + 1) fail("push pulse count");
    check(A_CMD, 0);
    retire(1);
    // Each pulse lasts one cycle
    wr(A_CMD, 32'h0000_3C06);
    if (!abort || !resume || abort_tag != 8'h3C) fail("command pulses");
    @(negedge clk);
    if (abort || resume) fail("command pulse longer than one cycle");
    $display("PASS commands");
  endtask

  task automatic test_irq();
    logic [31:0] data;
    wr(A_IRQ_STATUS, '1);
    check(A_IRQ_STATUS, 0);
    if (irq) fail("irq with no status");
    // Events
    discard = 1'b1;
    abort_miss = 1'b1;
    bus_error = 1'b1;
    report_done = 1'b1;
    report_status = ST_TIMEOUT;
    @(negedge clk);
    discard = 1'b0;
    abort_miss = 1'b0;
    bus_error = 1'b0;
    report_done = 1'b0;
    report_status = ST_OK;
    check(A_IRQ_STATUS, 32'h3D);
    check(A_DISCARDS, 1);
    if (irq) fail("irq while disabled");
    wr(A_IRQ_ENABLE, 32'h08);
    if (!irq) fail("irq level");
    wr(A_IRQ_ENABLE, 32'h02);
    if (irq) fail("irq with unrelated enable");
    wr(A_IRQ_ENABLE, 32'h08);
    // Write-one-to-clear with a new event in the access phase: the event wins
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = A_IRQ_STATUS;
    pwdata = 32'h0000_0009;
    pstrb = 4'hF;
    @(negedge clk);
    penable = 1'b1;
    discard = 1'b1;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    discard = 1'b0;
    check(A_IRQ_STATUS, 32'h3C);
    if (!irq) fail("irq dropped although the event won");
    wr(A_IRQ_STATUS, 32'h08);
    check(A_IRQ_STATUS, 32'h34);
    if (irq) fail("irq after clear");
    // Ring full is raised once per wait
    ring_full = 1'b1;
    idle_cycles(3);
    wr(A_IRQ_STATUS, 32'h40);
    idle_cycles(3);
    check(A_IRQ_STATUS, 32'h34);
    ring_full = 1'b0;
    @(negedge clk);
    ring_full = 1'b1;
    @(negedge clk);
    check(A_IRQ_STATUS, 32'h74);
    check(A_STATUS, 32'h3, 32'h3);
    ring_full = 1'b0;
    wr(A_IRQ_STATUS, '1);
    // A report with status OK sets only REPORT
    report_done = 1'b1;
    @(negedge clk);
    report_done = 1'b0;
    check(A_IRQ_STATUS, 32'h01);
    wr(A_IRQ_STATUS, '1);
    // Saturating discard counter
    discard = 1'b1;
    idle_cycles(65_600);
    discard = 1'b0;
    check(A_DISCARDS, 32'hFFFF);
    wr(A_IRQ_STATUS, '1);
    wr(A_IRQ_ENABLE, 0);
    $display("PASS irq");
  endtask

  task automatic test_ring();
    int unsigned reloads;
    // Configuration check on enable
    wr(A_RING_SIZE, 65);
    wr(A_CTRL, 32'h3);
    check(A_CTRL, 32'h1);
    check(A_IRQ_STATUS, 32'h80);
    wr(A_IRQ_STATUS, 32'h80);
    wr(A_RING_SIZE, 66);
    wr(A_RING_BASE_HI, 32'hFF);
    wr(A_RING_BASE_LO, 32'hFFFF_FBF0);
    wr(A_CTRL, 32'h3);
    check(A_CTRL, 32'h1);
    check(A_IRQ_STATUS, 32'h80);
    wr(A_IRQ_STATUS, 32'h80);
    reloads = reload_pulses;
    wr(A_RING_BASE_LO, 32'hFFFF_FBE7);
    check(A_RING_BASE_LO, 32'hFFFF_FBE0);
    wr(A_CTRL, 32'h3);
    check(A_CTRL, 32'h3);
    check(A_IRQ_STATUS, 0);
    if (reload_pulses != reloads + 1) fail("reload on enable");
    if (ring_base != 40'hFF_FFFF_FBE0 || ring_size != 66) fail("ring outputs");
    // Protected while enabled and not halted
    wr(A_RING_BASE_LO, 32'h1000, 1);
    wr(A_RING_BASE_HI, 32'h1, 1);
    wr(A_RING_SIZE, 32'd500, 1);
    check(A_RING_BASE_LO, 32'hFFFF_FBE0);
    check(A_RING_BASE_HI, 32'hFF);
    check(A_RING_SIZE, 66);
    wr(A_RING_CONS, 32'd12);
    check(A_RING_CONS, 12);
    if (ring_cons != 12) fail("consumer output");
    ring_prod = 20'd34;
    @(negedge clk);
    check(A_RING_PROD, 34);
    // Writable while halted, each write reloads the writer
    halted = 1'b1;
    @(negedge clk);
    check(A_STATUS, 32'h5, 32'h5);
    reloads = reload_pulses;
    wr(A_RING_BASE_HI, 32'h12);
    wr(A_RING_BASE_LO, 32'h3456_7800);
    wr(A_RING_SIZE, 32'd1000);
    idle_cycles(1);
    if (reload_pulses != reloads + 3) fail("reload while halted");
    if (ring_base != 40'h12_3456_7800 || ring_size != 1000) fail("relocated ring");
    halted = 1'b0;
    @(negedge clk);
    wr(A_RING_SIZE, 32'd66, 1);
    // Disable is refused while the writer holds a report
    writer_busy = 1'b1;
    @(negedge clk);
    check(A_STATUS, 32'h200, 32'h200);
    wr(A_CTRL, 32'h1);
    check(A_CTRL, 32'h3);
    writer_busy = 1'b0;
    @(negedge clk);
    wr(A_CTRL, 32'h1);
    check(A_CTRL, 32'h1);
    wr(A_RING_SIZE, 32'd66);
    $display("PASS ring");
  endtask

  task automatic test_gated();
    logic [31:0] data;
    random_domains = 1'b1;
    for (int round = 0; round < 4; round++) begin
      idle_cycles($urandom_range(300, 50));
      for (int d = 0; d < NumDomains; d++) begin
        rd(A_GATED + 12'(4 * d), data);
        if (data != gated_snap[d]) begin
          fail($sformatf("GATED[%0d] = %0d, expected %0d", d, data, gated_snap[d]));
        end
      end
    end
    random_domains = 1'b0;
    if (gated_snap[DOM_REGS] == 0 || gated_snap[DOM_IFFT] == 0) fail("counters did not move");
    $display("PASS gated_counters");
  endtask

  task automatic test_reset_traffic();
    occ_cfg_t cfg = base_cfg(8'h55);
    fork
      begin
        for (int n = 0; n < 3; n++) begin
          write_roots(4, 40);
          do_push(cfg, 0, 40);
          cfg.tag++;
        end
      end
      begin
        idle_cycles(40 + $urandom_range(20));
        @(negedge clk);
        rst_n = 1'b0;
      end
    join_any
    disable fork;
    psel = 1'b0;
    penable = 1'b0;
    discard = 1'b1;
    report_done = 1'b1;
    idle_cycles(3);
    if (pready || irq || queue_count != 0) fail("state in reset");
    discard = 1'b0;
    report_done = 1'b0;
    // Release at a falling edge and start a transfer whose setup phase is
    // the first cycle after reset
    @(negedge clk);
    rst_n   = 1'b1;
    apb_end = $time;
    wr(A_DESC0, 32'h0000_1234);
    check(A_DESC0, 32'h0000_1234);
    check(A_CTRL, 0);
    check(A_IRQ_STATUS, 0);
    check(A_PUSH_RESULT, 0);
    check(A_DISCARDS, 0);
    if (queue_count != 0 || u_desc_q.staging_q != 0 || u_desc_q.seq_q != 0)
      fail("queue after reset");
    wr(A_CTRL, 1);
    write_roots(4, 50);
    do_push(base_cfg(8'h66), 0, 50);
    if (entry_cfg[0].seq != 0) fail("sequence after reset");
    $display("PASS reset_traffic");
  endtask

  // Writes a descriptor with fresh roots and pushes it without waiting
  task automatic push_now(occ_cfg_t cfg);
    write_roots(4, 60);
    write_desc(cfg);
    wr(A_CMD, 32'h1);
  endtask

  task automatic expect_result(logic [7:0] tag, int unsigned reason);
    @(negedge clk);
    apb_end = $time;
    check(A_PUSH_RESULT, {16'd0, tag, 4'(reason), 3'd0, reason == 0});
  endtask

  task automatic test_tag_checks();
    occ_cfg_t cfg;
    logic [31:0] data;
    int unsigned tag_pulses;
    wr(A_IRQ_STATUS, '1);
    if (queue_count != 0) fail("queue not empty before the tag checks");
    wr(A_CTRL, 32'h1);

    // A tag that is queued is refused with reason 11
    push_now(base_cfg(8'h90));
    expect_result(8'h90, 0);
    push_now(base_cfg(8'h91));
    expect_result(8'h91, 0);
    push_now(base_cfg(8'h90));
    expect_result(8'h90, 11);
    check(A_IRQ_STATUS, 32'(1 << IrqPushReject));
    wr(A_IRQ_STATUS, '1);
    if (queue_count != 2) fail("refused tag entered the queue");

    // The first failing check in table order is reported
    cfg = base_cfg(8'h91);
    cfg.load = 16385;
    push_now(cfg);
    expect_result(8'h91, 10);
    cfg = base_cfg(8'h91);
    cfg.roots = 0;
    push_now(cfg);
    expect_result(8'h91, 7);
    wr(A_CTRL, 32'h0);
    push_now(base_cfg(8'h91));
    expect_result(8'h91, 2);
    wr(A_CTRL, 32'h1);

    // A result read right after the push write is still the previous one
    push_now(base_cfg(8'h90));
    check(A_PUSH_RESULT, {16'd0, 8'h91, 4'd2, 3'd0, 1'b0});
    expect_result(8'h90, 11);

    // The occasion in the report writer still holds its tag
    data_adv = 1'b1;
    @(negedge clk);
    data_adv = 1'b0;
    data_adv = 1'b1;
    @(negedge clk);
    data_adv = 1'b0;
    push_now(base_cfg(8'h90));
    expect_result(8'h90, 11);
    push_now(base_cfg(8'h91));
    expect_result(8'h91, 11);

    // A push decided in the cycle that commits the report with the same tag
    // is accepted
    write_roots(4, 61);
    write_desc(base_cfg(8'h90));
    wr(A_CMD, 32'h1);
    if (!push) fail("push pulse timing");
    free = 1'b1;
    @(negedge clk);
    free = 1'b0;
    apb_end = $time;
    check(A_PUSH_RESULT, {16'd0, 8'h90, 4'd0, 3'd0, 1'b1});
    if (queue_count != 2) fail("count after the commit and the push");

    // Once its report is committed, a tag may be pushed again
    free = 1'b1;
    @(negedge clk);
    free = 1'b0;
    push_now(base_cfg(8'h91));
    expect_result(8'h91, 0);
    push_now(base_cfg(8'h90));
    expect_result(8'h90, 11);

    // Queue full comes before the tag
    while (queue_count < 16) begin
      int unsigned queued = queue_count;
      push_now(base_cfg(8'(8'hA0 + queued)));
      expect_result(8'(8'hA0 + queued), 0);
    end
    push_now(base_cfg(8'h90));
    expect_result(8'h90, 1);

    while (data_ptr != wr_ptr) begin
      data_adv = 1'b1;
      @(negedge clk);
      data_adv = 1'b0;
    end
    while (queue_count != 0) begin
      free = 1'b1;
      @(negedge clk);
      free = 1'b0;
    end
    wr(A_IRQ_STATUS, '1);
    $display("PASS tag_checks");
  endtask

  // --------------------------------------------------------------------------
  // Preamble-free source
  // --------------------------------------------------------------------------

  // Reasons 4, 5, 6 and 12 of the push check table, for a descriptor whose
  // other fields are legal and whose tag is not queued
  function automatic int unsigned free_source_reason(occ_cfg_t cfg);
    int unsigned streams = 1 << cfg.streams_log2;
    int unsigned symbols = int'(cfg.symbols);
    int unsigned row_beats = (cfg.lra == LRA_839) ? 216 : 36;
    int unsigned free_per_row = (cfg.lra == LRA_839) ? 25 : 5;
    if (streams > NumStreams) return 4;
    if (symbols == 0 || symbols > 12 || cfg.ncoh == 0 || int'(cfg.ncoh) * int'(cfg.groups) != symbols)
      return 5;
    if ((symbols * streams + NumStreams - 1) / NumStreams * row_beats > 432) return 6;
    if (cfg.cov_src == COV_FREE && free_per_row * symbols < 2 * streams) return 12;
    return 0;
  endfunction

  function automatic occ_cfg_t free_cfg(logic [7:0] tag, lra_e lra, int unsigned streams_log2,
                                        int unsigned symbols, cov_src_e cov_src);
    occ_cfg_t cfg = base_cfg(tag);
    cfg.lra = lra;
    cfg.streams_log2 = 3'(streams_log2);
    cfg.symbols = 4'(symbols);
    cfg.ncoh = 4'(symbols);
    cfg.groups = 4'd1;
    cfg.cov_src = cov_src;
    return cfg;
  endfunction

  // Pushes and checks one descriptor, and retires it when it was accepted
  task automatic free_push(occ_cfg_t cfg, int unsigned reason);
    if (u_desc_q.written_q[3:0] != 4'hF) write_roots(4, 100);
    do_push(cfg, reason, 100);
    if (reason == 0) retire(1);
  endtask

  task automatic test_free_count();
    // Smallest symbol count at the full stream count, by LRA 139 and 839
    int unsigned limit[2] = (NumStreams == 16) ? '{7, 2} : '{2, 1};
    int unsigned pushes = 0;
    int unsigned refused = 0;
    logic [7:0] tag = 8'hC0;
    occ_cfg_t cfg;
    wr(A_IRQ_STATUS, '1);
    if (queue_count != 0) fail("queue not empty before the free count checks");
    wr(A_CTRL, 32'h1);

    // COV_SRC is DESC0 bit 29 and reaches the staged configuration
    wr(A_DESC0, 32'h2000_0000);
    check(A_DESC0, 32'h2000_0000);
    if (stage_cfg.cov_src != COV_FREE) fail("COV_SRC not staged");
    wr(A_DESC0, 32'h0000_0000, 0, 4'b0111);
    check(A_DESC0, 32'h2000_0000);
    wr(A_DESC0, 32'h1FFF_FFFF, 0, 4'b1000);
    check(A_DESC0, 32'h1F00_0000);
    if (stage_cfg.cov_src != COV_SEQUENCE) fail("COV_SRC not cleared");
    wr(A_DESC0, 0);

    // One below, at and one above the limit at the full stream count. The
    // counts come from the worked figures of the push check section and the
    // reasons from the table rule.
    for (int lra = 0; lra < 2; lra++) begin
      for (int symbols = int'(limit[lra]) - 1; symbols <= int'(limit[lra]) + 1; symbols++) begin
        int unsigned reason;
        cfg = free_cfg(tag++, lra_e'(lra), StreamsLog2, symbols, COV_FREE);
        reason = free_source_reason(cfg);
        if (symbols == int'(limit[lra]) - 1 && symbols > 0 && reason != 12)
          fail("reference rule disagrees with the worked limit");
        if (symbols == int'(limit[lra]) && reason != 0)
          fail("reference rule disagrees with the worked limit");
        free_push(cfg, reason);
        $display("  free count LRA %0d streams %0d symbols %2d reason %0d", lra ? 839 : 139,
                 NumStreams, symbols, reason);
        // The sequence source is not subject to the rule
        if (reason == 12)
          free_push(free_cfg(tag++, lra_e'(lra), StreamsLog2, symbols, COV_SEQUENCE), 0);
      end
    end

    // Every stream count, symbol count, LRA and source of the build
    for (int lra = 0; lra < 2; lra++) begin
      for (int source = 0; source < 2; source++) begin
        for (int streams_log2 = 0; streams_log2 <= int'(StreamsLog2) + 1; streams_log2++) begin
          for (int symbols = 0; symbols <= 13; symbols++) begin
            int unsigned reason;
            cfg = free_cfg(tag++, lra_e'(lra), streams_log2, symbols, cov_src_e'(source));
            reason = free_source_reason(cfg);
            free_push(cfg, reason);
            pushes++;
            if (reason == 12) refused++;
          end
        end
      end
    end
    if (refused == 0) fail("sweep refused nothing with FREE_COUNT");

    // FREE_COUNT is last in table order, after LOAD and TAG
    cfg = free_cfg(8'hE0, LRA_139, StreamsLog2, 1, COV_FREE);
    cfg.load = 16385;
    free_push(cfg, 10);
    write_roots(4, 100);
    do_push(free_cfg(8'hE2, LRA_139, StreamsLog2, 12, COV_FREE), 0, 100);
    free_push(free_cfg(8'hE2, LRA_139, StreamsLog2, 1, COV_FREE), 11);
    free_push(free_cfg(8'hE3, LRA_139, StreamsLog2, 1, COV_FREE), 12);
    if (entry_cfg[(wr_ptr-1)%16].cov_src != COV_FREE) fail("COV_SRC of the queued entry");
    retire(1);
    wr(A_IRQ_STATUS, '1);
    $display("PASS free_count (%0d sweep pushes, %0d refused with reason 12)", pushes, refused);
  endtask


  // --------------------------------------------------------------------------
  // Cyclic-shift sets
  // --------------------------------------------------------------------------

  // Root list of every vector, as written by cs_set_vectors.py
  localparam int unsigned VectorRootBase = 1;

  task automatic test_cs_set_field();
    wr(A_IRQ_STATUS, '1);

    // CS_SET is DESC0 bits 31:30 and reaches the staged configuration
    wr(A_DESC0, 32'hC000_0000);
    check(A_DESC0, 32'hC000_0000);
    if (2'(stage_cfg.cs_set) != 2'd3) fail("CS_SET 3 not staged");
    wr(A_DESC0, 32'h4000_0000, 0, 4'b1000);
    check(A_DESC0, 32'h4000_0000);
    if (stage_cfg.cs_set != CS_TYPE_A || stage_cfg.cov_src != COV_SEQUENCE)
      fail("CS_SET type A not staged");
    wr(A_DESC0, 32'h3FFF_FFFF, 0, 4'b0111);
    check(A_DESC0, 32'h40FF_FFFF);
    wr(A_DESC0, 32'h8000_0000);
    check(A_DESC0, 32'h8000_0000);
    if (stage_cfg.cs_set != CS_TYPE_B) fail("CS_SET type B not staged");
    wr(A_DESC0, 32'h7FFF_FFFF, 0, 4'b1000);
    check(A_DESC0, 32'h7F00_0000);
    if (stage_cfg.cs_set != CS_TYPE_A || stage_cfg.cov_src != COV_FREE)
      fail("CS_SET beside COV_SRC");
    wr(A_DESC0, 0);
    check(A_DESC0, 0);
    if (stage_cfg.cs_set != CS_UNRESTRICTED) fail("CS_SET not cleared");
    $display("PASS cs_set_field");
  endtask

  // Pushes every descriptor of the vector file and checks the result against
  // the reason that the model's push check gave it
  task automatic test_cs_set_vectors(string path);
    int fd;
    int line = 0;
    int accepted = 0;
    int count_by_reason[16];
    int unsigned field[16];
    occ_cfg_t cfg;
    foreach (count_by_reason[r]) count_by_reason[r] = 0;
    fd = $fopen(path, "r");
    if (fd == 0) fail($sformatf("cannot open %s", path));
    wr(A_IRQ_STATUS, '1);
    wr(A_CTRL, 32'h1);
    if (queue_count != 0) fail("queue not empty before the cyclic-shift set vectors");
    while (!$feof(
        fd
    )) begin
      int got;
      got = $fscanf(
          fd,
          "%d %d %d %d %d %d %d %d %d %d %d %d %d %d %d %d\n",
          field[0],
          field[1],
          field[2],
          field[3],
          field[4],
          field[5],
          field[6],
          field[7],
          field[8],
          field[9],
          field[10],
          field[11],
          field[12],
          field[13],
          field[14],
          field[15]
      );
      if (got <= 0) break;
      if (got != 16) fail($sformatf("%s line %0d: %0d fields", path, line + 1, got));
      line++;
      cfg = '0;
      cfg.tag = 8'(field[0]);
      cfg.lra = lra_e'(field[1]);
      cfg.kbar = 5'(field[2]);
      cfg.streams_log2 = 3'(field[3]);
      cfg.symbols = 4'(field[4]);
      cfg.ncoh = 4'(field[5]);
      cfg.groups = 4'(field[6]);
      cfg.roots = 7'(field[7]);
      cfg.ncs = 10'(field[8]);
      cfg.shifts = 7'(field[9]);
      cfg.preambles = 7'(field[10]);
      cfg.load = 15'(field[11]);
      cfg.retry_load = 15'(field[12]);
      cfg.cov_src = cov_src_e'(field[13]);
      cfg.cs_set = cs_set_e'(field[14]);
      cfg.threshold = 16'h0A00;
      cfg.window = 4'd3;
      write_roots(field[7] > MaxRoots ? MaxRoots : field[7], VectorRootBase);
      do_push(cfg, field[15], VectorRootBase);
      if ($test$plusargs("debug") || field[15] == 13) begin
        $display("  cs_set %0d lra %0d ncs %4d ncoh %0d shifts %3d preambles %3d reason %0d",
                 field[14], field[1] ? 839 : 139, field[8], field[5], field[9], field[10],
                 field[15]);
      end
      count_by_reason[field[15]]++;
      if (field[15] == 0) begin
        accepted++;
        if (entry_cfg[(wr_ptr-1)%16].cs_set != cfg.cs_set) fail("CS_SET of the queued entry");
        retire(1);
      end
    end
    $fclose(fd);
    if (line == 0) fail("no cyclic-shift set vectors");
    if (count_by_reason[13] == 0 || count_by_reason[8] == 0 || count_by_reason[9] == 0 ||
        accepted == 0)
      fail("vectors miss a reason");
    wr(A_IRQ_STATUS, '1);
    $display("PASS cs_set_vectors (%0d pushes, %0d accepted, %0d refused with reason 13)", line,
             accepted, count_by_reason[13]);
  endtask

  task automatic test_ring_size();
    int unsigned reloads;
    int unsigned resumes;
    wr(A_CTRL, 32'h0);
    wr(A_IRQ_STATUS, '1);

    // Ring disabled: a size below 66 completes without error and is refused
    wr(A_RING_SIZE, 32'd100);
    check(A_RING_SIZE, 100);
    wr(A_RING_SIZE, 32'd65);
    check(A_RING_SIZE, 100);
    check(A_IRQ_STATUS, 32'h80);
    wr(A_IRQ_STATUS, 32'h80);
    wr(A_RING_SIZE, 32'h0000_0010, 0, 4'b0001);
    check(A_RING_SIZE, 100);
    check(A_IRQ_STATUS, 32'h80);
    wr(A_IRQ_STATUS, 32'h80);
    wr(A_RING_SIZE, 32'h0010_0000);
    check(A_RING_SIZE, 100);
    check(A_IRQ_STATUS, 32'h80);
    wr(A_IRQ_STATUS, 32'h80);
    wr(A_RING_SIZE, 32'd66);
    check(A_RING_SIZE, 66);
    check(A_IRQ_STATUS, 0);
    wr(A_RING_SIZE, 32'h0001_0000, 0, 4'b0100);
    check(A_RING_SIZE, 32'h1_0042);
    wr(A_RING_SIZE, 32'd200);

    // Ring enabled and halted: refused, no reload
    wr(A_RING_BASE_HI, 32'h0);
    wr(A_RING_BASE_LO, 32'h0001_0000);
    wr(A_CTRL, 32'h3);
    check(A_CTRL, 32'h3);
    halted = 1'b1;
    @(negedge clk);
    reloads = reload_pulses;
    wr(A_RING_SIZE, 32'd65);
    check(A_RING_SIZE, 200);
    check(A_IRQ_STATUS, 32'h80);
    wr(A_IRQ_STATUS, 32'h80);
    idle_cycles(2);
    if (reload_pulses != reloads) fail("refused ring size reloaded the writer");
    if (ring_size != 200) fail("refused ring size reached the writer");

    // A resume while the relocated ring would cross the top of the address
    // space is refused and the writer stays halted
    resumes = resume_pulses;
    wr(A_RING_BASE_HI, 32'hFF);
    wr(A_RING_BASE_LO, 32'hFFFF_FC00);
    wr(A_CMD, 32'h4);
    idle_cycles(2);
    if (resume_pulses != resumes) fail("resume passed with a ring across the top");
    check(A_IRQ_STATUS, 32'h80);
    wr(A_IRQ_STATUS, 32'h80);
    // A ring that ends exactly at the top is legal
    wr(A_RING_BASE_LO, 32'hFFFF_F380);
    wr(A_CMD, 32'h4);
    idle_cycles(2);
    if (resume_pulses != resumes + 1) fail("resume refused with a legal ring");
    check(A_IRQ_STATUS, 0);
    halted = 1'b0;
    @(negedge clk);

    // Running: the write protection wins and the status bit stays clear
    wr(A_RING_SIZE, 32'd65, 1);
    wr(A_RING_SIZE, 32'd300, 1);
    check(A_RING_SIZE, 200);
    check(A_IRQ_STATUS, 0);
    // A resume while not halted is passed on and needs no check
    wr(A_CMD, 32'h4);
    idle_cycles(2);
    if (resume_pulses != resumes + 2) fail("resume while running");
    check(A_IRQ_STATUS, 0);

    wr(A_CTRL, 32'h1);
    check(A_CTRL, 32'h1);
    wr(A_RING_BASE_HI, 32'h0);
    wr(A_RING_BASE_LO, 32'h0);
    $display("PASS ring_size");
  endtask

  // RING_PROD read back to back after the write that clears it, so that its
  // setup phase falls into the cycle of the reload or resume pulse
  task automatic prod_read_after(logic [11:0] addr, logic [31:0] data, logic [31:0] expected,
                                 bit on_resume);
    int unsigned reads_seen;
    reads_seen = on_resume ? prod_reads_on_resume : prod_reads_on_reload;
    wr(addr, data);
    check(A_RING_PROD, expected);
    if ((on_resume ? prod_reads_on_resume : prod_reads_on_reload) != reads_seen + 1) begin
      fail($sformatf("RING_PROD read missed the %s cycle", on_resume ? "resume" : "reload"));
    end
  endtask

  task automatic test_prod_clear();
    wr(A_CTRL, 32'h1);
    wr(A_RING_BASE_HI, 32'h0);
    wr(A_RING_BASE_LO, 32'h0002_0000);
    wr(A_RING_SIZE, 32'd100);
    check(A_CTRL, 32'h1);

    // Enabling the ring clears the index left by an earlier run
    ring_prod = 20'd57;
    @(negedge clk);
    check(A_RING_PROD, 57);
    prod_read_after(A_CTRL, 32'h3, 0, 0);
    check(A_RING_PROD, 0);

    // A rewrite while halted keeps the index, and the resume clears it
    ring_prod = 20'd41;
    halted = 1'b1;
    @(negedge clk);
    prod_read_after(A_RING_SIZE, 32'd120, 41, 0);
    check(A_RING_PROD, 41);
    prod_read_after(A_CMD, 32'h4, 0, 1);
    check(A_RING_PROD, 0);
    halted = 1'b0;
    @(negedge clk);

    // A resume without a rewrite keeps the index
    ring_prod = 20'd23;
    halted = 1'b1;
    @(negedge clk);
    prod_read_after(A_CMD, 32'h4, 23, 1);
    check(A_RING_PROD, 23);
    halted = 1'b0;
    @(negedge clk);

    ring_prod = '0;
    wr(A_CTRL, 32'h1);
    check(A_CTRL, 32'h1);
    wr(A_RING_BASE_LO, 32'h0);
    $display("PASS prod_clear");
  endtask

  task automatic test_back_to_back();
    logic [31:0] data;
    // Transfers without idle cycles, each with its response in the access
    // phase
    apb_end = $time;
    for (int n = 0; n < 32; n++) begin
      apb_end = $time;
      wr(A_DESC2, 32'(n * 32'h0001_0101));
      apb_end = $time;
      rd(A_DESC2, data);
      if (data != (32'(n * 32'h0001_0101) & 32'h00FF_FFFF)) fail("back-to-back write and read");
      apb_end = $time;
      rd(12'h038, data, 1);
    end
    wr(A_DESC2, 0);
    $display("PASS back_to_back");
  endtask

`ifdef TB_WEIGHT_BLOCK

  // --------------------------------------------------------------------------
  // Weight sets and their locks
  // --------------------------------------------------------------------------

  task automatic bus(bit write, logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                     bit expect_err);
    apb(write, addr, data, strb);
    if (last_err != expect_err) begin
      fail($sformatf(
           "%s %h: PSLVERR %0d, expected %0d", write ? "write" : "read", addr, last_err, expect_err
           ));
    end
  endtask

  task automatic bus_write(logic [11:0] addr, logic [31:0] data, bit expect_err = 0,
                           logic [3:0] strb = 4'hF);
    bus(1'b1, addr, data, strb, expect_err);
  endtask

  task automatic bus_read(logic [11:0] addr, output logic [31:0] data);
    bus(1'b0, addr, '0, '0, 1'b0);
    data = last_rdata;
  endtask

  task automatic bus_check(logic [11:0] addr, logic [31:0] expected);
    bus(1'b0, addr, '0, '0, 1'b0);
    if (last_rdata != expected) begin
      fail($sformatf("read %h = %h, expected %h", addr, last_rdata, expected));
    end
  endtask

  // Roots, descriptor and push, with the push write last
  task automatic bus_push(occ_cfg_t cfg);
    logic [31:0] words[9];
    logic [11:0] addrs[9];
    for (int i = 0; i < 4; i++) begin
      addrs[i] = A_ROOT + 12'(4 * i);
      words[i] = 32'(60 + i);
    end
    addrs[4] = A_DESC0;
    words[4] = {
      cfg.cs_set,
      cfg.cov_src,
      cfg.groups,
      cfg.ncoh,
      cfg.symbols,
      cfg.streams_log2,
      cfg.kbar,
      cfg.lra,
      cfg.tag
    };
    addrs[5] = A_DESC1;
    words[5] = {1'b0, cfg.preambles, cfg.shifts, cfg.ncs, cfg.roots};
    addrs[6] = A_DESC2;
    words[6] = {8'd0, cfg.wset, cfg.ports_log2, cfg.window, cfg.threshold};
    addrs[7] = A_DESC3;
    words[7] = {1'b0, cfg.retry_load, 1'b0, cfg.load};
    addrs[8] = A_CMD;
    words[8] = 32'h1;
    for (int i = 0; i < 9; i++) bus_write(addrs[i], words[i]);
  endtask

  typedef enum int {
    RELEASE_COMMIT,
    RELEASE_DROP,
    RELEASE_ABORT
  } release_e;

  typedef enum int {
    PROBE_WRITE,
    PROBE_STATUS
  } probe_e;

  // Queued occasion as the push rules see it. A beam occasion holds the lock
  // of its set until its commit, drop or abort.
  typedef struct {
    logic [7:0]  tag;
    int unsigned slot;
    bit          beam;
    bit          set;
    bit          holds;
    bit          arrived;
  } occasion_t;

  occasion_t occasions[$];
  bit enabled_model;
  occ_status_e drop_status;

  // Reference weight registers
  logic [31:0] weight_model[WeightSets][MaxPorts][NumStreams];
  logic [31:0] staging_model[NumStreams];
  bit written_model[WeightSets][MaxPorts];
  bit ready_model[WeightSets];
  int unsigned waddr_set;
  int unsigned waddr_port;
  int unsigned waddr_beam;
  int unsigned weight_writes;
  int unsigned weight_refusals;

  function automatic logic [31:0] waddr_word();
    return {21'd0, 1'(waddr_set), 6'(waddr_port), 4'(waddr_beam)};
  endfunction

  function automatic void waddr_step();
    waddr_beam++;
    if (waddr_beam == NumStreams) begin
      waddr_beam = 0;
      waddr_port++;
    end
    if (waddr_port == MaxPorts) begin
      waddr_port = 0;
      waddr_set  = 1 - waddr_set;
    end
  endfunction

  function automatic bit set_locked(int unsigned set);
    foreach (occasions[i]) begin
      if (occasions[i].beam && occasions[i].set == 1'(set) && occasions[i].holds) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [31:0] wstatus_word(bit lock0, bit lock1);
    return {28'd0, lock1, lock0, ready_model[1], ready_model[0]};
  endfunction

  function automatic logic [31:0] written_word(int unsigned set, int unsigned half);
    logic [31:0] word;
    for (int n = 0; n < 32; n++) word[n] = written_model[set][32*half+n];
    return word;
  endfunction

  function automatic void model_weight_write(logic [31:0] data, logic [3:0] strb);
    for (int b = 0; b < 4; b++) begin
      if (strb[b]) staging_model[waddr_beam][8*b+:8] = data[8*b+:8];
    end
    ready_model[waddr_set] = 1'b0;
    if (waddr_beam == NumStreams - 1) begin
      for (int beam = 0; beam < NumStreams; beam++) begin
        weight_model[waddr_set][waddr_port][beam] = staging_model[beam];
        staging_model[beam] = '0;
      end
      written_model[waddr_set][waddr_port] = 1'b1;
    end
    waddr_step();
  endfunction

  // Push reasons that the lock tests can meet. The other fields come from
  // base_cfg and pass every other check.
  function automatic int unsigned lock_push_reason(occ_cfg_t cfg);
    if (occasions.size() >= QueueDepth) return 1;
    if (!enabled_model) return 2;
    foreach (occasions[i]) if (occasions[i].tag == cfg.tag) return 11;
    if (cfg.ports_log2 != 0 && (cfg.ports_log2 == 7 || cfg.ports_log2 < cfg.streams_log2 ||
                                !ready_model[cfg.wset]))
      return 14;
    return 0;
  endfunction

  function automatic occ_cfg_t beam_cfg(logic [7:0] tag, int unsigned set,
                                        int unsigned ports_log2 = MaxPortsLog2);
    occ_cfg_t cfg = base_cfg(tag);
    cfg.ports_log2 = 3'(ports_log2);
    cfg.wset = 1'(set);
    return cfg;
  endfunction

  task automatic waddr_write(int unsigned set, int unsigned port, int unsigned beam);
    bus_write(A_WADDR, {21'd0, 1'(set), 6'(port), 4'(beam)});
    waddr_set  = set;
    waddr_port = port;
    waddr_beam = beam;
  endtask

  task automatic weight_write(logic [31:0] data, bit refused, logic [3:0] strb = 4'hF);
    bus_write(A_WDATA, data, refused, strb);
    if (refused) begin
      weight_refusals++;
    end else begin
      model_weight_write(data, strb);
      weight_writes++;
    end
  endtask

  // Fills the rest of the port at WADDR, so that the staging register is empty
  task automatic finish_port();
    while (waddr_beam != 0) weight_write($urandom, set_locked(waddr_set));
  endtask

  task automatic write_port(int unsigned set, int unsigned port);
    waddr_write(set, port, 0);
    for (int beam = 0; beam < NumStreams; beam++) weight_write($urandom, 1'b0);
  endtask

  task automatic declare_ready(logic [1:0] sets);
    bus_write(A_WCMD, {30'd0, sets});
    for (int set = 0; set < 2; set++) if (sets[set]) ready_model[set] = 1'b1;
  endtask

  task automatic check_weight_regs();
    bus_check(A_WADDR, waddr_word());
    bus_check(A_WSTATUS, wstatus_word(set_locked(0), set_locked(1)));
    for (int set = 0; set < 2; set++) begin
      for (int half = 0; half < 2; half++) begin
        bus_check(A_WWRITTEN + 12'(4 * (2 * set + half)), written_word(set, half));
      end
    end
  endtask

  // Reads stored weights through WDATA and puts WADDR back afterwards
  task automatic check_weights(int unsigned set, int unsigned first_port, int unsigned ports);
    int unsigned saved[3] = '{waddr_set, waddr_port, waddr_beam};
    logic [31:0] data;
    logic [31:0] expected;
    waddr_write(set, first_port, 0);
    for (int n = 0; n < int'(ports * NumStreams); n++) begin
      bus_read(A_WDATA, data);
      if (last_waits == 0) fail("WDATA read without a wait state");
      expected = written_model[waddr_set][waddr_port] ?
          weight_model[waddr_set][waddr_port][waddr_beam] : '0;
      if (data != expected) begin
        fail($sformatf(
             "set %0d port %0d beam %0d reads %h, expected %h",
             waddr_set,
             waddr_port,
             waddr_beam,
             data,
             expected
             ));
      end
      waddr_step();
    end
    waddr_write(saved[0], saved[1], saved[2]);
  endtask

  // Pushes without waiting, so the next transfer follows the push write
  // directly. The reason comes from the rules, not from PUSH_RESULT.
  task automatic push_beam(occ_cfg_t cfg, output int unsigned reason);
    int unsigned slot = int'(wr_ptr) % QueueDepth;
    reason = lock_push_reason(cfg);
    bus_push(cfg);
    if (reason == 0) begin
      occasions.push_back('{tag: cfg.tag, slot: slot, beam: cfg.ports_log2 != 0, set: cfg.wset,
                          holds: cfg.ports_log2 != 0, arrived: 1'b0});
    end
  endtask

  // Waits one cycle first, because a result is not visible to a transfer
  // that follows the push write directly
  task automatic check_result(logic [7:0] tag, int unsigned reason);
    @(negedge clk);
    apb_end = $time;
    bus_check(A_PUSH_RESULT, {16'd0, tag, 4'(reason), 3'd0, reason == 0});
    if (reason != 0) bus_write(A_IRQ_STATUS, 32'(1 << IrqPushReject));
  endtask

  function automatic int first_waiting();
    foreach (occasions[i]) if (!occasions[i].arrived) return i;
    return -1;
  endfunction

  task automatic model_release(release_e kind, int index);
    case (kind)
      RELEASE_COMMIT: begin
        if (occasions.size() == 0 || !occasions[0].arrived) fail("commit without an arrived entry");
        void'(occasions.pop_front());
      end
      RELEASE_DROP: begin
        if (index != first_waiting()) fail("drop of an occasion that is not the next to arrive");
        occasions[index].arrived = 1'b1;
        occasions[index].holds   = 1'b0;
      end
      default: occasions[index].holds = 1'b0;
    endcase
  endtask

  // One cycle of a release event from the current falling edge
  task automatic drive_release(release_e kind, int unsigned slot);
    if ($test$plusargs("debug")) $display("[%0d] release %s slot %0d", cycle, kind.name(), slot);
    case (kind)
      RELEASE_COMMIT: free = 1'b1;
      RELEASE_DROP: begin
        data_adv = 1'b1;
        ingress_status = drop_status;
      end
      default: aborted[slot] = 1'b1;
    endcase
    @(negedge clk);
    free = 1'b0;
    data_adv = 1'b0;
    ingress_status = ST_OK;
    aborted = '0;
  endtask

  // The ingress result of the next waiting occasion
  task automatic arrive(occ_status_e status);
    int index = first_waiting();
    if (index < 0) fail("no waiting occasion");
    @(negedge clk);
    data_adv = 1'b1;
    ingress_status = status;
    @(negedge clk);
    data_adv = 1'b0;
    ingress_status = ST_OK;
    apb_end = $time;
    occasions[index].arrived = 1'b1;
    if (status != ST_OK) occasions[index].holds = 1'b0;
  endtask

  task automatic commit();
    model_release(RELEASE_COMMIT, 0);
    @(negedge clk);
    free = 1'b1;
    @(negedge clk);
    free = 1'b0;
    apb_end = $time;
  endtask

  task automatic drain();
    while (occasions.size() != 0) begin
      if (!occasions[0].arrived) begin
        arrive((occasions[0].beam && !occasions[0].holds) ? ST_ABORTED : ST_OK);
      end
      commit();
    end
    if (queue_count != 0) fail("queue not empty after the drain");
  endtask

  // Releases one occasion and starts a WDATA write or a WSTATUS read whose
  // setup phase lies offset cycles after the release cycle. The release is
  // seen from the next cycle, so the release cycle itself is still locked.
  task automatic release_probe(release_e kind, int index, int unsigned offset, probe_e probe);
    int unsigned slot = occasions[index].slot;
    bit set = occasions[index].set;
    bit locked_after;
    bit expect_locked;
    logic [31:0] data = $urandom;
    logic [31:0] status;
    if (!set_locked(set)) fail("probe on a set that is not locked");
    if (waddr_set != set) fail("WADDR does not name the probed set");
    model_release(kind, index);
    locked_after = set_locked(set);
    expect_locked = (offset == 0) || locked_after;
    status = wstatus_word(set == 0 ? expect_locked : set_locked(0),
                          set == 1 ? expect_locked : set_locked(1));
    @(negedge clk);
    fork
      drive_release(kind, slot);
      begin
        repeat (offset) @(negedge clk);
        apb_end = $time;
        if (probe == PROBE_WRITE) weight_write(data, expect_locked);
        else bus_check(A_WSTATUS, status);
      end
    join
  endtask

  // Reads, WADDR writes and WCMD of a locked set
  task automatic access_locked_set(int unsigned set);
    logic [31:0] data;
    int unsigned port = 40 + set;
    if (!set_locked(set)) fail("set expected locked");
    waddr_write(set, 0, 0);
    bus_read(A_WDATA, data);
    if (data != (written_model[set][0] ? weight_model[set][0][0] : '0)) fail("locked WDATA read");
    waddr_step();
    bus_check(A_WADDR, waddr_word());
    check_weights(set, 0, 2);
    declare_ready(2'(1 << set));
    waddr_write(set, port, NumStreams - 1);
    check_weight_regs();
  endtask

  task automatic test_weight_lock();
    int unsigned reason;
    int unsigned scenarios = 0;
    logic [7:0] tag = 8'h30;
    logic [31:0] data;
    bus_write(A_IRQ_STATUS, '1);
    bus_write(A_CTRL, 32'h1);
    enabled_model = 1'b1;
    for (int set = 0; set < 2; set++) begin
      ready_model[set] = 1'b0;
      for (int port = 0; port < MaxPorts; port++) written_model[set][port] = 1'b0;
    end
    foreach (staging_model[beam]) staging_model[beam] = '0;
    waddr_set = 0;
    waddr_port = 0;
    waddr_beam = 0;
    weight_writes = 0;
    weight_refusals = 0;

    // Reset state and WADDR fields
    check_weight_regs();
    bus_write(A_WADDR, '1);
    waddr_set  = 1;
    waddr_port = MaxPorts - 1;
    waddr_beam = NumStreams - 1;
    bus_check(A_WADDR, waddr_word());
    bus_read(A_WDATA, data);
    if (data != 0 || last_waits == 0) fail("WDATA read of an unwritten port");
    waddr_step();
    check_weight_regs();

    // Both sets loaded and ready
    for (int set = 0; set < 2; set++) begin
      for (int port = 0; port < 4; port++) write_port(set, port);
    end
    declare_ready(2'b11);
    check_weight_regs();
    check_weights(0, 0, 4);
    check_weights(1, 0, 4);
    $display("  weight sets loaded");

    // Refused push, set not ready: back-to-back write refused
    waddr_write(0, 8, 0);
    weight_write(32'h1111_2222, 1'b0);
    push_beam(beam_cfg(tag, 0), reason);
    if (reason != 14) fail("set 0 expected not ready");
    weight_write(32'hDEAD_BEEF, 1'b1);
    check_weight_regs();
    check_result(tag++, reason);

    // Refused push: LOCK0 straight after it, the next write accepted. Only
    // the low byte is strobed, so a leak of the refused write above shows in
    // the upper bytes of the stored beam.
    push_beam(beam_cfg(tag, 0), reason);
    bus_check(A_WSTATUS, wstatus_word(1'b1, 1'b0));
    weight_write(32'h0000_0033, 1'b0, 4'b0001);
    check_result(tag++, reason);

    // Refused push: write set up two cycles after the access phase accepted
    push_beam(beam_cfg(tag, 0), reason);
    @(negedge clk);
    apb_end = $time;
    weight_write(32'h4444_5555, 1'b0);
    check_weight_regs();
    check_result(tag++, reason);

    // Refused push: status set up two cycles after the access phase is free
    push_beam(beam_cfg(tag, 0), reason);
    @(negedge clk);
    apb_end = $time;
    bus_check(A_WSTATUS, wstatus_word(1'b0, 1'b0));
    check_result(tag++, reason);
    finish_port();
    check_weights(0, 8, 1);
    $display("  refused push, set not ready");

    // Refused while disabled, set 1 ready: locks as well
    waddr_write(1, 8, 0);
    bus_write(A_CTRL, 32'h0);
    enabled_model = 1'b0;
    push_beam(beam_cfg(tag, 1), reason);
    if (reason != 2) fail("expected DISABLED");
    weight_write(32'h6666_7777, 1'b1);
    check_weight_regs();
    check_result(tag++, reason);
    bus_write(A_CTRL, 32'h1);
    enabled_model = 1'b1;

    // More than 64 ports and fewer ports than beams, set 1 ready
    push_beam(beam_cfg(tag, 1, 7), reason);
    if (reason != 14) fail("expected BEAM for 128 ports");
    bus_check(A_WSTATUS, wstatus_word(1'b0, 1'b1));
    check_result(tag++, reason);
    push_beam(beam_cfg(tag, 1, StreamsLog2 - 1), reason);
    if (reason != 14) fail("expected BEAM for fewer ports than beams");
    weight_write(32'h8888_9999, 1'b1);
    check_weight_regs();
    check_result(tag++, reason);

    // A direct push names no set, even with WSET 1
    push_beam(beam_cfg(tag, 1, 0), reason);
    if (reason != 0) fail("direct push expected accepted");
    weight_write(32'hAAAA_BBBB, 1'b0);
    check_result(tag++, reason);
    finish_port();
    declare_ready(2'b10);
    drain();
    check_weights(1, 8, 1);
    check_weight_regs();
    $display("  refused push, other reasons, direct push");

    // Accepted push: refused writes leave staging, weights, flags, ready
    // bit and WADDR alone
    waddr_write(0, 10, 0);
    weight_write(32'h0102_0304, 1'b0);
    weight_write(32'h0506_0708, 1'b0);
    declare_ready(2'b01);
    push_beam(beam_cfg(tag, 0), reason);
    if (reason != 0) fail("beam push expected accepted");
    weight_write(32'hFFFF_FFFF, 1'b1);
    weight_write(32'hFFFF_FFFF, 1'b1, 4'b0011);
    check_weight_regs();
    check_result(tag++, reason);

    // A refused push leaves the lock of the queued occasion in place
    push_beam(beam_cfg(tag, 0, 7), reason);
    if (reason != 14) fail("expected BEAM for 128 ports");
    @(negedge clk);
    apb_end = $time;
    weight_write(32'hFFFF_FFFF, 1'b1);
    check_result(tag++, reason);
    waddr_write(0, 3, NumStreams - 1);
    weight_write(32'hFFFF_FFFF, 1'b1);
    waddr_write(0, 20, NumStreams - 1);
    weight_write(32'hFFFF_FFFF, 1'b1);
    check_weight_regs();
    check_weights(0, 3, 1);
    access_locked_set(0);
    waddr_write(0, 10, 2);
    drain();
    check_weight_regs();
    finish_port();
    check_weights(0, 10, 1);
    check_weights(0, 20, 1);
    $display("  accepted push, refused writes change nothing");

    // Accepted push: a back-to-back write to the other set is accepted
    declare_ready(2'b01);
    waddr_write(1, 12, 0);
    push_beam(beam_cfg(tag, 0), reason);
    if (reason != 0) fail("beam push expected accepted");
    weight_write(32'h1357_2468, 1'b0);
    bus_check(A_WSTATUS, wstatus_word(1'b1, 1'b0));
    check_result(tag++, reason);
    finish_port();
    check_weights(1, 12, 1);
    waddr_write(0, 12, 0);
    weight_write(32'h1357_2468, 1'b1);
    drain();
    $display("  accepted push, other set written");

    // Two occasions on one set, one on the other and a direct one. The set
    // stays locked until the last occasion naming it has gone.
    for (int kind = 0; kind < 3; kind++) begin
      for (int offset = 0; offset < 2; offset++) begin
        for (int probe = 0; probe < 2; probe++) begin
          int unsigned set = (kind + offset + probe) % 2;
          int unsigned port = 16 + scenarios;
          int first = (release_e'(kind) == RELEASE_COMMIT) ? 0 : 1;
          int unsigned beam_done;
          string release_name;
          declare_ready(2'b11);
          waddr_write(set, port, 0);
          push_beam(beam_cfg(tag, set), reason);
          bus_check(A_WSTATUS, wstatus_word(set == 0, set == 1));
          check_result(tag++, reason);
          push_beam(beam_cfg(tag, set), reason);
          weight_write($urandom, 1'b1);
          check_result(tag++, reason);
          push_beam(beam_cfg(tag, 1 - set), reason);
          check_result(tag++, reason);
          push_beam(beam_cfg(tag, 1, 0), reason);
          check_result(tag++, reason);
          if (occasions.size() != 4) fail("lock scenario pushes refused");

          // First occasion released, the second still holds the set
          case (release_e'(kind))
            RELEASE_COMMIT: begin
              arrive(ST_OK);
              release_probe(RELEASE_COMMIT, 0, offset, PROBE_WRITE);
              arrive(ST_OK);
            end
            // An abort of a waiting occasion is driven as an ingress result
            // with status ABORTED, and aborted_i only for occasions in
            // processing, because lnt_desc_q asserts that a waiting beam
            // occasion still holds its lock (WaitingHeld_A).
            RELEASE_DROP: begin
              drop_status = probe == 0 ? ST_ROWS_MISSING : ST_ABORTED;
              release_probe(RELEASE_DROP, 0, 1, PROBE_WRITE);
            end
            default: begin
              arrive(ST_OK);
              release_probe(RELEASE_ABORT, 0, 1, PROBE_STATUS);
              arrive(ST_OK);
            end
          endcase
          if (!set_locked(set)) fail("scenario lost its lock early");
          weight_write($urandom, 1'b1);
          check_weight_regs();

          // Last occasion naming the set released
          release_probe(release_e'(kind), first, offset, probe_e'(probe));
          if (set_locked(set)) fail("scenario kept its lock");
          if (!set_locked(1 - set)) fail("other set lost its lock");
          weight_write($urandom, 1'b0);
          check_weight_regs();
          beam_done = waddr_beam;
          waddr_write(1 - set, port, 0);
          weight_write($urandom, 1'b1);
          drain();
          waddr_write(set, port, beam_done);
          finish_port();
          check_weights(set, port, 1);
          case (release_e'(kind))
            RELEASE_COMMIT: release_name = "commit";
            RELEASE_DROP: release_name = $sformatf("drop (%s)", drop_status.name());
            default: release_name = "abort in processing";
          endcase
          $display("  release by %-22s %-6s probe %0d cycle(s) after the release cycle",
                   release_name, probe == 0 ? "write" : "status", offset);
          scenarios++;
        end
      end
    end

    // Every stored weight of both sets
    check_weight_regs();
    check_weights(0, 0, MaxPorts);
    check_weights(1, 0, MaxPorts);
    bus_write(A_IRQ_STATUS, '1);
    $display("PASS weight_lock (%0d weight writes, %0d refused, %0d release scenarios)",
             weight_writes, weight_refusals, scenarios);
  endtask

`endif

  string test_name;
  string vector_path;
  string case_name;

  // Reset is asserted with an edge before the first clock edge, because the
  // gated domains have no clock edge in reset that would apply it
  initial begin
    cycle = 0;
    rst_n = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    abort_miss = 1'b0;
    discard = 1'b0;
    idle = 1'b1;
    ring_prod = '0;
    ring_rewritten = 1'b0;
    ring_full = 1'b0;
    halted = 1'b0;
    bus_error = 1'b0;
    report_done = 1'b0;
    report_status = ST_OK;
    writer_busy = 1'b0;
    data_adv = 1'b0;
    free = 1'b0;
    ingress_status = ST_OK;
    aborted = '0;
    root_re = 1'b0;
    root_slot = '0;
    root_rindex = '0;
    store_hold = 1'b0;
    random_domains = 1'b0;
    #2;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // A build with the weight block holds the lock case alone, to keep its
    // compile short. The other cases stay at the top level of this block,
    // where Verilator can split the code into several files.
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
`ifdef TB_WEIGHT_BLOCK
    if (case_name != "weight_lock") fail("this build runs +case=weight_lock only");
    test_weight_lock();
`else
    if (case_name != "") fail($sformatf("case %s needs a build with the weight block", case_name));
    test_reset_values();
    test_slverr();
    test_pstrb();
    test_push_checks();
    test_queue_full();
    test_commands();
    test_tag_checks();
    test_free_count();
    test_cs_set_field();
    if ($value$plusargs("cs_vectors=%s", vector_path)) begin
      test_cs_set_vectors(vector_path);
    end else begin
      $display("NOTE cs_set_vectors not run, no +cs_vectors file given");
    end
    test_back_to_back();
    test_irq();
    test_ring();
    test_ring_size();
    test_prod_clear();
    test_gated();
    test_reset_traffic();
`endif

    if (!$value$plusargs("test_name=%s", test_name)) test_name = "tb_lnt_regs";
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
