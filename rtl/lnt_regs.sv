// ============================================================================
// lnt_regs.sv : APB4 register file
// ============================================================================

`include "lnt_assert.svh"

module lnt_regs #(
    parameter int unsigned NumStreams = 16,
    parameter int unsigned AxiAddrW   = 40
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
    // descriptor staging and push
    output logic push_o,
    output lnt_prach_pkg::occ_cfg_t stage_cfg_o,
    output logic root_we_o,
    output logic [5:0] root_index_o,
    output logic [lnt_prach_pkg::RootW-1:0] root_value_o,
    input logic push_done_i,
    input logic [3:0] push_reason_i,
    input logic [4:0] queue_count_i,
    // control and events
    output logic enable_o,
    output logic abort_o,
    output logic [lnt_prach_pkg::TagW-1:0] abort_tag_o,
    input logic abort_miss_i,
    input logic discard_i,
    input logic idle_i,
    // report ring
    output logic ring_enable_o,
    output logic [AxiAddrW-1:0] ring_base_o,
    output logic [lnt_prach_pkg::RingIdxW-1:0] ring_size_o,
    output logic [lnt_prach_pkg::RingIdxW-1:0] ring_cons_o,
    output logic ring_reload_o,
    output logic resume_o,
    input logic [lnt_prach_pkg::RingIdxW-1:0] ring_prod_i,
    input logic reload_clears_i,
    input logic resume_clears_i,
    input logic ring_full_i,
    input logic halted_i,
    input logic bus_error_i,
    input logic report_done_i,
    input lnt_prach_pkg::occ_status_e report_status_i,
    input logic writer_busy_i,
    // weight sets
    output lnt_prach_pkg::weight_req_t weight_req_o,
    input logic [lnt_prach_pkg::WeightAddrW-1:0] waddr_i,
    input logic [31:0] weight_rdata_i,
    input logic weight_rvalid_i,
    input logic [lnt_prach_pkg::WeightSets-1:0] weight_ready_i,
    input logic [lnt_prach_pkg::WeightSets-1:0][lnt_prach_pkg::MaxPorts-1:0] weight_written_i,
    input logic [lnt_prach_pkg::WeightSets-1:0] weight_lock_i,
    // power counters
    input logic [31:0] gated_count_i[lnt_prach_pkg::NumDomains],
    output logic irq_o
);

  import lnt_prach_pkg::*;

  // --------------------------------------------------------------------------
  // Register map
  // --------------------------------------------------------------------------

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CAPS,
    REG_CTRL,
    REG_CMD,
    REG_STATUS,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_PUSH_RESULT,
    REG_DESC0,
    REG_DESC1,
    REG_DESC2,
    REG_DESC3,
    REG_CFG,
    REG_TIMEOUT,
    REG_RING_BASE_LO,
    REG_RING_BASE_HI,
    REG_RING_SIZE,
    REG_RING_PROD,
    REG_RING_CONS,
    REG_DISCARDS,
    REG_WADDR,
    REG_WDATA,
    REG_WCMD,
    REG_WSTATUS,
    REG_GATED,
    REG_WWRITTEN,
    REG_ROOT
  } reg_e;

  localparam logic [ApbAddrW-1:0] AddrId = 12'h000;
  localparam logic [ApbAddrW-1:0] AddrCaps = 12'h004;
  localparam logic [ApbAddrW-1:0] AddrCtrl = 12'h008;
  localparam logic [ApbAddrW-1:0] AddrCmd = 12'h00C;
  localparam logic [ApbAddrW-1:0] AddrStatus = 12'h010;
  localparam logic [ApbAddrW-1:0] AddrIrqStatus = 12'h014;
  localparam logic [ApbAddrW-1:0] AddrIrqEnable = 12'h018;
  localparam logic [ApbAddrW-1:0] AddrPushResult = 12'h01C;
  localparam logic [ApbAddrW-1:0] AddrDesc0 = 12'h020;
  localparam logic [ApbAddrW-1:0] AddrDesc1 = 12'h024;
  localparam logic [ApbAddrW-1:0] AddrDesc2 = 12'h028;
  localparam logic [ApbAddrW-1:0] AddrDesc3 = 12'h02C;
  localparam logic [ApbAddrW-1:0] AddrCfg = 12'h030;
  localparam logic [ApbAddrW-1:0] AddrTimeout = 12'h034;
  localparam logic [ApbAddrW-1:0] AddrRingBaseLo = 12'h040;
  localparam logic [ApbAddrW-1:0] AddrRingBaseHi = 12'h044;
  localparam logic [ApbAddrW-1:0] AddrRingSize = 12'h048;
  localparam logic [ApbAddrW-1:0] AddrRingProd = 12'h04C;
  localparam logic [ApbAddrW-1:0] AddrRingCons = 12'h050;
  localparam logic [ApbAddrW-1:0] AddrDiscards = 12'h060;
  localparam logic [ApbAddrW-1:0] AddrWaddr = 12'h070;
  localparam logic [ApbAddrW-1:0] AddrWdata = 12'h074;
  localparam logic [ApbAddrW-1:0] AddrWcmd = 12'h078;
  localparam logic [ApbAddrW-1:0] AddrWstatus = 12'h07C;
  localparam logic [ApbAddrW-1:0] AddrGated = 12'h080;
  localparam logic [ApbAddrW-1:0] AddrWritten = 12'h0C0;
  localparam logic [ApbAddrW-1:0] AddrRoot = 12'h100;

  localparam logic [31:0] IdValue = 32'h4C4E_5450;
  localparam logic [7:0] Version = 8'd4;
  localparam logic [31:0] CapsValue = {
    8'(MaxPorts), 3'd0, 5'(QueueDepth), 3'd0, 5'(NumStreams), Version
  };

  // Writable bits of the descriptor words
  localparam logic [31:0] Desc0Mask = 32'hFFFF_FFFF;
  localparam logic [31:0] Desc1Mask = 32'h7FFF_FFFF;
  localparam logic [31:0] Desc2Mask = 32'h00FF_FFFF;
  localparam logic [31:0] Desc3Mask = 32'h7FFF_7FFF;

  localparam int unsigned BaseHiW = AxiAddrW - 32;
  localparam int unsigned IrqW = 8;
  localparam logic [RootW-1:0] RootMax = RootW'(LraLong - 1);
  localparam logic [RingIdxW-1:0] RingMin = RingIdxW'(MinRingRecords);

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

  logic                setup;
  logic                decode;
  logic                access;
  reg_e                setup_sel;
  logic                setup_err;
  logic                setup_size_low;
  logic [        31:0] setup_rdata;
  logic                prod_clearing;
  logic [   RootW-1:0] setup_root;
  logic [RingIdxW-1:0] setup_size;
  logic                ring_locked;
  logic                setup_set_locked;
  logic                weight_read_start;
  logic                weight_read_wait;
  logic                weight_read_done;

  logic                pready_q;
  reg_e                access_sel_q;
  logic                access_write_q;
  logic                pslverr_q;
  logic [        31:0] prdata_q;
  logic [         5:0] access_root_q;
  logic                size_refused_q;

  logic                write_ctrl;
  logic                write_cmd;
  logic                write_irq_status;
  logic                write_root;
  logic                write_ring_reg;
  logic                bank_write;
  logic [        15:0] strobed;
  logic [         1:0] ctrl_word;
  logic                ring_enable_d;
  logic                ring_cfg_fail;
  logic                ring_enable_rise;
  logic                resume_request;
  logic                resume_refused;
  logic [    IrqW-1:0] irq_enable_d;

  // Register bank
  logic                enable_q;
  logic                ring_enable_q;
  logic [    IrqW-1:0] irq_enable_q;
  logic [        31:0] desc_q            [4];
  logic                irc_bypass_q;
  logic [TimeoutW-1:0] timeout_q;
  logic [        31:4] ring_base_lo_q;
  logic [ BaseHiW-1:0] ring_base_hi_q;
  logic [RingIdxW-1:0] ring_size_q;
  logic [RingIdxW-1:0] ring_cons_q;

  // Always-on state
  logic [    IrqW-1:0] irq_status_d;
  logic [    IrqW-1:0] irq_clear;
  logic                ring_cfg_bad_q;
  logic [  AxiAddrW:0] ring_end;
  logic [        15:0] push_result;
  logic [        15:0] discards_q;

  // --------------------------------------------------------------------------
  // Setup phase decode
  // --------------------------------------------------------------------------

  // Every transfer is decoded in its setup phase and its response is held in
  // flops for the access phase, so no port output depends on a port input of
  // the same cycle. A setup phase that fell into reset is decoded in the
  // first access cycle out of reset instead, which costs that transfer a wait
  // state. The wait states of a WDATA read are not a late decode.
  assign setup       = psel_i && !penable_i;
  assign access      = psel_i && penable_i;
  assign decode      = setup || (access && !pready_q && !weight_read_wait);
  assign ring_locked = ring_enable_q && !halted_i;

  always_comb begin
    setup_sel = REG_NONE;
    unique case (paddr_i)
      AddrId:         setup_sel = REG_ID;
      AddrCaps:       setup_sel = REG_CAPS;
      AddrCtrl:       setup_sel = REG_CTRL;
      AddrCmd:        setup_sel = REG_CMD;
      AddrStatus:     setup_sel = REG_STATUS;
      AddrIrqStatus:  setup_sel = REG_IRQ_STATUS;
      AddrIrqEnable:  setup_sel = REG_IRQ_ENABLE;
      AddrPushResult: setup_sel = REG_PUSH_RESULT;
      AddrDesc0:      setup_sel = REG_DESC0;
      AddrDesc1:      setup_sel = REG_DESC1;
      AddrDesc2:      setup_sel = REG_DESC2;
      AddrDesc3:      setup_sel = REG_DESC3;
      AddrCfg:        setup_sel = REG_CFG;
      AddrTimeout:    setup_sel = REG_TIMEOUT;
      AddrRingBaseLo: setup_sel = REG_RING_BASE_LO;
      AddrRingBaseHi: setup_sel = REG_RING_BASE_HI;
      AddrRingSize:   setup_sel = REG_RING_SIZE;
      AddrRingProd:   setup_sel = REG_RING_PROD;
      AddrRingCons:   setup_sel = REG_RING_CONS;
      AddrDiscards:   setup_sel = REG_DISCARDS;
      AddrWaddr:      setup_sel = REG_WADDR;
      AddrWdata:      setup_sel = REG_WDATA;
      AddrWcmd:       setup_sel = REG_WCMD;
      AddrWstatus:    setup_sel = REG_WSTATUS;
      default: begin
        if (paddr_i[1:0] == 2'b00) begin
          if (paddr_i[ApbAddrW-1:8] == AddrRoot[ApbAddrW-1:8]) begin
            setup_sel = REG_ROOT;
          end else if (paddr_i[ApbAddrW-1:6] == AddrGated[ApbAddrW-1:6] &&
                       paddr_i[5:2] < 4'(NumDomains)) begin
            setup_sel = REG_GATED;
          end else if (paddr_i[ApbAddrW-1:4] == AddrWritten[ApbAddrW-1:4]) begin
            setup_sel = REG_WWRITTEN;
          end
        end
      end
    endcase
  end

  // Root value as it will be written, missing bytes taken as zero
  assign setup_root = RootW'(apply_strobe('0, pwdata_i, pstrb_i));

  // Ring size as it would be written, refused below the minimum
  assign setup_size = RingIdxW'(apply_strobe(32'(ring_size_q), pwdata_i, pstrb_i));
  assign setup_size_low = setup_sel == REG_RING_SIZE && pwrite_i && setup_size < RingMin;

  always_comb begin
    setup_err = 1'b0;
    unique case (setup_sel)
      REG_NONE: setup_err = 1'b1;
      REG_ID, REG_CAPS, REG_STATUS, REG_PUSH_RESULT, REG_RING_PROD, REG_DISCARDS, REG_GATED,
      REG_WSTATUS, REG_WWRITTEN: begin
        setup_err = pwrite_i;
      end
      REG_WDATA: begin
        setup_err = pwrite_i && setup_set_locked;
      end
      REG_RING_BASE_LO, REG_RING_BASE_HI, REG_RING_SIZE: begin
        setup_err = pwrite_i && ring_locked;
      end
      REG_ROOT: begin
        setup_err = pwrite_i && (setup_root == '0 || setup_root > RootMax);
      end
      default:  setup_err = 1'b0;
    endcase
  end

  // The producer index clears at the end of the cycle of a reload or resume
  assign prod_clearing = (ring_reload_o && reload_clears_i) || (resume_o && resume_clears_i);

  // Status words are read with the events of the setup cycle already applied,
  // which lets a push result be read in the cycle after it returns
  always_comb begin
    setup_rdata = '0;
    unique case (setup_sel)
      REG_ID:           setup_rdata = IdValue;
      REG_CAPS:         setup_rdata = CapsValue;
      REG_CTRL:         setup_rdata = {30'd0, ring_enable_q, enable_q};
      REG_STATUS: begin
        setup_rdata = {
          22'd0,
          writer_busy_i,
          queue_count_i,
          queue_count_i == 5'(QueueDepth),
          halted_i,
          ring_full_i,
          idle_i
        };
      end
      REG_IRQ_STATUS:   setup_rdata = 32'(irq_status_d);
      REG_IRQ_ENABLE:   setup_rdata = 32'(irq_enable_q);
      REG_PUSH_RESULT:  setup_rdata = 32'(push_result);
      REG_DESC0:        setup_rdata = desc_q[0];
      REG_DESC1:        setup_rdata = desc_q[1];
      REG_DESC2:        setup_rdata = desc_q[2];
      REG_DESC3:        setup_rdata = desc_q[3];
      REG_CFG:          setup_rdata = {31'd0, irc_bypass_q};
      REG_TIMEOUT:      setup_rdata = 32'(timeout_q);
      REG_RING_BASE_LO: setup_rdata = {ring_base_lo_q, 4'd0};
      REG_RING_BASE_HI: setup_rdata = 32'(ring_base_hi_q);
      REG_RING_SIZE:    setup_rdata = 32'(ring_size_q);
      REG_RING_PROD:    setup_rdata = prod_clearing ? '0 : 32'(ring_prod_i);
      REG_RING_CONS:    setup_rdata = 32'(ring_cons_q);
      REG_DISCARDS:     setup_rdata = 32'(discards_q);
      REG_WADDR:        setup_rdata = 32'(waddr_i);
      REG_WSTATUS:      setup_rdata = {28'd0, weight_lock_i, weight_ready_i};
      REG_WWRITTEN:     setup_rdata = weight_written_i[paddr_i[3]][32*paddr_i[2]+:32];
      REG_GATED: begin
        for (int d = 0; d < NumDomains; d++) begin
          if (paddr_i[5:2] == 4'(d)) begin
            setup_rdata = gated_count_i[d];
          end
        end
      end
      default:          setup_rdata = '0;
    endcase
  end

  // --------------------------------------------------------------------------
  // Access phase
  // --------------------------------------------------------------------------

  // A WDATA read waits in its access phase for the weight memory. PREADY
  // rises in the cycle after the read data returns, with PRDATA from a flop.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q       <= 1'b0;
      access_sel_q   <= REG_NONE;
      access_write_q <= 1'b0;
      size_refused_q <= 1'b0;
      pslverr_q      <= 1'b0;
      prdata_q       <= '0;
      access_root_q  <= '0;
    end else begin
      pready_q       <= (decode && !weight_read_start) || weight_read_done;
      access_sel_q   <= decode ? setup_sel : REG_NONE;
      access_write_q <= decode && pwrite_i && !setup_err && !setup_size_low;
      size_refused_q <= decode && !setup_err && setup_size_low;
      pslverr_q      <= decode && setup_err;
      if (weight_read_done) begin
        prdata_q <= weight_rdata_i;
      end else begin
        prdata_q <= (decode && !pwrite_i && !setup_err) ? setup_rdata : '0;
      end
      if (decode) begin
        access_root_q <= paddr_i[7:2];
      end
    end
  end

  assign pready_o = pready_q;
  assign pslverr_o = pslverr_q;
  assign prdata_o = prdata_q;

  assign bank_write = access && access_write_q;
  assign write_ctrl = bank_write && access_sel_q == REG_CTRL;
  assign write_cmd = bank_write && access_sel_q == REG_CMD;
  assign write_irq_status = bank_write && access_sel_q == REG_IRQ_STATUS;
  assign write_root = bank_write && access_sel_q == REG_ROOT;
  assign write_ring_reg = bank_write && (access_sel_q == REG_RING_BASE_LO ||
                                         access_sel_q == REG_RING_BASE_HI ||
                                         access_sel_q == REG_RING_SIZE);
  assign strobed = 16'(apply_strobe('0, pwdata_i, pstrb_i));

  // Ring enable is refused while the ring is misconfigured, and it stays set
  // while the writer still holds a report.
  assign ctrl_word = 2'(apply_strobe({30'd0, ring_enable_q, enable_q}, pwdata_i, pstrb_i));

  always_comb begin
    ring_enable_d    = ring_enable_q;
    ring_cfg_fail    = 1'b0;
    ring_enable_rise = 1'b0;
    if (write_ctrl) begin
      if (ctrl_word[1] && !ring_enable_q) begin
        ring_enable_d    = !ring_cfg_bad_q;
        ring_cfg_fail    = ring_cfg_bad_q;
        ring_enable_rise = !ring_cfg_bad_q;
      end else if (!ctrl_word[1] && ring_enable_q && !writer_busy_i) begin
        ring_enable_d = 1'b0;
      end
    end
  end

  // A resume is refused while the relocated ring would wrap past the top of
  // the address space, and the writer then stays halted
  assign resume_request = write_cmd && strobed[2];
  assign resume_refused = resume_request && halted_i && ring_cfg_bad_q;

  always_comb begin
    irq_enable_d = irq_enable_q;
    if (bank_write && access_sel_q == REG_IRQ_ENABLE) begin
      irq_enable_d = IrqW'(apply_strobe(32'(irq_enable_q), pwdata_i, pstrb_i));
    end
  end

  // --------------------------------------------------------------------------
  // Register bank
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_bank_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q       <= 1'b0;
      ring_enable_q  <= 1'b0;
      irq_enable_q   <= '0;
      desc_q         <= '{default: '0};
      irc_bypass_q   <= 1'b0;
      timeout_q      <= '0;
      ring_base_lo_q <= '0;
      ring_base_hi_q <= '0;
      ring_size_q    <= '0;
      ring_cons_q    <= '0;
    end else if (bank_write) begin
      ring_enable_q <= ring_enable_d;
      irq_enable_q  <= irq_enable_d;
      unique case (access_sel_q)
        REG_CTRL:  enable_q <= ctrl_word[0];
        REG_DESC0: desc_q[0] <= apply_strobe(desc_q[0], pwdata_i, pstrb_i) & Desc0Mask;
        REG_DESC1: desc_q[1] <= apply_strobe(desc_q[1], pwdata_i, pstrb_i) & Desc1Mask;
        REG_DESC2: desc_q[2] <= apply_strobe(desc_q[2], pwdata_i, pstrb_i) & Desc2Mask;
        REG_DESC3: desc_q[3] <= apply_strobe(desc_q[3], pwdata_i, pstrb_i) & Desc3Mask;
        REG_CFG:   irc_bypass_q <= apply_strobe({31'd0, irc_bypass_q}, pwdata_i, pstrb_i) != 0;
        REG_TIMEOUT: begin
          timeout_q <= TimeoutW'(apply_strobe(32'(timeout_q), pwdata_i, pstrb_i));
        end
        REG_RING_BASE_LO: begin
          ring_base_lo_q <= 28'(apply_strobe({ring_base_lo_q, 4'd0}, pwdata_i, pstrb_i) >> 4);
        end
        REG_RING_BASE_HI: begin
          ring_base_hi_q <= BaseHiW'(apply_strobe(32'(ring_base_hi_q), pwdata_i, pstrb_i));
        end
        REG_RING_SIZE: begin
          ring_size_q <= RingIdxW'(apply_strobe(32'(ring_size_q), pwdata_i, pstrb_i));
        end
        REG_RING_CONS: begin
          ring_cons_q <= RingIdxW'(apply_strobe(32'(ring_cons_q), pwdata_i, pstrb_i));
        end
        default:   ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Commands, root writes and push result
  // --------------------------------------------------------------------------

  lnt_regs_cmd u_cmd (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .write_cmd_i  (write_cmd),
      .write_root_i (write_root),
      .strobed_i    (strobed),
      .stage_tag_i  (desc_q[0][TagW-1:0]),
      .root_index_i (access_root_q),
      .resume_i     (resume_request && !resume_refused),
      .reload_i     (ring_enable_rise || (write_ring_reg && ring_enable_q)),
      .push_o       (push_o),
      .abort_o      (abort_o),
      .abort_tag_o  (abort_tag_o),
      .resume_o     (resume_o),
      .ring_reload_o(ring_reload_o),
      .root_we_o    (root_we_o),
      .root_index_o (root_index_o),
      .root_value_o (root_value_o),
      .push_done_i  (push_done_i),
      .push_reason_i(push_reason_i),
      .result_o     (push_result)
  );

  // --------------------------------------------------------------------------
  // Weight access
  // --------------------------------------------------------------------------

  lnt_regs_weight u_weight (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .decode_i       (decode),
      .access_i       (access),
      .pwrite_i       (pwrite_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .waddr_sel_i    (setup_sel == REG_WADDR),
      .wdata_sel_i    (setup_sel == REG_WDATA),
      .wcmd_sel_i     (setup_sel == REG_WCMD),
      .refused_i      (setup_err),
      .set_locked_o   (setup_set_locked),
      .read_start_o   (weight_read_start),
      .read_wait_o    (weight_read_wait),
      .read_done_o    (weight_read_done),
      .weight_req_o   (weight_req_o),
      .waddr_i        (waddr_i),
      .weight_lock_i  (weight_lock_i),
      .weight_rvalid_i(weight_rvalid_i)
  );

  // --------------------------------------------------------------------------
  // Interrupt status
  // --------------------------------------------------------------------------

  assign irq_clear = write_irq_status ? strobed[IrqW-1:0] : '0;

  lnt_regs_irq #(
      .IrqW(IrqW)
  ) u_irq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .report_done_i  (report_done_i),
      .report_status_i(report_status_i),
      .push_done_i    (push_done_i),
      .push_reason_i  (push_reason_i),
      .discard_i      (discard_i),
      .abort_miss_i   (abort_miss_i),
      .bus_error_i    (bus_error_i),
      .ring_full_i    (ring_full_i),
      .ring_cfg_i     (ring_cfg_fail || resume_refused || (access && size_refused_q)),
      .clear_i        (irq_clear),
      .enable_i       (irq_enable_d),
      .status_o       (irq_status_d),
      .irq_o          (irq_o)
  );

  // --------------------------------------------------------------------------
  // Ring configuration check and counters
  // --------------------------------------------------------------------------

  // The check is registered from the bank, which only changes on writes, so
  // it is always settled by the access phase of the next CTRL write.
  assign ring_end = {1'b0, ring_base_o} + {(AxiAddrW - RingIdxW - 3)'(0), ring_size_q, 4'd0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_cfg_bad_q <= 1'b1;
      discards_q     <= '0;
    end else begin
      ring_cfg_bad_q <= (ring_size_q < RingMin) ||
                        (ring_end[AxiAddrW] && ring_end[AxiAddrW-1:0] != '0);
      if (discard_i && discards_q != '1) begin
        discards_q <= discards_q + 16'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs to the units
  // --------------------------------------------------------------------------

  assign enable_o      = enable_q;
  assign ring_enable_o = ring_enable_q;
  assign ring_base_o   = {ring_base_hi_q, ring_base_lo_q, 4'd0};
  assign ring_size_o   = ring_size_q;
  assign ring_cons_o   = ring_cons_q;

  always_comb begin
    stage_cfg_o              = '0;
    stage_cfg_o.tag          = desc_q[0][7:0];
    stage_cfg_o.lra          = lra_e'(desc_q[0][8]);
    stage_cfg_o.kbar         = desc_q[0][13:9];
    stage_cfg_o.streams_log2 = desc_q[0][16:14];
    stage_cfg_o.symbols      = desc_q[0][20:17];
    stage_cfg_o.ncoh         = desc_q[0][24:21];
    stage_cfg_o.groups       = desc_q[0][28:25];
    stage_cfg_o.cov_src      = cov_src_e'(desc_q[0][29]);
    stage_cfg_o.cs_set       = cs_set_e'(desc_q[0][31:30]);
    stage_cfg_o.roots        = desc_q[1][6:0];
    stage_cfg_o.ncs          = desc_q[1][16:7];
    stage_cfg_o.shifts       = desc_q[1][23:17];
    stage_cfg_o.preambles    = desc_q[1][30:24];
    stage_cfg_o.threshold    = desc_q[2][15:0];
    stage_cfg_o.window       = desc_q[2][19:16];
    stage_cfg_o.ports_log2   = desc_q[2][22:20];
    stage_cfg_o.wset         = desc_q[2][23];
    stage_cfg_o.load         = desc_q[3][14:0];
    stage_cfg_o.retry_load   = desc_q[3][30:16];
    stage_cfg_o.irc_bypass   = irc_bypass_q;
    stage_cfg_o.timeout      = timeout_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(AddrWidthRange_A, AxiAddrW > 32 && AxiAddrW <= 64)
  `LNT_ASSERT(AccessAfterSetup_A, access && !$past(access) |-> $past(setup))
  `LNT_ASSERT(PaddrStable_A, access |-> $stable({paddr_i, pwrite_i}))
  `LNT_ASSERT(WriteDataStable_A, access && pwrite_i |-> $stable({pwdata_i, pstrb_i}))
  `LNT_ASSERT(ReadyOnlyInAccess_A, pready_o |-> $past(decode || weight_read_done))
  `LNT_ASSERT(RingSizeLegal_A, ring_enable_q |-> ring_size_q >= RingMin)
  `LNT_ASSERT(ReadyOnePulse_A, pready_o |=> !pready_o)
  `LNT_COVER(LateDecode_C, access && !pready_q)
  `LNT_COVER(RingSizeRefused_C, access && size_refused_q)
  `LNT_COVER(ResumeRefused_C, resume_refused)
  `LNT_ASSERT_KNOWN(ApbControlKnown_A, {psel_i, penable_i})

  // Weight access
  logic weight_write_refused;

  assign weight_write_refused = decode && pwrite_i && setup_sel == REG_WDATA && setup_set_locked;

  `LNT_ASSERT(WeightReadWaits_A, weight_read_start |-> ##[2:3] pready_o)
  `LNT_ASSERT(WeightWriteRefused_A, weight_write_refused |=> pslverr_o && !weight_req_o.data_we)
  `LNT_COVER(WeightWriteLocked_C, weight_write_refused)

endmodule
