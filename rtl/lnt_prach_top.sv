// ============================================================================
// lnt_prach_top.sv : PRACH receiver top level
// ============================================================================

`include "lnt_assert.svh"

module lnt_prach_top
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NUM_STREAMS  = 16,
    parameter int unsigned NUM_CONTEXTS = 4,
    parameter int unsigned AXI_ADDR_W   = 40
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  test_en_i,
    // sample stream
    input  logic                  s_axis_tvalid_i,
    output logic                  s_axis_tready_o,
    input  logic [ AxisDataW-1:0] s_axis_tdata_i,
    input  logic [ AxisUserW-1:0] s_axis_tuser_i,
    input  logic                  s_axis_tlast_i,
    // APB4 completer
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [  ApbAddrW-1:0] paddr_i,
    input  logic [  ApbDataW-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [  ApbDataW-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,
    // AXI4 manager, write channels only
    output logic [    AxiIdW-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [           7:0] m_axi_awlen_o,
    output logic [           2:0] m_axi_awsize_o,
    output logic [           1:0] m_axi_awburst_o,
    output logic [           3:0] m_axi_awcache_o,
    output logic [           2:0] m_axi_awprot_o,
    output logic                  m_axi_awvalid_o,
    input  logic                  m_axi_awready_i,
    output logic [  AxiDataW-1:0] m_axi_wdata_o,
    output logic [  AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                  m_axi_wlast_o,
    output logic                  m_axi_wvalid_o,
    input  logic                  m_axi_wready_i,
    input  logic [    AxiIdW-1:0] m_axi_bid_i,
    input  logic [           1:0] m_axi_bresp_i,
    input  logic                  m_axi_bvalid_i,
    output logic                  m_axi_bready_o,
    output logic                  irq_o
);

  localparam int unsigned Lanes = (NUM_STREAMS == 16) ? 2 : 1;
  localparam int unsigned Contexts = NUM_CONTEXTS;

  // One bit per context
  typedef logic [Contexts-1:0] ctx_mask_t;

  // Written flags of the weight sets, one per set and port
  typedef logic [WeightSets-1:0][MaxPorts-1:0] weight_flags_t;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  // Port handshakes before the reset qualifier
  logic                             pready_unit;
  logic                             irq_unit;
  logic                             s_axis_tready_unit;
  logic                             m_axi_awvalid_unit;
  logic                             m_axi_wvalid_unit;
  logic                             m_axi_bready_unit;

  // Reset and clocks
  logic                             rst_n;
  logic                             gate_open;
  logic                             rst_sync_n;
  logic                             dom_clk            [  NumDomains];
  domain_mask_t                     dom_req;
  domain_mask_t                     dom_en;
  logic           [           31:0] gated_count        [  NumDomains];

  // Register file and descriptor queue
  logic                             push;
  occ_cfg_t                         stage_cfg;
  logic                             root_we;
  logic           [            5:0] root_windex;
  logic           [      RootW-1:0] root_wvalue;
  logic           [            4:0] queue_count;
  logic                             enable;
  logic                             idle;
  logic           [ AXI_ADDR_W-1:0] ring_base          [NUM_CONTEXTS];
  occ_cfg_t                         entry_cfg          [  QueueDepth];
  logic                             data_adv;
  logic                             root_re;
  logic           [  RootSlotW-1:0] root_slot;
  logic           [            5:0] root_rindex;
  logic           [      RootW-1:0] root_value;

  // Contexts, descriptor pool and report order on the queue side
  ctx_cmd_t                         ctx_cmd            [    Contexts];
  ctx_mask_t                        ctx_enable;
  logic                             ctx_enable_page    [    Contexts];
  logic           [     QuotaW-1:0] quota              [    Contexts];
  context_t                         root_ctx;
  ctx_state_t                       ctx_state          [    Contexts];
  ctx_mask_t                        ctx_resetting;
  ctx_mask_t                        ctx_drop;
  ctx_mask_t                        ctx_reset;
  ctx_mask_t                        ctx_quiet;
  ctx_mask_t                        ctx_open;
  ctx_mask_t                        ctx_discard;
  logic                             discard_unknown;
  ring_cfg_t                        ring_cfg           [    Contexts];
  ring_state_t                      ring_state         [    Contexts];
  ctx_mask_t                        ctx_abort_miss;
  ctx_mask_t                        proc_busy;
  logic           [ QueueDepth-1:0] entry_live;
  logic           [ QueueDepth-1:0] entry_waiting;
  logic           [ QueueDepth-1:0] entry_started;
  logic           [ QueueDepth-1:0] entry_older        [  QueueDepth];
  logic           [ QueueDepth-1:0] settle;
  logic           [ QueueDepth-1:0] reset_stale;
  logic           [ QueueDepth-1:0] ingress_held;
  ctx_mask_t                        ctx_stale;
  logic           [ QueueDepth-1:0] det_next;
  logic                             waiting_aborted;
  entry_t                           data_adv_entry;
  entry_t                           report_start_entry;
  logic                             commit;
  entry_t                           commit_entry;
  entry_t                           det_flush_entry;

  // Ingress and buffer
  logic                             ingress_wake;
  logic                             ingress_req;
  logic                             head_aborted;
  logic                             ingress_active;
  logic           [ QueueDepth-1:0] aborted;
  logic           [            1:0] half_free;
  logic           [            1:0] half_proc;
  entry_t                           half_index         [           2];
  logic                             claim;
  logic                             claim_half;
  entry_t                           claim_index;
  logic                             handover;
  logic                             in_release;
  logic                             own_half;
  entry_t                           own_index;
  buf_req_t                         in_req             [ NUM_STREAMS];
  buf_word_t                        in_rdata           [ NUM_STREAMS];
  logic                             in_half;
  logic                             result_valid;
  logic                             result_ready;
  ingress_done_t                    result;
  logic           [            1:0] proc_release;
  entry_t                           proc_release_index [           2];
  buf_req_t                         proc_req           [           2] [   NUM_STREAMS];
  buf_word_t                        proc_rdata         [           2] [   NUM_STREAMS];
  logic                             white_half;
  logic                             corr_half;
  logic                             cov_sel;
  logic                             cov_half;
  logic                             comb_sel;
  logic                             corr_sel;

  // Beam datapath and weight sets
  logic                             beam_wake;
  logic                             beam_start;
  beam_occ_t                        beam_occ;
  logic                             beam_valid;
  logic                             beam_ready;
  beam_beat_t                       beam_beat;
  logic                             beam_busy;
  logic                             beam_clk_req;
  stream_exp_t                      beam_exp;
  buf_req_t                         beam_req           [ NUM_STREAMS];
  weight_req_t                      weight_req;
  logic                             weight_access;
  logic           [WeightAddrW-1:0] waddr              [NUM_CONTEXTS];
  logic           [   ApbDataW-1:0] weight_rdata;
  logic                             weight_rvalid;
  logic           [ WeightSets-1:0] weight_ready       [NUM_CONTEXTS];
  weight_flags_t                    weight_written     [NUM_CONTEXTS];
  logic                             weight_clk_req;

  // Sequencer
  domain_mask_t                     seq_wake;
  logic                             regs_req;
  logic                             apb_weight_req;

  // Covariance and Cholesky
  logic                             cov_start;
  logic                             cov_flush;
  occ_ctx_t                         cov_ctx;
  logic                             cov_busy;
  logic                             cov_done;
  buf_req_t                         cov_req            [ NUM_STREAMS];
  buf_word_t                        cov_rdata          [ NUM_STREAMS];
  logic                             rdd_valid;
  logic                             rdd_ready;
  rdd_entry_t                       rdd;
  logic                             chol_start;
  logic                             chol_flush;
  logic                             chol_busy;
  logic                             chol_done;
  logic                             chol_rdd_ready;
  logic                             chol_factor_valid;
  logic                             chol_factor_ready;
  factor_entry_t                    factor;
  factor_status_t                   factor_status;
  // Failed attempts and report tags are for tests and coverage only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                             pivot_fail;
  logic           [       TagW-1:0] report_tag;
  /* verilator lint_on UNUSEDSIGNAL */

  // Combiner and whitener
  logic                             comb_start;
  logic                             comb_flush;
  occ_ctx_t                         white_ctx;
  logic                             comb_busy;
  logic                             comb_done;
  buf_req_t                         comb_req           [ NUM_STREAMS];
  buf_word_t                        comb_rdata         [ NUM_STREAMS];
  logic                             beat_valid;
  logic                             beat_ready;
  comb_meta_t                       beat_meta;
  iq15_t                            beat_data          [ NUM_STREAMS] [SamplesPerBeat];
  logic                             wb_valid;
  logic                             wb_ready;
  buf_req_t                         wb_req             [ NUM_STREAMS];
  logic                             white_start;
  logic                             white_flush;
  logic                             white_busy;
  logic                             white_done;
  logic                             white_factor_valid;
  logic                             white_factor_ready;
  logic                             factor_pair;
  logic                             factor_link;
  rexp_wr_t                         rexp_wr;
  wexp_t                            white_exp_max;
  logic                             white_sat;

  // Correlator and inverse FFT
  logic                             corr_start;
  logic                             corr_flush;
  occ_ctx_t                         corr_ctx;
  logic                             corr_busy;
  logic                             corr_done;
  logic                             corr_read_done;
  buf_req_t                         corr_req           [ NUM_STREAMS];
  buf_word_t                        corr_rdata         [ NUM_STREAMS];
  logic           [       RowW-1:0] rexp_row           [       Lanes];
  wexp_t                            rexp               [       Lanes];
  logic                             xf_valid;
  logic                             xf_ready;
  cplx18_t                          xf_data            [       Lanes] [SamplesPerBeat];
  xf_meta_t                         xf_meta;
  logic                             xf_long;
  logic                             xf_first;
  logic                             xf_last;
  logic                             ifft_in_valid;
  logic                             ifft_in_ready;
  cplx18_t                          ifft_in_data       [       Lanes] [SamplesPerBeat];
  xf_meta_t                         ifft_in_meta;
  logic                             ifft_in_long;
  logic                             ifft_in_first;
  logic                             ifft_in_last;
  logic                             ifft_busy;
  logic                             ifft_out_valid;
  logic                             ifft_out_ready;
  cplx18_t                          ifft_out_data      [       Lanes] [SamplesPerBeat];
  logic           [   PdpWordW-1:0] ifft_out_word;
  xf_meta_t                         ifft_out_meta;
  logic                             ifft_out_first;
  logic                             ifft_out_last;
  logic                             plan_valid;
  logic                             plan_ready;
  plan_item_t                       plan_item;

  // Detector and report writer
  logic                             det_busy;
  logic                             job_valid;
  logic                             job_ready;
  logic                             det_job_ready;
  logic                             job_link;
  det_job_t                         job;
  logic                             det_flush;
  logic                             det_in_ready;
  logic                             det_plan_ready;
  logic                             rec_valid;
  logic                             rec_ready;
  store_rec_t                       rec;
  logic                             report_start;
  logic                             report_drop;
  logic                             rpt_busy;
  logic                             rpt_rec_ready;

  // Cross-domain handshakes
  logic                             rdd_link;
  logic                             pdp_long;
  logic                             pdp_link;
  logic                             plan_link;
  logic                             rec_link;

  // --------------------------------------------------------------------------
  // Reset and power
  // --------------------------------------------------------------------------

  lnt_rst_sync u_rst_sync (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_en_i),
      .rst_no     (rst_sync_n)
  );

  // The input reset is ANDed in so that reset is asserted from time zero in
  // simulation, before the synchronizer flops have seen a clock edge. Release
  // still comes from the synchronizer.
  assign rst_n = rst_sync_n && rst_ni;

  // Every domain runs from the cycle after its request, so the sequencer
  // raises its requests one cycle ahead of a start. TVALID and an abort of
  // the oldest waiting descriptor wake the ingress here rather than through
  // the unit, which keeps the unit ports registered.
  assign head_aborted = waiting_aborted;
  assign ingress_req = ingress_wake || s_axis_tvalid_i || head_aborted;

  always_comb begin
    push = 1'b0;
    for (int c = 0; c < Contexts; c++) begin
      push |= ctx_cmd[c].push;
    end
  end

  always_comb begin
    dom_req              = seq_wake;
    dom_req[DOM_REGS]    = regs_req;
    dom_req[DOM_DESC]    = push || root_we || seq_wake[DOM_DESC] || corr_busy;
    dom_req[DOM_INGRESS] = ingress_req;
    dom_req[DOM_BUFFER]  = ingress_req || seq_wake[DOM_BUFFER] || beam_busy;
    dom_req[DOM_COV]     = seq_wake[DOM_COV] || cov_busy;
    dom_req[DOM_CHOL]    = seq_wake[DOM_CHOL] || chol_busy;
    dom_req[DOM_WHITE]   = seq_wake[DOM_WHITE] || comb_busy || white_busy;
    dom_req[DOM_CORR]    = seq_wake[DOM_CORR] || corr_busy;
    dom_req[DOM_IFFT]    = seq_wake[DOM_IFFT] || ifft_busy || xf_valid;
    dom_req[DOM_DET]     = seq_wake[DOM_DET] || det_busy || ifft_out_valid || plan_valid;
    // A register write may pulse the ring reload or resume, so the writer
    // clock runs in the cycle after every register bank write.
    dom_req[DOM_RPT]     = rpt_busy || rec_valid || dom_en[DOM_REGS] || (ctx_drop != '0);
    dom_req[DOM_BEAM]    = beam_wake || beam_clk_req || beam_busy;
    // The setup-phase decode clocks the access phase, in which the register
    // file presents the request, and the request clocks the cycle after it
    // for the read data
    dom_req[DOM_WEIGHT]  = apb_weight_req || weight_access || weight_clk_req;
  end

  assign weight_access = weight_req.addr_we || weight_req.data_we || weight_req.data_re
                         || (|weight_req.ready_set);

  lnt_apb_clk_req u_apb_clk_req (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .psel_i      (psel_i),
      .penable_i   (penable_i),
      .pwrite_i    (pwrite_i),
      .paddr_i     (paddr_i),
      .pready_i    (pready_unit),
      .req_o       (regs_req),
      .weight_req_o(apb_weight_req)
  );

  // The clock gates are held open in reset so that every gated flop sees
  // clock edges while its reset is low. This keeps simulation of the gated
  // domains independent of the reset having a falling edge.
  assign gate_open = test_en_i || !rst_n;

  lnt_pwr #(
      .NumDomains(NumDomains)
  ) u_pwr (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .test_en_i    (gate_open),
      .req_i        (dom_req),
      .clk_o        (dom_clk),
      .en_o         (dom_en),
      .gated_count_o(gated_count)
  );

  // --------------------------------------------------------------------------
  // Register file and descriptor queue
  // --------------------------------------------------------------------------

  lnt_regs #(
      .NumStreams (NUM_STREAMS),
      .NumContexts(NUM_CONTEXTS),
      .AxiAddrW   (AXI_ADDR_W)
  ) u_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .clk_bank_i       (dom_clk[DOM_REGS]),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .prdata_o         (prdata_o),
      .pready_o         (pready_unit),
      .pslverr_o        (pslverr_o),
      .ctx_cmd_o        (ctx_cmd),
      .stage_cfg_o      (stage_cfg),
      .root_we_o        (root_we),
      .root_ctx_o       (root_ctx),
      .root_index_o     (root_windex),
      .root_value_o     (root_wvalue),
      .enable_o         (enable),
      .ctx_enable_o     (ctx_enable_page),
      .quota_o          (quota),
      .ring_cfg_o       (ring_cfg),
      .ring_base_o      (ring_base),
      .ctx_state_i      (ctx_state),
      .discard_unknown_i(discard_unknown),
      .ring_state_i     (ring_state),
      .idle_i           (idle),
      .writer_busy_i    (rpt_busy),
      .weight_req_o     (weight_req),
      .waddr_i          (waddr),
      .weight_rdata_i   (weight_rdata),
      .weight_rvalid_i  (weight_rvalid),
      .weight_ready_i   (weight_ready),
      .weight_written_i (weight_written),
      .gated_count_i    (gated_count),
      .irq_o            (irq_unit)
  );

  for (genvar c = 0; c < Contexts; c++) begin : gen_ctx_enable
    assign ctx_enable[c] = ctx_enable_page[c];
  end

  lnt_desc_q #(
      .NumStreams (NUM_STREAMS),
      .NumContexts(NUM_CONTEXTS)
  ) u_desc_q (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .clk_store_i         (dom_clk[DOM_DESC]),
      .enable_i            (enable),
      .ctx_enable_i        (ctx_enable),
      .quota_i             (quota),
      .ctx_cmd_i           (ctx_cmd),
      .stage_cfg_i         (stage_cfg),
      .root_we_i           (root_we),
      .root_ctx_i          (root_ctx),
      .root_index_i        (root_windex),
      .root_value_i        (root_wvalue),
      .ctx_state_o         (ctx_state),
      .ctx_resetting_o     (ctx_resetting),
      .ctx_drop_o          (ctx_drop),
      .ctx_stale_i         (ctx_stale),
      .count_o             (queue_count),
      .entry_cfg_o         (entry_cfg),
      .entry_live_o        (entry_live),
      .entry_waiting_o     (entry_waiting),
      .entry_started_o     (entry_started),
      .entry_older_o       (entry_older),
      .waiting_aborted_o   (waiting_aborted),
      .reset_stale_o       (reset_stale),
      .data_adv_i          (data_adv),
      .data_adv_entry_i    (data_adv_entry),
      .ingress_valid_i     (result_valid),
      .ingress_ready_i     (result_ready),
      .ingress_entry_i     (result.entry),
      .ingress_status_i    (result.status),
      .ingress_discard_i   (ctx_discard),
      .ingress_open_i      (ctx_open),
      .ingress_held_i      (ingress_held),
      .aborted_i           (aborted),
      .settle_i            (settle),
      .det_next_i          (det_next),
      .abort_miss_i        (ctx_abort_miss),
      .proc_busy_i         (proc_busy),
      .report_start_i      (report_start),
      .report_start_entry_i(report_start_entry),
      .commit_i            (commit),
      .commit_entry_i      (commit_entry),
      .ctx_quiet_i         (ctx_quiet),
      .weight_ready_i      (weight_ready),
      .root_re_i           (root_re),
      .root_slot_i         (root_slot),
      .root_rindex_i       (root_rindex),
      .root_o              (root_value)
  );

  // --------------------------------------------------------------------------
  // Ingress and occasion buffer
  // --------------------------------------------------------------------------

  lnt_ingress #(
      .NumStreams (NUM_STREAMS),
      .NumContexts(NUM_CONTEXTS)
  ) u_ingress (
      .clk_i            (dom_clk[DOM_INGRESS]),
      .rst_ni           (rst_n),
      .domain_en_i      (dom_en[DOM_INGRESS]),
      .wake_o           (ingress_wake),
      .active_o         (ingress_active),
      .s_axis_tvalid_i  (s_axis_tvalid_i),
      .s_axis_tready_o  (s_axis_tready_unit),
      .s_axis_tdata_i   (s_axis_tdata_i),
      .s_axis_tuser_i   (s_axis_tuser_i),
      .s_axis_tlast_i   (s_axis_tlast_i),
      .entry_cfg_i      (entry_cfg),
      .entry_waiting_i  (entry_waiting),
      .entry_older_i    (entry_older),
      .aborted_i        (aborted),
      .ctx_enable_i     (ctx_enable),
      .ctx_resetting_i  (ctx_resetting),
      .data_adv_o       (data_adv),
      .data_adv_entry_o (data_adv_entry),
      .discard_o        (ctx_discard),
      .discard_unknown_o(discard_unknown),
      .ctx_open_o       (ctx_open),
      .entry_held_o     (ingress_held),
      .half_free_i      (half_free),
      .claim_o          (claim),
      .claim_half_o     (claim_half),
      .claim_index_o    (claim_index),
      .handover_o       (handover),
      .release_o        (in_release),
      .own_half_o       (own_half),
      .own_index_o      (own_index),
      .buf_req_o        (in_req),
      .buf_half_o       (in_half),
      .beam_wake_o      (beam_wake),
      .beam_start_o     (beam_start),
      .beam_occ_o       (beam_occ),
      .beam_valid_o     (beam_valid),
      .beam_ready_i     (beam_ready),
      .beam_beat_o      (beam_beat),
      .beam_busy_i      (beam_busy),
      .beam_exp_i       (beam_exp),
      .beam_req_i       (beam_req),
      .done_valid_o     (result_valid),
      .done_ready_i     (result_ready),
      .done_o           (result)
  );

  lnt_occ_buf #(
      .NumStreams(NUM_STREAMS),
      .Lanes     (Lanes)
  ) u_occ_buf (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .clk_mem_i           (dom_clk[DOM_BUFFER]),
      .in_req_i            (in_req),
      .in_half_i           (in_half),
      .in_rdata_o          (in_rdata),
      .proc_req_i          (proc_req),
      .proc_rdata_o        (proc_rdata),
      .rexp_wr_i           (rexp_wr),
      .rexp_wr_half_i      (white_half),
      .rexp_rd_half_i      (corr_half),
      .rexp_rd_row_i       (rexp_row),
      .rexp_rd_o           (rexp),
      .claim_i             (claim),
      .claim_half_i        (claim_half),
      .claim_index_i       (claim_index),
      .in_handover_i       (handover),
      .in_release_i        (in_release),
      .in_half_sel_i       (own_half),
      .in_index_i          (own_index),
      .proc_release_i      (proc_release),
      .proc_release_index_i(proc_release_index),
      .half_free_o         (half_free),
      .half_proc_o         (half_proc),
      .half_index_o        (half_index)
  );

  // The beam datapath stores its beams through the ingress half of the
  // buffer, and its occasion and beats come from the ingress
  lnt_beam #(
      .NumStreams (NUM_STREAMS),
      .NumContexts(NUM_CONTEXTS)
  ) u_beam (
      .rst_ni          (rst_n),
      .clk_beam_i      (dom_clk[DOM_BEAM]),
      .clk_weight_i    (dom_clk[DOM_WEIGHT]),
      .weight_req_i    (weight_req),
      .waddr_o         (waddr),
      .weight_rdata_o  (weight_rdata),
      .weight_rvalid_o (weight_rvalid),
      .weight_ready_o  (weight_ready),
      .weight_written_o(weight_written),
      .weight_clk_req_o(weight_clk_req),
      .occ_start_i     (beam_start),
      .occ_i           (beam_occ),
      .beat_valid_i    (beam_valid),
      .beat_ready_o    (beam_ready),
      .beat_i          (beam_beat),
      .busy_o          (beam_busy),
      .clk_req_o       (beam_clk_req),
      .beam_exp_o      (beam_exp),
      .buf_req_o       (beam_req),
      .buf_rdata_i     (in_rdata)
  );

  lnt_buf_mux #(
      .NumStreams(NUM_STREAMS)
  ) u_buf_mux (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .cov_sel_i   (cov_sel),
      .cov_half_i  (cov_half),
      .comb_sel_i  (comb_sel),
      .comb_half_i (white_half),
      .corr_sel_i  (corr_sel),
      .corr_half_i (corr_half),
      .cov_req_i   (cov_req),
      .cov_rdata_o (cov_rdata),
      .comb_req_i  (comb_req),
      .comb_rdata_o(comb_rdata),
      .corr_req_i  (corr_req),
      .corr_rdata_o(corr_rdata),
      .half_req_o  (proc_req),
      .half_rdata_i(proc_rdata)
  );

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------

  lnt_seq #(
      .NumStreams (NUM_STREAMS),
      .Lanes      (Lanes),
      .NumContexts(NUM_CONTEXTS)
  ) u_seq (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .domain_en_i         (dom_en),
      .wake_o              (seq_wake),
      .idle_o              (idle),
      .result_valid_i      (result_valid),
      .result_ready_o      (result_ready),
      .result_i            (result),
      .ingress_active_i    (ingress_active),
      .entry_cfg_i         (entry_cfg),
      .entry_live_i        (entry_live),
      .entry_started_i     (entry_started),
      .entry_older_i       (entry_older),
      .queue_count_i       (queue_count),
      .aborted_o           (aborted),
      .settle_o            (settle),
      .reset_stale_i       (reset_stale),
      .ctx_stale_o         (ctx_stale),
      .ctx_cmd_i           (ctx_cmd),
      .ctx_resetting_i     (ctx_resetting),
      .abort_miss_o        (ctx_abort_miss),
      .proc_busy_o         (proc_busy),
      .report_start_i      (report_start),
      .report_drop_i       (report_drop),
      .report_start_entry_i(report_start_entry),
      .commit_i            (commit),
      .commit_entry_i      (commit_entry),
      .writer_busy_i       (rpt_busy),
      .release_o           (proc_release),
      .release_index_o     (proc_release_index),
      .half_proc_i         (half_proc),
      .half_index_i        (half_index),
      .white_half_o        (white_half),
      .corr_half_o         (corr_half),
      .cov_start_o         (cov_start),
      .cov_flush_o         (cov_flush),
      .cov_ctx_o           (cov_ctx),
      .cov_busy_i          (cov_busy),
      .cov_done_i          (cov_done),
      .cov_sel_o           (cov_sel),
      .cov_half_o          (cov_half),
      .chol_start_o        (chol_start),
      .chol_flush_o        (chol_flush),
      .chol_busy_i         (chol_busy),
      .chol_done_i         (chol_done),
      .chol_factor_valid_i (chol_factor_valid),
      .factor_pair_o       (factor_pair),
      .chol_factor_last_i  (factor.last),
      .chol_status_i       (factor_status),
      .comb_start_o        (comb_start),
      .comb_flush_o        (comb_flush),
      .white_ctx_o         (white_ctx),
      .comb_busy_i         (comb_busy),
      .comb_done_i         (comb_done),
      .comb_sel_o          (comb_sel),
      .white_start_o       (white_start),
      .white_flush_o       (white_flush),
      .white_busy_i        (white_busy),
      .white_done_i        (white_done),
      .white_factor_ready_i(white_factor_ready),
      .white_exp_max_i     (white_exp_max),
      .white_sat_i         (white_sat),
      .corr_start_o        (corr_start),
      .corr_flush_o        (corr_flush),
      .corr_ctx_o          (corr_ctx),
      .corr_busy_i         (corr_busy),
      .corr_done_i         (corr_done),
      .corr_read_done_i    (corr_read_done),
      .corr_sel_o          (corr_sel),
      .xf_valid_i          (xf_valid),
      .xf_ready_o          (xf_ready),
      .xf_data_i           (xf_data),
      .xf_meta_i           (xf_meta),
      .xf_long_i           (xf_long),
      .xf_first_i          (xf_first),
      .xf_last_i           (xf_last),
      .ifft_valid_o        (ifft_in_valid),
      .ifft_ready_i        (ifft_in_ready),
      .ifft_data_o         (ifft_in_data),
      .ifft_meta_o         (ifft_in_meta),
      .ifft_long_o         (ifft_in_long),
      .ifft_first_o        (ifft_in_first),
      .ifft_last_o         (ifft_in_last),
      .pdp_fire_i          (ifft_out_valid && ifft_out_ready),
      .pdp_last_i          (ifft_out_last),
      .pdp_long_o          (pdp_long),
      .job_valid_o         (job_valid),
      .job_ready_i         (job_ready),
      .job_o               (job),
      .det_flush_o         (det_flush),
      .det_flush_entry_o   (det_flush_entry),
      .det_busy_i          (det_busy),
      .det_held_o          (),
      .det_next_o          (det_next)
  );

  // --------------------------------------------------------------------------
  // Covariance and Cholesky
  // --------------------------------------------------------------------------

  // Transfers between two domains happen only while both clocks run
  assign rdd_link           = dom_en[DOM_COV] && dom_en[DOM_CHOL];
  assign rdd_ready          = chol_rdd_ready && rdd_link;

  // The factor goes only to the whitener started for the same occasion
  assign factor_link        = factor_pair && dom_en[DOM_CHOL] && dom_en[DOM_WHITE];
  assign white_factor_valid = chol_factor_valid && factor_link;
  assign chol_factor_ready  = white_factor_ready && factor_link;

  lnt_cov #(
      .NumStreams(NUM_STREAMS)
  ) u_cov (
      .clk_i      (dom_clk[DOM_COV]),
      .rst_ni     (rst_n),
      .start_i    (cov_start),
      .ctx_i      (cov_ctx),
      .flush_i    (cov_flush),
      .busy_o     (cov_busy),
      .done_o     (cov_done),
      .buf_req_o  (cov_req),
      .buf_rdata_i(cov_rdata),
      .rdd_valid_o(rdd_valid),
      .rdd_ready_i(rdd_ready),
      .rdd_o      (rdd)
  );

  lnt_chol #(
      .NumStreams(NUM_STREAMS)
  ) u_chol (
      .clk_i         (dom_clk[DOM_CHOL]),
      .rst_ni        (rst_n),
      .start_i       (chol_start),
      .ctx_i         (cov_ctx),
      .flush_i       (chol_flush),
      .busy_o        (chol_busy),
      .done_o        (chol_done),
      .rdd_valid_i   (rdd_valid && rdd_link),
      .rdd_ready_o   (chol_rdd_ready),
      .rdd_i         (rdd),
      .factor_valid_o(chol_factor_valid),
      .factor_ready_i(chol_factor_ready),
      .factor_o      (factor),
      .status_o      (factor_status),
      .pivot_fail_o  (pivot_fail)
  );

  // --------------------------------------------------------------------------
  // Combiner and whitener
  // --------------------------------------------------------------------------

  lnt_comb #(
      .NumStreams(NUM_STREAMS)
  ) u_comb (
      .clk_i       (dom_clk[DOM_WHITE]),
      .rst_ni      (rst_n),
      .start_i     (comb_start),
      .ctx_i       (white_ctx),
      .flush_i     (comb_flush),
      .busy_o      (comb_busy),
      .done_o      (comb_done),
      .buf_req_o   (comb_req),
      .buf_rdata_i (comb_rdata),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_meta_o (beat_meta),
      .beat_data_o (beat_data),
      .wb_valid_i  (wb_valid),
      .wb_ready_o  (wb_ready),
      .wb_req_i    (wb_req)
  );

  lnt_white #(
      .NumStreams(NUM_STREAMS)
  ) u_white (
      .clk_i          (dom_clk[DOM_WHITE]),
      .rst_ni         (rst_n),
      .start_i        (white_start),
      .ctx_i          (white_ctx),
      .flush_i        (white_flush),
      .busy_o         (white_busy),
      .done_o         (white_done),
      .factor_valid_i (white_factor_valid),
      .factor_ready_o (white_factor_ready),
      .factor_i       (factor),
      .factor_status_i(factor_status),
      .beat_valid_i   (beat_valid),
      .beat_ready_o   (beat_ready),
      .beat_meta_i    (beat_meta),
      .beat_data_i    (beat_data),
      .wb_valid_o     (wb_valid),
      .wb_ready_i     (wb_ready),
      .wb_req_o       (wb_req),
      .rexp_wr_o      (rexp_wr),
      .white_exp_max_o(white_exp_max),
      .white_sat_o    (white_sat)
  );

  // --------------------------------------------------------------------------
  // Correlator and inverse FFT
  // --------------------------------------------------------------------------

  lnt_corr #(
      .NumStreams(NUM_STREAMS),
      .Lanes     (Lanes)
  ) u_corr (
      .clk_i       (dom_clk[DOM_CORR]),
      .rst_ni      (rst_n),
      .start_i     (corr_start),
      .ctx_i       (corr_ctx),
      .flush_i     (corr_flush),
      .busy_o      (corr_busy),
      .done_o      (corr_done),
      .read_done_o (corr_read_done),
      .buf_req_o   (corr_req),
      .buf_rdata_i (corr_rdata),
      .rexp_row_o  (rexp_row),
      .rexp_i      (rexp),
      .root_re_o   (root_re),
      .root_slot_o (root_slot),
      .root_index_o(root_rindex),
      .root_i      (root_value),
      .xf_valid_o  (xf_valid),
      .xf_ready_i  (xf_ready),
      .xf_data_o   (xf_data),
      .xf_meta_o   (xf_meta),
      .xf_long_o   (xf_long),
      .xf_first_o  (xf_first),
      .xf_last_o   (xf_last),
      .plan_valid_o(plan_valid),
      .plan_ready_i(plan_ready),
      .plan_item_o (plan_item)
  );

  lnt_ifft #(
      .Lanes(Lanes)
  ) u_ifft (
      .clk_i      (dom_clk[DOM_IFFT]),
      .rst_ni     (rst_n),
      .busy_o     (ifft_busy),
      .in_valid_i (ifft_in_valid),
      .in_ready_o (ifft_in_ready),
      .in_data_i  (ifft_in_data),
      .in_meta_i  (ifft_in_meta),
      .in_long_i  (ifft_in_long),
      .in_first_i (ifft_in_first),
      .in_last_i  (ifft_in_last),
      .out_valid_o(ifft_out_valid),
      .out_ready_i(ifft_out_ready),
      .out_data_o (ifft_out_data),
      .out_word_o (ifft_out_word),
      .out_meta_o (ifft_out_meta),
      .out_first_o(ifft_out_first),
      .out_last_o (ifft_out_last)
  );

  // --------------------------------------------------------------------------
  // Detector and report writer
  // --------------------------------------------------------------------------

  assign pdp_link = dom_en[DOM_IFFT] && dom_en[DOM_DET];
  assign job_link = dom_en[DOM_DET];
  assign job_ready = det_job_ready && job_link;
  assign ifft_out_ready = det_in_ready && pdp_link;

  // Plan items reach the detector even for a walk without a correlated root,
  // when no transform follows them
  assign plan_link = dom_en[DOM_CORR] && dom_en[DOM_DET];
  assign plan_ready = det_plan_ready && plan_link;

  lnt_det #(
      .Lanes      (Lanes),
      .NumContexts(NUM_CONTEXTS)
  ) u_det (
      .clk_i               (dom_clk[DOM_DET]),
      .rst_ni              (rst_n),
      .busy_o              (det_busy),
      .job_valid_i         (job_valid && job_link),
      .job_ready_o         (det_job_ready),
      .job_i               (job),
      .flush_i             (det_flush),
      .flush_entry_i       (det_flush_entry),
      .ctx_resetting_i     (ctx_drop),
      .in_valid_i          (ifft_out_valid && pdp_link),
      .in_ready_o          (det_in_ready),
      .in_data_i           (ifft_out_data),
      .in_word_i           (ifft_out_word),
      .in_meta_i           (ifft_out_meta),
      .in_long_i           (pdp_long),
      .in_first_i          (ifft_out_first),
      .in_last_i           (ifft_out_last),
      .plan_valid_i        (plan_valid && plan_link),
      .plan_ready_o        (det_plan_ready),
      .plan_item_i         (plan_item),
      .rec_valid_o         (rec_valid),
      .rec_ready_i         (rec_ready),
      .rec_o               (rec),
      .report_start_o      (report_start),
      .report_drop_o       (report_drop),
      .report_start_entry_o(report_start_entry)
  );

  assign rec_link  = dom_en[DOM_DET] && dom_en[DOM_RPT];
  assign rec_ready = rpt_rec_ready && rec_link;

  for (genvar c = 0; c < Contexts; c++) begin : gen_ctx_reset
    assign ctx_reset[c] = ctx_cmd[c].reset;
  end

  lnt_rpt #(
      .AxiAddrW   (AXI_ADDR_W),
      .NumContexts(NUM_CONTEXTS)
  ) u_rpt (
      .clk_i          (dom_clk[DOM_RPT]),
      .rst_ni         (rst_n),
      .busy_o         (rpt_busy),
      .rec_valid_i    (rec_valid && rec_link),
      .rec_ready_o    (rpt_rec_ready),
      .rec_i          (rec),
      .ring_cfg_i     (ring_cfg),
      .ring_base_i    (ring_base),
      .ring_state_o   (ring_state),
      .ctx_resetting_i(ctx_drop),
      .ctx_reset_i    (ctx_reset),
      .ctx_quiet_o    (ctx_quiet),
      .commit_o       (commit),
      .commit_entry_o (commit_entry),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o (m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_unit),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wvalid_o (m_axi_wvalid_unit),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_unit)
  );

  // --------------------------------------------------------------------------
  // Port qualifiers
  // --------------------------------------------------------------------------

  // Handshake outputs and the interrupt are forced low in reset, independent
  // of the state of the unit flops before the first clock edge. The reset
  // input qualifies them rather than the synchronized reset, whose net fans
  // out to every flop. Until the synchronizer releases, the unit flops behind
  // these outputs are still held at zero.
  assign pready_o        = pready_unit && rst_ni;
  assign irq_o           = irq_unit && rst_ni;
  assign s_axis_tready_o = s_axis_tready_unit && rst_ni;
  assign m_axi_awvalid_o = m_axi_awvalid_unit && rst_ni;
  assign m_axi_wvalid_o  = m_axi_wvalid_unit && rst_ni;
  assign m_axi_bready_o  = m_axi_bready_unit && rst_ni;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  logic       [MaxContexts-1:0] dropping;
  logic                         rec_waits;
  logic                         rec_flushed;
  logic                         rec_killed;
  store_rec_t                   rec_place;

  // Offered record and what may change it
  assign dropping = MaxContexts'(ctx_drop);
  assign rec_waits = rec_valid && !rec_ready;
  assign rec_flushed = det_flush && (det_flush_entry == rec.entry);
  assign rec_killed = dropping[rec.ctx];
  assign rec_place = '{
          entry: rec.entry,
          ctx: rec.ctx,
          index: rec.index,
          data: '0,
          last: rec.last
      };
`endif

  // A unit with work in hand always has its clock
  `LNT_ASSERT_CLK(IngressClocked_A, ingress_active |-> dom_en[DOM_INGRESS], clk_i, rst_n)
  `LNT_ASSERT_CLK(CovClocked_A, cov_busy |-> dom_en[DOM_COV], clk_i, rst_n)
  `LNT_ASSERT_CLK(CholClocked_A, chol_busy |-> dom_en[DOM_CHOL], clk_i, rst_n)
  `LNT_ASSERT_CLK(WhiteClocked_A, comb_busy || white_busy |-> dom_en[DOM_WHITE], clk_i, rst_n)
  `LNT_ASSERT_CLK(CorrClocked_A, corr_busy |-> dom_en[DOM_CORR] && dom_en[DOM_DESC], clk_i, rst_n)
  `LNT_ASSERT_CLK(IfftClocked_A, ifft_busy |-> dom_en[DOM_IFFT], clk_i, rst_n)
  `LNT_ASSERT_CLK(DetClocked_A, det_busy |-> dom_en[DOM_DET], clk_i, rst_n)
  `LNT_ASSERT_CLK(RptClocked_A, rpt_busy |-> dom_en[DOM_RPT], clk_i, rst_n)
  `LNT_ASSERT_CLK(BeamClocked_A, beam_busy || beam_valid || beam_start |-> dom_en[DOM_BEAM], clk_i,
                  rst_n)
  `LNT_ASSERT_CLK(BeamWritesClocked_A, beam_busy |-> dom_en[DOM_BUFFER] && dom_en[DOM_INGRESS],
                  clk_i, rst_n)
  `LNT_ASSERT_CLK(WeightClocked_A, weight_access |-> dom_en[DOM_WEIGHT], clk_i, rst_n)

  `LNT_ASSERT_CLK(RddStable_A, rdd_valid && !rdd_ready |=> $stable(rdd), clk_i, rst_n)
  // An offered record is held until taken, with two exceptions. An abort of
  // its occasion rewrites the header in place. A context reset kills the
  // head job that owns it and so takes the record back, which the writer
  // never sees, because it drops every record of a resetting context. While
  // the detector clock is stopped, the kill waits and the record stays.
  `LNT_ASSERT_CLK(RecStable_A, rec_waits && !rec_flushed && !rec_killed |=> rec_valid && $stable
                               (rec), clk_i, rst_n)
  `LNT_ASSERT_CLK(RecFlushed_A, rec_waits && rec_flushed && !rec_killed |=> rec_valid && $stable
                                (rec_place) && (rec.last || $stable(rec.data)), clk_i, rst_n)
  `LNT_ASSERT_CLK(RecKilled_A, rec_waits && rec_killed |=> !rec_valid || $stable(rec), clk_i, rst_n)
  `LNT_ASSERT_CLK(PdpStable_A, ifft_out_valid && !ifft_out_ready |=> $stable(ifft_out_meta), clk_i,
                  rst_n)

  // An offered plan item keeps both ends clocked and is held until taken
  `LNT_ASSERT_CLK(PlanClocked_A, plan_valid |=> dom_en[DOM_CORR] && dom_en[DOM_DET], clk_i, rst_n)
  `LNT_ASSERT_CLK(PlanHeld_A, plan_valid && !plan_ready && !corr_flush |=> plan_valid, clk_i, rst_n)
  `LNT_ASSERT_CLK(PlanStable_A, plan_valid && !plan_ready && !corr_flush |=> $stable(plan_item),
                  clk_i, rst_n)

endmodule
