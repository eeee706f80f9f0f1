// ============================================================================
// lnt_seq_job.sv : detector jobs in occasion order and detector flush
// ============================================================================

`include "lnt_assert.svh"

module lnt_seq_job
  import lnt_prach_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         det_en_i,
    // result at the head of the result FIFO
    input  logic                         result_valid_i,
    input  logic                         result_good_i,
    input  logic           [QueueIdxW:0] result_ptr_i,
    input  occ_cfg_t                     result_cfg_i,
    input  logic                         result_aborted_i,
    input  occ_status_e                  result_status_i,
    input  logic           [       15:0] result_sat_i,
    output logic                         result_job_o,
    // slots
    input  logic           [        1:0] slot_ready_i,
    input  logic           [        1:0] slot_killed_i,
    input  logic           [        1:0] slot_pushed_i,
    input  logic           [        1:0] slot_corr_i,
    input  logic           [        1:0] kill_i,
    input  occ_cfg_t                     slot_cfg_i      [2],
    input  logic           [       15:0] slot_sat_i      [2],
    input  factor_status_t               slot_factor_i   [2],
    input  wexp_t                        slot_wexp_i     [2],
    input  logic           [        1:0] slot_wsat_i,
    output logic           [        1:0] slot_take_o,
    output logic           [QueueIdxW:0] job_ptr_o,
    // abort
    input  logic                         abort_hit_i,
    input  logic           [QueueIdxW:0] abort_ptr_i,
    input  logic           [QueueIdxW:0] start_ptr_i,
    input  logic           [   TagW-1:0] abort_tag_i,
    // detector
    output logic                         job_valid_o,
    input  logic                         job_ready_i,
    output det_job_t                     job_o,
    output logic                         det_flush_o,
    output logic           [   TagW-1:0] det_flush_tag_o,
    output logic                         det_wake_o
);

  localparam int unsigned NumHalves = 2;
  localparam int unsigned PtrW = QueueIdxW + 1;

  logic                job_valid_q;
  det_job_t            job_q;
  logic     [PtrW-1:0] job_ptr_q;
  logic                job_fire;
  logic                job_free;
  logic                job_from_result;
  logic     [     1:0] job_take;
  logic                job_issue;
  logic     [PtrW-1:0] job_ptr_next;
  logic                abort_jobbed;
  logic                abort_flush;
  logic                det_flush_set;
  logic     [TagW-1:0] det_flush_set_tag;
  logic                det_flush_pend_q;
  logic     [TagW-1:0] det_flush_tag_q;

  // --------------------------------------------------------------------------
  // Job sources
  // --------------------------------------------------------------------------

  // An error result becomes a detector job once every earlier job has left
  assign job_free = !job_valid_q || job_fire;
  assign job_from_result = result_valid_i && !result_good_i && (job_ptr_q == result_ptr_i)
                           && job_free;

  // Only one slot can hold the job pointer, and a result job needs it too
  assign job_take[0] = slot_ready_i[0] && job_free && !job_from_result;
  assign job_take[1] = slot_ready_i[1] && job_free && !job_from_result && !slot_ready_i[0];

  assign result_job_o = job_from_result;
  assign slot_take_o = job_take;
  assign job_ptr_o = job_ptr_q;

  // --------------------------------------------------------------------------
  // Job register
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
        job_q.cfg       <= result_cfg_i;
        job_q.status    <= result_aborted_i ? ST_ABORTED : result_status_i;
        job_q.sat_count <= result_sat_i;
        job_ptr_q       <= job_ptr_q + PtrW'(1);
      end else begin
        for (int h = 0; h < NumHalves; h++) begin
          if (job_take[h]) begin
            job_valid_q <= 1'b1;
            job_q <= slot_job(
                slot_cfg_i[h],
                slot_killed_i[h] || kill_i[h],
                slot_sat_i[h],
                slot_factor_i[h],
                slot_wexp_i[h],
                slot_wsat_i[h]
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

  // --------------------------------------------------------------------------
  // Detector flush
  // --------------------------------------------------------------------------

  // An aborted entry whose job has been issued, counting a job issued in the
  // same cycle, is flushed in the detector by tag. So is a killed occasion
  // whose job is still held back but whose transforms may be in flight.
  assign job_issue = job_from_result || (|job_take);
  assign job_ptr_next = job_ptr_q + PtrW'(job_issue);
  assign abort_jobbed = (PtrW'(abort_ptr_i - start_ptr_i) < PtrW'(job_ptr_next - start_ptr_i));

  // The flush of an abort leaves in the cycle of the decision, so that the
  // detector resolves it against a report start in the same cycle. A flush
  // that cannot leave at once waits in one register.
  assign abort_flush = abort_hit_i && abort_jobbed;

  always_comb begin
    det_flush_set = 1'b0;
    det_flush_set_tag = '0;
    if (abort_flush && !det_en_i) begin
      det_flush_set = 1'b1;
      det_flush_set_tag = abort_tag_i;
    end
    for (int h = 0; h < NumHalves; h++) begin
      if (kill_i[h] && !slot_pushed_i[h] && slot_corr_i[h]) begin
        det_flush_set = 1'b1;
        det_flush_set_tag = slot_cfg_i[h].tag;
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

  assign det_flush_o = det_en_i && (abort_flush || det_flush_pend_q);
  assign det_flush_tag_o = abort_flush ? abort_tag_i : det_flush_tag_q;
  assign det_wake_o = job_valid_q || det_flush_pend_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(JobStable_A, job_valid_o && !job_ready_i |=> job_valid_q && $stable(job_q))
  `LNT_ASSERT(JobInOrder_A, job_from_result |-> !(|slot_ready_i))
  `LNT_ASSERT(OneJobSource_A, $onehot0({job_from_result, job_take}))
  `LNT_ASSERT(OneDetFlush_A, det_flush_set |-> !det_flush_pend_q || (det_flush_o && !abort_flush))
  `LNT_COVER(AbortInDetection_C, abort_hit_i && abort_jobbed && !(|kill_i))

endmodule
