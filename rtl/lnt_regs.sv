// ============================================================================
// lnt_regs.sv : APB4 register file with context pages
// ============================================================================

`include "lnt_assert.svh"

module lnt_regs #(
    parameter int unsigned NumStreams  = 16,
    parameter int unsigned NumContexts = 4,
    parameter int unsigned AxiAddrW    = 40
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clk_bank_i,
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [lnt_prach_pkg::ApbAddrW-1:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    /* verilator lint_off UNUSEDSIGNAL */  // protection attributes are ignored
    input logic [2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,
    // commands, descriptor staging and root writes
    output lnt_prach_pkg::ctx_cmd_t ctx_cmd_o[NumContexts],
    output lnt_prach_pkg::occ_cfg_t stage_cfg_o,
    output logic root_we_o,
    output lnt_prach_pkg::context_t root_ctx_o,
    output logic [5:0] root_index_o,
    output logic [lnt_prach_pkg::RootW-1:0] root_value_o,
    // control
    output logic enable_o,
    output logic ctx_enable_o[NumContexts],
    output logic [lnt_prach_pkg::QuotaW-1:0] quota_o[NumContexts],
    // report rings
    output lnt_prach_pkg::ring_cfg_t ring_cfg_o[NumContexts],
    output logic [AxiAddrW-1:0] ring_base_o[NumContexts],
    // queue side and report writer
    input lnt_prach_pkg::ctx_state_t ctx_state_i[NumContexts],
    input logic discard_unknown_i,
    input lnt_prach_pkg::ring_state_t ring_state_i[NumContexts],
    input logic idle_i,
    input logic writer_busy_i,
    // weight sets
    output lnt_prach_pkg::weight_req_t weight_req_o,
    input logic [lnt_prach_pkg::WeightAddrW-1:0] waddr_i[NumContexts],
    input logic [31:0] weight_rdata_i,
    input logic weight_rvalid_i,
    input logic [lnt_prach_pkg::WeightSets-1:0] weight_ready_i[NumContexts],
    input
    logic [lnt_prach_pkg::WeightSets-1:0][lnt_prach_pkg::MaxPorts-1:0]
    weight_written_i[NumContexts],
    // power counters
    input logic [31:0] gated_count_i[lnt_prach_pkg::NumDomains],
    output logic irq_o
);

  import lnt_prach_pkg::*;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  localparam logic [PageOffsetW-1:0] AddrId = 12'h000;
  localparam logic [PageOffsetW-1:0] AddrCaps = 12'h004;
  localparam logic [PageOffsetW-1:0] AddrCtrl = 12'h008;
  localparam logic [PageOffsetW-1:0] AddrCmd = 12'h00C;
  localparam logic [PageOffsetW-1:0] AddrStatus = 12'h010;
  localparam logic [PageOffsetW-1:0] AddrIrqStatus = 12'h014;
  localparam logic [PageOffsetW-1:0] AddrIrqEnable = 12'h018;
  localparam logic [PageOffsetW-1:0] AddrIrqSummary = 12'h01C;
  localparam logic [PageOffsetW-1:0] AddrPushResult = 12'h01C;
  localparam logic [PageOffsetW-1:0] AddrQuota = 12'h020;
  localparam logic [PageOffsetW-1:0] AddrDesc0 = 12'h020;
  localparam logic [PageOffsetW-1:0] AddrDesc1 = 12'h024;
  localparam logic [PageOffsetW-1:0] AddrDesc2 = 12'h028;
  localparam logic [PageOffsetW-1:0] AddrDesc3 = 12'h02C;
  localparam logic [PageOffsetW-1:0] AddrCfg = 12'h030;
  localparam logic [PageOffsetW-1:0] AddrTimeout = 12'h034;
  localparam logic [PageOffsetW-1:0] AddrRingBaseLo = 12'h040;
  localparam logic [PageOffsetW-1:0] AddrRingBaseHi = 12'h044;
  localparam logic [PageOffsetW-1:0] AddrRingSize = 12'h048;
  localparam logic [PageOffsetW-1:0] AddrRingProd = 12'h04C;
  localparam logic [PageOffsetW-1:0] AddrRingCons = 12'h050;
  localparam logic [PageOffsetW-1:0] AddrDiscards = 12'h060;
  localparam logic [PageOffsetW-1:0] AddrWaddr = 12'h070;
  localparam logic [PageOffsetW-1:0] AddrWdata = 12'h074;
  localparam logic [PageOffsetW-1:0] AddrWcmd = 12'h078;
  localparam logic [PageOffsetW-1:0] AddrWstatus = 12'h07C;
  localparam logic [PageOffsetW-1:0] AddrGated = 12'h080;
  localparam logic [PageOffsetW-1:0] AddrWritten = 12'h0C0;
  localparam logic [PageOffsetW-1:0] AddrRoot = 12'h100;

  localparam logic [31:0] IdValue = 32'h4C4E_5450;
  localparam logic [7:0] Version = 8'd5;
  localparam logic [31:0] CapsValue = {
    8'(MaxPorts), 3'(NumContexts), 5'(QueueDepth), 3'd0, 5'(NumStreams), Version
  };

  localparam int unsigned IrqDiscardBit = 3;
  localparam int unsigned SummaryGlobalBit = 8;
  localparam int unsigned QuotaSumW = QuotaW + 2;
  localparam int unsigned SelW = $bits(reg_sel_e);
  localparam int unsigned NumSel = 2 ** SelW;
  localparam int unsigned WrittenWords = 4;
  localparam logic [QuotaW-1:0] QuotaReset = QuotaW'(QueueDepth / NumContexts);
  localparam logic [RootW-1:0] RootMax = RootW'(LraLong - 1);

  function automatic logic [31:0] apply_strobe(logic [31:0] old_value, logic [31:0] new_value,
                                               logic [3:0] strobe);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = strobe[b] ? new_value[8*b+:8] : old_value[8*b+:8];
    end
    return result;
  endfunction

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  // Setup phase
  logic                        setup;
  logic                        decode;
  logic                        access;
  logic     [       PageW-1:0] setup_page;
  logic     [ PageOffsetW-1:0] setup_offset;
  logic                        setup_global;
  logic                        setup_context;
  context_t                    setup_ctx;
  logic     [      NumSel-1:0] global_hot;
  reg_sel_e                    global_sel;
  logic     [      NumSel-1:0] context_hot;
  reg_sel_e                    context_sel;
  reg_sel_e                    setup_sel;
  logic                        global_err;
  logic                        context_err;
  logic                        setup_err;
  logic                        setup_size_low;
  logic                        setup_ring_locked;
  logic                        global_read;
  logic                        common_read;
  logic     [      NumSel-1:0] global_read_hot;
  logic     [  NumDomains-1:0] gated_read_hot;
  logic     [ NumContexts-1:0] quota_read_hot;
  logic     [            31:0] global_words      [     NumSel];
  logic     [            31:0] global_rdata;
  logic     [            31:0] summary_rdata;
  logic     [            31:0] pages_rdata;
  logic     [            31:0] global_data_q;
  logic     [       RootW-1:0] setup_root;
  logic                        root_bad;
  logic     [      QuotaW-1:0] setup_quota;
  logic     [   QuotaSumW-1:0] quota_others      [NumContexts];
  logic     [   QuotaSumW-1:0] quota_room        [NumContexts];
  logic                        quota_over;
  logic                        setup_set_locked;
  logic                        weight_read_start;
  logic                        weight_read_wait;
  logic                        weight_read_done;

  // Access phase
  logic                        pready_q;
  reg_sel_e                    access_sel_q;
  logic                        access_global_q;
  context_t                    access_ctx_q;
  logic                        access_write_q;
  logic                        pslverr_q;
  logic     [            31:0] prdata_q;
  logic     [             5:0] access_index_q;
  logic                        size_refused_q;
  logic                        bank_write;
  logic                        global_write;
  logic     [            31:0] strobed;

  // Global page
  logic                        enable_q;
  logic                        irq_enable_q;
  logic                        irq_enable_d;
  logic                        irq_status_q;
  logic                        irq_status_d;
  logic                        global_pending;
  logic     [      QuotaW-1:0] quota_q           [NumContexts];
  logic     [            15:0] discards_q;
  logic     [             4:0] queue_total;
  logic                        irq_q;

  // Context pages
  logic     [ NumContexts-1:0] page_read;
  logic     [      NumSel-1:0] page_read_hot     [NumContexts];
  logic     [WrittenWords-1:0] written_read_hot  [NumContexts];
  logic     [            31:0] page_rdata        [NumContexts];
  logic     [ NumContexts-1:0] page_ring_locked;
  logic     [ NumContexts-1:0] page_size_low;
  logic     [ NumContexts-1:0] page_write;
  logic     [ NumContexts-1:0] page_pending;
  occ_cfg_t                    page_stage_cfg    [NumContexts];
  logic     [  WeightSets-1:0] push_lock         [NumContexts];
  logic     [  WeightSets-1:0] weight_lock       [NumContexts];
  occ_cfg_t                    stage_cfg_q;
  logic                        push_write;

  // Root writes
  logic                        root_we_q;
  context_t                    root_ctx_q;
  logic     [             5:0] root_index_q;
  logic     [       RootW-1:0] root_value_q;

  // --------------------------------------------------------------------------
  // Setup phase decode
  // --------------------------------------------------------------------------

  // Every transfer is decoded in its setup phase and its response is held in
  // flops for the access phase, so no port output depends on a port input of
  // the same cycle. A setup phase that fell into reset is decoded in the
  // first access cycle out of reset instead, which costs that transfer a wait
  // state. The wait states of a WDATA read are not a late decode.
  assign setup         = psel_i && !penable_i;
  assign access        = psel_i && penable_i;
  assign decode        = setup || (access && !pready_q && !weight_read_wait);

  assign setup_page    = paddr_i[ApbAddrW-1:PageOffsetW];
  assign setup_offset  = paddr_i[PageOffsetW-1:0];
  assign setup_global  = setup_page == '0;
  assign setup_context = !setup_global && 32'(setup_page) <= NumContexts;
  assign setup_ctx     = setup_context ? ContextW'(setup_page - PageW'(1)) : '0;

  // Global page
  always_comb begin
    global_hot = '0;
    unique case (setup_offset)
      AddrId:         global_hot[REG_ID] = 1'b1;
      AddrCaps:       global_hot[REG_CAPS] = 1'b1;
      AddrCtrl:       global_hot[REG_CTRL] = 1'b1;
      AddrStatus:     global_hot[REG_STATUS] = 1'b1;
      AddrIrqStatus:  global_hot[REG_IRQ_STATUS] = 1'b1;
      AddrIrqEnable:  global_hot[REG_IRQ_ENABLE] = 1'b1;
      AddrIrqSummary: global_hot[REG_IRQ_SUMMARY] = 1'b1;
      AddrDiscards:   global_hot[REG_DISCARDS] = 1'b1;
      default: begin
        if (setup_offset[1:0] == 2'b00) begin
          global_hot[REG_QUOTA] = setup_offset[PageOffsetW-1:4] == AddrQuota[PageOffsetW-1:4] &&
                                  32'(setup_offset[3:2]) < NumContexts;
          global_hot[REG_GATED] = setup_offset[PageOffsetW-1:6] == AddrGated[PageOffsetW-1:6] &&
                                  setup_offset[5:2] < 4'(NumDomains);
        end
      end
    endcase
  end

  // Context pages, one-hot so that every page picks its read word without
  // decoding the select again
  always_comb begin
    context_hot = '0;
    unique case (setup_offset)
      AddrId:         context_hot[REG_ID] = 1'b1;
      AddrCaps:       context_hot[REG_CAPS] = 1'b1;
      AddrCtrl:       context_hot[REG_CTRL] = 1'b1;
      AddrCmd:        context_hot[REG_CMD] = 1'b1;
      AddrStatus:     context_hot[REG_STATUS] = 1'b1;
      AddrIrqStatus:  context_hot[REG_IRQ_STATUS] = 1'b1;
      AddrIrqEnable:  context_hot[REG_IRQ_ENABLE] = 1'b1;
      AddrPushResult: context_hot[REG_PUSH_RESULT] = 1'b1;
      AddrDesc0:      context_hot[REG_DESC0] = 1'b1;
      AddrDesc1:      context_hot[REG_DESC1] = 1'b1;
      AddrDesc2:      context_hot[REG_DESC2] = 1'b1;
      AddrDesc3:      context_hot[REG_DESC3] = 1'b1;
      AddrCfg:        context_hot[REG_CFG] = 1'b1;
      AddrTimeout:    context_hot[REG_TIMEOUT] = 1'b1;
      AddrRingBaseLo: context_hot[REG_RING_BASE_LO] = 1'b1;
      AddrRingBaseHi: context_hot[REG_RING_BASE_HI] = 1'b1;
      AddrRingSize:   context_hot[REG_RING_SIZE] = 1'b1;
      AddrRingProd:   context_hot[REG_RING_PROD] = 1'b1;
      AddrRingCons:   context_hot[REG_RING_CONS] = 1'b1;
      AddrDiscards:   context_hot[REG_DISCARDS] = 1'b1;
      AddrWaddr:      context_hot[REG_WADDR] = 1'b1;
      AddrWdata:      context_hot[REG_WDATA] = 1'b1;
      AddrWcmd:       context_hot[REG_WCMD] = 1'b1;
      AddrWstatus:    context_hot[REG_WSTATUS] = 1'b1;
      default: begin
        if (setup_offset[1:0] == 2'b00) begin
          context_hot[REG_ROOT] = setup_offset[PageOffsetW-1:8] == AddrRoot[PageOffsetW-1:8];
          context_hot[REG_WWRITTEN] = setup_offset[PageOffsetW-1:4] == AddrWritten[PageOffsetW-1:4];
        end
      end
    endcase
  end

  always_comb begin
    logic [SelW-1:0] global_value;
    logic [SelW-1:0] context_value;
    global_value  = '0;
    context_value = '0;
    for (int r = 0; r < NumSel; r++) begin
      global_value  = global_value | (global_hot[r] ? SelW'(r) : '0);
      context_value = context_value | (context_hot[r] ? SelW'(r) : '0);
    end
    global_sel  = reg_sel_e'(global_value);
    context_sel = reg_sel_e'(context_value);
  end

  assign setup_sel  = setup_global ? global_sel : (setup_context ? context_sel : REG_NONE);

  // Root value as it will be written, missing bytes taken as zero
  assign setup_root = RootW'(apply_strobe('0, pwdata_i, pstrb_i));
  assign root_bad   = setup_root == '0 || setup_root > RootMax;

  // Room that the other quotas leave to each quota, from the bank alone, so
  // that a QUOTA write compares its new value and adds nothing
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      quota_others[c] = '0;
      for (int o = 0; o < NumContexts; o++) begin
        if (o != c) begin
          quota_others[c] = quota_others[c] + QuotaSumW'(quota_q[o]);
        end
      end
      quota_room[c] = QuotaSumW'(QueueDepth) - quota_others[c];
    end
  end

  // Quotas as they would be after the write, refused above the queue depth
  always_comb begin
    setup_quota = '0;
    quota_over  = 1'b0;
    for (int c = 0; c < NumContexts; c++) begin
      if (setup_offset[3:2] == 2'(c)) begin
        setup_quota = QuotaW'(apply_strobe(32'(quota_q[c]), pwdata_i, pstrb_i));
        quota_over  = quota_others[c] > QuotaSumW'(QueueDepth) ||
                      QuotaSumW'(setup_quota) > quota_room[c];
      end
    end
  end

  always_comb begin
    setup_ring_locked = 1'b0;
    setup_size_low    = 1'b0;
    for (int c = 0; c < NumContexts; c++) begin
      if (setup_context && setup_ctx == ContextW'(c)) begin
        setup_ring_locked = page_ring_locked[c];
        setup_size_low    = pwrite_i && context_hot[REG_RING_SIZE] && page_size_low[c];
      end
    end
  end

  // The global page and the context pages are checked side by side on the
  // one-hot selects, and the page picks the result
  always_comb begin
    global_err = global_hot == '0;
    if (pwrite_i) begin
      global_err = global_err || global_hot[REG_ID] || global_hot[REG_CAPS] ||
                   global_hot[REG_STATUS] || global_hot[REG_IRQ_SUMMARY] ||
                   global_hot[REG_DISCARDS] || global_hot[REG_GATED] ||
                   (global_hot[REG_QUOTA] && quota_over);
    end
  end

  always_comb begin
    context_err = context_hot == '0;
    if (pwrite_i) begin
      context_err = context_err || context_hot[REG_ID] || context_hot[REG_CAPS] ||
                    context_hot[REG_STATUS] || context_hot[REG_PUSH_RESULT] ||
                    context_hot[REG_RING_PROD] || context_hot[REG_DISCARDS] ||
                    context_hot[REG_WSTATUS] || context_hot[REG_WWRITTEN] ||
                    (context_hot[REG_WDATA] && setup_set_locked) ||
                    (context_hot[REG_ROOT] && root_bad) ||
                    ((context_hot[REG_RING_BASE_LO] || context_hot[REG_RING_BASE_HI] ||
                      context_hot[REG_RING_SIZE]) && setup_ring_locked);
    end
  end

  assign setup_err = setup_global ? global_err : (!setup_context || context_err);

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  always_comb begin
    queue_total = '0;
    for (int c = 0; c < NumContexts; c++) begin
      queue_total = queue_total + 5'(ctx_state_i[c].count);
    end
  end

  // The offset selects are one-hot and gated per page, so every page word
  // is zero unless the page is read, and the read data is the OR of the
  // words. ID and CAPS of every page are read from the global word.
  assign global_read = decode && !pwrite_i && setup_global;
  assign common_read = decode && !pwrite_i && (setup_global || setup_context);

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      page_read[c] = decode && !pwrite_i && setup_page == PageW'(c + 1);
      page_read_hot[c] = page_read[c] ? context_hot : '0;
      for (int w = 0; w < WrittenWords; w++) begin
        written_read_hot[c][w] = page_read[c] && context_hot[REG_WWRITTEN] &&
                                 setup_offset[3:2] == 2'(w);
      end
    end
  end

  always_comb begin
    global_read_hot = global_read ? global_hot : '0;
    global_read_hot[REG_ID] = common_read && global_hot[REG_ID];
    global_read_hot[REG_CAPS] = common_read && global_hot[REG_CAPS];
    for (int d = 0; d < NumDomains; d++) begin
      gated_read_hot[d] = global_read && global_hot[REG_GATED] && setup_offset[5:2] == 4'(d);
    end
    for (int c = 0; c < NumContexts; c++) begin
      quota_read_hot[c] = global_read && global_hot[REG_QUOTA] && setup_offset[3:2] == 2'(c);
    end
  end

  always_comb begin
    global_words = '{default: '0};
    global_words[REG_ID] = IdValue;
    global_words[REG_CAPS] = CapsValue;
    global_words[REG_CTRL] = {31'd0, enable_q};
    global_words[REG_STATUS] = {22'd0, writer_busy_i, queue_total, 3'd0, idle_i};
    global_words[REG_IRQ_STATUS] = 32'(irq_status_d) << IrqDiscardBit;
    global_words[REG_IRQ_ENABLE] = 32'(irq_enable_q) << IrqDiscardBit;
    global_words[REG_DISCARDS] = 32'(discards_q);
  end

  always_comb begin
    global_rdata = '0;
    for (int r = 0; r < NumSel; r++) begin
      global_rdata = global_rdata | ({32{global_read_hot[r]}} & global_words[r]);
    end
    for (int d = 0; d < NumDomains; d++) begin
      global_rdata = global_rdata | ({32{gated_read_hot[d]}} & gated_count_i[d]);
    end
    for (int c = 0; c < NumContexts; c++) begin
      global_rdata = global_rdata | ({32{quota_read_hot[c]}} & 32'(quota_q[c]));
    end
  end

  // The global word is registered apart from the page words, so the words
  // from the pages reach prdata_q through a short OR. IRQ_SUMMARY goes with
  // the page words, as its pending terms come late from the pages as well.
  always_comb begin
    summary_rdata = '0;
    if (global_read_hot[REG_IRQ_SUMMARY]) begin
      summary_rdata = 32'(page_pending);
      summary_rdata[SummaryGlobalBit] = global_pending;
    end
  end

  always_comb begin
    pages_rdata = summary_rdata;
    for (int c = 0; c < NumContexts; c++) begin
      pages_rdata = pages_rdata | page_rdata[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      global_data_q <= '0;
    end else begin
      global_data_q <= global_rdata;
    end
  end

  // --------------------------------------------------------------------------
  // Access phase
  // --------------------------------------------------------------------------

  // A WDATA read waits in its access phase for the weight memory. PREADY
  // rises in the cycle after the read data returns, with PRDATA from flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q        <= 1'b0;
      access_sel_q    <= REG_NONE;
      access_global_q <= 1'b0;
      access_ctx_q    <= '0;
      access_write_q  <= 1'b0;
      size_refused_q  <= 1'b0;
      pslverr_q       <= 1'b0;
      prdata_q        <= '0;
      access_index_q  <= '0;
    end else begin
      pready_q       <= (decode && !weight_read_start) || weight_read_done;
      access_sel_q   <= decode ? setup_sel : REG_NONE;
      access_write_q <= decode && pwrite_i && !setup_err && !setup_size_low;
      size_refused_q <= decode && !setup_err && setup_size_low;
      pslverr_q      <= decode && setup_err;
      prdata_q       <= weight_read_done ? weight_rdata_i : pages_rdata;
      if (decode) begin
        access_global_q <= setup_global;
        access_ctx_q    <= setup_ctx;
        access_index_q  <= setup_offset[7:2];
      end
    end
  end

  assign pready_o     = pready_q;
  assign pslverr_o    = pslverr_q;
  assign prdata_o     = prdata_q | global_data_q;

  assign bank_write   = access && access_write_q;
  assign global_write = bank_write && access_global_q;
  assign strobed      = apply_strobe('0, pwdata_i, pstrb_i);

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      page_write[c] = bank_write && !access_global_q && access_ctx_q == ContextW'(c);
    end
  end

  // --------------------------------------------------------------------------
  // Global page
  // --------------------------------------------------------------------------

  always_comb begin
    irq_enable_d = irq_enable_q;
    if (global_write && access_sel_q == REG_IRQ_ENABLE && pstrb_i[0]) begin
      irq_enable_d = pwdata_i[IrqDiscardBit];
    end
  end

  always_ff @(posedge clk_bank_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q     <= 1'b0;
      irq_enable_q <= 1'b0;
      quota_q      <= '{default: QuotaReset};
    end else if (global_write) begin
      irq_enable_q <= irq_enable_d;
      if (access_sel_q == REG_CTRL && pstrb_i[0]) begin
        enable_q <= pwdata_i[0];
      end
      if (access_sel_q == REG_QUOTA) begin
        for (int c = 0; c < NumContexts; c++) begin
          if (access_index_q[1:0] == 2'(c)) begin
            quota_q[c] <= QuotaW'(apply_strobe(32'(quota_q[c]), pwdata_i, pstrb_i));
          end
        end
      end
    end
  end

  // A new discard wins over a clear in the same cycle
  assign irq_status_d = (irq_status_q && !(global_write && access_sel_q == REG_IRQ_STATUS &&
                                           strobed[IrqDiscardBit])) || discard_unknown_i;
  assign global_pending = irq_status_d && irq_enable_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= 1'b0;
      discards_q   <= '0;
      irq_q        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      if (discard_unknown_i && discards_q != '1) begin
        discards_q <= discards_q + 16'd1;
      end
      irq_q <= global_pending || (page_pending != '0);
    end
  end

  assign irq_o = irq_q;

  // --------------------------------------------------------------------------
  // Context pages
  // --------------------------------------------------------------------------

  for (genvar c = 0; c < NumContexts; c++) begin : gen_page
    lnt_regs_page #(
        .AxiAddrW(AxiAddrW)
    ) u_page (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .clk_bank_i      (clk_bank_i),
        .read_hot_i      (page_read_hot[c]),
        .read_written_i  (written_read_hot[c]),
        .read_data_o     (page_rdata[c]),
        .ring_locked_o   (page_ring_locked[c]),
        .size_low_o      (page_size_low[c]),
        .write_i         (page_write[c]),
        .access_sel_i    (access_sel_q),
        .size_refused_i  (access && size_refused_q && access_ctx_q == ContextW'(c)),
        .wdata_i         (pwdata_i),
        .strb_i          (pstrb_i),
        .ctx_state_i     (ctx_state_i[c]),
        .ring_state_i    (ring_state_i[c]),
        .ctx_cmd_o       (ctx_cmd_o[c]),
        .enable_o        (ctx_enable_o[c]),
        .ring_cfg_o      (ring_cfg_o[c]),
        .ring_base_o     (ring_base_o[c]),
        .stage_cfg_o     (page_stage_cfg[c]),
        .waddr_i         (waddr_i[c]),
        .weight_ready_i  (weight_ready_i[c]),
        .weight_written_i(weight_written_i[c]),
        .push_lock_i     (push_lock[c]),
        .weight_lock_o   (weight_lock[c]),
        .pending_o       (page_pending[c])
    );

    // The queue side holds the lock of a push from its decision. The cycle
    // of the push pulse is added here, so a weight write set up right after
    // the push's access phase is refused.
    always_comb begin
      for (int s = 0; s < WeightSets; s++) begin
        push_lock[c][s] = ctx_cmd_o[c].push && stage_cfg_q.ports_log2 != '0 &&
                          stage_cfg_q.wset == 1'(s);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Staging sample and root writes
  // --------------------------------------------------------------------------

  // The staging registers of the pushing page are sampled in the push's
  // access phase. This is a bank write, so the bank clock runs.
  assign push_write = bank_write && !access_global_q && access_sel_q == REG_CMD && strobed[0];

  always_ff @(posedge clk_bank_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_cfg_q <= '0;
    end else if (push_write) begin
      for (int c = 0; c < NumContexts; c++) begin
        if (access_ctx_q == ContextW'(c)) begin
          stage_cfg_q     <= page_stage_cfg[c];
          stage_cfg_q.ctx <= access_ctx_q;
        end
      end
    end
  end

  assign stage_cfg_o = stage_cfg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_we_q    <= 1'b0;
      root_ctx_q   <= '0;
      root_index_q <= '0;
      root_value_q <= '0;
    end else begin
      root_we_q <= bank_write && !access_global_q && access_sel_q == REG_ROOT;
      if (bank_write && access_sel_q == REG_ROOT) begin
        root_ctx_q   <= access_ctx_q;
        root_index_q <= access_index_q;
        root_value_q <= RootW'(strobed);
      end
    end
  end

  assign root_we_o    = root_we_q;
  assign root_ctx_o   = root_ctx_q;
  assign root_index_o = root_index_q;
  assign root_value_o = root_value_q;

  // --------------------------------------------------------------------------
  // Weight access
  // --------------------------------------------------------------------------

  lnt_regs_weight #(
      .NumContexts(NumContexts)
  ) u_weight (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .decode_i       (decode),
      .access_i       (access),
      .pwrite_i       (pwrite_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .waddr_sel_i    (setup_context && context_hot[REG_WADDR]),
      .wdata_sel_i    (setup_context && context_hot[REG_WDATA]),
      .wcmd_sel_i     (setup_context && context_hot[REG_WCMD]),
      .refused_i      (setup_err),
      .ctx_i          (setup_ctx),
      .set_locked_o   (setup_set_locked),
      .read_start_o   (weight_read_start),
      .read_wait_o    (weight_read_wait),
      .read_done_o    (weight_read_done),
      .weight_req_o   (weight_req_o),
      .waddr_i        (waddr_i),
      .weight_lock_i  (weight_lock),
      .weight_rvalid_i(weight_rvalid_i)
  );

  // --------------------------------------------------------------------------
  // Outputs to the units
  // --------------------------------------------------------------------------

  assign enable_o = enable_q;
  assign quota_o  = quota_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  logic [NumContexts-1:0] ctx_push;
  logic [NumContexts-1:0] ctx_any_cmd;
  logic [NumContexts-1:0] ctx_pending_q;
  logic                   weight_write_refused;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_push[c] = ctx_cmd_o[c].push;
      ctx_any_cmd[c] = ctx_cmd_o[c].push || ctx_cmd_o[c].abort_req || ctx_cmd_o[c].reset ||
                       ring_cfg_o[c].resume;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_pending_q <= '0;
    end else begin
      ctx_pending_q <= page_pending;
    end
  end

  assign weight_write_refused = decode && pwrite_i && setup_sel == REG_WDATA && setup_set_locked;

  `LNT_ASSERT_INIT(ContextsRange_A, NumContexts == 1 || NumContexts == 2 || NumContexts == 4)
  `LNT_ASSERT_INIT(AddrWidthRange_A, AxiAddrW > 32 && AxiAddrW <= 64)
  `LNT_ASSERT(AccessAfterSetup_A, access && !$past(access) |-> $past(setup))
  `LNT_ASSERT(PaddrStable_A, access |-> $stable({paddr_i, pwrite_i}))
  `LNT_ASSERT(WriteDataStable_A, access && pwrite_i |-> $stable({pwdata_i, pstrb_i}))
  `LNT_ASSERT(ReadyOnlyInAccess_A, pready_o |-> $past(decode || weight_read_done))
  `LNT_ASSERT(ReadyOnePulse_A, pready_o |=> !pready_o)
  `LNT_ASSERT(OnePageRead_A, $onehot0({global_read, page_read}))
  `LNT_ASSERT(ReadDataQuiet_A, !pready_o |-> prdata_o == '0)
  `LNT_ASSERT(OneContextCommands_A, $onehot0(ctx_any_cmd))
  `LNT_ASSERT(StageWithPush_A, |ctx_push |-> ctx_push == (NumContexts'(1) << stage_cfg_o.ctx))
  `LNT_ASSERT(QuotaSumLegal_A, quota_sum_total() <= QuotaSumW'(QueueDepth))
  `LNT_ASSERT(RootWithinPage_A, root_we_o |-> 32'(root_ctx_o) < NumContexts)
  `LNT_ASSERT(IrqFollowsPages_A, irq_o == ($past(global_pending) || $past(page_pending) != '0))
  `LNT_ASSERT(WeightReadWaits_A, weight_read_start |-> ##[2:3] pready_o)
  `LNT_ASSERT(WeightWriteRefused_A, weight_write_refused |=> pslverr_o && !weight_req_o.data_we)
  `LNT_ASSERT_KNOWN(ApbControlKnown_A, {psel_i, penable_i})

  // Ring enable in a context reset
  // The writer leaves the reset pulse out of its pick, so the ring enable
  // must already be low in the cycle of the pulse.
  for (genvar c = 0; c < NumContexts; c++) begin : gen_reset_ring
    `LNT_ASSERT(RingOffInReset_A,
                ctx_cmd_o[c].reset || ctx_state_i[c].resetting |-> !ring_cfg_o[c].enable)
  end

  `LNT_COVER(LateDecode_C, access && !pready_q)
  `LNT_COVER(QuotaRefused_C, decode && pwrite_i && setup_sel == REG_QUOTA && setup_err)
  `LNT_COVER(UnmappedPage_C, decode && !setup_global && !setup_context)
  `LNT_COVER(TwoPagesPending_C, !$onehot0(ctx_pending_q))
  `LNT_COVER(WeightWriteLocked_C, weight_write_refused)

  function automatic logic [QuotaSumW-1:0] quota_sum_total();
    logic [QuotaSumW-1:0] total;
    total = '0;
    for (int c = 0; c < NumContexts; c++) begin
      total = total + QuotaSumW'(quota_q[c]);
    end
    return total;
  endfunction

endmodule
