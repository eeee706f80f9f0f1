// ============================================================================
// lnt_seq_pair.sv : unit pair assignment, starts and flushes
// ============================================================================

`include "lnt_assert.svh"

module lnt_seq_pair
  import lnt_prach_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Only the domains of the unit pairs are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  domain_mask_t                    domain_en_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // slots
    input  logic           [           1:0] need_cov_i,
    input  logic           [           1:0] need_white_i,
    input  logic           [           1:0] need_corr_i,
    input  logic                            older_i,
    input  logic           [QueueDepth-1:0] aborted_i,
    input  logic           [           1:0] kill_i,
    input  logic           [ QueueIdxW-1:0] slot_idx_i          [2],
    input  occ_cfg_t                        slot_cfg_i          [2],
    input  stream_exp_t                     slot_exp_i          [2],
    input  wexp_t                           slot_wexp_i         [2],
    input  factor_status_t                  slot_factor_i       [2],
    // pair state
    output logic                            cov_armed_o,
    output logic                            white_armed_o,
    output logic                            corr_armed_o,
    output logic                            cov_active_o,
    output logic                            cov_half_o,
    output logic                            chol_half_o,
    output logic                            comb_active_o,
    output logic                            white_active_o,
    output logic                            white_half_o,
    output logic                            corr_active_o,
    output logic                            corr_reading_o,
    output logic                            corr_half_o,
    // covariance and Cholesky
    output logic                            cov_start_o,
    output logic                            cov_flush_o,
    output occ_ctx_t                        cov_ctx_o,
    input  logic                            cov_busy_i,
    input  logic                            cov_done_i,
    output logic                            chol_start_o,
    output logic                            chol_flush_o,
    input  logic                            chol_busy_i,
    input  logic                            chol_done_i,
    input  logic                            chol_factor_valid_i,
    output logic                            factor_pair_o,
    output logic                            factor_fire_o,
    // combiner and whitener
    output logic                            comb_start_o,
    output logic                            comb_flush_o,
    output occ_ctx_t                        white_ctx_o,
    input  logic                            comb_busy_i,
    input  logic                            comb_done_i,
    output logic                            white_start_o,
    output logic                            white_flush_o,
    input  logic                            white_busy_i,
    input  logic                            white_done_i,
    input  logic                            white_factor_ready_i,
    // correlator and transform padding
    output logic                            corr_start_o,
    output logic                            corr_flush_o,
    output occ_ctx_t                        corr_ctx_o,
    input  logic                            corr_busy_i,
    input  logic                            corr_done_i,
    input  logic                            corr_read_done_i,
    input  logic                            pad_busy_i
);

  localparam int unsigned NumHalves = 2;
  localparam int unsigned NumPairs = 3;

  // Unit pairs started together
  typedef enum logic [1:0] {
    PairCov   = 2'd0,
    PairWhite = 2'd1,
    PairCorr  = 2'd2
  } pair_e;

  logic [NumPairs-1:0] need_any;
  logic [NumPairs-1:0] pair_pick;
  logic [NumPairs-1:0] arm_q;
  logic [NumPairs-1:0] arm_half_q;
  logic [NumPairs-1:0] arm_set;
  logic [NumPairs-1:0] pair_start;
  logic [NumPairs-1:0] pair_cancel;
  logic [NumPairs-1:0] pair_idle;
  logic [NumPairs-1:0] pair_clocked;
  logic                cov_active_q;
  logic                chol_active_q;
  logic                comb_active_q;
  logic                white_active_q;
  logic                corr_active_q;
  logic                corr_reading_q;
  logic                cov_half_q;
  logic                chol_half_q;
  logic                white_half_q;
  logic                corr_half_q;
  logic                factor_link;

  // --------------------------------------------------------------------------
  // Arming
  // --------------------------------------------------------------------------

  always_comb begin
    logic [NumHalves-1:0] need[NumPairs];
    need[PairCov]   = need_cov_i;
    need[PairWhite] = need_white_i;
    need[PairCorr]  = need_corr_i;
    for (int p = 0; p < NumPairs; p++) begin
      need_any[p]  = |need[p];
      pair_pick[p] = need[p][older_i] ? older_i : ~older_i;
    end
  end

  assign pair_idle[PairCov] = !cov_active_q && !chol_active_q && !cov_busy_i && !chol_busy_i;
  assign pair_idle[PairWhite] = !comb_active_q && !white_active_q && !comb_busy_i && !white_busy_i;
  assign pair_idle[PairCorr] = !corr_active_q && !corr_busy_i && !pad_busy_i;

  assign pair_clocked[PairCov] = domain_en_i[DOM_COV] && domain_en_i[DOM_CHOL]
                                 && domain_en_i[DOM_BUFFER];
  assign pair_clocked[PairWhite] = domain_en_i[DOM_WHITE] && domain_en_i[DOM_BUFFER];
  assign pair_clocked[PairCorr] = domain_en_i[DOM_CORR] && domain_en_i[DOM_DESC]
                                  && domain_en_i[DOM_BUFFER];

  // A pair is armed one cycle ahead so that its clocks run at the start
  for (genvar p = 0; p < NumPairs; p++) begin : gen_pair
    logic armed_aborted;
    assign armed_aborted = aborted_i[slot_idx_i[arm_half_q[p]]];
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

  assign cov_armed_o   = arm_q[PairCov];
  assign white_armed_o = arm_q[PairWhite];
  assign corr_armed_o  = arm_q[PairCorr];

  // --------------------------------------------------------------------------
  // Active units
  // --------------------------------------------------------------------------

  // Flushes of the units working on a killed occasion. A unit that finishes
  // in the same cycle takes the flush as well, which keeps the done inputs off
  // the flush outputs.
  assign cov_flush_o   = cov_active_q && kill_i[cov_half_q];
  assign chol_flush_o  = chol_active_q && kill_i[chol_half_q];
  assign comb_flush_o  = comb_active_q && kill_i[white_half_q];
  assign white_flush_o = white_active_q && kill_i[white_half_q];
  assign corr_flush_o  = corr_reading_q && kill_i[corr_half_q];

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

  assign cov_start_o    = pair_start[PairCov];
  assign chol_start_o   = pair_start[PairCov];
  assign comb_start_o   = pair_start[PairWhite];
  assign white_start_o  = pair_start[PairWhite];
  assign corr_start_o   = pair_start[PairCorr];
  assign cov_active_o   = cov_active_q;
  assign cov_half_o     = cov_half_q;
  assign chol_half_o    = chol_half_q;
  assign comb_active_o  = comb_active_q;
  assign white_active_o = white_active_q;
  assign white_half_o   = white_half_q;
  assign corr_active_o  = corr_active_q;
  assign corr_reading_o = corr_reading_q;
  assign corr_half_o    = corr_half_q;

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
      slot_cfg_i[arm_half_q[PairCov]],
      arm_half_q[PairCov],
      slot_exp_i[arm_half_q[PairCov]],
      '0,
      1'b0
  );
  assign white_ctx_o = slot_ctx(
      slot_cfg_i[arm_half_q[PairWhite]],
      arm_half_q[PairWhite],
      slot_exp_i[arm_half_q[PairWhite]],
      '0,
      1'b0
  );
  assign corr_ctx_o = slot_ctx(
      slot_cfg_i[arm_half_q[PairCorr]],
      arm_half_q[PairCorr],
      slot_exp_i[arm_half_q[PairCorr]],
      slot_wexp_i[arm_half_q[PairCorr]],
      slot_factor_i[arm_half_q[PairCorr]].fallback
  );

  // --------------------------------------------------------------------------
  // Factor link
  // --------------------------------------------------------------------------

  // The factor of an occasion reaches only the whitener started for it. The
  // top level joins the two units with factor_pair_o and their enables.
  assign factor_pair_o = chol_active_q && white_active_q && (chol_half_q == white_half_q);
  assign factor_link = factor_pair_o && domain_en_i[DOM_CHOL] && domain_en_i[DOM_WHITE];
  assign factor_fire_o = chol_factor_valid_i && white_factor_ready_i && factor_link;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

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

endmodule
