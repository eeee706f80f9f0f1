// ============================================================================
// lnt_seq.sv : occasion sequencer
// ============================================================================

`include "lnt_assert.svh"

module lnt_seq
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams = 16,
    parameter int unsigned Lanes = 2
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Not every domain is started from here
    /* verilator lint_off UNUSEDSIGNAL */
    input  domain_mask_t                    domain_en_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output domain_mask_t                    wake_o,
    output logic                            idle_o,
    // ingress results
    input  logic                            result_valid_i,
    output logic                            result_ready_o,
    input  ingress_done_t                   result_i,
    input  logic                            ingress_active_i,
    // descriptor queue
    input  occ_cfg_t                        entry_cfg_i         [QueueDepth],
    input  logic           [   QueueIdxW:0] wr_ptr_i,
    input  logic           [ QueueIdxW-1:0] rd_index_i,
    input  logic           [           4:0] queue_count_i,
    output logic           [QueueDepth-1:0] aborted_o,
    // abort and report order
    input  logic                            abort_i,
    input  logic           [      TagW-1:0] abort_tag_i,
    output logic                            abort_miss_o,
    input  logic                            report_start_i,
    input  logic                            report_done_i,
    input  logic                            writer_busy_i,
    // occasion buffer
    output logic           [           1:0] release_o,
    output logic           [      TagW-1:0] release_tag_o       [         2],
    output logic           [ QueueIdxW-1:0] release_index_o     [         2],
    input  logic           [           1:0] half_proc_i,
    input  logic           [ QueueIdxW-1:0] half_index_i        [         2],
    output logic                            white_half_o,
    output logic                            corr_half_o,
    // covariance and Cholesky
    output logic                            cov_start_o,
    output logic                            cov_flush_o,
    output occ_ctx_t                        cov_ctx_o,
    input  logic                            cov_busy_i,
    input  logic                            cov_done_i,
    output logic                            cov_sel_o,
    output logic                            cov_half_o,
    output logic                            chol_start_o,
    output logic                            chol_flush_o,
    input  logic                            chol_busy_i,
    input  logic                            chol_done_i,
    input  logic                            chol_factor_valid_i,
    output logic                            factor_pair_o,
    input  logic                            chol_factor_last_i,
    input  factor_status_t                  chol_status_i,
    // combiner and whitener
    output logic                            comb_start_o,
    output logic                            comb_flush_o,
    output occ_ctx_t                        white_ctx_o,
    input  logic                            comb_busy_i,
    input  logic                            comb_done_i,
    output logic                            comb_sel_o,
    output logic                            white_start_o,
    output logic                            white_flush_o,
    input  logic                            white_busy_i,
    input  logic                            white_done_i,
    input  logic                            white_factor_ready_i,
    input  wexp_t                           white_exp_max_i,
    input  logic                            white_sat_i,
    // correlator
    output logic                            corr_start_o,
    output logic                            corr_flush_o,
    output occ_ctx_t                        corr_ctx_o,
    input  logic                            corr_busy_i,
    input  logic                            corr_done_i,
    input  logic                            corr_read_done_i,
    output logic                            corr_sel_o,
    // transform path
    input  logic                            xf_valid_i,
    output logic                            xf_ready_o,
    input  cplx18_t                         xf_data_i           [     Lanes][SamplesPerBeat],
    input  xf_meta_t                        xf_meta_i,
    input  logic                            xf_long_i,
    input  logic                            xf_first_i,
    input  logic                            xf_last_i,
    output logic                            ifft_valid_o,
    input  logic                            ifft_ready_i,
    output cplx18_t                         ifft_data_o         [     Lanes][SamplesPerBeat],
    output xf_meta_t                        ifft_meta_o,
    output logic                            ifft_long_o,
    output logic                            ifft_first_o,
    output logic                            ifft_last_o,
    input  logic                            pdp_fire_i,
    input  logic                            pdp_last_i,
    output logic                            pdp_long_o,
    // detector jobs
    output logic                            job_valid_o,
    input  logic                            job_ready_i,
    output det_job_t                        job_o,
    output logic                            det_flush_o,
    output logic           [      TagW-1:0] det_flush_tag_o
);

  localparam int unsigned NumHalves = 2;
  localparam int unsigned ResultDepth = 4;
  localparam int unsigned ResultW = $bits(ingress_done_t);
  localparam int unsigned PtrW = QueueIdxW + 1;
  localparam int unsigned LongDepth = 8;

  // Unit pairs started together
  typedef enum logic [1:0] {
    PairCov   = 2'd0,
    PairWhite = 2'd1,
    PairCorr  = 2'd2
  } pair_e;

  localparam int unsigned NumPairs = 3;

  // Result FIFO
  logic                                       fifo_valid;
  logic                                       fifo_pop;
  logic           [              ResultW-1:0] fifo_data;
  ingress_done_t                              result;
  logic                                       fifo_in_ready;
  logic                                       res_good;
  // Occupancy is not needed, the ready output covers it
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [$clog2(ResultDepth+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue pointers owned here
  logic           [                 PtrW-1:0] res_ptr_q;
  logic           [                 PtrW-1:0] job_ptr_q;
  logic           [                 PtrW-1:0] start_ptr_q;
  logic           [                 PtrW-1:0] abort_ptr;
  logic           [            QueueIdxW-1:0] res_idx;
  occ_cfg_t                                   res_cfg;
  logic           [           QueueDepth-1:0] aborted_q;
  logic           [           QueueDepth-1:0] aborted_d;
  logic                                       abort_hit;
  logic                                       abort_miss_q;

  // Occasion slots, one per half
  logic           [            NumHalves-1:0] slot_valid_q;
  logic           [            QueueIdxW-1:0] slot_idx_q        [NumHalves];
  occ_cfg_t                                   slot_cfg_q        [NumHalves];
  stream_exp_t                                slot_exp_q        [NumHalves];
  logic           [                     15:0] slot_sat_q        [NumHalves];
  logic           [            NumHalves-1:0] slot_killed_q;
  logic           [            NumHalves-1:0] slot_aborted;
  logic           [            NumHalves-1:0] cov_started_q;
  logic           [            NumHalves-1:0] cov_done_q;
  logic           [            NumHalves-1:0] white_started_q;
  logic           [            NumHalves-1:0] white_done_q;
  logic           [            NumHalves-1:0] comb_done_q;
  logic           [            NumHalves-1:0] corr_started_q;
  logic           [            NumHalves-1:0] read_done_q;
  logic           [            NumHalves-1:0] read_release;
  logic           [            NumHalves-1:0] abort_release;
  logic           [            NumHalves-1:0] half_aborted;
  logic           [            NumHalves-1:0] release_q;
  logic           [                 TagW-1:0] release_tag_q     [NumHalves];
  logic           [            QueueIdxW-1:0] release_index_q   [NumHalves];
  logic           [            NumHalves-1:0] job_pushed_q;
  factor_status_t                             slot_factor_q     [NumHalves];
  wexp_t                                      slot_wexp_q       [NumHalves];
  logic           [            NumHalves-1:0] slot_wsat_q;
  logic                                       older_q;
  logic           [            NumHalves-1:0] install;
  logic           [            NumHalves-1:0] kill;
  logic           [            NumHalves-1:0] slot_free;
  logic           [            NumHalves-1:0] job_ready;
  logic           [            NumHalves-1:0] job_take;

  // Unit pairs
  logic           [             NumPairs-1:0] need_any;
  logic           [             NumPairs-1:0] pair_pick;
  logic           [             NumPairs-1:0] arm_q;
  logic           [             NumPairs-1:0] arm_half_q;
  logic           [             NumPairs-1:0] arm_set;
  logic           [             NumPairs-1:0] pair_start;
  logic           [             NumPairs-1:0] pair_cancel;
  logic           [             NumPairs-1:0] pair_idle;
  logic           [             NumPairs-1:0] pair_clocked;
  logic           [            NumHalves-1:0] need_cov;
  logic           [            NumHalves-1:0] need_white;
  logic           [            NumHalves-1:0] need_corr;
  logic                                       cov_active_q;
  logic                                       chol_active_q;
  logic                                       comb_active_q;
  logic                                       white_active_q;
  logic                                       corr_active_q;
  logic                                       corr_reading_q;
  logic                                       cov_half_q;
  logic                                       chol_half_q;
  logic                                       white_half_q;
  logic                                       corr_half_q;
  logic                                       factor_link;
  logic                                       factor_fire;
  logic                                       pad_busy;
  logic                                       long_push;
  logic                                       long_ready;
  logic                                       long_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [  $clog2(LongDepth+1)-1:0] long_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Detector jobs
  logic                                       job_valid_q;
  det_job_t                                   job_q;
  logic                                       job_fire;
  logic                                       job_free;
  logic                                       job_from_result;
  logic                                       det_flush_pend_q;
  logic           [                 TagW-1:0] det_flush_tag_q;
  logic                                       det_flush_set;
  logic                                       job_issue;
  logic           [                 PtrW-1:0] job_ptr_next;
  logic                                       abort_jobbed;
  logic                                       abort_flush;
  logic           [                 TagW-1:0] det_flush_set_tag;

  // --------------------------------------------------------------------------
  // Ingress results
  // --------------------------------------------------------------------------

  lnt_fifo #(
      .Width(ResultW),
      .Depth(ResultDepth)
  ) u_result_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (result_valid_i),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (ResultW'(result_i)),
      .out_valid_o(fifo_valid),
      .out_ready_i(fifo_pop),
      .out_data_o (fifo_data),
      .count_o    (fifo_count)
  );

  assign result_ready_o = fifo_in_ready;
  assign result = ingress_done_t'(fifo_data);
  assign res_idx = res_ptr_q[QueueIdxW-1:0];
  assign res_cfg = entry_cfg_i[res_idx];

  // A good occasion moves into the slot of its half. An error result becomes a
  // detector job once every earlier job has left.
  assign job_free = !job_valid_q || job_fire;
  // An aborted good occasion has already given its half back, so it is
  // reported like an error result and never installed
  assign res_good = (result.status == ST_OK) && !aborted_q[res_idx];
  assign job_from_result = fifo_valid && !res_good && (job_ptr_q == res_ptr_q) && job_free;

  always_comb begin
    install = '0;
    if (fifo_valid && res_good && !slot_valid_q[result.half]) begin
      install[result.half] = 1'b1;
    end
  end

  assign fifo_pop = (|install) || job_from_result;

  // --------------------------------------------------------------------------
  // Abort
  // --------------------------------------------------------------------------

  // The target is the oldest entry whose report has not started. A report
  // start in the same cycle is counted first.
  assign abort_ptr = start_ptr_q + PtrW'(report_start_i);
  assign abort_hit = abort_i && (abort_ptr != wr_ptr_i)
                     && (entry_cfg_i[abort_ptr[QueueIdxW-1:0]].tag == abort_tag_i);

  always_comb begin
    aborted_d = aborted_q;
    if (report_done_i) begin
      aborted_d[rd_index_i] = 1'b0;
    end
    if (abort_hit) begin
      aborted_d[abort_ptr[QueueIdxW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q    <= '0;
      abort_miss_q <= 1'b0;
      start_ptr_q  <= '0;
      res_ptr_q    <= '0;
    end else begin
      aborted_q    <= aborted_d;
      abort_miss_q <= abort_i && !abort_hit;
      start_ptr_q  <= start_ptr_q + PtrW'(report_start_i);
      res_ptr_q    <= res_ptr_q + PtrW'(fifo_pop);
    end
  end

  assign aborted_o = aborted_q;
  assign abort_miss_o = abort_miss_q;

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------

  for (genvar h = 0; h < NumHalves; h++) begin : gen_slot_view
    assign slot_aborted[h] = slot_valid_q[h] && aborted_q[slot_idx_q[h]];
    assign kill[h] = slot_aborted[h] && !slot_killed_q[h];
    assign job_ready[h] = slot_valid_q[h] && !job_pushed_q[h]
                          && (slot_idx_q[h] == job_ptr_q[QueueIdxW-1:0])
                          && (slot_killed_q[h] || (white_done_q[h] && comb_done_q[h]));
    assign slot_free[h] = slot_valid_q[h] && job_pushed_q[h]
                          && (read_done_q[h] || slot_killed_q[h]) && !kill[h];

    // Units are assigned in occasion order
    assign need_cov[h] = slot_valid_q[h] && !slot_aborted[h] && !cov_started_q[h];
    assign need_white[h] = slot_valid_q[h] && !slot_aborted[h] && cov_done_q[h]
                           && !white_started_q[h];
    assign need_corr[h] = slot_valid_q[h] && !slot_aborted[h] && white_done_q[h]
                          && comb_done_q[h] && !corr_started_q[h];
  end

  // Only one slot can hold the job pointer, and a result job needs it too
  assign job_take[0] = job_ready[0] && job_free && !job_from_result;
  assign job_take[1] = job_ready[1] && job_free && !job_from_result && !job_ready[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q    <= '0;
      slot_killed_q   <= '0;
      cov_started_q   <= '0;
      cov_done_q      <= '0;
      white_started_q <= '0;
      white_done_q    <= '0;
      comb_done_q     <= '0;
      corr_started_q  <= '0;
      read_done_q     <= '0;
      job_pushed_q    <= '0;
      slot_wsat_q     <= '0;
      older_q         <= 1'b0;
      for (int h = 0; h < NumHalves; h++) begin
        slot_idx_q[h]    <= '0;
        slot_cfg_q[h]    <= '0;
        slot_exp_q[h]    <= '0;
        slot_sat_q[h]    <= '0;
        slot_factor_q[h] <= '0;
        slot_wexp_q[h]   <= '0;
      end
    end else begin
      for (int h = 0; h < NumHalves; h++) begin
        if (install[h]) begin
          slot_valid_q[h]    <= 1'b1;
          slot_idx_q[h]      <= res_idx;
          slot_cfg_q[h]      <= res_cfg;
          slot_exp_q[h]      <= result.stream_exp;
          slot_sat_q[h]      <= result.sat_count;
          slot_killed_q[h]   <= 1'b0;
          cov_started_q[h]   <= 1'b0;
          cov_done_q[h]      <= 1'b0;
          white_started_q[h] <= 1'b0;
          white_done_q[h]    <= 1'b0;
          comb_done_q[h]     <= 1'b0;
          corr_started_q[h]  <= 1'b0;
          read_done_q[h]     <= 1'b0;
          job_pushed_q[h]    <= 1'b0;
          slot_factor_q[h]   <= '0;
          slot_wexp_q[h]     <= '0;
          slot_wsat_q[h]     <= 1'b0;
          if (!slot_valid_q[~h]) begin
            older_q <= 1'(h);
          end
        end
        if (slot_free[h]) begin
          slot_valid_q[h] <= 1'b0;
          if (older_q == 1'(h)) begin
            older_q <= ~older_q;
          end
        end
        if (kill[h]) begin
          slot_killed_q[h] <= 1'b1;
        end
        if (job_take[h]) begin
          job_pushed_q[h] <= 1'b1;
        end
      end

      // Phase progress
      if (pair_start[PairCov]) begin
        cov_started_q[arm_half_q[PairCov]] <= 1'b1;
      end
      if (cov_done_i && cov_active_q) begin
        cov_done_q[cov_half_q] <= 1'b1;
      end
      if (factor_fire && chol_factor_last_i) begin
        slot_factor_q[chol_half_q] <= chol_status_i;
      end
      if (pair_start[PairWhite]) begin
        white_started_q[arm_half_q[PairWhite]] <= 1'b1;
      end
      if (comb_done_i && comb_active_q) begin
        comb_done_q[white_half_q] <= 1'b1;
      end
      if (white_done_i && white_active_q) begin
        white_done_q[white_half_q] <= 1'b1;
        slot_wexp_q[white_half_q]  <= white_exp_max_i;
        slot_wsat_q[white_half_q]  <= white_sat_i;
      end
      if (pair_start[PairCorr]) begin
        corr_started_q[arm_half_q[PairCorr]] <= 1'b1;
      end
      if (corr_read_done_i && corr_reading_q) begin
        read_done_q[corr_half_q] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Half release
  // --------------------------------------------------------------------------

  // A half is released at the last correlator read, while the correlator
  // and the detector may still work on the occasion. An aborted occasion
  // releases its half through the owner record, whether or not it has reached
  // its slot, so it never waits behind the occasion ahead of it.
  // The release leaves from a flop, so the owner record still shows the
  // released occasion in the following cycle and a second abort release is
  // held back then.
  for (genvar h = 0; h < NumHalves; h++) begin : gen_release
    assign read_release[h]  = corr_read_done_i && corr_reading_q && (corr_half_q == 1'(h));
    assign half_aborted[h]  = aborted_q[half_index_i[h]];
    assign abort_release[h] = half_proc_i[h] && half_aborted[h] && !release_q[h];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        release_q[h]       <= 1'b0;
        release_tag_q[h]   <= '0;
        release_index_q[h] <= '0;
      end else begin
        release_q[h] <= read_release[h] || abort_release[h];
        if (read_release[h]) begin
          release_tag_q[h]   <= slot_cfg_q[h].tag;
          release_index_q[h] <= slot_idx_q[h];
        end else if (abort_release[h]) begin
          release_tag_q[h]   <= entry_cfg_i[half_index_i[h]].tag;
          release_index_q[h] <= half_index_i[h];
        end
      end
    end

    assign release_o[h] = release_q[h];
    assign release_tag_o[h] = release_tag_q[h];
    assign release_index_o[h] = release_index_q[h];
  end

  // --------------------------------------------------------------------------
  // Unit pairs
  // --------------------------------------------------------------------------

  always_comb begin
    logic [NumHalves-1:0] need[NumPairs];
    need[PairCov]   = need_cov;
    need[PairWhite] = need_white;
    need[PairCorr]  = need_corr;
    for (int p = 0; p < NumPairs; p++) begin
      need_any[p]  = |need[p];
      pair_pick[p] = need[p][older_q] ? older_q : ~older_q;
    end
  end

  assign pair_idle[PairCov] = !cov_active_q && !chol_active_q && !cov_busy_i && !chol_busy_i;
  assign pair_idle[PairWhite] = !comb_active_q && !white_active_q && !comb_busy_i && !white_busy_i;
  assign pair_idle[PairCorr] = !corr_active_q && !corr_busy_i && !pad_busy;

  assign pair_clocked[PairCov] = domain_en_i[DOM_COV] && domain_en_i[DOM_CHOL]
                                 && domain_en_i[DOM_BUFFER];
  assign pair_clocked[PairWhite] = domain_en_i[DOM_WHITE] && domain_en_i[DOM_BUFFER];
  assign pair_clocked[PairCorr] = domain_en_i[DOM_CORR] && domain_en_i[DOM_DESC]
                                  && domain_en_i[DOM_BUFFER];

  // A pair is armed one cycle ahead so that its clocks run at the start
  for (genvar p = 0; p < NumPairs; p++) begin : gen_pair
    logic armed_aborted;
    assign armed_aborted = aborted_q[slot_idx_q[arm_half_q[p]]];
    assign arm_set[p] = !arm_q[p] && need_any[p] && pair_idle[p];
    assign pair_cancel[p] = arm_q[p] && armed_aborted;
    assign pair_start[p] = arm_q[p] && !armed_aborted && pair_clocked[p];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        arm_q[p]      <= 1'b0;
        arm_half_q[p] <= 1'b0;
      end else begin
        if (arm_set[p]) begin
          arm_q[p]      <= 1'b1;
          arm_half_q[p] <= pair_pick[p];
        end else if (pair_start[p] || pair_cancel[p]) begin
          arm_q[p] <= 1'b0;
        end
      end
    end
  end

  // Flushes of the units working on a killed occasion. A unit that finishes
  // in the same cycle takes the flush as well, which keeps the done inputs off
  // the flush outputs.
  assign cov_flush_o   = cov_active_q && kill[cov_half_q];
  assign chol_flush_o  = chol_active_q && kill[chol_half_q];
  assign comb_flush_o  = comb_active_q && kill[white_half_q];
  assign white_flush_o = white_active_q && kill[white_half_q];
  assign corr_flush_o  = corr_reading_q && kill[corr_half_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cov_active_q   <= 1'b0;
      chol_active_q  <= 1'b0;
      comb_active_q  <= 1'b0;
      white_active_q <= 1'b0;
      corr_active_q  <= 1'b0;
      corr_reading_q <= 1'b0;
      cov_half_q     <= 1'b0;
      chol_half_q    <= 1'b0;
      white_half_q   <= 1'b0;
      corr_half_q    <= 1'b0;
    end else begin
      if (pair_start[PairCov]) begin
        cov_active_q  <= 1'b1;
        chol_active_q <= 1'b1;
        cov_half_q    <= arm_half_q[PairCov];
        chol_half_q   <= arm_half_q[PairCov];
      end else begin
        if (cov_done_i || cov_flush_o) begin
          cov_active_q <= 1'b0;
        end
        if (chol_done_i || chol_flush_o) begin
          chol_active_q <= 1'b0;
        end
      end
      if (pair_start[PairWhite]) begin
        comb_active_q  <= 1'b1;
        white_active_q <= 1'b1;
        white_half_q   <= arm_half_q[PairWhite];
      end else begin
        if (comb_done_i || comb_flush_o) begin
          comb_active_q <= 1'b0;
        end
        if (white_done_i || white_flush_o) begin
          white_active_q <= 1'b0;
        end
      end
      if (pair_start[PairCorr]) begin
        corr_active_q  <= 1'b1;
        corr_reading_q <= 1'b1;
        corr_half_q    <= arm_half_q[PairCorr];
      end else begin
        if (corr_done_i || corr_flush_o) begin
          corr_active_q <= 1'b0;
        end
        if (corr_read_done_i || corr_flush_o) begin
          corr_reading_q <= 1'b0;
        end
      end
    end
  end

  assign cov_start_o   = pair_start[PairCov];
  assign chol_start_o  = pair_start[PairCov];
  assign comb_start_o  = pair_start[PairWhite];
  assign white_start_o = pair_start[PairWhite];
  assign corr_start_o  = pair_start[PairCorr];
  assign white_half_o  = white_half_q;
  assign corr_half_o   = corr_half_q;

  // --------------------------------------------------------------------------
  // Start contexts
  // --------------------------------------------------------------------------

  function automatic occ_ctx_t slot_ctx(occ_cfg_t cfg, logic half, stream_exp_t stream_exp,
                                        wexp_t wexp, logic fallback);
    occ_ctx_t ctx;
    ctx.cfg           = cfg;
    ctx.half          = half;
    ctx.stream_exp    = stream_exp;
    ctx.white_exp_max = wexp;
    ctx.fallback      = fallback;
    return ctx;
  endfunction

  assign cov_ctx_o = slot_ctx(
      slot_cfg_q[arm_half_q[PairCov]],
      arm_half_q[PairCov],
      slot_exp_q[arm_half_q[PairCov]],
      '0,
      1'b0
  );
  assign white_ctx_o = slot_ctx(
      slot_cfg_q[arm_half_q[PairWhite]],
      arm_half_q[PairWhite],
      slot_exp_q[arm_half_q[PairWhite]],
      '0,
      1'b0
  );
  assign corr_ctx_o = slot_ctx(
      slot_cfg_q[arm_half_q[PairCorr]],
      arm_half_q[PairCorr],
      slot_exp_q[arm_half_q[PairCorr]],
      slot_wexp_q[arm_half_q[PairCorr]],
      slot_factor_q[arm_half_q[PairCorr]].fallback
  );

  // --------------------------------------------------------------------------
  // Buffer access
  // --------------------------------------------------------------------------

  // The requests and read data are switched at the top level by these
  // selects, so no buffer signal passes through this unit
  assign cov_sel_o = cov_active_q;
  assign cov_half_o = cov_half_q;
  assign comb_sel_o = comb_active_q;
  assign corr_sel_o = corr_reading_q;

  // --------------------------------------------------------------------------
  // Factor link
  // --------------------------------------------------------------------------

  // The factor of an occasion reaches only the whitener started for it. The
  // top level joins the two units with factor_pair_o and their enables.
  assign factor_pair_o = chol_active_q && white_active_q && (chol_half_q == white_half_q);
  assign factor_link = factor_pair_o && domain_en_i[DOM_CHOL] && domain_en_i[DOM_WHITE];
  assign factor_fire = chol_factor_valid_i && white_factor_ready_i && factor_link;

  // --------------------------------------------------------------------------
  // Transform path
  // --------------------------------------------------------------------------

  lnt_seq_xf_pad #(
      .Lanes(Lanes)
  ) u_xf_pad (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .src_en_i   (domain_en_i[DOM_CORR]),
      .dst_en_i   (domain_en_i[DOM_IFFT]),
      .flush_i    (corr_flush_o),
      .busy_o     (pad_busy),
      .in_valid_i (xf_valid_i),
      .in_ready_o (xf_ready_o),
      .in_data_i  (xf_data_i),
      .in_meta_i  (xf_meta_i),
      .in_long_i  (xf_long_i),
      .in_first_i (xf_first_i),
      .in_last_i  (xf_last_i),
      .out_valid_o(ifft_valid_o),
      .out_ready_i(ifft_ready_i),
      .out_data_o (ifft_data_o),
      .out_meta_o (ifft_meta_o),
      .out_long_o (ifft_long_o),
      .out_first_o(ifft_first_o),
      .out_last_o (ifft_last_o)
  );

  // The transform size is carried past the inverse FFT, which has no output
  // for it, by one bit per transform in flight.
  assign long_push = ifft_valid_o && ifft_ready_i && ifft_first_o;

  lnt_fifo #(
      .Width(1),
      .Depth(LongDepth)
  ) u_long_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (long_push),
      .in_ready_o (long_ready),
      .in_data_i  (ifft_long_o),
      .out_valid_o(long_valid),
      .out_ready_i(pdp_fire_i && pdp_last_i),
      .out_data_o (pdp_long_o),
      .count_o    (long_count)
  );

  // --------------------------------------------------------------------------
  // Detector jobs
  // --------------------------------------------------------------------------

  function automatic det_job_t slot_job(occ_cfg_t cfg, logic killed, logic [15:0] sat_count,
                                        factor_status_t factor, wexp_t wexp, logic wsat);
    det_job_t job;
    job.cfg              = cfg;
    job.status           = killed ? ST_ABORTED : ST_OK;
    job.flags            = '0;
    job.flags.input_sat  = (sat_count != '0);
    job.flags.irc_bypass = cfg.irc_bypass;
    job.flags.retry      = factor.retry;
    job.flags.fallback   = factor.fallback;
    job.flags.white_sat  = wsat;
    job.sat_count        = sat_count;
    job.rdd_exp          = factor.rdd_exp;
    job.white_exp_max    = wexp;
    if (killed) begin
      job.flags         = '0;
      job.rdd_exp       = '0;
      job.white_exp_max = '0;
    end
    return job;
  endfunction

  assign job_fire = job_valid_o && job_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q <= 1'b0;
      job_q       <= '0;
      job_ptr_q   <= '0;
    end else begin
      if (job_fire) begin
        job_valid_q <= 1'b0;
      end
      if (job_from_result) begin
        job_valid_q     <= 1'b1;
        job_q           <= '0;
        job_q.cfg       <= res_cfg;
        job_q.status    <= aborted_q[res_idx] ? ST_ABORTED : result.status;
        job_q.sat_count <= result.sat_count;
        job_ptr_q       <= job_ptr_q + PtrW'(1);
      end else begin
        for (int h = 0; h < NumHalves; h++) begin
          if (job_take[h]) begin
            job_valid_q <= 1'b1;
            job_q <= slot_job(
                slot_cfg_q[h],
                slot_killed_q[h] || kill[h],
                slot_sat_q[h],
                slot_factor_q[h],
                slot_wexp_q[h],
                slot_wsat_q[h]
            );
            job_ptr_q <= job_ptr_q + PtrW'(1);
          end
        end
      end
    end
  end

  // The top level gates the job handshake with the detector clock enable
  assign job_valid_o = job_valid_q;
  assign job_o = job_q;

  // An aborted entry whose job has been issued, counting a job issued in the
  // same cycle, is flushed in the detector by tag. So is a killed occasion
  // whose job is still held back but whose transforms may be in flight.
  assign job_issue = job_from_result || (|job_take);
  assign job_ptr_next = job_ptr_q + PtrW'(job_issue);
  assign abort_jobbed = (PtrW'(abort_ptr - start_ptr_q) < PtrW'(job_ptr_next - start_ptr_q));

  // The flush of an abort leaves in the cycle of the decision, so that the
  // detector resolves it against a report start in the same cycle. A flush
  // that cannot leave at once waits in one register.
  assign abort_flush = abort_hit && abort_jobbed;

  always_comb begin
    det_flush_set = 1'b0;
    det_flush_set_tag = '0;
    if (abort_flush && !domain_en_i[DOM_DET]) begin
      det_flush_set = 1'b1;
      det_flush_set_tag = abort_tag_i;
    end
    for (int h = 0; h < NumHalves; h++) begin
      if (kill[h] && !job_pushed_q[h] && corr_started_q[h]) begin
        det_flush_set = 1'b1;
        det_flush_set_tag = slot_cfg_q[h].tag;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_flush_pend_q <= 1'b0;
      det_flush_tag_q  <= '0;
    end else begin
      if (det_flush_set) begin
        det_flush_pend_q <= 1'b1;
        det_flush_tag_q  <= det_flush_set_tag;
      end else if (det_flush_o && !abort_flush) begin
        det_flush_pend_q <= 1'b0;
      end
    end
  end

  assign det_flush_o = domain_en_i[DOM_DET] && (abort_flush || det_flush_pend_q);
  assign det_flush_tag_o = abort_flush ? abort_tag_i : det_flush_tag_q;

  // --------------------------------------------------------------------------
  // Power requests and idle
  // --------------------------------------------------------------------------

  always_comb begin
    wake_o = '0;
    wake_o[DOM_COV] = arm_q[PairCov];
    wake_o[DOM_CHOL] = arm_q[PairCov];
    wake_o[DOM_WHITE] = arm_q[PairWhite];
    wake_o[DOM_CORR] = arm_q[PairCorr];
    wake_o[DOM_DESC] = arm_q[PairCorr] || corr_active_q;
    wake_o[DOM_BUFFER] = (|slot_valid_q) || (|arm_q);
    wake_o[DOM_IFFT] = pad_busy;
    wake_o[DOM_DET] = job_valid_q || det_flush_pend_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_o <= 1'b1;
    end else begin
      idle_o <= (queue_count_i == '0) && !ingress_active_i && !writer_busy_i
                && !(|slot_valid_q) && !job_valid_q && !fifo_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(LanesMatchBuild_A, Lanes == ((NumStreams == 16) ? 2 : 1))
  `LNT_ASSERT(JobStable_A, job_valid_o && !job_ready_i |=> job_valid_q && $stable(job_q))
  `LNT_ASSERT(ResultHeld_A, result_valid_i && !result_ready_o |=> result_valid_i)
  `LNT_ASSERT(JobInOrder_A, job_from_result |-> !(|job_ready))
  `LNT_ASSERT(OneJobSource_A, $onehot0({job_from_result, job_take}))
  `LNT_ASSERT(StartWhileIdle_A, cov_start_o |-> !cov_busy_i && !chol_busy_i && domain_en_i[DOM_COV])
  `LNT_ASSERT(WhiteStartIdle_A, white_start_o |-> !white_busy_i && !comb_busy_i)
  `LNT_ASSERT(CorrStartIdle_A, corr_start_o |-> !corr_busy_i)
  `LNT_ASSERT(CovFlushClocked_A, cov_flush_o |-> domain_en_i[DOM_COV])
  `LNT_ASSERT(WhiteFlushClocked_A, white_flush_o |-> domain_en_i[DOM_WHITE])
  `LNT_ASSERT(CorrFlushClocked_A, corr_flush_o |-> domain_en_i[DOM_CORR])
  `LNT_ASSERT(CovHalfExclusive_A, cov_active_q && comb_active_q |-> cov_half_q != white_half_q)
  `LNT_ASSERT(CorrHalfExclusive_A, corr_reading_q && comb_active_q |-> corr_half_q != white_half_q)
  `LNT_ASSERT(CovCorrExclusive_A, cov_active_q && corr_reading_q |-> cov_half_q != corr_half_q)
  `LNT_ASSERT(ReadDoneWhileActive_A, corr_read_done_i |-> corr_active_q)
  `LNT_ASSERT(GroupsInRange_A, |install |-> 32'(res_cfg.groups) <= MaxGroups)
  `LNT_ASSERT(InstallInOrder_A, |install |-> res_ptr_q != wr_ptr_i)
  `LNT_ASSERT(JobBeforeStart_A, report_start_i |-> start_ptr_q != job_ptr_q)
  `LNT_ASSERT(ReadReleaseOwned_A, |read_release |-> |(read_release & slot_valid_q))
  `LNT_ASSERT(ReadReleaseOwner_A, |read_release |-> |(read_release & half_proc_i))
  `LNT_ASSERT(ResultInOrder_A, fifo_valid |-> result.tag == res_cfg.tag)
  `LNT_ASSERT(LongNoOverflow_A, long_push |-> long_ready)
  `LNT_ASSERT(LongKnownAtOutput_A, pdp_fire_i |-> long_valid)
  `LNT_ASSERT(OneDetFlush_A, det_flush_set |-> !det_flush_pend_q || (det_flush_o && !abort_flush))
  `LNT_COVER(AbortInProcessing_C, |kill)
  `LNT_COVER(AbortMiss_C, abort_miss_q)
  `LNT_COVER(TwoInProcessing_C, &slot_valid_q)
  `LNT_COVER(AbortBeforeInstall_C, fifo_valid && (result.status == ST_OK) && aborted_q[res_idx])
  `LNT_COVER(AbortInDetection_C, abort_hit && abort_jobbed && !(|kill))

  // Abort in every phase of a slot
  for (genvar h = 0; h < NumHalves; h++) begin : gen_abort_cover
    `LNT_COVER(AbortWaitCov_C, kill[h] && !cov_started_q[h])
    `LNT_COVER(AbortInCov_C, kill[h] && cov_started_q[h] && !cov_done_q[h])
    `LNT_COVER(AbortWaitWhite_C, kill[h] && cov_done_q[h] && !white_started_q[h])
    `LNT_COVER(AbortInWhite_C,
               kill[h] && white_started_q[h] && !(white_done_q[h] && comb_done_q[h]))
    `LNT_COVER(AbortWaitCorr_C, kill[h] && white_done_q[h] && comb_done_q[h] && !corr_started_q[h])
    `LNT_COVER(AbortInCorr_C, kill[h] && corr_started_q[h] && !read_done_q[h])
    `LNT_COVER(AbortOwnerRelease_C,
               abort_release[h] && !(slot_valid_q[h] && slot_idx_q[h] == half_index_i[h]))
    // A half is handed on while an earlier occasion is still being detected
    `LNT_COVER(ReleaseDuringDetection_C, read_release[h] && (rd_index_i != slot_idx_q[h]))
  end

endmodule
