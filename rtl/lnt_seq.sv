// ============================================================================
// lnt_seq.sv : occasion sequencer
// ============================================================================

`include "lnt_assert.svh"

module lnt_seq
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams  = 16,
    parameter int unsigned Lanes       = 2,
    parameter int unsigned NumContexts = MaxContexts
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // Not every domain is started from here
    /* verilator lint_off UNUSEDSIGNAL */
    input  domain_mask_t                     domain_en_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output domain_mask_t                     wake_o,
    output logic                             idle_o,
    // ingress results
    input  logic                             result_valid_i,
    output logic                             result_ready_o,
    input  ingress_done_t                    result_i,
    input  logic                             ingress_active_i,
    // descriptor pool
    input  occ_cfg_t                         entry_cfg_i         [ QueueDepth],
    input  logic           [ QueueDepth-1:0] entry_live_i,
    input  logic           [ QueueDepth-1:0] entry_started_i,
    input  logic           [ QueueDepth-1:0] entry_older_i       [ QueueDepth],
    input  logic           [     QuotaW-1:0] queue_count_i,
    output logic           [ QueueDepth-1:0] aborted_o,
    output logic           [ QueueDepth-1:0] settle_o,
    input  logic           [ QueueDepth-1:0] reset_stale_i,
    output logic           [NumContexts-1:0] ctx_stale_o,
    // host commands, abort and report order
    input  ctx_cmd_t                         ctx_cmd_i           [NumContexts],
    input  logic           [NumContexts-1:0] ctx_resetting_i,
    output logic           [NumContexts-1:0] abort_miss_o,
    output logic           [NumContexts-1:0] proc_busy_o,
    input  logic                             report_start_i,
    input  logic                             report_drop_i,
    input  entry_t                           report_start_entry_i,
    input  logic                             commit_i,
    input  entry_t                           commit_entry_i,
    input  logic                             writer_busy_i,
    // occasion buffer
    output logic           [            1:0] release_o,
    output entry_t                           release_index_o     [          2],
    input  logic           [            1:0] half_proc_i,
    input  entry_t                           half_index_i        [          2],
    output logic                             white_half_o,
    output logic                             corr_half_o,
    // covariance and Cholesky
    output logic                             cov_start_o,
    output logic                             cov_flush_o,
    output occ_ctx_t                         cov_ctx_o,
    input  logic                             cov_busy_i,
    input  logic                             cov_done_i,
    output logic                             cov_sel_o,
    output logic                             cov_half_o,
    output logic                             chol_start_o,
    output logic                             chol_flush_o,
    input  logic                             chol_busy_i,
    input  logic                             chol_done_i,
    input  logic                             chol_factor_valid_i,
    output logic                             factor_pair_o,
    input  logic                             chol_factor_last_i,
    input  factor_status_t                   chol_status_i,
    // combiner and whitener
    output logic                             comb_start_o,
    output logic                             comb_flush_o,
    output occ_ctx_t                         white_ctx_o,
    input  logic                             comb_busy_i,
    input  logic                             comb_done_i,
    output logic                             comb_sel_o,
    output logic                             white_start_o,
    output logic                             white_flush_o,
    input  logic                             white_busy_i,
    input  logic                             white_done_i,
    input  logic                             white_factor_ready_i,
    input  wexp_t                            white_exp_max_i,
    input  logic                             white_sat_i,
    // correlator
    output logic                             corr_start_o,
    output logic                             corr_flush_o,
    output occ_ctx_t                         corr_ctx_o,
    input  logic                             corr_busy_i,
    input  logic                             corr_done_i,
    input  logic                             corr_read_done_i,
    output logic                             corr_sel_o,
    // transform path
    input  logic                             xf_valid_i,
    output logic                             xf_ready_o,
    input  cplx18_t                          xf_data_i           [      Lanes][SamplesPerBeat],
    input  xf_meta_t                         xf_meta_i,
    input  logic                             xf_long_i,
    input  logic                             xf_first_i,
    input  logic                             xf_last_i,
    output logic                             ifft_valid_o,
    input  logic                             ifft_ready_i,
    output cplx18_t                          ifft_data_o         [      Lanes][SamplesPerBeat],
    output xf_meta_t                         ifft_meta_o,
    output logic                             ifft_long_o,
    output logic                             ifft_first_o,
    output logic                             ifft_last_o,
    input  logic                             pdp_fire_i,
    input  logic                             pdp_last_i,
    output logic                             pdp_long_o,
    // detector jobs
    output logic                             job_valid_o,
    input  logic                             job_ready_i,
    output det_job_t                         job_o,
    output logic                             det_flush_o,
    output entry_t                           det_flush_entry_o,
    input  logic                             det_busy_i,
    output logic           [ QueueDepth-1:0] det_held_o,
    output logic           [ QueueDepth-1:0] det_next_o
);

  localparam int unsigned NumHalves = 2;
  localparam int unsigned ResultDepth = 4;
  localparam int unsigned ResultW = $bits(ingress_done_t);
  localparam int unsigned LongDepth = 8;
  localparam int unsigned CtxSelW = (NumContexts > 1) ? $clog2(NumContexts) : 1;
  localparam int unsigned StaleW = 2;

  // Result FIFO
  logic                                       fifo_valid;
  logic                                       fifo_pop;
  logic           [              ResultW-1:0] fifo_data;
  ingress_done_t                              result;
  logic                                       fifo_in_ready;
  logic                                       res_good;
  logic                                       res_doomed;
  logic                                       res_drop;
  logic                                       res_stale;
  logic           [               StaleW-1:0] stale_results_q   [QueueDepth];
  // Occupancy is not needed, the ready output covers it
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [$clog2(ResultDepth+1)-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Entries, processing order and abort
  entry_t                                     res_idx;
  occ_cfg_t                                   res_cfg;
  logic           [                 SeqW-1:0] order_q;
  logic           [           QueueDepth-1:0] doomed;
  logic           [           QueueDepth-1:0] aborted_q;
  logic           [           QueueDepth-1:0] aborted_d;
  logic           [           QueueDepth-1:0] aborted;
  logic           [           QueueDepth-1:0] jobbed_q;
  logic           [           QueueDepth-1:0] jobbed_now;
  logic           [           QueueDepth-1:0] start_bit;
  logic           [           QueueDepth-1:0] drop_bit;
  logic           [           QueueDepth-1:0] abort_cand;
  logic           [           QueueDepth-1:0] abort_first;
  logic           [           QueueDepth-1:0] abort_second;
  logic           [           QueueDepth-1:0] tag_equal;
  entry_t                                     first_entry;
  entry_t                                     second_entry;
  logic                                       first_tag_hit;
  logic                                       second_tag_hit;
  logic                                       first_jobbed;
  logic                                       second_jobbed;
  logic                                       start_takes_first;
  logic                                       abort_jobbed;
  logic           [          NumContexts-1:0] abort_cmd;
  logic                                       abort_any;
  context_t                                   abort_ctx;
  logic           [                 TagW-1:0] abort_tag;
  entry_t                                     abort_entry;
  logic                                       abort_hit;
  logic           [          NumContexts-1:0] abort_miss_q;
  logic           [           QueueDepth-1:0] dropped;

  // Occasion slots, one per half
  logic           [            NumHalves-1:0] slot_valid_q;
  entry_t                                     slot_idx_q        [ NumHalves];
  occ_cfg_t                                   slot_cfg_q        [ NumHalves];
  stream_exp_t                                slot_exp_q        [ NumHalves];
  logic           [                     15:0] slot_sat_q        [ NumHalves];
  logic           [            NumHalves-1:0] slot_killed_q;
  logic           [            NumHalves-1:0] slot_aborted;
  logic           [            NumHalves-1:0] slot_doomed;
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
  entry_t                                     release_index_q   [ NumHalves];
  logic           [            NumHalves-1:0] job_pushed_q;
  factor_status_t                             slot_factor_q     [ NumHalves];
  wexp_t                                      slot_wexp_q       [ NumHalves];
  logic           [            NumHalves-1:0] slot_wsat_q;
  logic                                       older_q;
  logic           [            NumHalves-1:0] install;
  logic           [            NumHalves-1:0] kill;
  logic           [            NumHalves-1:0] slot_free;
  logic           [            NumHalves-1:0] slot_owes_job;
  logic           [            NumHalves-1:0] job_ready;
  logic           [            NumHalves-1:0] job_take;

  // Unit pairs
  logic           [            NumHalves-1:0] need_cov;
  logic           [            NumHalves-1:0] need_white;
  logic           [            NumHalves-1:0] need_corr;
  logic                                       cov_armed;
  logic                                       white_armed;
  logic                                       corr_armed;
  logic                                       cov_active;
  logic                                       cov_half;
  logic                                       chol_half;
  logic                                       comb_active;
  logic                                       white_active;
  logic                                       white_half;
  logic                                       corr_active;
  logic                                       corr_reading;
  logic                                       corr_half;
  logic                                       factor_fire;

  // Transform path
  logic                                       pad_busy;
  logic                                       long_push;
  logic                                       long_ready;
  logic                                       long_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [  $clog2(LongDepth+1)-1:0] long_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Detector jobs
  logic                                       job_from_result;
  logic           [           QueueDepth-1:0] flush_pending;
  logic                                       det_wake;
  logic           [           QueueDepth-1:0] det_left;
  logic                                       stale_job;
  logic                                       job_queued;

  // --------------------------------------------------------------------------
  // Entry views
  // --------------------------------------------------------------------------

  // Every entry of a resetting context is treated as aborted, so the abort
  // machinery ends its occasions wherever they are
  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      doomed[e] = entry_live_i[e] && ctx_resetting_i[CtxSelW'(entry_cfg_i[e].ctx)];
    end
  end

  assign aborted   = aborted_q | doomed;
  assign start_bit = report_start_i ? (QueueDepth'(1) << report_start_entry_i) : '0;
  assign drop_bit  = report_drop_i ? (QueueDepth'(1) << report_start_entry_i) : '0;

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
  assign res_idx = result.entry;

  // The occasion takes its place in the processing order as it leaves the
  // result FIFO, and every unit and the detector see that number
  always_comb begin
    res_cfg       = entry_cfg_i[res_idx];
    res_cfg.order = order_q;
  end

  // A good occasion moves into the slot of its half. An aborted good occasion
  // has already given its half back, so it is reported like an error result
  // and never installed. A result of a resetting context leaves without a
  // job and without a place in the order.
  // A stale result, whose entry a finished reset freed, is dropped too
  assign res_stale  = stale_results_q[res_idx] != '0;
  assign res_doomed = doomed[res_idx] || res_stale;
  assign res_good   = (result.status == ST_OK) && !aborted[res_idx] && !res_doomed;
  assign res_drop   = fifo_valid && res_doomed;

  always_comb begin
    install = '0;
    if (fifo_valid && res_good && !slot_valid_q[result.half]) begin
      install[result.half] = 1'b1;
    end
  end

  assign fifo_pop = (|install) || job_from_result || res_drop;

  // Stale results
  // Each entry counts its results that a reset end found still on their way
  // from the ingress or in the FIFO. They arrive ahead of any result of a
  // new occasion of the entry, so the first ones to reach the head are the
  // stale ones. A count rather than a bit, because a new occasion can be
  // decided and reset again before the old result has left.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < QueueDepth; e++) begin
        stale_results_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < QueueDepth; e++) begin
        stale_results_q[e] <= stale_results_q[e]
            + StaleW'(reset_stale_i[e] && !jobbed_q[e])
            - StaleW'(res_drop && res_stale && res_idx == entry_t'(e));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Abort
  // --------------------------------------------------------------------------

  // The target is the oldest entry of the context whose report has not
  // started. A report start in the same cycle is counted first. Commands of
  // a resetting context are ignored.
  always_comb begin
    abort_cmd = '0;
    abort_ctx = '0;
    abort_tag = '0;
    for (int c = 0; c < NumContexts; c++) begin
      abort_cmd[c] = ctx_cmd_i[c].abort_req && !ctx_cmd_i[c].reset && !ctx_resetting_i[c];
      if (abort_cmd[c]) begin
        abort_ctx = context_t'(c);
        abort_tag = ctx_cmd_i[c].abort_tag;
      end
    end
  end

  assign abort_any = |abort_cmd;

  // Oldest and second oldest candidates
  // Both are found from registered state alone. The report start of the
  // cycle arrives late, so it only chooses between them, and a start of the
  // oldest candidate moves the target to the second.
  function automatic logic [1:0] count_two(logic [QueueDepth-1:0] bits);
    logic [1:0] level[2*QueueDepth];
    for (int i = 0; i < QueueDepth; i++) begin
      level[QueueDepth+i] = {1'b0, bits[i]};
    end
    // Balanced tree of {two or more, one or more}
    for (int i = QueueDepth - 1; i >= 1; i--) begin
      level[i][0] = level[2*i][0] || level[2*i+1][0];
      level[i][1] = level[2*i][1] || level[2*i+1][1] || (level[2*i][0] && level[2*i+1][0]);
    end
    return level[1];
  endfunction

  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      logic [QueueDepth-1:0] ahead;
      logic [           1:0] ahead_count;
      abort_cand[e] = entry_live_i[e] && (entry_cfg_i[e].ctx == abort_ctx) && !entry_started_i[e];
      tag_equal[e]  = entry_cfg_i[e].tag == abort_tag;
      for (int i = 0; i < QueueDepth; i++) begin
        ahead[i] = entry_live_i[i] && (entry_cfg_i[i].ctx == abort_ctx) && !entry_started_i[i]
            && entry_older_i[i][e];
      end
      ahead_count = count_two(ahead);
      abort_first[e] = abort_cand[e] && !ahead_count[0];
      abort_second[e] = abort_cand[e] && ahead_count[0] && !ahead_count[1];
    end
  end

  always_comb begin
    first_entry  = '0;
    second_entry = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      first_entry |= abort_first[e] ? entry_t'(e) : '0;
      second_entry |= abort_second[e] ? entry_t'(e) : '0;
    end
  end

  assign first_tag_hit = (abort_first & tag_equal) != '0;
  assign second_tag_hit = (abort_second & tag_equal) != '0;
  assign first_jobbed = (abort_first & (jobbed_q | jobbed_now)) != '0;
  assign second_jobbed = (abort_second & (jobbed_q | jobbed_now)) != '0;

  // Race with the report start
  assign start_takes_first = (start_bit & abort_first) != '0;
  assign abort_hit = abort_any && (start_takes_first ? second_tag_hit : first_tag_hit);
  assign abort_entry = start_takes_first ? second_entry : first_entry;
  assign abort_jobbed = start_takes_first ? second_jobbed : first_jobbed;

  // Flags of freed entries are dropped, so a reused entry starts clean
  always_comb begin
    aborted_d = aborted_q;
    if (commit_i) begin
      aborted_d[commit_entry_i] = 1'b0;
    end
    if (abort_hit) begin
      aborted_d[abort_entry] = 1'b1;
    end
    aborted_d &= entry_live_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aborted_q    <= '0;
      abort_miss_q <= '0;
      order_q      <= '0;
      jobbed_q     <= '0;
    end else begin
      aborted_q    <= aborted_d;
      abort_miss_q <= abort_hit ? '0 : abort_cmd;
      jobbed_q     <= (jobbed_q | jobbed_now) & entry_live_i;
      if ((|install) || job_from_result) begin
        order_q <= order_q + SeqW'(1);
      end
    end
  end

  assign aborted_o = aborted;
  assign abort_miss_o = abort_miss_q;

  // --------------------------------------------------------------------------
  // Slot state
  // --------------------------------------------------------------------------

  for (genvar h = 0; h < NumHalves; h++) begin : gen_slot_view
    assign slot_aborted[h] = slot_valid_q[h] && aborted[slot_idx_q[h]];
    assign slot_doomed[h] = slot_valid_q[h] && doomed[slot_idx_q[h]];
    assign kill[h] = slot_aborted[h] && !slot_killed_q[h];
    assign slot_owes_job[h] = slot_valid_q[h] && !job_pushed_q[h] && !slot_doomed[h];
    assign job_ready[h] = slot_owes_job[h]
                          && (slot_killed_q[h] || (white_done_q[h] && comb_done_q[h]));
    // A slot of a resetting context is emptied without a job
    assign slot_free[h] = slot_valid_q[h] && (job_pushed_q[h] || slot_doomed[h])
                          && (read_done_q[h] || slot_killed_q[h]) && !kill[h];

    // Units are assigned in occasion order
    assign need_cov[h] = slot_valid_q[h] && !slot_aborted[h] && !cov_started_q[h];
    assign need_white[h] = slot_valid_q[h] && !slot_aborted[h] && cov_done_q[h]
                           && !white_started_q[h];
    assign need_corr[h] = slot_valid_q[h] && !slot_aborted[h] && white_done_q[h]
                          && comb_done_q[h] && !corr_started_q[h];
  end

  // Entries that leave without a report: a result of a resetting context,
  // a slot of one that never issued its job, and a job that the detector
  // dropped silently
  always_comb begin
    dropped = '0;
    if (res_drop && !res_stale) begin
      dropped[res_idx] = 1'b1;
    end
    for (int h = 0; h < NumHalves; h++) begin
      if (slot_free[h] && !job_pushed_q[h]) begin
        dropped[slot_idx_q[h]] = 1'b1;
      end
    end
  end

  assign settle_o = dropped | det_left;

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
          // The other half is named by a one-bit index, because ~h of the
          // integer loop index lies outside the vector
          if (!slot_valid_q[1'(1-h)]) begin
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
      if (cov_start_o) begin
        cov_started_q[cov_ctx_o.half] <= 1'b1;
      end
      if (cov_done_i && cov_active) begin
        cov_done_q[cov_half] <= 1'b1;
      end
      if (factor_fire && chol_factor_last_i) begin
        slot_factor_q[chol_half] <= chol_status_i;
      end
      if (white_start_o) begin
        white_started_q[white_ctx_o.half] <= 1'b1;
      end
      if (comb_done_i && comb_active) begin
        comb_done_q[white_half] <= 1'b1;
      end
      if (white_done_i && white_active) begin
        white_done_q[white_half] <= 1'b1;
        slot_wexp_q[white_half]  <= white_exp_max_i;
        slot_wsat_q[white_half]  <= white_sat_i;
      end
      if (corr_start_o) begin
        corr_started_q[corr_ctx_o.half] <= 1'b1;
      end
      if (corr_read_done_i && corr_reading) begin
        read_done_q[corr_half] <= 1'b1;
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
    assign read_release[h]  = corr_read_done_i && corr_reading && (corr_half == 1'(h));
    assign half_aborted[h]  = aborted[half_index_i[h]];
    assign abort_release[h] = half_proc_i[h] && half_aborted[h] && !release_q[h];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        release_q[h]       <= 1'b0;
        release_index_q[h] <= '0;
      end else begin
        release_q[h] <= read_release[h] || abort_release[h];
        if (read_release[h]) begin
          release_index_q[h] <= slot_idx_q[h];
        end else if (abort_release[h]) begin
          release_index_q[h] <= half_index_i[h];
        end
      end
    end

    assign release_o[h] = release_q[h];
    assign release_index_o[h] = release_index_q[h];
  end

  // --------------------------------------------------------------------------
  // Unit pairs
  // --------------------------------------------------------------------------

  lnt_seq_pair u_pair (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .domain_en_i         (domain_en_i),
      .need_cov_i          (need_cov),
      .need_white_i        (need_white),
      .need_corr_i         (need_corr),
      .older_i             (older_q),
      .aborted_i           (aborted),
      .kill_i              (kill),
      .slot_idx_i          (slot_idx_q),
      .slot_cfg_i          (slot_cfg_q),
      .slot_exp_i          (slot_exp_q),
      .slot_wexp_i         (slot_wexp_q),
      .slot_factor_i       (slot_factor_q),
      .cov_armed_o         (cov_armed),
      .white_armed_o       (white_armed),
      .corr_armed_o        (corr_armed),
      .cov_active_o        (cov_active),
      .cov_half_o          (cov_half),
      .chol_half_o         (chol_half),
      .comb_active_o       (comb_active),
      .white_active_o      (white_active),
      .white_half_o        (white_half),
      .corr_active_o       (corr_active),
      .corr_reading_o      (corr_reading),
      .corr_half_o         (corr_half),
      .cov_start_o         (cov_start_o),
      .cov_flush_o         (cov_flush_o),
      .cov_ctx_o           (cov_ctx_o),
      .cov_busy_i          (cov_busy_i),
      .cov_done_i          (cov_done_i),
      .chol_start_o        (chol_start_o),
      .chol_flush_o        (chol_flush_o),
      .chol_busy_i         (chol_busy_i),
      .chol_done_i         (chol_done_i),
      .chol_factor_valid_i (chol_factor_valid_i),
      .factor_pair_o       (factor_pair_o),
      .factor_fire_o       (factor_fire),
      .comb_start_o        (comb_start_o),
      .comb_flush_o        (comb_flush_o),
      .white_ctx_o         (white_ctx_o),
      .comb_busy_i         (comb_busy_i),
      .comb_done_i         (comb_done_i),
      .white_start_o       (white_start_o),
      .white_flush_o       (white_flush_o),
      .white_busy_i        (white_busy_i),
      .white_done_i        (white_done_i),
      .white_factor_ready_i(white_factor_ready_i),
      .corr_start_o        (corr_start_o),
      .corr_flush_o        (corr_flush_o),
      .corr_ctx_o          (corr_ctx_o),
      .corr_busy_i         (corr_busy_i),
      .corr_done_i         (corr_done_i),
      .corr_read_done_i    (corr_read_done_i),
      .pad_busy_i          (pad_busy)
  );

  // --------------------------------------------------------------------------
  // Buffer access
  // --------------------------------------------------------------------------

  // The requests and read data are switched at the top level by these
  // selects, so no buffer signal passes through this unit
  assign cov_sel_o = cov_active;
  assign cov_half_o = cov_half;
  assign comb_sel_o = comb_active;
  assign corr_sel_o = corr_reading;
  assign white_half_o = white_half;
  assign corr_half_o = corr_half;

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

  lnt_seq_job u_job (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .det_en_i         (domain_en_i[DOM_DET]),
      .result_valid_i   (fifo_valid),
      .result_good_i    (res_good),
      .result_drop_i    (res_doomed),
      .result_cfg_i     (res_cfg),
      .result_aborted_i (aborted[res_idx]),
      .result_status_i  (result.status),
      .result_sat_i     (result.sat_count),
      .result_job_o     (job_from_result),
      .slot_ready_i     (job_ready),
      .slot_owes_i      (slot_owes_job),
      .older_i          (older_q),
      .slot_killed_i    (slot_killed_q),
      .slot_pushed_i    (job_pushed_q),
      .slot_doomed_i    (slot_doomed),
      .slot_corr_i      (corr_started_q),
      .kill_i           (kill),
      .slot_cfg_i       (slot_cfg_q),
      .slot_sat_i       (slot_sat_q),
      .slot_factor_i    (slot_factor_q),
      .slot_wexp_i      (slot_wexp_q),
      .slot_wsat_i      (slot_wsat_q),
      .slot_take_o      (job_take),
      .jobbed_now_o     (jobbed_now),
      .jobbed_i         (jobbed_q),
      .doomed_i         (doomed),
      .live_i           (entry_live_i),
      .started_i        (entry_started_i | start_bit),
      .start_i          (start_bit),
      .drop_i           (drop_bit),
      .leave_i          (report_start_i || report_drop_i),
      .leave_entry_i    (report_start_entry_i),
      .reset_stale_i    (reset_stale_i),
      .stale_job_o      (stale_job),
      .job_queued_o     (job_queued),
      .abort_hit_i      (abort_hit),
      .abort_entry_i    (abort_entry),
      .abort_jobbed_i   (abort_jobbed),
      .job_valid_o      (job_valid_o),
      .job_ready_i      (job_ready_i),
      .job_o            (job_o),
      .det_flush_o      (det_flush_o),
      .det_flush_entry_o(det_flush_entry_o),
      .flush_pending_o  (flush_pending),
      .det_wake_o       (det_wake),
      .det_busy_i       (det_busy_i),
      .det_held_o       (det_held_o),
      .det_left_o       (det_left),
      .det_next_o       (det_next_o)
  );

  // A context stays in reset while it holds a slot, a half or a pending
  // flush. A result or job of it queued behind other contexts does not hold
  // it, because the reset end leaves that item stale.
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      proc_busy_o[c] = 1'b0;
      for (int h = 0; h < NumHalves; h++) begin
        if ((slot_valid_q[h] && slot_cfg_q[h].ctx == context_t'(c)) ||
            (half_proc_i[h] && entry_cfg_i[half_index_i[h]].ctx == context_t'(c)) ||
            (release_q[h] && entry_cfg_i[release_index_q[h]].ctx == context_t'(c))) begin
          proc_busy_o[c] = 1'b1;
        end
      end
      for (int e = 0; e < QueueDepth; e++) begin
        if (flush_pending[e] && entry_cfg_i[e].ctx == context_t'(c)) begin
          proc_busy_o[c] = 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_stale_o[c] = stale_job && job_o.cfg.ctx == context_t'(c);
    end
  end

  // --------------------------------------------------------------------------
  // Power requests and idle
  // --------------------------------------------------------------------------

  always_comb begin
    wake_o = '0;
    wake_o[DOM_COV] = cov_armed;
    wake_o[DOM_CHOL] = cov_armed;
    wake_o[DOM_WHITE] = white_armed;
    wake_o[DOM_CORR] = corr_armed;
    wake_o[DOM_DESC] = corr_armed || corr_active;
    wake_o[DOM_BUFFER] = (|slot_valid_q) || cov_armed || white_armed || corr_armed;
    wake_o[DOM_IFFT] = pad_busy;
    wake_o[DOM_DET] = det_wake;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_o <= 1'b1;
    end else begin
      idle_o <= (queue_count_i == '0) && !ingress_active_i && !writer_busy_i
                && !(|slot_valid_q) && !job_queued && !fifo_valid;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(LanesMatchBuild_A, Lanes == ((NumStreams == 16) ? 2 : 1))
  `LNT_ASSERT(ResultHeld_A, result_valid_i && !result_ready_o |=> result_valid_i)
  `LNT_ASSERT(GroupsInRange_A, |install |-> 32'(res_cfg.groups) <= MaxGroups)
  `LNT_ASSERT(InstallLive_A, |install |-> entry_live_i[res_idx])
  `LNT_ASSERT(
      StartAfterJob_A,
      report_start_i && entry_live_i[report_start_entry_i] |-> jobbed_q[report_start_entry_i])
  `LNT_ASSERT(OneAbort_A, $onehot0(abort_cmd))
  `LNT_ASSERT(OneFirst_A, $onehot0(abort_first))
  `LNT_ASSERT(OneSecond_A, $onehot0(abort_second))
  `LNT_ASSERT(SecondAfterFirst_A, (abort_second != '0) |-> (abort_first != '0))
  `LNT_ASSERT(AbortNotStarting_A,
              abort_hit && report_start_i |-> abort_entry != report_start_entry_i)
  `LNT_ASSERT(ReadReleaseOwned_A, |read_release |-> |(read_release & slot_valid_q))
  `LNT_ASSERT(ReadReleaseOwner_A, |read_release |-> |(read_release & half_proc_i))

  `LNT_ASSERT(LongNoOverflow_A, long_push |-> long_ready)
  `LNT_ASSERT(LongKnownAtOutput_A, pdp_fire_i |-> long_valid)
  `LNT_ASSERT(ResultLiveOrStale_A, fifo_valid |-> entry_live_i[res_idx] || res_stale)
  `LNT_ASSERT(StaleResultJobless_A, res_stale |-> !job_from_result && install == '0)
  `LNT_ASSERT(StaleResultSettlesNothing_A, res_drop && res_stale |-> !settle_o[res_idx])
  for (genvar e = 0; e < QueueDepth; e++) begin : gen_stale_check
    `LNT_ASSERT(StaleCountRoom_A, reset_stale_i[e] && !jobbed_q[e] |-> stale_results_q[e] != '1)
  end
  `LNT_COVER(StaleResultReuse_C, fifo_valid && res_stale && entry_live_i[res_idx])
  `LNT_COVER(StaleResultBehind_C, (reset_stale_i & ~jobbed_q) != '0 && fifo_valid && !res_stale)
  `LNT_COVER(AbortInProcessing_C, |kill)
  `LNT_COVER(AbortMiss_C, |abort_miss_q)
  `LNT_COVER(TwoInProcessing_C, &slot_valid_q)
  `LNT_COVER(AbortBeforeInstall_C, fifo_valid && (result.status == ST_OK) && aborted_q[res_idx])
  `LNT_COVER(ResultDropped_C, res_drop)
  `LNT_COVER(SlotDropped_C, |(slot_free & ~job_pushed_q))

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
    `LNT_COVER(ReleaseDuringDetection_C, read_release[h] && !entry_started_i[slot_idx_q[h]])
  end

endmodule
