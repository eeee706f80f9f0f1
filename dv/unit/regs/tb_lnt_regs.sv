// ============================================================================
// tb_lnt_regs.sv : register file and weight sets testbench
// ============================================================================

module tb_lnt_regs #(
    parameter int unsigned NumStreams  = 16,
    parameter int unsigned NumContexts = 4
);

  import lnt_prach_pkg::*;

  localparam int unsigned AddrW = 40;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned BeamBits = $clog2(NumStreams);

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  // Offsets of both page kinds
  localparam logic [11:0] A_ID = 12'h000;
  localparam logic [11:0] A_CAPS = 12'h004;
  localparam logic [11:0] A_CTRL = 12'h008;
  localparam logic [11:0] A_CMD = 12'h00C;
  localparam logic [11:0] A_STATUS = 12'h010;
  localparam logic [11:0] A_IRQ_STATUS = 12'h014;
  localparam logic [11:0] A_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] A_IRQ_SUMMARY = 12'h01C;
  localparam logic [11:0] A_PUSH_RESULT = 12'h01C;
  localparam logic [11:0] A_QUOTA = 12'h020;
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
  localparam logic [11:0] A_GATED = 12'h080;
  localparam logic [11:0] A_WWRITTEN = 12'h0C0;
  localparam logic [11:0] A_ROOT = 12'h100;

  // Fields
  localparam int unsigned IrqReport = 0;
  localparam int unsigned IrqPushReject = 1;
  localparam int unsigned IrqOccError = 2;
  localparam int unsigned IrqDiscard = 3;
  localparam int unsigned IrqAbortMiss = 4;
  localparam int unsigned IrqBusError = 5;
  localparam int unsigned IrqRingFull = 6;
  localparam int unsigned IrqRingCfg = 7;

  localparam logic [31:0] CmdPush = 32'h1;
  localparam logic [31:0] CmdAbort = 32'h2;
  localparam logic [31:0] CmdResume = 32'h4;
  localparam logic [31:0] CmdReset = 32'h8;

  localparam logic [31:0] ExpectedId = 32'h4C4E_5450;
  localparam logic [31:0] ExpectedCaps = (32'd64 << 24) | (32'(NumContexts) << 21) |
                                         (32'd16 << 16) | (32'(NumStreams) << 8) | 32'd5;
  localparam int unsigned QuotaReset = 16 / NumContexts;

  function automatic logic [14:0] global_addr(logic [11:0] offset);
    return {3'd0, offset};
  endfunction

  function automatic logic [14:0] ctx_addr(int unsigned c, logic [11:0] offset);
    return {3'(c + 1), offset};
  endfunction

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
  logic [14:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  ctx_cmd_t ctx_cmd[NumContexts];
  occ_cfg_t stage_cfg;
  logic root_we;
  context_t root_ctx;
  logic [5:0] root_index;
  logic [RootW-1:0] root_value;
  logic enable;
  logic ctx_enable[NumContexts];
  logic [QuotaW-1:0] quota[NumContexts];
  ring_cfg_t ring_cfg[NumContexts];
  logic [AddrW-1:0] ring_base[NumContexts];
  ctx_state_t ctx_state[NumContexts];
  ring_state_t ring_state[NumContexts];
  logic discard_unknown;
  logic idle;
  logic writer_busy;
  logic [31:0] gated_count[NumDomains];
  logic irq;

  weight_req_t weight_req;
  logic [WeightAddrW-1:0] waddr[NumContexts];
  logic [31:0] weight_rdata;
  logic weight_rvalid;
  logic [WeightSets-1:0] weight_ready[NumContexts];
  logic [WeightSets-1:0][MaxPorts-1:0] weight_written[NumContexts];
  logic weight_clk_req;
  logic bank_req;

  domain_mask_t domain_req;
  domain_mask_t domain_en;
  logic domain_clk[NumDomains];

  initial begin
    clk = 1'b0;
    #4;
    forever #1 clk = !clk;
  end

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

  // Clock requests as the top level makes them
  always_comb begin
    domain_req = '0;
    domain_req[DOM_REGS] = bank_req;
    domain_req[DOM_WEIGHT] = weight_clk_req || weight_req.addr_we || weight_req.data_we ||
                             weight_req.data_re || (|weight_req.ready_set);
  end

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
      .NumStreams (NumStreams),
      .NumContexts(NumContexts),
      .AxiAddrW   (AddrW)
  ) u_regs (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .clk_bank_i       (domain_clk[DOM_REGS]),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (pstrb),
      .pprot_i          (3'b000),
      .prdata_o         (prdata),
      .pready_o         (pready),
      .pslverr_o        (pslverr),
      .ctx_cmd_o        (ctx_cmd),
      .stage_cfg_o      (stage_cfg),
      .root_we_o        (root_we),
      .root_ctx_o       (root_ctx),
      .root_index_o     (root_index),
      .root_value_o     (root_value),
      .enable_o         (enable),
      .ctx_enable_o     (ctx_enable),
      .quota_o          (quota),
      .ring_cfg_o       (ring_cfg),
      .ring_base_o      (ring_base),
      .ctx_state_i      (ctx_state),
      .discard_unknown_i(discard_unknown),
      .ring_state_i     (ring_state),
      .idle_i           (idle),
      .writer_busy_i    (writer_busy),
      .weight_req_o     (weight_req),
      .waddr_i          (waddr),
      .weight_rdata_i   (weight_rdata),
      .weight_rvalid_i  (weight_rvalid),
      .weight_ready_i   (weight_ready),
      .weight_written_i (weight_written),
      .gated_count_i    (gated_count),
      .irq_o            (irq)
  );

  // The row load port is idle, so every weight read is a register read
  lnt_beam_weights #(
      .NumStreams (NumStreams),
      .NumContexts(NumContexts)
  ) u_weights (
      .clk_i         (domain_clk[DOM_WEIGHT]),
      .rst_ni        (unit_rst_n),
      .req_i         (weight_req),
      .waddr_o       (waddr),
      .rdata_o       (weight_rdata),
      .rvalid_o      (weight_rvalid),
      .ready_o       (weight_ready),
      .written_o     (weight_written),
      .load_i        (1'b0),
      .load_ctx_i    ('0),
      .load_set_i    (1'b0),
      .load_port_i   ('0),
      .load_grant_o  (),
      .load_weights_o()
  );

  // --------------------------------------------------------------------------
  // Queue side and report writer
  // --------------------------------------------------------------------------

  // Inputs that the cases set directly
  logic [3:0] tb_reason[NumContexts];
  logic [QuotaW-1:0] tb_count[NumContexts];
  logic tb_queue_full[NumContexts];
  logic tb_open[NumContexts];
  logic tb_resetting[NumContexts];
  logic [WeightSets-1:0] tb_lock[NumContexts];
  logic tb_discard[NumContexts];
  logic tb_abort_miss[NumContexts];
  logic [RingIdxW-1:0] tb_prod[NumContexts];
  logic tb_ring_full[NumContexts];
  logic tb_halted[NumContexts];
  logic tb_busy[NumContexts];
  logic tb_bus_error[NumContexts];
  logic tb_report_done[NumContexts];
  occ_status_e tb_report_status[NumContexts];

  // A push answers two cycles after its access phase, as the queue does
  logic push_done_q[NumContexts];

  always_ff @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      push_done_q <= '{default: 1'b0};
    end else begin
      for (int c = 0; c < NumContexts; c++) push_done_q[c] <= ctx_cmd[c].push;
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_state[c].push_done = push_done_q[c];
      ctx_state[c].push_reason = push_done_q[c] ? tb_reason[c] : '0;
      ctx_state[c].count = tb_count[c];
      ctx_state[c].queue_full = tb_queue_full[c];
      ctx_state[c].abort_miss = tb_abort_miss[c];
      ctx_state[c].discard = tb_discard[c];
      ctx_state[c].open = tb_open[c];
      ctx_state[c].resetting = tb_resetting[c];
      ctx_state[c].weight_lock = tb_lock[c];
      ring_state[c].prod = tb_prod[c];
      ring_state[c].reload_clears = !tb_halted[c];
      ring_state[c].resume_clears = tb_halted[c];
      ring_state[c].ring_full = tb_ring_full[c];
      ring_state[c].halted = tb_halted[c];
      ring_state[c].busy = tb_busy[c];
      ring_state[c].bus_error = tb_bus_error[c];
      ring_state[c].report_done = tb_report_done[c];
      ring_state[c].report_status = tb_report_status[c];
    end
  end

  // --------------------------------------------------------------------------
  // Monitors
  // --------------------------------------------------------------------------

  int unsigned cycle;
  int unsigned push_pulses[NumContexts];
  int unsigned abort_pulses[NumContexts];
  int unsigned reset_pulses[NumContexts];
  int unsigned resume_pulses[NumContexts];
  int unsigned reload_pulses[NumContexts];
  logic [TagW-1:0] last_abort_tag[NumContexts];
  occ_cfg_t last_stage;
  int unsigned root_writes;
  int unsigned last_root_ctx;
  int unsigned last_root_index;
  int unsigned last_root_value;
  int unsigned bank_cycles;
  int unsigned weight_cycles;
  int unsigned discard_model[NumContexts];
  int unsigned global_discard_model;
  int unsigned ring_size_model[NumContexts];

  task automatic fail(string msg);
    $display("[%0d] ERROR %s", cycle, msg);
    $fatal(1, "tb_lnt_regs failed");
  endtask

  always @(posedge clk or negedge unit_rst_n) begin
    if (!unit_rst_n) begin
      cycle <= cycle;
    end else begin
      int unsigned commands;
      cycle <= cycle + 1;
      if (cycle > WatchdogCycles) fail("watchdog expired");
      commands = 0;
      for (int c = 0; c < NumContexts; c++) begin
        if (ctx_cmd[c].push) push_pulses[c]++;
        if (ctx_cmd[c].abort_req) begin
          abort_pulses[c]++;
          last_abort_tag[c] = ctx_cmd[c].abort_tag;
        end
        if (ctx_cmd[c].reset) reset_pulses[c]++;
        if (ring_cfg[c].resume) resume_pulses[c]++;
        if (ring_cfg[c].reload) reload_pulses[c]++;
        if (ctx_cmd[c].push || ctx_cmd[c].abort_req || ctx_cmd[c].reset || ring_cfg[c].resume) begin
          commands++;
        end
        if (ctx_cmd[c].push) begin
          if (32'(stage_cfg.ctx) != c) fail($sformatf("stage_cfg.ctx %0d with a push of context %0d",
                                                      stage_cfg.ctx, c));
          last_stage = stage_cfg;
        end
      end
      if (commands > 1) fail("commands of two contexts in one cycle");
      for (int c = 0; c < NumContexts; c++) begin
        if (ctx_cmd[c].reset) discard_model[c] = 0;
        else if (tb_discard[c] && discard_model[c] < 32'hFFFF) discard_model[c]++;
      end
      if (discard_unknown && global_discard_model < 32'hFFFF) global_discard_model++;
      if (root_we) begin
        root_writes++;
        last_root_ctx = 32'(root_ctx);
        last_root_index = 32'(root_index);
        last_root_value = 32'(root_value);
      end
      if (domain_en[DOM_REGS]) bank_cycles++;
      if (domain_en[DOM_WEIGHT]) weight_cycles++;
    end
  end

  // Port outputs of the block change only at a rising clock edge
  realtime last_edge = 0;

  always @(posedge clk) last_edge = $realtime;

  always @(pready or prdata or pslverr or irq) begin
    if (rst_n && $realtime != last_edge) fail("APB or interrupt output changed between clock edges");
  end

  // --------------------------------------------------------------------------
  // APB4 host
  // --------------------------------------------------------------------------

  logic [31:0] last_rdata;
  logic last_err;
  time apb_end = -1;

  // Every transfer runs in one process. Stimulus changes at falling edges,
  // and a transfer that follows another directly starts its setup phase
  // without an idle cycle. Only a WDATA read may insert wait states.
  logic request_write;
  logic [14:0] request_addr;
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
        if (request_write || request_addr[11:0] != A_WDATA) fail("PREADY low in the access phase");
        if (last_waits == 2) fail("WDATA read with more than two wait states");
        last_waits++;
        @(negedge clk);
      end
      last_rdata = prdata;
      last_err   = pslverr;
      if ($test$plusargs("debug")) begin
        $display("[%0d] apb w%0d %h %h err %0d", cycle, request_write, request_addr,
                 request_write ? request_data : prdata, pslverr);
      end
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      apb_end = $time;
      ->request_done;
    end
  end

  task automatic apb(bit write, logic [14:0] addr, logic [31:0] data, logic [3:0] strb);
    request_write = write;
    request_addr  = addr;
    request_data  = data;
    request_strb  = strb;
    ->request_start;
    @(request_done);
  endtask

  task automatic wr(logic [14:0] addr, logic [31:0] data, bit expect_err = 0,
                    logic [3:0] strb = 4'hF);
    apb(1'b1, addr, data, strb);
    if (last_err != expect_err) begin
      fail($sformatf("write %h: PSLVERR %0d, expected %0d", addr, last_err, expect_err));
    end
  endtask

  task automatic rd(logic [14:0] addr, output logic [31:0] data, input bit expect_err = 0);
    apb(1'b0, addr, '0, '0);
    if (last_err != expect_err) begin
      fail($sformatf("read %h: PSLVERR %0d, expected %0d", addr, last_err, expect_err));
    end
    if (expect_err && last_rdata != '0) fail($sformatf("read %h: data on PSLVERR", addr));
    data = last_rdata;
  endtask

  task automatic check(logic [14:0] addr, logic [31:0] expected, logic [31:0] mask = '1);
    logic [31:0] data;
    rd(addr, data);
    if ((data & mask) != (expected & mask)) begin
      fail($sformatf("read %h = %h, expected %h", addr, data, expected));
    end
  endtask

  task automatic idle_cycles(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // An event input raised for exactly the access phase of the next transfer
  // to hook_addr, so that it meets the write in the same cycle
  typedef enum int unsigned {
    HOOK_DISCARD,
    HOOK_REPORT,
    HOOK_ABORT_MISS,
    HOOK_BUS_ERROR
  } hook_e;

  int unsigned hook_delay = 0;

  bit hook_armed;
  bit hook_fired;
  logic [14:0] hook_addr;
  hook_e hook_kind;
  int unsigned hook_ctx;

  task automatic apply_hook(logic value);
    case (hook_kind)
      HOOK_DISCARD:    tb_discard[hook_ctx] = value;
      HOOK_REPORT: begin
        tb_report_done[hook_ctx]   = value;
        tb_report_status[hook_ctx] = value ? ST_TIMEOUT : ST_OK;
      end
      HOOK_ABORT_MISS: tb_abort_miss[hook_ctx] = value;
      HOOK_BUS_ERROR:  tb_bus_error[hook_ctx] = value;
      default:         ;
    endcase
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (hook_armed && psel && !penable && paddr == hook_addr) begin
        hook_armed = 1'b0;
        @(negedge clk);
        repeat (hook_delay) @(negedge clk);
        apply_hook(1'b1);
        @(negedge clk);
        apply_hook(1'b0);
        hook_fired = 1'b1;
      end
    end
  end

  task automatic arm_hook(hook_e kind, int unsigned c, logic [14:0] addr);
    hook_kind  = kind;
    hook_ctx   = c;
    hook_addr  = addr;
    hook_fired = 1'b0;
    hook_armed = 1'b1;
  endtask

  // One-cycle event pulse between two falling edges
  task automatic pulse(hook_e kind, int unsigned c);
    hook_kind = kind;
    hook_ctx  = c;
    @(negedge clk);
    apply_hook(1'b1);
    @(negedge clk);
    apply_hook(1'b0);
  endtask

  task automatic drive_idle();
    for (int c = 0; c < NumContexts; c++) begin
      tb_reason[c] = '0;
      tb_count[c] = '0;
      tb_queue_full[c] = 1'b0;
      tb_open[c] = 1'b0;
      tb_resetting[c] = 1'b0;
      tb_lock[c] = '0;
      tb_discard[c] = 1'b0;
      tb_abort_miss[c] = 1'b0;
      tb_prod[c] = '0;
      tb_ring_full[c] = 1'b0;
      tb_halted[c] = 1'b0;
      tb_busy[c] = 1'b0;
      tb_bus_error[c] = 1'b0;
      tb_report_done[c] = 1'b0;
      tb_report_status[c] = ST_OK;
    end
    discard_unknown = 1'b0;
    idle = 1'b1;
    writer_busy = 1'b0;
  endtask

  task automatic reset_dut();
    drive_idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    hook_armed = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
  endtask

  // --------------------------------------------------------------------------
  // Reset values and map
  // --------------------------------------------------------------------------

  task automatic test_reset_values();
    $display("case reset_values");
    check(global_addr(A_ID), ExpectedId);
    check(global_addr(A_CAPS), ExpectedCaps);
    check(global_addr(A_CTRL), 32'h0);
    check(global_addr(A_STATUS), 32'h1);
    check(global_addr(A_IRQ_STATUS), 32'h0);
    check(global_addr(A_IRQ_ENABLE), 32'h0);
    check(global_addr(A_IRQ_SUMMARY), 32'h0);
    check(global_addr(A_DISCARDS), 32'h0);
    for (int c = 0; c < NumContexts; c++) begin
      check(global_addr(A_QUOTA + 12'(4 * c)), 32'(QuotaReset));
      if (32'(quota[c]) != QuotaReset) fail($sformatf("quota_o[%0d] after reset", c));
      check(ctx_addr(c, A_ID), ExpectedId);
      check(ctx_addr(c, A_CAPS), ExpectedCaps);
      check(ctx_addr(c, A_CTRL), 32'h0);
      check(ctx_addr(c, A_STATUS), 32'h1);
      check(ctx_addr(c, A_IRQ_STATUS), 32'h0);
      check(ctx_addr(c, A_PUSH_RESULT), 32'h0);
      check(ctx_addr(c, A_DISCARDS), 32'h0);
      check(ctx_addr(c, A_RING_SIZE), 32'h0);
      check(ctx_addr(c, A_WSTATUS), 32'h0);
      check(ctx_addr(c, A_WADDR), 32'h0);
      for (int w = 0; w < 4; w++) check(ctx_addr(c, A_WWRITTEN + 12'(4 * w)), 32'h0);
      if (ctx_enable[c] || ring_cfg[c].enable) fail("context enabled after reset");
    end
    if (irq) fail("interrupt after reset");
  endtask

  task automatic test_unmapped();
    logic [31:0] data;
    $display("case unmapped");
    // Pages above NUM_CONTEXTS
    for (int p = NumContexts + 1; p < 8; p++) begin
      rd({3'(p), A_ID}, data, 1'b1);
      rd({3'(p), A_STATUS}, data, 1'b1);
      wr({3'(p), A_CTRL}, 32'h1, 1'b1);
      wr({3'(p), A_WDATA}, 32'h1, 1'b1);
    end
    // Offsets that only the other page kind maps, unaligned and free offsets
    rd(global_addr(A_CMD), data, 1'b1);
    wr(global_addr(A_CMD), CmdPush, 1'b1);
    rd(global_addr(A_CFG), data, 1'b1);
    rd(global_addr(A_RING_SIZE), data, 1'b1);
    rd(global_addr(A_WDATA), data, 1'b1);
    wr(global_addr(A_WADDR), 32'h0, 1'b1);
    wr(global_addr(A_WCMD), 32'h1, 1'b1);
    rd(global_addr(A_WWRITTEN), data, 1'b1);
    wr(global_addr(A_ROOT), 32'd5, 1'b1);
    rd(global_addr(12'h03C), data, 1'b1);
    rd(global_addr(12'h0BC), data, 1'b1);
    rd(global_addr(12'hFFC), data, 1'b1);
    rd(global_addr(12'h009), data, 1'b1);
    rd(global_addr(12'h022), data, 1'b1);
    rd(global_addr(A_GATED + 12'(4 * NumDomains)), data, 1'b1);
    for (int c = NumContexts; c < 4; c++) begin
      rd(global_addr(A_QUOTA + 12'(4 * c)), data, 1'b1);
      wr(global_addr(A_QUOTA + 12'(4 * c)), 32'h0, 1'b1);
    end
    for (int c = 0; c < NumContexts; c++) begin
      rd(ctx_addr(c, A_GATED), data, 1'b1);
      rd(ctx_addr(c, 12'h038), data, 1'b1);
      rd(ctx_addr(c, 12'h054), data, 1'b1);
      rd(ctx_addr(c, 12'h0D0), data, 1'b1);
      rd(ctx_addr(c, 12'h200), data, 1'b1);
      rd(ctx_addr(c, 12'hFFC), data, 1'b1);
      rd(ctx_addr(c, 12'h011), data, 1'b1);
      wr(ctx_addr(c, 12'h0E0), 32'h1, 1'b1);
      // Read-only registers refuse writes
      wr(ctx_addr(c, A_ID), 32'h1, 1'b1);
      wr(ctx_addr(c, A_STATUS), 32'h1, 1'b1);
      wr(ctx_addr(c, A_PUSH_RESULT), 32'h1, 1'b1);
      wr(ctx_addr(c, A_RING_PROD), 32'h1, 1'b1);
      wr(ctx_addr(c, A_DISCARDS), 32'h1, 1'b1);
      wr(ctx_addr(c, A_WSTATUS), 32'h1, 1'b1);
      wr(ctx_addr(c, A_WWRITTEN), 32'h1, 1'b1);
      // Write-only registers read as zero
      check(ctx_addr(c, A_CMD), 32'h0);
      check(ctx_addr(c, A_WCMD), 32'h0);
      check(ctx_addr(c, A_ROOT), 32'h0);
    end
    wr(global_addr(A_STATUS), 32'h1, 1'b1);
    wr(global_addr(A_IRQ_SUMMARY), 32'h1, 1'b1);
    wr(global_addr(A_DISCARDS), 32'h1, 1'b1);
    wr(global_addr(A_GATED), 32'h1, 1'b1);
    wr(global_addr(A_CAPS), 32'h1, 1'b1);
    for (int c = 0; c < NumContexts; c++) begin
      if (push_pulses[c] != 0 || root_writes != 0) fail("refused transfer had an effect");
    end
  endtask

  // --------------------------------------------------------------------------
  // Page words
  // --------------------------------------------------------------------------

  // Every page holds its own values, read back to back in random page order
  // with ID and CAPS of any page in between, so a word that leaks from a page
  // that is not read corrupts the read data
  localparam int unsigned PageWords = 5;
  localparam logic [11:0] PageWordOffset[PageWords] = '{
      A_DESC0,
      A_DESC1,
      A_DESC2,
      A_DESC3,
      A_TIMEOUT
  };
  localparam logic [31:0] PageWordMask[PageWords] = '{
      32'hFFFF_FFFF,
      32'h7FFF_FFFF,
      32'h00FF_FFFF,
      32'h7FFF_7FFF,
      32'((1 << TimeoutW) - 1)
  };

  task automatic test_page_words();
    logic [31:0] model[NumContexts][PageWords];
    $display("case page_words");
    for (int c = 0; c < NumContexts; c++) begin
      for (int w = 0; w < PageWords; w++) begin
        logic [31:0] value = $urandom;
        wr(ctx_addr(c, PageWordOffset[w]), value);
        model[c][w] = value & PageWordMask[w];
      end
    end
    for (int n = 0; n < 400; n++) begin
      int unsigned c = $urandom_range(NumContexts - 1);
      int unsigned w = $urandom_range(PageWords - 1);
      int unsigned page = $urandom_range(NumContexts);
      check(ctx_addr(c, PageWordOffset[w]), model[c][w]);
      unique case ($urandom_range(3))
        0: check({3'(page), A_ID}, ExpectedId);
        1: check({3'(page), A_CAPS}, ExpectedCaps);
        default: ;
      endcase
    end
  endtask

  // --------------------------------------------------------------------------
  // Quotas
  // --------------------------------------------------------------------------

  int unsigned quota_model[NumContexts];

  task automatic quota_write(int unsigned c, logic [31:0] value, logic [3:0] strb = 4'hF);
    int unsigned sum;
    logic [31:0] merged;
    merged = 32'(quota_model[c]);
    for (int b = 0; b < 4; b++) if (strb[b]) merged[8*b+:8] = value[8*b+:8];
    sum = 32'(merged[4:0]);
    for (int k = 0; k < NumContexts; k++) if (k != c) sum += quota_model[k];
    wr(global_addr(A_QUOTA + 12'(4 * c)), value, sum > 16, strb);
    if (sum <= 16) quota_model[c] = 32'(merged[4:0]);
    for (int k = 0; k < NumContexts; k++) begin
      check(global_addr(A_QUOTA + 12'(4 * k)), 32'(quota_model[k]));
      if (32'(quota[k]) != quota_model[k]) fail($sformatf("quota_o[%0d] = %0d, expected %0d", k,
                                                          quota[k], quota_model[k]));
    end
  endtask

  task automatic test_quota();
    $display("case quota");
    for (int c = 0; c < NumContexts; c++) quota_model[c] = QuotaReset;
    // The reset quotas add up to 16, so any raise is refused
    for (int c = 0; c < NumContexts; c++) quota_write(c, 32'(QuotaReset + 1));
    quota_write(0, 32'd17);
    quota_write(0, 32'd31);
    // Lower one and raise another into the room
    quota_write(0, 32'd1);
    if (NumContexts > 1) begin
      quota_write(1, 32'(QuotaReset + 16 / NumContexts - 1));
      quota_write(1, 32'(QuotaReset + 16 / NumContexts));
      quota_write(0, 32'd2);
      quota_write(0, 32'd0);
      quota_write(NumContexts - 1, 32'(quota_model[NumContexts - 1] + 1));
    end else begin
      quota_write(0, 32'd16);
    end
    // Bits above the field are reserved, and strobes apply per byte
    quota_write(0, 32'hFFFF_FF00, 4'hE);
    quota_write(0, 32'h0000_0021, 4'h1);
    quota_write(0, 32'h0000_0000, 4'h1);
    // A quota below the count of its context is accepted
    tb_count[0] = 5'd3;
    tb_queue_full[0] = 1'b1;
    quota_write(0, 32'd1);
    check(ctx_addr(0, A_STATUS), 32'h38, 32'h1F9);
    tb_count[0] = '0;
    tb_queue_full[0] = 1'b0;
    // Back to the reset shares
    for (int c = 0; c < NumContexts; c++) quota_write(c, 32'd0);
    for (int c = 0; c < NumContexts; c++) quota_write(c, 32'(QuotaReset));
  endtask

  // --------------------------------------------------------------------------
  // Status words
  // --------------------------------------------------------------------------

  task automatic test_status();
    int unsigned total;
    $display("case status");
    total = 0;
    for (int c = 0; c < NumContexts; c++) begin
      tb_count[c] = QuotaW'(c + 1);
      total += c + 1;
    end
    idle = 1'b0;
    writer_busy = 1'b1;
    check(global_addr(A_STATUS), (1 << 9) | (total << 4));
    idle = 1'b1;
    writer_busy = 1'b0;
    check(global_addr(A_STATUS), (total << 4) | 1);
    for (int c = 0; c < NumContexts; c++) check(ctx_addr(c, A_STATUS), 32'((c + 1) << 4));
    for (int c = 0; c < NumContexts; c++) tb_count[c] = '0;
    for (int c = 0; c < NumContexts; c++) begin
      check(ctx_addr(c, A_STATUS), 32'h1);
      tb_open[c] = 1'b1;
      check(ctx_addr(c, A_STATUS), 32'h0);
      tb_open[c] = 1'b0;
      tb_ring_full[c] = 1'b1;
      tb_halted[c] = 1'b1;
      tb_busy[c] = 1'b1;
      tb_queue_full[c] = 1'b1;
      check(ctx_addr(c, A_STATUS), 32'h20F);
      tb_resetting[c] = 1'b1;
      check(ctx_addr(c, A_STATUS), 32'h60E);
      tb_ring_full[c] = 1'b0;
      tb_halted[c] = 1'b0;
      tb_busy[c] = 1'b0;
      tb_queue_full[c] = 1'b0;
      tb_resetting[c] = 1'b0;
      // The other pages see nothing of it
      for (int k = 0; k < NumContexts; k++) check(ctx_addr(k, A_STATUS), 32'h1);
    end
    check(global_addr(A_STATUS), 32'h1);
    // The ring full rises above set their interrupt bits
    for (int c = 0; c < NumContexts; c++) begin
      check(ctx_addr(c, A_IRQ_STATUS), 32'(1 << IrqRingFull));
      wr(ctx_addr(c, A_IRQ_STATUS), 32'hFF);
    end
  endtask

  // --------------------------------------------------------------------------
  // Staging registers, push and roots
  // --------------------------------------------------------------------------

  logic [31:0] desc_model[NumContexts][4];

  task automatic write_stage(int unsigned c);
    desc_model[c][0] = $urandom;
    desc_model[c][1] = $urandom & 32'h7FFF_FFFF;
    desc_model[c][2] = $urandom & 32'h00FF_FFFF;
    desc_model[c][3] = $urandom & 32'h7FFF_7FFF;
    for (int w = 0; w < 4; w++) wr(ctx_addr(c, A_DESC0 + 12'(4 * w)), desc_model[c][w] | ~32'(
                                   w == 0 ? 32'hFFFF_FFFF : w == 1 ? 32'h7FFF_FFFF :
                                   w == 2 ? 32'h00FF_FFFF : 32'h7FFF_7FFF));
    // Reserved CFG bits are written as ones and read back as zero
    wr(ctx_addr(c, A_CFG), 32'hFFFF_FFFE | 32'(c[0]));
    wr(ctx_addr(c, A_TIMEOUT), 32'h000F_0000 | 32'(c * 77 + 5));
  endtask

  task automatic check_stage(int unsigned c);
    occ_cfg_t s = last_stage;
    if (s.tag != desc_model[c][0][7:0] || s.lra != lra_e'(desc_model[c][0][8]) ||
        s.kbar != desc_model[c][0][13:9] || s.streams_log2 != desc_model[c][0][16:14] ||
        s.symbols != desc_model[c][0][20:17] || s.ncoh != desc_model[c][0][24:21] ||
        s.groups != desc_model[c][0][28:25] || s.cov_src != cov_src_e'(desc_model[c][0][29]) ||
        s.cs_set != cs_set_e'(desc_model[c][0][31:30]) || s.roots != desc_model[c][1][6:0] ||
        s.ncs != desc_model[c][1][16:7] || s.shifts != desc_model[c][1][23:17] ||
        s.preambles != desc_model[c][1][30:24] || s.threshold != desc_model[c][2][15:0] ||
        s.window != desc_model[c][2][19:16] || s.ports_log2 != desc_model[c][2][22:20] ||
        s.wset != desc_model[c][2][23] || s.load != desc_model[c][3][14:0] ||
        s.retry_load != desc_model[c][3][30:16] || s.irc_bypass != c[0] ||
        s.timeout != TimeoutW'(32'h000F_0000 | 32'(c * 77 + 5)) || 32'(s.ctx) != c) begin
      fail($sformatf("staging sample of context %0d differs", c));
    end
  endtask

  task automatic test_push_and_roots();
    int unsigned pushes;
    $display("case push_and_roots");
    for (int c = 0; c < NumContexts; c++) write_stage(c);
    for (int c = 0; c < NumContexts; c++) begin
      for (int w = 0; w < 4; w++) check(ctx_addr(c, A_DESC0 + 12'(4 * w)), desc_model[c][w]);
    end
    // Pushes of every page, each answered with its own reason
    for (int c = NumContexts - 1; c >= 0; c--) begin
      pushes = push_pulses[c];
      tb_reason[c] = 4'(c + 1);
      wr(ctx_addr(c, A_CMD), CmdPush);
      idle_cycles(1);
      if (push_pulses[c] != pushes + 1) fail("push not forwarded");
      check_stage(c);
      check(ctx_addr(c, A_PUSH_RESULT), {16'd0, desc_model[c][0][7:0], 4'(c + 1), 4'd0});
      check(ctx_addr(c, A_IRQ_STATUS), 32'h2);
      wr(ctx_addr(c, A_IRQ_STATUS), 32'hFF);
      tb_reason[c] = 4'd0;
      wr(ctx_addr(c, A_CMD), CmdPush);
      idle_cycles(1);
      check(ctx_addr(c, A_PUSH_RESULT), {16'd0, desc_model[c][0][7:0], 8'd1});
      check(ctx_addr(c, A_IRQ_STATUS), 32'h0);
    end
    // A push result read right after the push still shows the previous one
    tb_reason[0] = 4'd9;
    wr(ctx_addr(0, A_CMD), CmdPush);
    check(ctx_addr(0, A_PUSH_RESULT), {16'd0, desc_model[0][0][7:0], 8'd1});
    check(ctx_addr(0, A_PUSH_RESULT), {16'd0, desc_model[0][0][7:0], 4'd9, 4'd0});
    tb_reason[0] = 4'd0;
    wr(ctx_addr(0, A_IRQ_STATUS), 32'hFF);
    // Root writes name their page
    for (int c = 0; c < NumContexts; c++) begin
      int unsigned writes = root_writes;
      wr(ctx_addr(c, A_ROOT + 12'(4 * (7 + c))), 32'(100 + c));
      idle_cycles(1);
      if (root_writes != writes + 1 || last_root_ctx != c || last_root_index != 7 + c ||
          last_root_value != 100 + c) fail($sformatf("root write of context %0d", c));
      wr(ctx_addr(c, A_ROOT), 32'd0, 1'b1);
      wr(ctx_addr(c, A_ROOT), 32'd839, 1'b1);
      wr(ctx_addr(c, A_ROOT + 12'd252), 32'd838);
      idle_cycles(1);
      if (root_writes != writes + 2 || last_root_index != 63 || last_root_value != 838) begin
        fail("root write 63");
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Commands with several bits
  // --------------------------------------------------------------------------

  task automatic expect_pulses(int unsigned c, int unsigned push, int unsigned abort,
                               int unsigned reset, int unsigned resume, string what);
    idle_cycles(1);
    if (push_pulses[c] != push || abort_pulses[c] != abort || reset_pulses[c] != reset ||
        resume_pulses[c] != resume) begin
      fail($sformatf("%s: pulses push %0d abort %0d reset %0d resume %0d, expected %0d %0d %0d %0d",
                     what, push_pulses[c], abort_pulses[c], reset_pulses[c], resume_pulses[c], push,
                     abort, reset, resume));
    end
  endtask

  task automatic test_commands();
    int unsigned c;
    int unsigned p, a, r, m;
    $display("case commands");
    c = NumContexts - 1;
    tb_halted[c] = 1'b1;
    wr(ctx_addr(c, A_RING_SIZE), 32'd100);
    ring_size_model[c] = 100;
    wr(ctx_addr(c, A_RING_BASE_LO), 32'h1000);
    p = push_pulses[c];
    a = abort_pulses[c];
    r = reset_pulses[c];
    m = resume_pulses[c];
    // Abort with its tag, and abort together with push
    wr(ctx_addr(c, A_CMD), CmdAbort | 32'hA500);
    expect_pulses(c, p, a + 1, r, m, "abort");
    if (last_abort_tag[c] != 8'hA5) fail("abort tag");
    wr(ctx_addr(c, A_CMD), CmdAbort | CmdPush | 32'h3C00);
    expect_pulses(c, p + 1, a + 2, r, m, "push and abort");
    if (last_abort_tag[c] != 8'h3C) fail("abort tag with push");
    wr(ctx_addr(c, A_CMD), CmdResume);
    expect_pulses(c, p + 1, a + 2, r, m + 1, "resume");
    // The reset is taken, the push goes on to be refused, abort and resume
    // are dropped without status
    tb_reason[c] = 4'd2;
    wr(ctx_addr(c, A_CMD), CmdReset | CmdPush | CmdAbort | CmdResume | 32'h1100);
    tb_resetting[c] = 1'b1;
    expect_pulses(c, p + 2, a + 2, r + 1, m + 1, "reset with every bit");
    check(ctx_addr(c, A_PUSH_RESULT), {16'd0, desc_model[c][0][7:0], 4'd2, 4'd0});
    check(ctx_addr(c, A_IRQ_STATUS), 32'h2);
    // While resetting: push forwarded, abort and resume ignored
    wr(ctx_addr(c, A_CMD), CmdAbort);
    wr(ctx_addr(c, A_CMD), CmdResume);
    wr(ctx_addr(c, A_CMD), CmdPush);
    expect_pulses(c, p + 3, a + 2, r + 1, m + 1, "while resetting");
    check(ctx_addr(c, A_IRQ_STATUS), 32'h2);
    tb_resetting[c] = 1'b0;
    tb_reason[c] = 4'd0;
    wr(ctx_addr(c, A_CMD), CmdAbort | CmdResume);
    expect_pulses(c, p + 3, a + 3, r + 1, m + 2, "after resetting");
    // Other contexts never see these commands
    for (int k = 0; k < NumContexts; k++) begin
      if (k != c && (abort_pulses[k] != 0 || reset_pulses[k] != 0 || resume_pulses[k] != 0)) begin
        fail("command reached another context");
      end
    end
    // Strobes: a CMD write without byte 0 does nothing
    wr(ctx_addr(c, A_CMD), CmdReset | CmdPush, 1'b0, 4'hE);
    expect_pulses(c, p + 3, a + 3, r + 1, m + 2, "no strobe");
    tb_halted[c] = 1'b0;
    wr(ctx_addr(c, A_IRQ_STATUS), 32'hFF);
  endtask

  // RESETTING reads as 1 in the first cycle after the access phase, before
  // the queue side shows it
  task automatic test_resetting_read();
    int unsigned c;
    $display("case resetting_read");
    c = 0;
    apb(1'b1, ctx_addr(c, A_CMD), CmdReset, 4'hF);
    apb(1'b0, ctx_addr(c, A_STATUS), '0, '0);
    if (last_rdata[10] != 1'b1 || last_rdata[0] != 1'b0) begin
      fail($sformatf("STATUS right after RESET = %h", last_rdata));
    end
    check(ctx_addr(c, A_STATUS), 32'h1);
  endtask

  // --------------------------------------------------------------------------
  // Interrupt status, enable and summary
  // --------------------------------------------------------------------------

  logic [7:0] irq_model[NumContexts];
  logic [7:0] irq_enable_model[NumContexts];
  logic global_irq_model;
  logic global_enable_model;

  function automatic logic [31:0] summary_model();
    logic [31:0] s = '0;
    for (int c = 0; c < NumContexts; c++) s[c] = (irq_model[c] & irq_enable_model[c]) != 0;
    s[8] = global_irq_model && global_enable_model;
    return s;
  endfunction

  task automatic check_irq();
    for (int c = 0; c < NumContexts; c++) check(ctx_addr(c, A_IRQ_STATUS), 32'(irq_model[c]));
    check(global_addr(A_IRQ_STATUS), 32'(global_irq_model) << 3);
    check(global_addr(A_IRQ_SUMMARY), summary_model());
    idle_cycles(1);
    if (irq != (summary_model() != 0)) fail($sformatf("irq_o %0d, summary %h", irq, summary_model()));
  endtask

  task automatic test_irq();
    $display("case irq");
    for (int c = 0; c < NumContexts; c++) begin
      irq_model[c] = '0;
      irq_enable_model[c] = '0;
    end
    global_irq_model = 1'b0;
    global_enable_model = 1'b0;
    check_irq();
    // Events of each page set its own bits
    for (int c = 0; c < NumContexts; c++) begin
      pulse(HOOK_DISCARD, c);
      irq_model[c][IrqDiscard] = 1'b1;
      if (c % 2 == 1) begin
        pulse(HOOK_REPORT, c);
        irq_model[c][IrqReport] = 1'b1;
        irq_model[c][IrqOccError] = 1'b1;
      end
      if (c == 2) begin
        pulse(HOOK_ABORT_MISS, c);
        irq_model[c][IrqAbortMiss] = 1'b1;
      end
    end
    discard_unknown = 1'b1;
    idle_cycles(1);
    discard_unknown = 1'b0;
    global_irq_model = 1'b1;
    check_irq();
    // Enables one page at a time
    for (int c = 0; c < NumContexts; c++) begin
      irq_enable_model[c] = 8'(1 << IrqReport);
      wr(ctx_addr(c, A_IRQ_ENABLE), 32'(irq_enable_model[c]));
      check(ctx_addr(c, A_IRQ_ENABLE), 32'(irq_enable_model[c]));
      check_irq();
    end
    global_enable_model = 1'b1;
    wr(global_addr(A_IRQ_ENABLE), 32'hFFFF_FFFF);
    check(global_addr(A_IRQ_ENABLE), 32'h8);
    check_irq();
    // Clearing drops the summary bit of that page only
    for (int c = 0; c < NumContexts; c++) begin
      wr(ctx_addr(c, A_IRQ_STATUS), 32'(1 << IrqReport));
      irq_model[c][IrqReport] = 1'b0;
      check_irq();
    end
    wr(global_addr(A_IRQ_STATUS), 32'h8);
    global_irq_model = 1'b0;
    check_irq();
    // A write-one-to-clear that meets a new event keeps the bit, per page
    for (int c = 0; c < NumContexts; c++) begin
      irq_enable_model[c] = 8'(1 << IrqDiscard);
      wr(ctx_addr(c, A_IRQ_ENABLE), 32'(irq_enable_model[c]));
      arm_hook(HOOK_DISCARD, c, ctx_addr(c, A_IRQ_STATUS));
      wr(ctx_addr(c, A_IRQ_STATUS), 32'hFF);
      if (!hook_fired) fail("event hook did not fire");
      irq_model[c] = 8'(1 << IrqDiscard);
      check_irq();
      // The same event on another page does not save this one's bit
      if (NumContexts > 1) begin
        arm_hook(HOOK_DISCARD, (c + 1) % NumContexts, ctx_addr(c, A_IRQ_STATUS));
        wr(ctx_addr(c, A_IRQ_STATUS), 32'hFF);
        irq_model[c] = '0;
        irq_model[(c+1)%NumContexts][IrqDiscard] = 1'b1;
        check_irq();
      end
    end
    // The same race on the global page
    discard_unknown = 1'b1;
    idle_cycles(1);
    discard_unknown = 1'b0;
    global_irq_model = 1'b1;
    check_irq();
    fork
      wr(global_addr(A_IRQ_STATUS), 32'h8);
      begin
        @(posedge clk iff (psel && !penable));
        @(negedge clk);
        discard_unknown = 1'b1;
        @(negedge clk);
        discard_unknown = 1'b0;
      end
    join
    check_irq();
    wr(global_addr(A_IRQ_STATUS), 32'h8);
    global_irq_model = 1'b0;
    for (int c = 0; c < NumContexts; c++) begin
      wr(ctx_addr(c, A_IRQ_STATUS), 32'hFF);
      irq_model[c] = '0;
    end
    check_irq();
    // Ring full sets its bit once per rise
    tb_ring_full[0] = 1'b1;
    idle_cycles(3);
    check(ctx_addr(0, A_IRQ_STATUS), 32'(1 << IrqRingFull));
    wr(ctx_addr(0, A_IRQ_STATUS), 32'hFF);
    idle_cycles(3);
    check(ctx_addr(0, A_IRQ_STATUS), 32'h0);
    tb_ring_full[0] = 1'b0;
    for (int c = 0; c < NumContexts; c++) begin
      irq_enable_model[c] = '0;
      wr(ctx_addr(c, A_IRQ_ENABLE), 32'h0);
    end
    global_enable_model = 1'b0;
    wr(global_addr(A_IRQ_ENABLE), 32'h0);
    check_irq();
  endtask

  // --------------------------------------------------------------------------
  // Discard counters
  // --------------------------------------------------------------------------

  task automatic test_discards();
    $display("case discards");
    for (int c = 0; c < NumContexts; c++) begin
      for (int n = 0; n < c + 2; n++) pulse(HOOK_DISCARD, c);
    end
    for (int n = 0; n < 3; n++) begin
      discard_unknown = 1'b1;
      idle_cycles(1);
      discard_unknown = 1'b0;
      idle_cycles(1);
    end
    for (int c = 0; c < NumContexts; c++) check(ctx_addr(c, A_DISCARDS), discard_model[c]);
    check(global_addr(A_DISCARDS), global_discard_model);
    // Saturation at 16 bits
    @(negedge clk);
    tb_discard[0] = 1'b1;
    discard_unknown = 1'b1;
    repeat (65540) @(negedge clk);
    tb_discard[0] = 1'b0;
    discard_unknown = 1'b0;
    check(ctx_addr(0, A_DISCARDS), 32'hFFFF);
    check(global_addr(A_DISCARDS), 32'hFFFF);
    if (NumContexts > 1) check(ctx_addr(1, A_DISCARDS), discard_model[1]);
    for (int c = 0; c < NumContexts; c++) wr(ctx_addr(c, A_IRQ_STATUS), 32'hFF);
    wr(global_addr(A_IRQ_STATUS), 32'h8);
  endtask

  // --------------------------------------------------------------------------
  // Report rings
  // --------------------------------------------------------------------------

  task automatic test_rings();
    int unsigned reloads;
    $display("case rings");
    for (int c = 0; c < NumContexts; c++) begin
      // Enable refused below the minimum size
      if (ring_size_model[c] < 66) begin
        wr(ctx_addr(c, A_CTRL), 32'h2);
        check(ctx_addr(c, A_CTRL), 32'h0);
        check(ctx_addr(c, A_IRQ_STATUS), 32'(1 << IrqRingCfg));
        wr(ctx_addr(c, A_IRQ_STATUS), 32'hFF);
      end
      // A size write below 66 is refused without PSLVERR
      wr(ctx_addr(c, A_RING_SIZE), 32'd65);
      check(ctx_addr(c, A_RING_SIZE), 32'(ring_size_model[c]));
      check(ctx_addr(c, A_IRQ_STATUS), 32'(1 << IrqRingCfg));
      wr(ctx_addr(c, A_IRQ_STATUS), 32'hFF);
      wr(ctx_addr(c, A_RING_SIZE), 32'd0, 1'b0, 4'h1);
      check(ctx_addr(c, A_RING_SIZE), 32'(ring_size_model[c]));
      wr(ctx_addr(c, A_IRQ_STATUS), 32'hFF);
      wr(ctx_addr(c, A_RING_SIZE), 32'(66 + c));
      wr(ctx_addr(c, A_RING_BASE_LO), 32'h0001_0000 * (c + 1) | 32'hF);
      wr(ctx_addr(c, A_RING_BASE_HI), 32'(c));
      wr(ctx_addr(c, A_RING_CONS), 32'(c + 3));
      check(ctx_addr(c, A_RING_BASE_LO), 32'h0001_0000 * (c + 1));
      reloads = reload_pulses[c];
      wr(ctx_addr(c, A_CTRL), 32'h3);
      check(ctx_addr(c, A_CTRL), 32'h3);
      if (reload_pulses[c] != reloads + 1) fail("ring enable did not reload");
    end
    for (int c = 0; c < NumContexts; c++) begin
      if (!ring_cfg[c].enable || 32'(ring_cfg[c].size) != 66 + c || 32'(ring_cfg[c].cons) != c + 3 ||
          ring_base[c] != {8'(c), 32'h0001_0000 * (c + 1)} || !ctx_enable[c]) begin
        fail($sformatf("ring outputs of context %0d", c));
      end
      // Ring registers are locked while enabled and not halted
      wr(ctx_addr(c, A_RING_SIZE), 32'd100, 1'b1);
      wr(ctx_addr(c, A_RING_BASE_LO), 32'h0, 1'b1);
      wr(ctx_addr(c, A_RING_BASE_HI), 32'h0, 1'b1);
      wr(ctx_addr(c, A_RING_CONS), 32'd1);
    end
    // A disabled ring is writable while the others stay locked
    if (NumContexts > 1) begin
      wr(ctx_addr(NumContexts - 1, A_CTRL), 32'h1);
      wr(ctx_addr(NumContexts - 1, A_RING_SIZE), 32'd90);
      check(ctx_addr(NumContexts - 1, A_RING_SIZE), 32'd90);
      wr(ctx_addr(0, A_RING_SIZE), 32'd90, 1'b1);
      wr(ctx_addr(NumContexts - 1, A_CTRL), 32'h3);
    end
    // Halted: writable, and a rewrite reloads
    tb_halted[0] = 1'b1;
    reloads = reload_pulses[0];
    wr(ctx_addr(0, A_RING_SIZE), 32'd200);
    idle_cycles(1);
    if (reload_pulses[0] != reloads + 1) fail("rewrite while halted did not reload");
    // A resume of a ring that would cross the top is refused
    wr(ctx_addr(0, A_RING_BASE_HI), 32'hFF);
    wr(ctx_addr(0, A_RING_BASE_LO), 32'hFFFF_FF00);
    idle_cycles(2);
    wr(ctx_addr(0, A_CMD), CmdResume);
    check(ctx_addr(0, A_IRQ_STATUS), 32'(1 << IrqRingCfg));
    wr(ctx_addr(0, A_RING_BASE_HI), 32'h0);
    idle_cycles(2);
    wr(ctx_addr(0, A_IRQ_STATUS), 32'hFF);
    tb_halted[0] = 1'b0;
    // Clearing the enable waits for the writer of that context only
    tb_busy[0] = 1'b1;
    wr(ctx_addr(0, A_CTRL), 32'h1);
    check(ctx_addr(0, A_CTRL), 32'h3);
    if (NumContexts > 1) begin
      wr(ctx_addr(1, A_CTRL), 32'h1);
      check(ctx_addr(1, A_CTRL), 32'h1);
    end
    tb_busy[0] = 1'b0;
    wr(ctx_addr(0, A_CTRL), 32'h1);
    check(ctx_addr(0, A_CTRL), 32'h1);
    // The producer index reads as zero in the cycle of its clear
    tb_prod[0] = 20'd7;
    check(ctx_addr(0, A_RING_PROD), 32'd7);
    for (int c = 0; c < NumContexts; c++) begin
      wr(ctx_addr(c, A_CTRL), 32'h0);
      check(ctx_addr(c, A_IRQ_STATUS), 32'h0);
    end
    tb_prod[0] = '0;
  endtask

  // --------------------------------------------------------------------------
  // Global control and gated counters
  // --------------------------------------------------------------------------

  task automatic test_global();
    logic [31:0] data;
    int unsigned bank_before;
    $display("case global");
    wr(global_addr(A_CTRL), 32'hFFFF_FFFF);
    check(global_addr(A_CTRL), 32'h1);
    if (!enable) fail("enable_o");
    for (int c = 0; c < NumContexts; c++) begin
      check(ctx_addr(c, A_CTRL), 32'h0);
      wr(ctx_addr(c, A_CTRL), 32'h1);
      if (!ctx_enable[c]) fail("ctx_enable_o");
    end
    wr(global_addr(A_CTRL), 32'h0);
    if (enable) fail("enable_o cleared");
    for (int c = 0; c < NumContexts; c++) check(ctx_addr(c, A_CTRL), 32'h1);
    // Gated counters count the cycles each domain was off. The bank runs only
    // for writes, so a read-only stretch leaves it off.
    bank_before = bank_cycles;
    for (int n = 0; n < 8; n++) begin
      rd(global_addr(A_GATED + 12'(4 * DOM_REGS)), data);
      rd(ctx_addr(0, A_STATUS), data);
    end
    idle_cycles(10);
    if (bank_cycles != bank_before) fail("bank clocked without a write");
    rd(global_addr(A_GATED + 12'(4 * DOM_INGRESS)), data);
    if (data < 100) fail("GATED of an idle domain");
    rd(global_addr(A_GATED + 12'(4 * (NumDomains - 1))), data);
  endtask

  // --------------------------------------------------------------------------
  // Weight window per context
  // --------------------------------------------------------------------------

  logic [31:0] weight_model[NumContexts][WeightSets][MaxPorts][NumStreams];
  logic [WeightSets-1:0][MaxPorts-1:0] written_model[NumContexts];
  logic [WeightSets-1:0] ready_model[NumContexts];
  int unsigned waddr_model[NumContexts];
  logic [31:0] staging_model[NumContexts][NumStreams];

  function automatic int unsigned waddr_word(int unsigned set, int unsigned port,
                                             int unsigned beam);
    return (set << 10) | (port << 4) | beam;
  endfunction

  task automatic waddr_write(int unsigned c, int unsigned set, int unsigned port,
                             int unsigned beam);
    wr(ctx_addr(c, A_WADDR), 32'(waddr_word(set, port, beam)));
    waddr_model[c] = waddr_word(set, port, beam);
  endtask

  function automatic int unsigned next_waddr(int unsigned w);
    int unsigned set = (w >> 10) & 1;
    int unsigned port = (w >> 4) & 63;
    int unsigned beam = w & 15;
    int unsigned linear = (set * 64 + port) * NumStreams + beam + 1;
    linear = linear % (2 * 64 * NumStreams);
    return waddr_word(linear / (64 * NumStreams), (linear / NumStreams) % 64, linear % NumStreams);
  endfunction

  // A WDATA write of context c, expected to be refused while its set is locked
  task automatic weight_write(int unsigned c, logic [31:0] data, bit locked);
    int unsigned set = (waddr_model[c] >> 10) & 1;
    int unsigned port = (waddr_model[c] >> 4) & 63;
    int unsigned beam = waddr_model[c] & 15;
    wr(ctx_addr(c, A_WDATA), data, locked);
    if (locked) return;
    staging_model[c][beam] = data;
    ready_model[c][set] = 1'b0;
    if (beam == NumStreams - 1) begin
      for (int b = 0; b < NumStreams; b++) weight_model[c][set][port][b] = staging_model[c][b];
      written_model[c][set][port] = 1'b1;
      for (int b = 0; b < NumStreams; b++) staging_model[c][b] = '0;
    end
    waddr_model[c] = next_waddr(waddr_model[c]);
  endtask

  task automatic check_weight_regs(int unsigned c);
    check(ctx_addr(c, A_WADDR), 32'(waddr_model[c]));
    for (int w = 0; w < 4; w++) begin
      check(ctx_addr(c, A_WWRITTEN + 12'(4 * w)), written_model[c][w/2][32*(w%2)+:32]);
    end
    check(ctx_addr(c, A_WSTATUS), 32'(ready_model[c]), 32'h3);
  endtask

  task automatic check_weight_read(int unsigned c, int unsigned set, int unsigned port,
                                   int unsigned beam);
    logic [31:0] expected;
    waddr_write(c, set, port, beam);
    expected = written_model[c][set][port] ? weight_model[c][set][port][beam] : '0;
    check(ctx_addr(c, A_WDATA), expected);
    waddr_model[c] = next_waddr(waddr_model[c]);
  endtask

  task automatic test_weights();
    int unsigned other;
    $display("case weights");
    for (int c = 0; c < NumContexts; c++) begin
      written_model[c] = '0;
      ready_model[c] = '0;
      waddr_model[c] = 0;
      for (int b = 0; b < NumStreams; b++) staging_model[c][b] = '0;
    end
    // Interleaved ports of every context: half a port in each, then the rest
    for (int c = 0; c < NumContexts; c++) waddr_write(c, c % 2, 5 + c, 0);
    for (int c = 0; c < NumContexts; c++) begin
      for (int b = 0; b < NumStreams / 2; b++) weight_write(c, {16'(c), 8'(b), 8'h5A}, 1'b0);
    end
    for (int c = 0; c < NumContexts; c++) check_weight_regs(c);
    for (int c = NumContexts - 1; c >= 0; c--) begin
      for (int b = NumStreams / 2; b < NumStreams; b++) weight_write(c, {16'(c), 8'(b), 8'hA5}, 1'b0);
    end
    for (int c = 0; c < NumContexts; c++) begin
      check_weight_regs(c);
      check_weight_read(c, c % 2, 5 + c, 0);
      check_weight_read(c, c % 2, 5 + c, NumStreams - 1);
      // The same port of another context is unwritten and reads as zero
      other = (c + 1) % NumContexts;
      if (other != c) check_weight_read(other, c % 2, 5 + c, 3);
    end
    // Ready bits per context and set
    for (int c = 0; c < NumContexts; c++) begin
      wr(ctx_addr(c, A_WCMD), 32'(1 << (c % 2)));
      ready_model[c][c%2] = 1'b1;
    end
    for (int c = 0; c < NumContexts; c++) check_weight_regs(c);
    // A write to set 0 of context 0 clears only that ready bit
    wr(ctx_addr(0, A_WCMD), 32'h3);
    ready_model[0] = 2'b11;
    waddr_write(0, 0, 9, 0);
    weight_write(0, 32'h1234_5678, 1'b0);
    for (int c = 0; c < NumContexts; c++) check_weight_regs(c);
    // The address wraps from the last beam of port 63 of set 1 to zero
    waddr_write(0, 1, 63, NumStreams - 1);
    weight_write(0, 32'h0BAD_F00D, 1'b0);
    check_weight_regs(0);
    if (waddr_model[0] != 0) fail("weight address model did not wrap");
    // Beam bits above the build are reserved
    wr(ctx_addr(0, A_WADDR), 32'h0000_000F);
    check(ctx_addr(0, A_WADDR), 32'(NumStreams - 1) & 32'hF);
    waddr_model[0] = (NumStreams - 1) & 15;
  endtask

  // Locks per context and set, from the queue side and from a push
  task automatic test_locks();
    int unsigned c;
    int unsigned other;
    $display("case locks");
    for (c = 0; c < NumContexts; c++) begin
      other = (c + 1) % NumContexts;
      // A lock from the queue side refuses writes to that set of that
      // context only, and changes nothing
      tb_lock[c] = 2'b10;
      check(ctx_addr(c, A_WSTATUS), 32'h8, 32'hC);
      waddr_write(c, 1, 2, 0);
      weight_write(c, 32'hDEAD_0001, 1'b1);
      check_weight_regs(c);
      waddr_write(c, 0, 2, 0);
      weight_write(c, 32'hDEAD_0002, 1'b0);
      if (other != c) begin
        check(ctx_addr(other, A_WSTATUS), 32'h0, 32'hC);
        waddr_write(other, 1, 2, 0);
        weight_write(other, 32'hDEAD_0003, 1'b0);
      end
      // Reads, WADDR and WCMD are never refused
      check_weight_read(c, 1, 2, 0);
      wr(ctx_addr(c, A_WCMD), 32'h2);
      ready_model[c][1] = 1'b1;
      check_weight_regs(c);
      tb_lock[c] = 2'b00;
      waddr_write(c, 1, 2, 0);
      weight_write(c, 32'hDEAD_0004, 1'b0);
      // A beam push locks its set from the cycle after its access phase, so
      // a write set up right behind it is refused, in that context only
      wr(ctx_addr(c, A_DESC2), 32'h00A0_0000 | 32'(1 << 23));
      tb_reason[c] = 4'd14;
      waddr_write(c, 1, 3, 0);
      apb(1'b1, ctx_addr(c, A_CMD), CmdPush, 4'hF);
      apb(1'b1, ctx_addr(c, A_WDATA), 32'hBEEF_0001, 4'hF);
      if (!last_err) fail("weight write right after a beam push was accepted");
      // The refusal is shown two cycles after the access phase, so the next
      // write is accepted
      weight_write(c, 32'hBEEF_0002, 1'b0);
      if (other != c) begin
        waddr_write(c, 1, 4, 0);
        waddr_write(other, 1, 4, 0);
        apb(1'b1, ctx_addr(c, A_CMD), CmdPush, 4'hF);
        apb(1'b1, ctx_addr(other, A_WDATA), 32'hBEEF_0003, 4'hF);
        if (last_err) fail("push locked another context's set");
        staging_model[other][0] = 32'hBEEF_0003;
        ready_model[other][1] = 1'b0;
        waddr_model[other] = next_waddr(waddr_model[other]);
      end
      // A direct-mode push locks nothing
      wr(ctx_addr(c, A_DESC2), 32'h0080_0000);
      tb_reason[c] = 4'd0;
      waddr_write(c, 1, 5, 0);
      apb(1'b1, ctx_addr(c, A_CMD), CmdPush, 4'hF);
      apb(1'b1, ctx_addr(c, A_WDATA), 32'hBEEF_0004, 4'hF);
      if (last_err) fail("direct-mode push locked a set");
      staging_model[c][0] = 32'hBEEF_0004;
      ready_model[c][1] = 1'b0;
      waddr_model[c] = next_waddr(waddr_model[c]);
      for (int k = 0; k < NumContexts; k++) check_weight_regs(k);
      wr(ctx_addr(c, A_IRQ_STATUS), 32'hFF);
    end
  endtask

  // --------------------------------------------------------------------------
  // Context reset
  // --------------------------------------------------------------------------

  task automatic test_context_reset();
    int unsigned c;
    logic [31:0] kept[string];
    $display("case context_reset");
    for (int k = 0; k < NumContexts; k++) begin
      write_stage(k);
      wr(ctx_addr(k, A_CTRL), 32'h1);
      wr(ctx_addr(k, A_RING_SIZE), 32'(80 + k));
      wr(ctx_addr(k, A_RING_BASE_LO), 32'h0020_0000);
      wr(ctx_addr(k, A_RING_CONS), 32'd9);
      wr(ctx_addr(k, A_CTRL), 32'h3);
      wr(ctx_addr(k, A_IRQ_ENABLE), 32'h81);
      tb_reason[k] = 4'd7;
      wr(ctx_addr(k, A_CMD), CmdPush);
      pulse(HOOK_DISCARD, k);
      pulse(HOOK_DISCARD, k);
      pulse(HOOK_REPORT, k);
    end
    c = NumContexts / 2;
    // Weights, address and quota of the context are kept
    waddr_write(c, 0, 11, 0);
    for (int b = 0; b < NumStreams; b++) weight_write(c, 32'(b * 3 + 1), 1'b0);
    wr(ctx_addr(c, A_WCMD), 32'h1);
    ready_model[c][0] = 1'b1;
    waddr_write(c, 1, 12, 2);
    quota_model[c] = QuotaReset > 0 ? QuotaReset - 1 : 0;
    wr(global_addr(A_QUOTA + 12'(4 * c)), 32'(quota_model[c]));
    check(ctx_addr(c, A_DISCARDS), discard_model[c]);
    check(ctx_addr(c, A_IRQ_STATUS), 32'h0F);
    // A report committed in the access phase of the reset is cleared with it
    arm_hook(HOOK_REPORT, c, ctx_addr(c, A_CMD));
    wr(ctx_addr(c, A_CMD), CmdReset);
    if (!hook_fired) fail("report hook did not fire");
    tb_resetting[c] = 1'b1;
    // Cleared
    check(ctx_addr(c, A_IRQ_STATUS), 32'h0);
    check(ctx_addr(c, A_PUSH_RESULT), 32'h0);
    check(ctx_addr(c, A_DISCARDS), 32'h0);
    check(ctx_addr(c, A_CTRL), 32'h1);
    check(ctx_addr(c, A_RING_CONS), 32'h0);
    if (ring_cfg[c].enable || ring_cfg[c].cons != '0) fail("ring outputs after context reset");
    check(ctx_addr(c, A_STATUS), 32'h400);
    // Kept
    for (int w = 0; w < 4; w++) check(ctx_addr(c, A_DESC0 + 12'(4 * w)), desc_model[c][w]);
    check(ctx_addr(c, A_CFG), 32'(c[0]));
    check(ctx_addr(c, A_TIMEOUT), 32'h000F_0000 | 32'(c * 77 + 5));
    check(ctx_addr(c, A_RING_SIZE), 32'(80 + c));
    check(ctx_addr(c, A_RING_BASE_LO), 32'h0020_0000);
    check(ctx_addr(c, A_IRQ_ENABLE), 32'h81);
    check(global_addr(A_QUOTA + 12'(4 * c)), 32'(quota_model[c]));
    check_weight_regs(c);
    check_weight_read(c, 0, 11, 5);
    // Events while resetting: a refused push and a discard are counted
    tb_reason[c] = 4'd2;
    wr(ctx_addr(c, A_CMD), CmdPush);
    pulse(HOOK_DISCARD, c);
    check(ctx_addr(c, A_PUSH_RESULT), {16'd0, desc_model[c][0][7:0], 4'd2, 4'd0});
    check(ctx_addr(c, A_DISCARDS), 32'd1);
    check(ctx_addr(c, A_IRQ_STATUS), 32'h0A);
    // The ring cannot be enabled while resetting, the consumer index can be
    // written
    wr(ctx_addr(c, A_CTRL), 32'h3);
    check(ctx_addr(c, A_CTRL), 32'h1);
    check(ctx_addr(c, A_IRQ_STATUS), 32'h0A);
    wr(ctx_addr(c, A_RING_CONS), 32'd5);
    check(ctx_addr(c, A_RING_CONS), 32'd5);
    // A second reset while resetting clears again and is sent on
    begin
      int unsigned resets = reset_pulses[c];
      wr(ctx_addr(c, A_CMD), CmdReset);
      idle_cycles(1);
      if (reset_pulses[c] != resets + 1) fail("reset while resetting not sent on");
    end
    check(ctx_addr(c, A_IRQ_STATUS), 32'h0);
    check(ctx_addr(c, A_PUSH_RESULT), 32'h0);
    check(ctx_addr(c, A_DISCARDS), 32'h0);
    check(ctx_addr(c, A_RING_CONS), 32'h0);
    tb_resetting[c] = 1'b0;
    check(ctx_addr(c, A_STATUS), 32'h1);
    wr(ctx_addr(c, A_CTRL), 32'h3);
    check(ctx_addr(c, A_CTRL), 32'h3);
    // Other contexts untouched
    for (int k = 0; k < NumContexts; k++) begin
      if (k == c) continue;
      check(ctx_addr(k, A_IRQ_STATUS), 32'h0F);
      check(ctx_addr(k, A_PUSH_RESULT), {16'd0, desc_model[k][0][7:0], 4'd7, 4'd0});
      check(ctx_addr(k, A_DISCARDS), discard_model[k]);
      check(ctx_addr(k, A_CTRL), 32'h3);
      check(ctx_addr(k, A_RING_CONS), 32'd9);
      if (!ring_cfg[k].enable) fail("context reset disabled another ring");
    end
    for (int k = 0; k < NumContexts; k++) begin
      wr(ctx_addr(k, A_CTRL), 32'h0);
      wr(ctx_addr(k, A_IRQ_ENABLE), 32'h0);
      wr(ctx_addr(k, A_IRQ_STATUS), 32'hFF);
      tb_reason[k] = 4'd0;
    end
    wr(global_addr(A_QUOTA + 12'(4 * c)), 32'(QuotaReset));
    quota_model[c] = QuotaReset;
  endtask

  // The queue side shows RESETTING from the cycle after the reset pulse, and
  // the report writer takes the reset from then on, so a commit or a write
  // response of the context can still reach the register file in the first
  // cycles after the access phase of CMD.RESET. A commit near the reset
  // leaves IRQ_STATUS cleared, and responses after the reset set no status
  // (specification 5.6 and 5.9).
  task automatic test_reset_write_events();
    int unsigned c = NumContexts - 1;
    $display("case reset_write_events");
    for (int kind = 0; kind < 2; kind++) begin
      for (int unsigned delay = 1; delay <= 2; delay++) begin
        wr(ctx_addr(c, A_RING_SIZE), 32'd80);
        wr(ctx_addr(c, A_RING_BASE_LO), 32'h0020_0000);
        wr(ctx_addr(c, A_CTRL), 32'h3);
        wr(ctx_addr(c, A_IRQ_ENABLE), 32'hFF);
        hook_delay = delay;
        arm_hook((kind == 0) ? HOOK_REPORT : HOOK_BUS_ERROR, c, ctx_addr(c, A_CMD));
        wr(ctx_addr(c, A_CMD), CmdReset);
        tb_resetting[c] = 1'b1;
        idle_cycles(4);
        if (!hook_fired) fail("event hook did not fire");
        check(ctx_addr(c, A_IRQ_STATUS), 32'h0);
        tb_resetting[c] = 1'b0;
        idle_cycles(2);
        check(ctx_addr(c, A_IRQ_STATUS), 32'h0);
        if (irq) fail("interrupt left by an event in the first cycles of a context reset");
        wr(ctx_addr(c, A_IRQ_STATUS), 32'hFF);
      end
    end
    hook_delay = 0;
    wr(ctx_addr(c, A_CTRL), 32'h0);
    wr(ctx_addr(c, A_IRQ_ENABLE), 32'h0);
  endtask

  // --------------------------------------------------------------------------
  // Power
  // --------------------------------------------------------------------------

  // Weight accesses clock the weight domain and leave the bank gated
  task automatic test_power();
    int unsigned bank_before;
    int unsigned weight_before;
    logic [31:0] data;
    $display("case power");
    bank_before = bank_cycles;
    weight_before = weight_cycles;
    waddr_write(0, 0, 1, 0);
    rd(ctx_addr(0, A_WDATA), data);
    waddr_model[0] = next_waddr(waddr_model[0]);
    wr(ctx_addr(0, A_WCMD), 32'h0);
    if (bank_cycles != bank_before) fail("weight accesses clocked the bank");
    if (weight_cycles == weight_before) fail("weight accesses did not clock the weight domain");
    weight_before = weight_cycles;
    wr(ctx_addr(0, A_DESC3), 32'h0);
    idle_cycles(20);
    if (weight_cycles != weight_before) fail("weight domain clocked without a weight access");
    if (bank_cycles == bank_before) fail("bank not clocked by a write");
  endtask

  // --------------------------------------------------------------------------
  // Main
  // --------------------------------------------------------------------------

  string case_name;
  string test_name;

  initial begin
    for (int c = 0; c < NumContexts; c++) begin
      push_pulses[c] = 0;
      abort_pulses[c] = 0;
      reset_pulses[c] = 0;
      resume_pulses[c] = 0;
      reload_pulses[c] = 0;
      quota_model[c] = QuotaReset;
      discard_model[c] = 0;
      ring_size_model[c] = 0;
    end
    global_discard_model = 0;
    root_writes = 0;
    bank_cycles = 0;
    weight_cycles = 0;
    cycle = 0;
    reset_dut();

    // The push checks of the descriptor queue are not in this testbench
    // since the queue side is driven by it, so a push-check vector file is
    // refused rather than ignored.
    if ($test$plusargs("cs_vectors")) begin
      fail("push-check vectors need lnt_desc_q, which this testbench does not contain");
    end

    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    if (case_name == "weight_lock") begin
      test_weights();
      test_locks();
      test_power();
    end else if (case_name == "reset_write_events") begin
      test_reset_write_events();
    end else if (case_name == "") begin
      test_reset_values();
      test_page_words();
      test_unmapped();
      test_quota();
      test_status();
      test_push_and_roots();
      test_commands();
      test_resetting_read();
      test_irq();
      test_discards();
      test_rings();
      test_global();
      test_weights();
      test_context_reset();
    end else begin
      fail($sformatf("unknown case %s", case_name));
    end

    if (!$value$plusargs("test_name=%s", test_name)) test_name = "tb_lnt_regs";
    $display("PASS %s", test_name);
    $finish;
  end

endmodule
