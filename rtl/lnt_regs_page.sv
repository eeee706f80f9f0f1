// ============================================================================
// lnt_regs_page.sv : register page of one cell context
// ============================================================================

`include "lnt_assert.svh"

module lnt_regs_page
  import lnt_prach_pkg::*;
#(
    parameter int unsigned AxiAddrW = 40,
    localparam int unsigned NumSel = 2 ** $bits(reg_sel_e),
    localparam int unsigned WrittenWords = 4
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         clk_bank_i,
    // setup phase
    input  logic        [      NumSel-1:0]               read_hot_i,
    input  logic        [WrittenWords-1:0]               read_written_i,
    output logic        [            31:0]               read_data_o,
    output logic                                         ring_locked_o,
    output logic                                         size_low_o,
    // access phase
    input  logic                                         write_i,
    input  reg_sel_e                                     access_sel_i,
    input  logic                                         size_refused_i,
    input  logic        [            31:0]               wdata_i,
    input  logic        [             3:0]               strb_i,
    // queue side and report writer
    input  ctx_state_t                                   ctx_state_i,
    input  ring_state_t                                  ring_state_i,
    output ctx_cmd_t                                     ctx_cmd_o,
    output logic                                         enable_o,
    output ring_cfg_t                                    ring_cfg_o,
    output logic        [    AxiAddrW-1:0]               ring_base_o,
    output occ_cfg_t                                     stage_cfg_o,
    // weight window
    input  logic        [ WeightAddrW-1:0]               waddr_i,
    input  logic        [  WeightSets-1:0]               weight_ready_i,
    input  logic        [  WeightSets-1:0][MaxPorts-1:0] weight_written_i,
    input  logic        [  WeightSets-1:0]               push_lock_i,
    output logic        [  WeightSets-1:0]               weight_lock_o,
    // interrupt
    output logic                                         pending_o
);

  localparam int unsigned BaseHiW = AxiAddrW - 32;
  localparam int unsigned IrqW = 8;
  localparam logic [RingIdxW-1:0] RingMin = RingIdxW'(MinRingRecords);

  // Writable bits of the descriptor words
  localparam logic [31:0] Desc0Mask = 32'hFFFF_FFFF;
  localparam logic [31:0] Desc1Mask = 32'h7FFF_FFFF;
  localparam logic [31:0] Desc2Mask = 32'h00FF_FFFF;
  localparam logic [31:0] Desc3Mask = 32'h7FFF_7FFF;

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

  // Register bank
  logic                enable_q;
  logic                ring_enable_q;
  logic [    IrqW-1:0] irq_enable_q;
  logic [        31:0] desc_q           [     4];
  logic                irc_bypass_q;
  logic [TimeoutW-1:0] timeout_q;
  logic [        31:4] ring_base_lo_q;
  logic [ BaseHiW-1:0] ring_base_hi_q;
  logic [RingIdxW-1:0] ring_size_q;
  logic [RingIdxW-1:0] ring_cons_q;

  // Access decode
  logic                write_ctrl;
  logic                write_cmd;
  logic                write_ring_reg;
  logic [        15:0] strobed;
  logic [         1:0] ctrl_word;
  logic                ring_enable_d;
  logic                ring_cfg_fail;
  logic                ring_enable_rise;
  logic                reset_access;
  logic                resume_request;
  logic                resume_refused;
  logic [    IrqW-1:0] irq_enable_d;
  logic [    IrqW-1:0] irq_clear;
  logic                report_event;
  logic                bus_error_event;
  logic                ring_full_event;

  // Always-on state
  logic                resetting;
  logic                resume_pulse;
  logic                reload_pulse;
  logic                prod_clearing;
  logic [        15:0] push_result;
  logic [    IrqW-1:0] irq_status;
  logic                ring_cfg_bad_q;
  logic [  AxiAddrW:0] ring_end;
  logic [        15:0] discards_q;
  logic [RingIdxW-1:0] setup_size;
  logic                idle;

  // Read word
  logic [        31:0] read_words       [NumSel];
  logic [        31:0] read_word;

  // --------------------------------------------------------------------------
  // Setup phase
  // --------------------------------------------------------------------------

  // Ring registers are locked while the writer may use them
  assign ring_locked_o = ring_enable_q && !ring_state_i.halted;

  // Ring size as it would be written, refused below the minimum
  assign setup_size = RingIdxW'(apply_strobe(32'(ring_size_q), wdata_i, strb_i));
  assign size_low_o = setup_size < RingMin;

  // The producer index clears at the end of the cycle of a reload or resume
  assign prod_clearing = (reload_pulse && ring_state_i.reload_clears) ||
                         (resume_pulse && ring_state_i.resume_clears);

  assign idle = ctx_state_i.count == '0 && !ctx_state_i.open && !resetting;

  // Status words are read with the events of the setup cycle already applied.
  // The selects are zero unless this page is read, so the word is zero then.
  always_comb begin
    read_words = '{default: '0};
    read_words[REG_CTRL] = {30'd0, ring_enable_q, enable_q};
    read_words[REG_STATUS] = {
      21'd0,
      resetting,
      ring_state_i.busy,
      5'(ctx_state_i.count),
      ctx_state_i.queue_full,
      ring_state_i.halted,
      ring_state_i.ring_full,
      idle
    };
    read_words[REG_IRQ_STATUS] = 32'(irq_status);
    read_words[REG_IRQ_ENABLE] = 32'(irq_enable_q);
    read_words[REG_PUSH_RESULT] = 32'(push_result);
    read_words[REG_DESC0] = desc_q[0];
    read_words[REG_DESC1] = desc_q[1];
    read_words[REG_DESC2] = desc_q[2];
    read_words[REG_DESC3] = desc_q[3];
    read_words[REG_CFG] = {31'd0, irc_bypass_q};
    read_words[REG_TIMEOUT] = 32'(timeout_q);
    read_words[REG_RING_BASE_LO] = {ring_base_lo_q, 4'd0};
    read_words[REG_RING_BASE_HI] = 32'(ring_base_hi_q);
    read_words[REG_RING_SIZE] = 32'(ring_size_q);
    read_words[REG_RING_PROD] = prod_clearing ? '0 : 32'(ring_state_i.prod);
    read_words[REG_RING_CONS] = 32'(ring_cons_q);
    read_words[REG_DISCARDS] = 32'(discards_q);
    read_words[REG_WADDR] = 32'(waddr_i);
    read_words[REG_WSTATUS] = {28'd0, weight_lock_o, weight_ready_i};
  end

  always_comb begin
    read_word = '0;
    for (int r = 0; r < NumSel; r++) begin
      read_word = read_word | ({32{read_hot_i[r]}} & read_words[r]);
    end
    for (int w = 0; w < WrittenWords; w++) begin
      read_word = read_word | ({32{read_written_i[w]}} & weight_written_i[w/2][32*(w%2)+:32]);
    end
  end

  assign read_data_o = read_word;

  // --------------------------------------------------------------------------
  // Access phase
  // --------------------------------------------------------------------------

  assign write_ctrl = write_i && access_sel_i == REG_CTRL;
  assign write_cmd = write_i && access_sel_i == REG_CMD;
  assign write_ring_reg = write_i && (access_sel_i == REG_RING_BASE_LO ||
                                      access_sel_i == REG_RING_BASE_HI ||
                                      access_sel_i == REG_RING_SIZE);
  assign strobed = 16'(apply_strobe('0, wdata_i, strb_i));
  assign ctrl_word = 2'(apply_strobe({30'd0, ring_enable_q, enable_q}, wdata_i, strb_i));

  // Ring enable is refused while the ring is misconfigured or the context is
  // resetting, and it stays set while the writer still holds a report of the
  // context. The context reset clears it.
  always_comb begin
    ring_enable_d    = ring_enable_q;
    ring_cfg_fail    = 1'b0;
    ring_enable_rise = 1'b0;
    if (reset_access) begin
      ring_enable_d = 1'b0;
    end else if (write_ctrl) begin
      if (ctrl_word[1] && !ring_enable_q && !resetting) begin
        ring_enable_d    = !ring_cfg_bad_q;
        ring_cfg_fail    = ring_cfg_bad_q;
        ring_enable_rise = !ring_cfg_bad_q;
      end else if (!ctrl_word[1] && ring_enable_q && !ring_state_i.busy) begin
        ring_enable_d = 1'b0;
      end
    end
  end

  // A resume is ignored while the context is resetting, and refused while
  // the relocated ring would wrap past the top of the address space
  assign resume_request = write_cmd && strobed[2] && !strobed[3] && !resetting;
  assign resume_refused = resume_request && ring_state_i.halted && ring_cfg_bad_q;

  always_comb begin
    irq_enable_d = irq_enable_q;
    if (write_i && access_sel_i == REG_IRQ_ENABLE) begin
      irq_enable_d = IrqW'(apply_strobe(32'(irq_enable_q), wdata_i, strb_i));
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
    end else if (write_i) begin
      ring_enable_q <= ring_enable_d;
      irq_enable_q  <= irq_enable_d;
      unique case (access_sel_i)
        REG_CTRL:  enable_q <= ctrl_word[0];
        REG_CMD: begin
          if (strobed[3]) begin
            ring_cons_q <= '0;
          end
        end
        REG_DESC0: desc_q[0] <= apply_strobe(desc_q[0], wdata_i, strb_i) & Desc0Mask;
        REG_DESC1: desc_q[1] <= apply_strobe(desc_q[1], wdata_i, strb_i) & Desc1Mask;
        REG_DESC2: desc_q[2] <= apply_strobe(desc_q[2], wdata_i, strb_i) & Desc2Mask;
        REG_DESC3: desc_q[3] <= apply_strobe(desc_q[3], wdata_i, strb_i) & Desc3Mask;
        REG_CFG:   irc_bypass_q <= strb_i[0] ? wdata_i[0] : irc_bypass_q;
        REG_TIMEOUT: begin
          timeout_q <= TimeoutW'(apply_strobe(32'(timeout_q), wdata_i, strb_i));
        end
        REG_RING_BASE_LO: begin
          ring_base_lo_q <= 28'(apply_strobe({ring_base_lo_q, 4'd0}, wdata_i, strb_i) >> 4);
        end
        REG_RING_BASE_HI: begin
          ring_base_hi_q <= BaseHiW'(apply_strobe(32'(ring_base_hi_q), wdata_i, strb_i));
        end
        REG_RING_SIZE: begin
          ring_size_q <= RingIdxW'(apply_strobe(32'(ring_size_q), wdata_i, strb_i));
        end
        REG_RING_CONS: begin
          ring_cons_q <= RingIdxW'(apply_strobe(32'(ring_cons_q), wdata_i, strb_i));
        end
        default:   ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Commands and push result
  // --------------------------------------------------------------------------

  lnt_regs_cmd u_cmd (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .write_cmd_i   (write_cmd),
      .push_bit_i    (strobed[0]),
      .abort_bit_i   (strobed[1]),
      .reset_bit_i   (strobed[3]),
      .abort_tag_i   (strobed[15:8]),
      .stage_tag_i   (desc_q[0][TagW-1:0]),
      .resume_i      (resume_request && !resume_refused),
      .reload_i      (ring_enable_rise || (write_ring_reg && ring_enable_q)),
      .resetting_i   (ctx_state_i.resetting),
      .ctx_cmd_o     (ctx_cmd_o),
      .resume_o      (resume_pulse),
      .ring_reload_o (reload_pulse),
      .resetting_o   (resetting),
      .reset_access_o(reset_access),
      .push_done_i   (ctx_state_i.push_done),
      .push_reason_i (ctx_state_i.push_reason),
      .result_o      (push_result)
  );

  // --------------------------------------------------------------------------
  // Interrupt status
  // --------------------------------------------------------------------------

  assign irq_clear = (write_i && access_sel_i == REG_IRQ_STATUS) ? strobed[IrqW-1:0] : '0;

  // The writer takes a context reset two cycles after its access phase, so a
  // commit or a response can still arrive once the status has been cleared.
  // Writer events are ignored while the context is resetting.
  assign report_event    = ring_state_i.report_done && !resetting;
  assign bus_error_event = ring_state_i.bus_error && !resetting;
  assign ring_full_event = ring_state_i.ring_full && !resetting;

  lnt_regs_irq #(
      .IrqW(IrqW)
  ) u_irq (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .report_done_i  (report_event),
      .report_status_i(ring_state_i.report_status),
      .push_done_i    (ctx_state_i.push_done),
      .push_reason_i  (ctx_state_i.push_reason),
      .discard_i      (ctx_state_i.discard),
      .abort_miss_i   (ctx_state_i.abort_miss),
      .bus_error_i    (bus_error_event),
      .ring_full_i    (ring_full_event),
      .ring_cfg_i     (ring_cfg_fail || resume_refused || size_refused_i),
      .reset_i        (reset_access),
      .clear_i        (irq_clear),
      .enable_i       (irq_enable_d),
      .status_o       (irq_status),
      .pending_o      (pending_o)
  );

  // --------------------------------------------------------------------------
  // Ring configuration check and discard counter
  // --------------------------------------------------------------------------

  // The check is registered from the bank, which only changes on writes, so
  // it is always settled by the access phase of the next CTRL write
  assign ring_end = {1'b0, ring_base_o} + {(AxiAddrW - RingIdxW - 3)'(0), ring_size_q, 4'd0};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_cfg_bad_q <= 1'b1;
      discards_q     <= '0;
    end else begin
      ring_cfg_bad_q <= (ring_size_q < RingMin) ||
                        (ring_end[AxiAddrW] && ring_end[AxiAddrW-1:0] != '0);
      if (reset_access) begin
        discards_q <= '0;
      end else if (ctx_state_i.discard && discards_q != '1) begin
        discards_q <= discards_q + 16'd1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  assign enable_o          = enable_q;
  assign weight_lock_o     = ctx_state_i.weight_lock | push_lock_i;
  assign ring_base_o       = {ring_base_hi_q, ring_base_lo_q, 4'd0};
  assign ring_cfg_o.enable = ring_enable_q;
  assign ring_cfg_o.size   = ring_size_q;
  assign ring_cfg_o.cons   = ring_cons_q;
  assign ring_cfg_o.reload = reload_pulse;
  assign ring_cfg_o.resume = resume_pulse;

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
  `LNT_ASSERT(RingSizeLegal_A, ring_enable_q |-> ring_size_q >= RingMin)
  `LNT_ASSERT(ResetDisablesRing_A, reset_access |=> !ring_enable_q && ring_cons_q == '0)
  `LNT_ASSERT(ResetClearsDiscards_A, reset_access |=> discards_q == '0)
  `LNT_ASSERT(NoRingEnableWhileResetting_A, $rose(ring_enable_q) |-> !$past(resetting))
  `LNT_COVER(RingSizeRefused_C, size_refused_i)
  `LNT_COVER(ResumeRefused_C, resume_refused)
  `LNT_COVER(ResumeIgnored_C, write_cmd && strobed[2] && resetting)

endmodule
