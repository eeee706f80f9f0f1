// ============================================================================
// fv_lnt_seq_rpt.sv : formal harness for report order through lnt_seq and lnt_rpt
// ============================================================================

`include "lnt_assert.svh"

module fv_lnt_seq_rpt
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams  = 4,
    parameter int unsigned Lanes       = 1,
    parameter int unsigned AxiAddrW    = 12,
    parameter int unsigned QueueLimit  = 2,
    parameter int unsigned TagBits     = 2,
    parameter int unsigned ReportLimit = 2,
    parameter int unsigned RingBase    = 0,
    parameter int unsigned RingSize    = MinRingRecords,
    parameter int unsigned Checks      = 3,
    parameter bit          Resets      = 1'b1
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    // host
    input logic                         push_i,
    input logic           [TagBits-1:0] push_tag_i,
    input logic           [   TagW-1:0] stale_tag_i,
    input logic                         abort_i,
    input logic           [   TagW-1:0] abort_tag_i,
    input logic                         ctx_reset_i,
    // ingress
    input logic           [        1:0] ingress_op_i,
    input logic                         ingress_half_i,
    input logic                         ingress_good_i,
    input logic                         ingress_aborted_i,
    input logic                         ingress_active_i,
    // processing units, in the order cov, chol, comb, white, corr
    input logic           [        4:0] unit_busy_i,
    input logic           [        4:0] unit_done_i,
    input logic                         corr_read_done_i,
    input logic                         factor_valid_i,
    input logic                         factor_last_i,
    input factor_status_t               factor_status_i,
    input logic                         factor_ready_i,
    input wexp_t                        white_exp_max_i,
    input logic                         white_sat_i,
    input domain_mask_t                 other_req_i,
    // detector
    input logic                         det_take_i,
    input logic                         det_offer_i,
    input logic           [        6:0] det_count_i,
    input logic                         det_drop_i,
    // ring and memory
    input logic                         ring_enable_i,
    input logic                         resume_i,
    input logic                         awready_i,
    input logic                         wready_i,
    input logic                         bvalid_i,
    input logic           [        1:0] bresp_i
);

  localparam int unsigned PtrW = QueueIdxW + 1;
  localparam int unsigned StoreW = $clog2(QueueLimit) > 0 ? $clog2(QueueLimit) : 1;
  localparam int unsigned Stored = 1 << StoreW;
  localparam int unsigned DetSlots = 4;
  localparam int unsigned DetSlotW = $clog2(DetSlots);
  localparam int unsigned OpenW = 4;
  localparam int unsigned Units = 5;
  localparam logic [1:0] OpResolve = 2'd1;
  localparam logic [1:0] OpClaim = 2'd2;
  localparam logic [1:0] OpClose = 2'd3;

  typedef enum logic [1:0] {
    OwnerFree,
    OwnerIngress,
    OwnerProc
  } owner_e;

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  // The solver starts from an arbitrary state, so the first cycle is held in
  // reset. This is the only register that relies on an initial value.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  // Sequencer
  domain_mask_t                   wake;
  logic                           idle;
  logic                           result_ready;
  logic          [QueueDepth-1:0] aborted;
  logic          [QueueDepth-1:0] settle;
  logic          [           0:0] abort_miss;
  logic          [           0:0] proc_busy;
  ctx_cmd_t                       ctx_cmd         [         1];
  logic          [           1:0] release_half;
  entry_t                         release_index   [         2];
  logic                           white_half;
  logic                           corr_half;
  logic          [     Units-1:0] unit_start;
  logic          [     Units-1:0] unit_flush;
  occ_ctx_t                       cov_ctx;
  occ_ctx_t                       white_ctx;
  occ_ctx_t                       corr_ctx;
  logic                           cov_sel;
  logic                           cov_half;
  logic                           comb_sel;
  logic                           corr_sel;
  logic                           factor_pair;
  logic                           xf_ready;
  cplx18_t                        xf_data         [     Lanes] [SamplesPerBeat];
  logic                           ifft_valid;
  cplx18_t                        ifft_data       [     Lanes] [SamplesPerBeat];
  xf_meta_t                       ifft_meta;
  logic                           ifft_long;
  logic                           ifft_first;
  logic                           ifft_last;
  logic                           pdp_long;
  logic                           job_valid;
  det_job_t                       job;
  logic                           det_flush;
  entry_t                         det_flush_entry;
  logic                           det_busy;
  logic          [QueueDepth-1:0] det_held;
  logic          [QueueDepth-1:0] det_next;

  // Report writer
  logic                           busy;
  logic                           rec_valid;
  logic                           rec_ready;
  store_rec_t                     rec;
  ring_cfg_t                      ring_cfg        [         1];
  logic          [  AxiAddrW-1:0] ring_base       [         1];
  ring_state_t                    ring_state      [         1];
  logic          [           0:0] quiet;
  logic                           commit;
  entry_t                         commit_entry;
  logic          [  RingIdxW-1:0] prod;
  logic                           halted;
  logic                           bus_error;
  logic                           report_done;
  logic          [    AxiIdW-1:0] awid;
  logic          [  AxiAddrW-1:0] awaddr;
  logic          [           7:0] awlen;
  logic          [           2:0] awsize;
  logic          [           1:0] awburst;
  logic          [           3:0] awcache;
  logic          [           2:0] awprot;
  logic                           awvalid;
  logic          [  AxiDataW-1:0] wdata;
  logic          [  AxiStrbW-1:0] wstrb;
  logic                           wlast;
  logic                           wvalid;
  logic                           bready;

  // Environment
  logic                           abort_req;
  logic                           abort;
  logic                           reset_req;
  logic                           reset_cmd;
  logic                           resetting_q;
  logic                           reset_ended_q;
  logic                           reset_done;
  logic                           ctx_drop;
  logic          [QueueDepth-1:0] pending_q;
  logic          [QueueDepth-1:0] reset_stale;
  logic          [           0:0] ctx_stale;
  occ_cfg_t                       entry_cfg       [QueueDepth];
  logic          [      PtrW-1:0] wr_ptr_q;
  logic          [      PtrW-1:0] rd_ptr_q;
  logic          [      PtrW-1:0] count;
  logic                           result_valid_q;
  ingress_done_t                  result_q;
  logic          [           1:0] half_proc;
  entry_t                         half_index      [         2];
  logic          [QueueDepth-1:0] entry_live;
  logic          [QueueDepth-1:0] entry_started;
  logic          [QueueDepth-1:0] entry_older     [QueueDepth];
  entry_t                         start_entry;
  logic          [     Units-1:0] unit_busy;
  logic          [     Units-1:0] unit_done;
  logic                           read_done;
  domain_mask_t                   domain_en_q;
  logic                           job_ready;
  logic                           header_accept;
  logic                           report_drop;
  logic                           ring_bvalid;
  logic          [           1:0] ring_bresp;
  logic          [  RingIdxW-1:0] cons_q;

  assign xf_data = '{default: '{default: '0}};

  // --------------------------------------------------------------------------
  // Units under proof
  // --------------------------------------------------------------------------

  // The transform path is tied off, since no beat of it reaches the report
  // order. The writer runs on the ungated clock.
  lnt_seq #(
      .NumStreams (NumStreams),
      .Lanes      (Lanes),
      .NumContexts(1)
  ) u_seq (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .domain_en_i         (domain_en_q),
      .wake_o              (wake),
      .idle_o              (idle),
      .result_valid_i      (result_valid_q),
      .result_ready_o      (result_ready),
      .result_i            (result_q),
      .ingress_active_i    (ingress_active_i),
      .entry_cfg_i         (entry_cfg),
      .entry_live_i        (entry_live),
      .entry_started_i     (entry_started),
      .entry_older_i       (entry_older),
      .queue_count_i       (QuotaW'(count)),
      .aborted_o           (aborted),
      .settle_o            (settle),
      .reset_stale_i       (reset_stale),
      .ctx_stale_o         (ctx_stale),
      .ctx_cmd_i           (ctx_cmd),
      .ctx_resetting_i     (resetting_q),
      .abort_miss_o        (abort_miss),
      .proc_busy_o         (proc_busy),
      .report_start_i      (header_accept),
      .report_drop_i       (report_drop),
      .report_start_entry_i(start_entry),
      .commit_i            (commit),
      .commit_entry_i      (commit_entry),
      .writer_busy_i       (busy),
      .release_o           (release_half),
      .release_index_o     (release_index),
      .half_proc_i         (half_proc),
      .half_index_i        (half_index),
      .white_half_o        (white_half),
      .corr_half_o         (corr_half),
      .cov_start_o         (unit_start[0]),
      .cov_flush_o         (unit_flush[0]),
      .cov_ctx_o           (cov_ctx),
      .cov_busy_i          (unit_busy[0]),
      .cov_done_i          (unit_done[0]),
      .cov_sel_o           (cov_sel),
      .cov_half_o          (cov_half),
      .chol_start_o        (unit_start[1]),
      .chol_flush_o        (unit_flush[1]),
      .chol_busy_i         (unit_busy[1]),
      .chol_done_i         (unit_done[1]),
      .chol_factor_valid_i (factor_valid_i),
      .factor_pair_o       (factor_pair),
      .chol_factor_last_i  (factor_last_i),
      .chol_status_i       (factor_status_i),
      .comb_start_o        (unit_start[2]),
      .comb_flush_o        (unit_flush[2]),
      .white_ctx_o         (white_ctx),
      .comb_busy_i         (unit_busy[2]),
      .comb_done_i         (unit_done[2]),
      .comb_sel_o          (comb_sel),
      .white_start_o       (unit_start[3]),
      .white_flush_o       (unit_flush[3]),
      .white_busy_i        (unit_busy[3]),
      .white_done_i        (unit_done[3]),
      .white_factor_ready_i(factor_ready_i),
      .white_exp_max_i     (white_exp_max_i),
      .white_sat_i         (white_sat_i),
      .corr_start_o        (unit_start[4]),
      .corr_flush_o        (unit_flush[4]),
      .corr_ctx_o          (corr_ctx),
      .corr_busy_i         (unit_busy[4]),
      .corr_done_i         (unit_done[4]),
      .corr_read_done_i    (read_done),
      .corr_sel_o          (corr_sel),
      .xf_valid_i          (1'b0),
      .xf_ready_o          (xf_ready),
      .xf_data_i           (xf_data),
      .xf_meta_i           ('0),
      .xf_long_i           (1'b0),
      .xf_first_i          (1'b0),
      .xf_last_i           (1'b0),
      .ifft_valid_o        (ifft_valid),
      .ifft_ready_i        (1'b1),
      .ifft_data_o         (ifft_data),
      .ifft_meta_o         (ifft_meta),
      .ifft_long_o         (ifft_long),
      .ifft_first_o        (ifft_first),
      .ifft_last_o         (ifft_last),
      .pdp_fire_i          (1'b0),
      .pdp_last_i          (1'b0),
      .pdp_long_o          (pdp_long),
      .job_valid_o         (job_valid),
      .job_ready_i         (job_ready),
      .job_o               (job),
      .det_flush_o         (det_flush),
      .det_flush_entry_o   (det_flush_entry),
      .det_busy_i          (det_busy),
      .det_held_o          (det_held),
      .det_next_o          (det_next)
  );

  // The ring is fixed by the parameters, so the reload input stays low. The
  // register file clears the ring enable with a context reset.
  assign ring_cfg[0] = '{
          enable: ring_enable_i && !reset_req && !resetting_q,
          size: RingIdxW'(RingSize),
          cons: cons_q,
          reload: 1'b0,
          resume: resume_i
      };
  assign ring_base[0] = AxiAddrW'(RingBase);

  lnt_rpt #(
      .AxiAddrW   (AxiAddrW),
      .NumContexts(1)
  ) u_rpt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .busy_o         (busy),
      .rec_valid_i    (rec_valid),
      .rec_ready_o    (rec_ready),
      .rec_i          (rec),
      .ring_cfg_i     (ring_cfg),
      .ring_base_i    (ring_base),
      .ring_state_o   (ring_state),
      .ctx_resetting_i(ctx_drop),
      .ctx_reset_i    (reset_req),
      .ctx_quiet_o    (quiet),
      .commit_o       (commit),
      .commit_entry_o (commit_entry),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready_i),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready_i),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  (ring_bresp),
      .m_axi_bvalid_i (ring_bvalid),
      .m_axi_bready_o (bready)
  );

  assign prod        = ring_state[0].prod;
  assign halted      = ring_state[0].halted;
  assign bus_error   = ring_state[0].bus_error;
  assign report_done = ring_state[0].report_done;

  // --------------------------------------------------------------------------
  // Descriptor queue
  // --------------------------------------------------------------------------

  // At most QueueLimit descriptors are queued, each with a tag that no other
  // queued descriptor has. The sequence number of a descriptor is its write
  // pointer, so it counts accepted pushes modulo twice the queue size. The
  // commit frees its entry before a push in the same cycle is checked. A
  // push is refused from the reset command to the cycle after the reset
  // ends. The entries freed by a reset end are taken again at once.
  logic [TagBits-1:0] tag_q            [Stored];
  logic [   PtrW-1:0] count_after_free;
  logic               tag_taken;
  logic               push_accept;

  assign count = wr_ptr_q - rd_ptr_q;
  assign count_after_free = count - PtrW'(commit && count != '0);

  always_comb begin
    tag_taken = 1'b0;
    for (int e = 0; e < QueueLimit; e++) begin
      logic [PtrW-1:0] ptr;
      ptr = rd_ptr_q + PtrW'(e) + PtrW'(commit);
      if (PtrW'(e) < count_after_free && tag_q[ptr[StoreW-1:0]] == push_tag_i) begin
        tag_taken = 1'b1;
      end
    end
  end

  assign push_accept = push_i && count_after_free < PtrW'(QueueLimit) && !tag_taken
      && !reset_req && !resetting_q && !reset_ended_q;

  // An abort takes the oldest descriptor whose header has not left the
  // detector, counting a header that leaves in the same cycle, and only if
  // the tags are equal. Otherwise it misses. Aborts and resets come from
  // register writes, so two commands are at least two cycles apart. A reset
  // wins over an abort in the same write, and a resetting context ignores
  // aborts without status.
  logic              command_last_q;
  logic [Stored-1:0] aborted_q;
  logic [  PtrW-1:0] started_q;
  logic [  PtrW-1:0] target;
  logic              abort_hit;
  logic              miss_q;

  assign target = started_q + PtrW'(header_accept);
  assign abort_req = abort_i && !command_last_q;
  // Without Resets the harness is that of a context that is never reset,
  // which keeps the longer proofs within their time
  assign reset_req = Resets && ctx_reset_i && !command_last_q;
  assign abort = abort_req && !reset_req && !resetting_q;
  assign abort_hit = abort && target != wr_ptr_q && TagW'(tag_q[target[StoreW-1:0]]) == abort_tag_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      command_last_q <= 1'b0;
      aborted_q      <= '0;
      started_q      <= '0;
      miss_q         <= 1'b0;
    end else begin
      command_last_q <= abort_req || reset_req;
      started_q      <= started_q + PtrW'(header_accept);
      miss_q         <= abort && !abort_hit;
      if (reset_done) begin
        started_q <= wr_ptr_q;
      end
      if (push_accept) begin
        aborted_q[wr_ptr_q[StoreW-1:0]] <= 1'b0;
      end
      if (abort_hit) begin
        aborted_q[target[StoreW-1:0]] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PtrW'(push_accept);
      rd_ptr_q <= rd_ptr_q + PtrW'(commit && count != '0);
      if (reset_done) begin
        rd_ptr_q <= wr_ptr_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_accept) begin
      tag_q[wr_ptr_q[StoreW-1:0]] <= push_tag_i;
    end
  end

  // Entries are taken in pointer order here, so the entry of a descriptor is
  // its write pointer and the age order follows the pointers. Entries
  // outside the queue show a free stale tag. An entry counts as started once
  // its descriptor has left the pending set.
  assign ctx_cmd[0].push      = 1'b0;
  assign ctx_cmd[0].abort_req = abort_req;
  assign ctx_cmd[0].abort_tag = abort_tag_i;
  assign ctx_cmd[0].reset     = reset_req;

  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      logic [QueueIdxW-1:0] offset;
      logic [QueueIdxW-1:0] other_offset;
      offset           = QueueIdxW'(e) - rd_ptr_q[QueueIdxW-1:0];
      entry_live[e]    = PtrW'(offset) < count;
      entry_started[e] = entry_live[e] && !pending_q[e];
      for (int other = 0; other < QueueDepth; other++) begin
        other_offset = QueueIdxW'(other) - rd_ptr_q[QueueIdxW-1:0];
        entry_older[e][other] = offset < other_offset;
      end
    end
  end

  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      logic [QueueIdxW-1:0] offset;
      logic [PtrW-1:0] ptr;
      offset = QueueIdxW'(e) - rd_ptr_q[QueueIdxW-1:0];
      ptr = rd_ptr_q + PtrW'(offset);
      entry_cfg[e] = '0;
      entry_cfg[e].entry = entry_t'(e);
      if (PtrW'(offset) < count) begin
        entry_cfg[e].tag = TagW'(tag_q[ptr[StoreW-1:0]]);
        entry_cfg[e].seq = SeqW'(ptr);
      end else begin
        entry_cfg[e].tag = stale_tag_i;
        entry_cfg[e].seq = SeqW'(ptr);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Ingress and buffer owner records
  // --------------------------------------------------------------------------

  // The ingress takes the waiting descriptors in queue order. Each one either
  // gets a result without data (missing or aborted), or claims a free half for
  // its packet, which is closed later as a good occasion handed to processing
  // or as a dropped one whose half is freed. One packet is open at a time,
  // and one result register holds a result until the sequencer takes it.
  owner_e                 owner_q      [2];
  entry_t                 owner_index_q[2];
  logic   [     PtrW-1:0] data_ptr_q;
  logic                   open_q;
  logic                   open_half_q;
  logic   [QueueIdxW-1:0] open_index_q;
  logic                   result_free;
  logic                   waiting;
  logic                   do_resolve;
  logic                   do_claim;
  logic                   do_close;
  logic                   data_aborted;
  logic                   open_aborted;

  assign result_free = !result_valid_q || result_ready;
  assign waiting = data_ptr_q != wr_ptr_q;
  assign data_aborted = ingress_aborted_i && aborted_q[data_ptr_q[StoreW-1:0]];
  assign open_aborted = ingress_aborted_i && aborted_q[open_index_q[StoreW-1:0]];
  assign do_resolve = ingress_op_i == OpResolve && !open_q && waiting && result_free;
  assign do_claim    = ingress_op_i == OpClaim && !open_q && waiting
      && owner_q[ingress_half_i] == OwnerFree;
  assign do_close = ingress_op_i == OpClose && open_q && result_free;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_ptr_q     <= '0;
      open_q         <= 1'b0;
      open_half_q    <= 1'b0;
      open_index_q   <= '0;
      result_valid_q <= 1'b0;
      result_q       <= '0;
    end else begin
      if (result_ready) begin
        result_valid_q <= 1'b0;
      end
      if (do_resolve) begin
        data_ptr_q      <= data_ptr_q + PtrW'(1);
        result_valid_q  <= 1'b1;
        result_q        <= '0;
        result_q.entry  <= entry_t'(data_ptr_q[QueueIdxW-1:0]);
        result_q.status <= data_aborted ? ST_ABORTED : ST_MISSING_DATA;
      end
      if (do_claim) begin
        data_ptr_q   <= data_ptr_q + PtrW'(1);
        open_q       <= 1'b1;
        open_half_q  <= ingress_half_i;
        open_index_q <= data_ptr_q[QueueIdxW-1:0];
      end
      if (do_close) begin
        open_q <= 1'b0;
        result_valid_q <= 1'b1;
        result_q <= '0;
        result_q.entry <= open_index_q;
        result_q.half <= open_half_q;
        result_q.status <= ingress_good_i ? ST_OK : (open_aborted ? ST_ABORTED : ST_TRUNCATED);
      end
      if (reset_cmd) begin
        data_ptr_q <= wr_ptr_q;
      end
    end
  end

  // A half is freed by its owner only, and the sequencer names the occasion
  for (genvar h = 0; h < 2; h++) begin : gen_owner
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        owner_q[h]       <= OwnerFree;
        owner_index_q[h] <= '0;
      end else begin
        if (release_half[h] && owner_q[h] == OwnerProc && owner_index_q[h] == release_index[h]) begin
          owner_q[h] <= OwnerFree;
        end
        if (do_claim && ingress_half_i == 1'(h)) begin
          owner_q[h]       <= OwnerIngress;
          owner_index_q[h] <= data_ptr_q[QueueIdxW-1:0];
        end
        if (do_close && open_half_q == 1'(h)) begin
          owner_q[h] <= ingress_good_i ? OwnerProc : OwnerFree;
        end
      end
    end

    assign half_proc[h]  = owner_q[h] == OwnerProc;
    assign half_index[h] = owner_index_q[h];
  end

  // --------------------------------------------------------------------------
  // Context reset
  // --------------------------------------------------------------------------

  // A descriptor is pending from its push until its report starts, the
  // sequencer settles it, or a reset command removes it while it waits for
  // data. A decision of the ingress in the command cycle still stands. The
  // reset ends on the conditions of the descriptor queue, and the queue is
  // then empty. A pending entry is then named stale to the sequencer and
  // leaves the pending set, as its entry may be pushed again at once.
  logic                  reset_settled_q;
  logic                  det_next_q;
  logic [      PtrW-1:0] decided_ptr;
  logic [QueueDepth-1:0] skipped;
  logic [QueueDepth-1:0] pending_d;

  assign reset_cmd = reset_req && !resetting_q;
  assign decided_ptr = data_ptr_q + PtrW'(do_resolve || do_claim);
  assign reset_done = resetting_q && reset_settled_q && !det_next_q && !open_q
      && !(do_resolve || do_claim) && !proc_busy[0] && quiet[0];

  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      logic [QueueIdxW-1:0] offset;
      offset     = QueueIdxW'(e) - decided_ptr[QueueIdxW-1:0];
      skipped[e] = reset_cmd && PtrW'(offset) < wr_ptr_q - decided_ptr;
    end
  end

  always_comb begin
    pending_d = pending_q & ~settle & ~skipped;
    if (header_accept) begin
      pending_d[start_entry] = 1'b0;
    end
    reset_stale = reset_done ? (pending_d & entry_live) : '0;
    pending_d &= ~reset_stale;
    if (push_accept) begin
      pending_d[entry_t'(wr_ptr_q[QueueIdxW-1:0])] = 1'b1;
    end
  end

  assign ctx_drop = resetting_q || ctx_stale[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resetting_q     <= 1'b0;
      reset_settled_q <= 1'b0;
      reset_ended_q   <= 1'b0;
      det_next_q      <= 1'b0;
      pending_q       <= '0;
    end else begin
      reset_settled_q <= resetting_q && !reset_done;
      reset_ended_q   <= reset_done;
      det_next_q      <= (det_next & entry_live) != '0;
      pending_q       <= pending_d;
      if (reset_cmd) begin
        resetting_q <= 1'b1;
      end else if (reset_done) begin
        resetting_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Processing units and clock enables
  // --------------------------------------------------------------------------

  // A unit runs from its start to its done or flush and is busy meanwhile.
  // It may stay busy for a while after that, but once idle it stays idle up
  // to its next start. The correlator makes its last read before or with its
  // done.
  logic [Units-1:0] run_q;
  logic [Units-1:0] linger_q;
  logic             read_seen_q;

  assign unit_busy = run_q | (unit_busy_i & linger_q);
  assign unit_done = unit_done_i & run_q & {read_seen_q || read_done, 4'b1111};
  assign read_done = corr_read_done_i && run_q[4] && !read_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q       <= '0;
      linger_q    <= '0;
      read_seen_q <= 1'b0;
    end else begin
      run_q    <= (run_q & ~unit_done & ~unit_flush) | unit_start;
      linger_q <= unit_busy;
      if (unit_start[4] || unit_done[4] || unit_flush[4]) begin
        read_seen_q <= 1'b0;
      end else if (read_done) begin
        read_seen_q <= 1'b1;
      end
    end
  end

  // Every enable follows its request by one cycle, as in the power unit. The
  // requests of the units outside the harness are free, except that the
  // detector requests its clock while it holds a job, as its busy output
  // does at the top level.
  domain_mask_t request;
  logic         det_busy_q;

  always_comb begin
    request            = wake | other_req_i;
    request[DOM_COV]   = request[DOM_COV] || unit_busy[0];
    request[DOM_CHOL]  = request[DOM_CHOL] || unit_busy[1];
    request[DOM_WHITE] = request[DOM_WHITE] || unit_busy[2] || unit_busy[3];
    request[DOM_CORR]  = request[DOM_CORR] || unit_busy[4];
    request[DOM_DESC]  = request[DOM_DESC] || unit_busy[4];
    request[DOM_DET]   = request[DOM_DET] || det_busy_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      domain_en_q <= '0;
    end else begin
      domain_en_q <= request;
    end
  end

  // --------------------------------------------------------------------------
  // Detector
  // --------------------------------------------------------------------------

  // Jobs are kept in arrival order. The head job writes any number of
  // detection records into its slot of the report store if its status is
  // OK, and then its header with the tag, sequence number, status and record
  // count, which starts and completes the report. A flush marks the oldest
  // job whose header has not been taken, counting a header taken in the same
  // cycle, if its entry is the flush entry. With no such job the flush waits
  // for the next job and marks it if the entries are equal. A marked job
  // writes no more detection records and reports as aborted with a count of
  // zero, and its header may change while it waits. Jobs and records move
  // only while the detector clock runs.
  //
  // While the context drops, every queued job except a head whose header is
  // taken in that cycle is silenced, and so is a job that enters. A silent
  // job offers no record, is skipped by a flush and leaves only by a drop.
  // The drop strobe is a free input under these limits:
  //   - a job is queued, because a drop names a job that leaves the queue
  //   - the head is silent, because a reset kill is the only cause of a drop
  //   - the detector clock runs, because the head leaves on that clock
  //   - no record is offered, so a drop never meets a report start
  logic        [    TagW-1:0] det_tag_q     [DetSlots];
  entry_t                     det_entry_q   [DetSlots];
  logic        [    SeqW-1:0] det_seq_q     [DetSlots];
  occ_status_e                det_status_q  [DetSlots];
  logic        [DetSlots-1:0] det_flushed_q;
  logic        [DetSlots-1:0] det_silent_q;
  logic        [DetSlots-1:0] det_valid;
  logic                       det_leave;
  logic        [DetSlotW-1:0] det_head_q;
  logic        [DetSlotW-1:0] det_tail_q;
  logic        [  DetSlotW:0] det_jobs_q;
  logic        [         6:0] det_index_q;
  logic        [         6:0] det_total_q;
  logic                       wait_flush_q;
  entry_t                     wait_entry_q;
  occ_status_e                head_status;
  logic        [         6:0] body_count;
  logic        [         6:0] head_total;
  logic                       body_next;
  logic                       job_accept;
  logic                       rec_accept;
  logic                       body_accept;
  logic                       flush_target;
  logic        [DetSlotW-1:0] flush_slot;
  logic                       flush_now;
  logic                       flush_waits;
  logic                       push_flushed;
  logic        [ RecordW-1:0] header;

  assign job_ready = det_take_i && domain_en_q[DOM_DET] && det_jobs_q != (DetSlotW + 1)'(DetSlots);
  assign job_accept = job_valid && job_ready;
  assign head_status = det_flushed_q[det_head_q] ? ST_ABORTED : det_status_q[det_head_q];

  // The record count is chosen with the first detection record
  assign body_count = (head_status == ST_OK && 32'(det_count_i) < ReportLimit) ? det_count_i : '0;
  assign head_total = (det_index_q == '0) ? body_count : det_total_q;
  assign body_next = head_status == ST_OK && det_index_q < head_total;

  always_comb begin
    for (int s = 0; s < DetSlots; s++) begin
      logic [DetSlotW-1:0] offset;
      offset       = DetSlotW'(s) - det_head_q;
      det_valid[s] = (DetSlotW + 1)'(offset) < det_jobs_q;
    end
  end

  // The flush target is the oldest job that is neither silent nor taking
  // its header
  always_comb begin
    flush_target = 1'b0;
    flush_slot   = det_head_q;
    for (int k = DetSlots - 1; k >= 0; k--) begin
      logic [DetSlotW-1:0] slot;
      slot = det_head_q + DetSlotW'(k);
      if ((DetSlotW + 1)'(k) < det_jobs_q && !(k == 0 && header_accept) && !det_silent_q[slot]) begin
        flush_target = 1'b1;
        flush_slot   = slot;
      end
    end
  end

  assign flush_now = det_flush && flush_target && det_entry_q[flush_slot] == det_flush_entry;
  assign flush_waits = det_flush && !flush_target;
  assign push_flushed = (wait_flush_q && job.cfg.entry == wait_entry_q)
      || (flush_waits && job.cfg.entry == det_flush_entry);

  always_comb begin
    header        = '0;
    header[3:0]   = REC_HEADER;
    header[7:4]   = head_status;
    header[15:8]  = det_tag_q[det_head_q];
    header[31:16] = det_seq_q[det_head_q];
    header[38:32] = (head_status == ST_OK) ? head_total : '0;
  end

  assign rec_valid = det_offer_i && det_jobs_q != '0 && !det_silent_q[det_head_q]
      && domain_en_q[DOM_DET];
  assign rec.entry = det_entry_q[det_head_q];
  assign rec.ctx = '0;
  assign rec.index = body_next ? PreambleW'(det_index_q + 7'd1) : '0;
  assign rec.data = body_next ? RecordW'(REC_DETECTION) : header;
  assign rec.last = !body_next;
  assign rec_accept = rec_valid && rec_ready;
  assign body_accept = rec_accept && body_next;
  assign header_accept = rec_accept && !body_next;
  assign report_drop = Resets && det_drop_i && det_jobs_q != '0 && det_silent_q[det_head_q]
      && domain_en_q[DOM_DET];
  assign det_leave = header_accept || report_drop;
  assign start_entry = det_entry_q[det_head_q];
  assign det_busy = det_jobs_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_head_q    <= '0;
      det_tail_q    <= '0;
      det_jobs_q    <= '0;
      det_index_q   <= '0;
      det_total_q   <= '0;
      det_flushed_q <= '0;
      det_silent_q  <= '0;
      wait_flush_q  <= 1'b0;
      wait_entry_q  <= '0;
    end else begin
      if (ctx_drop) begin
        for (int s = 0; s < DetSlots; s++) begin
          if (det_valid[s] && !(DetSlotW'(s) == det_head_q && header_accept)) begin
            det_silent_q[s] <= 1'b1;
          end
        end
      end
      if (job_accept) begin
        det_tail_q <= det_tail_q + DetSlotW'(1);
        det_flushed_q[det_tail_q] <= push_flushed;
        det_silent_q[det_tail_q] <= ctx_drop;
      end
      if (flush_now) begin
        det_flushed_q[flush_slot] <= 1'b1;
      end
      if (det_leave) begin
        det_head_q <= det_head_q + DetSlotW'(1);
      end
      det_jobs_q <= det_jobs_q + (DetSlotW + 1)'(job_accept) - (DetSlotW + 1)'(det_leave);
      if (det_leave) begin
        det_index_q <= '0;
      end else if (body_accept) begin
        det_index_q <= det_index_q + 7'd1;
        det_total_q <= head_total;
      end
      if (job_accept) begin
        wait_flush_q <= 1'b0;
      end else if (flush_waits) begin
        wait_flush_q <= 1'b1;
        wait_entry_q <= det_flush_entry;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_busy_q <= 1'b0;
    end else begin
      det_busy_q <= det_jobs_q != '0 || (job_valid && domain_en_q[DOM_DET]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (job_accept) begin
      det_tag_q[det_tail_q]    <= job.cfg.tag;
      det_entry_q[det_tail_q]  <= job.cfg.entry;
      det_seq_q[det_tail_q]    <= job.cfg.seq;
      det_status_q[det_tail_q] <= job.status;
    end
  end

  // --------------------------------------------------------------------------
  // Ring and memory
  // --------------------------------------------------------------------------

  // The ring is fixed by the parameters and the host reads every record as
  // soon as it is committed, so a report waits for the ring only while the
  // ring enable is low. The memory answers a burst only after its address
  // and last data beat.
  logic w_accept;

  fv_lnt_wr_mem #(
      .OpenW (OpenW),
      .Shaped(1'b1)
  ) u_mem (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .awvalid_i     (awvalid),
      .awready_i     (awready_i),
      .wvalid_i      (wvalid),
      .wready_i      (wready_i),
      .wlast_i       (wlast),
      .bvalid_i      (bvalid_i),
      .bresp_i       (bresp_i),
      .bready_i      (bready),
      .bvalid_o      (ring_bvalid),
      .bresp_o       (ring_bresp),
      .aw_accept_o   (),
      .w_accept_o    (w_accept),
      .wlast_accept_o(),
      .b_accept_o    (),
      .b_error_o     (),
      .aw_open_o     (),
      .w_open_o      ()
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cons_q <= '0;
    end else begin
      cons_q <= prod;
    end
  end

  // --------------------------------------------------------------------------
  // Report order
  // --------------------------------------------------------------------------

  // The first data beat of every write attempt is the header of the oldest
  // queued descriptor. An attempt ends with the commit of its report, or with
  // a halt after which the resume writes the report again. A commit names
  // the entry of the oldest queued descriptor.
  logic            header_next_q;
  logic            header_beat;
  logic            header_checked;
  logic [TagW-1:0] head_tag;
  logic [PtrW-1:0] head_seq;

  assign head_tag    = TagW'(tag_q[rd_ptr_q[StoreW-1:0]]);
  assign head_seq    = rd_ptr_q;
  assign header_beat = w_accept && header_next_q;

  // A reset ends only with the writer quiet, so the next beat after it is a
  // header even if the reset cut an attempt short
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      header_next_q <= 1'b1;
    end else if (commit || halted || reset_done) begin
      header_next_q <= 1'b1;
    end else if (w_accept) begin
      header_next_q <= 1'b0;
    end
  end

  // With the tracked RAM stand-in only the header stored at the tracked
  // address has known data, and in simulation every header is checked
`ifdef FV_RAM_TRACKED
  assign header_checked = u_rpt.sel_base_q == u_rpt.u_store.u_ram.tracked;
`else
  assign header_checked = 1'b1;
`endif

  logic header_in_order;
  logic header_status;
  logic abort_answered;
  logic commit_queued;
  logic commit_written;

  assign header_in_order = !(header_beat && header_checked) || (count != '0
      && wdata[3:0] == REC_HEADER && wdata[15:8] == head_tag
      && wdata[16+:PtrW] == head_seq);
  assign header_status = !(header_beat && header_checked)
      || (wdata[7:4] == ST_ABORTED) == aborted_q[rd_ptr_q[StoreW-1:0]];
  assign abort_answered = abort_miss[0] == miss_q;
  assign commit_queued = !commit || (count != '0 && report_done
      && commit_entry == entry_t'(rd_ptr_q[QueueIdxW-1:0]));
  assign commit_written = !commit || !header_next_q;

  // --------------------------------------------------------------------------
  // Detector leaves
  // --------------------------------------------------------------------------

  // A descriptor leaves once, by its report start or settled by the
  // sequencer, and is settled only in a reset of its context. A job enters
  // the detector at most once per descriptor, and the sequencer settles a
  // job held there only with its drop, which frees the entry. A job of an
  // ended occasion (stale, its entry freed or taken by a later push) enters
  // silenced and its drop settles nothing. The held and next-to-leave views
  // of the sequencer follow the detector queue.
  logic [QueueDepth-1:0] det_jobbed_q;
  logic [QueueDepth-1:0] det_holds;
  logic [QueueDepth-1:0] det_holds_current;
  logic                  job_stale;
  logic                  drop_stale;
  logic                  stale_silent;
  logic                  stale_drop_quiet;
  logic [QueueDepth-1:0] drop_bit;
  logic [QueueDepth-1:0] next_expect;
  logic [QueueDepth-1:0] next_expect_q;
  logic                  job_once;
  logic                  start_pending;
  logic                  settle_once;
  logic                  settle_held;
  logic                  drop_settles;
  logic                  silence_scoped;
  logic                  held_match;
  logic                  next_match;
  logic                  no_silent_leave;
  logic                  no_idle_leave;

  // A job belongs to the current occasion of its entry when the entry is
  // queued with the same sequence number
  function automatic logic current(entry_t entry, logic [SeqW-1:0] seq);
    return entry_live[entry] && entry_cfg[entry].seq == seq;
  endfunction

  always_comb begin
    det_holds = '0;
    det_holds_current = '0;
    for (int s = 0; s < DetSlots; s++) begin
      if (det_valid[s]) begin
        det_holds[det_entry_q[s]] = 1'b1;
        if (current(det_entry_q[s], det_seq_q[s])) begin
          det_holds_current[det_entry_q[s]] = 1'b1;
        end
      end
    end
    next_expect = '0;
    if (det_jobs_q != '0) begin
      next_expect[det_entry_q[det_head_q]] = 1'b1;
    end else if (job_valid) begin
      next_expect[job.cfg.entry] = 1'b1;
    end
  end

  assign drop_bit = report_drop ? (QueueDepth'(1) << start_entry) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_jobbed_q  <= '0;
      next_expect_q <= '0;
    end else begin
      next_expect_q <= next_expect;
      if (job_accept) begin
        det_jobbed_q[job.cfg.entry] <= 1'b1;
      end
      if (push_accept) begin
        det_jobbed_q[entry_t'(wr_ptr_q[QueueIdxW-1:0])] <= 1'b0;
      end
    end
  end

  assign job_stale = !current(job.cfg.entry, job.cfg.seq);
  assign drop_stale = report_drop && !current(start_entry, det_seq_q[det_head_q]);
  assign job_once = !job_accept || job_stale
      || (pending_q[job.cfg.entry] && !det_jobbed_q[job.cfg.entry]);
  assign stale_silent = !(job_accept && job_stale) || ctx_drop;
  assign stale_drop_quiet = !drop_stale || !settle[start_entry] || resetting_q;
  assign start_pending = !header_accept || pending_q[start_entry];
  assign settle_once = (settle & ~pending_q) == '0
      && (settle & ~{QueueDepth{resetting_q}}) == '0
      && !(header_accept && settle[start_entry]);
  assign settle_held = (settle & det_holds_current & ~drop_bit) == '0;
  assign drop_settles = !report_drop || drop_stale || settle[start_entry];
  assign silence_scoped = !ctx_drop || resetting_q
      || (det_holds_current == '0 && !(job_accept && !job_stale));
  assign held_match = det_held == det_holds;
  assign next_match = det_next == next_expect_q;

  // The two releases of held jobs that no strobe announced
  assign no_silent_leave = u_seq.u_job.held_ahead == '0;
  assign no_idle_leave = det_busy || (u_seq.u_job.held_q & ~u_seq.start_bit) == '0;

  // Checks selects the proofs: 1 report order, 2 abort outcome, 4 leaves
  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      if (Checks[0]) begin
        assert (header_in_order);
        assert (commit_queued);
        assert (commit_written);
      end
      if (Checks[1]) begin
        assert (header_status);
        assert (abort_answered);
      end
      if (Checks[2]) begin
        assert (job_once);
        assert (start_pending);
        assert (settle_once);
        assert (settle_held);
        assert (drop_settles);
        assert (stale_silent);
        assert (stale_drop_quiet);
        assert (silence_scoped);
        assert (held_match);
        assert (next_match);
        assert (no_silent_leave);
        assert (no_idle_leave);
      end
    end
  end

  `LNT_ASSERT_INIT(RingSized_A, RingSize >= MinRingRecords && RingBase % 16 == 0)
  `LNT_ASSERT_INIT(RingFits_A, 64'(RingBase) + 64'(16 * RingSize) <= 64'(1) << AxiAddrW)
  `LNT_ASSERT(HeaderInOrder_A, header_in_order)
  `LNT_ASSERT(HeaderStatus_A, header_status)
  `LNT_ASSERT(AbortAnswered_A, abort_answered)
  `LNT_ASSERT(CommitQueued_A, commit_queued)
  `LNT_ASSERT(CommitWritten_A, commit_written)
  `LNT_ASSERT(JobOnce_A, job_once)
  `LNT_ASSERT(StartPending_A, start_pending)
  `LNT_ASSERT(SettleOnce_A, settle_once)
  `LNT_ASSERT(SettleHeld_A, settle_held)
  `LNT_ASSERT(DropSettles_A, drop_settles)
  `LNT_ASSERT(StaleSilent_A, stale_silent)
  `LNT_ASSERT(StaleDropQuiet_A, stale_drop_quiet)
  `LNT_ASSERT(SilenceScoped_A, silence_scoped)
  `LNT_ASSERT(HeldMatch_A, held_match)
  `LNT_ASSERT(NextMatch_A, next_match)
  `LNT_ASSERT(NoSilentLeave_A, no_silent_leave)
  `LNT_ASSERT(NoIdleLeave_A, no_idle_leave)

endmodule
