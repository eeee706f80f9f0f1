// ============================================================================
// lnt_det_rscan.sv : restricted-set scan with ghost combining
// ============================================================================

`include "lnt_assert.svh"

module lnt_det_rscan
  import lnt_prach_pkg::*;
#(
    localparam int unsigned BankWordW = SamplesPerBeat * PdpW
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     start_i,
    input  logic                     kill_i,
    input  cs_set_e                  cs_set_i,
    input  logic    [      LraW-1:0] ncs_i,
    input  logic    [ PreambleW-1:0] preambles_i,
    input  logic    [ThresholdW-1:0] threshold_i,
    input  logic    [   WindowW-1:0] window_i,
    input  logic    [RootCountW-1:0] root_i,
    input  logic    [ PreambleW-1:0] base_i,
    input  logic    [     ZoneW-1:0] zones_i,
    input  logic    [       DuW-1:0] du_i,
    input  logic                     negative_i,
    output logic    [     ZoneW-1:0] zone_index_o,
    input  logic    [      LraW-1:0] zone_start_i,
    output logic                     busy_o,
    output logic                     done_o,
    output logic                     ram_re_o,
    output logic    [  PdpWordW-1:0] ram_raddr_o,
    input  logic    [ BankWordW-1:0] ram_rdata_i,
    output logic                     noise_valid_o,
    output logic    [ PdpW+BinW-1:0] noise_o,
    output logic    [    CountW-1:0] count_o,
    output logic                     rec_valid_o,
    output logic    [   RecordW-1:0] rec_o
);

  // --------------------------------------------------------------------------
  // Widths and constants
  // --------------------------------------------------------------------------
  localparam int unsigned Bins = NfftLong;
  localparam int unsigned Words = NfftLong / SamplesPerBeat;
  localparam int unsigned SpanW = TimingW;
  localparam int unsigned MetricW = PdpW + 3;
  localparam int unsigned MaxTerms = 5;
  localparam int unsigned TermW = 3;
  localparam int unsigned QuotInW = 20;
  localparam int unsigned PreludeW = ZoneW + 1;
  localparam int unsigned TableDepth = 32;
  localparam int unsigned TableIdxW = $clog2(TableDepth);
  localparam logic [SpanW-1:0] Period = SpanW'(LraLong * NfftLong);
  localparam logic [LraW-1:0] HalfLength = LraW'(LraLong / 2);

  typedef enum logic [3:0] {
    RsIdle,
    RsSetup,
    RsPrelude,
    RsPreludeEnd,
    RsZoneSetup,
    RsZoneRead,
    RsZoneDrain,
    RsGhost,
    RsZoneEnd,
    RsNoise,
    RsNoiseEnd,
    RsThresh
  } rs_state_e;

  typedef struct packed {
    logic             valid;
    logic [TermW-1:0] term;
    logic [BinW-1:0]  bin;
  } ghost_tag_t;

  // Control
  rs_state_e state_q;
  rs_state_e state_d;
  logic [1:0] tail_q;

  // Root settings
  logic [LraW-1:0] ncs_q;
  logic [PreambleW-1:0] preambles_q;
  logic [ThresholdW-1:0] threshold_q;
  logic [WindowW-1:0] window_q;
  logic [RootCountW-1:0] root_q;
  logic [PreambleW-1:0] base_q;
  logic [ZoneW-1:0] zones_q;
  logic [DuW-1:0] du_q;
  logic negative_q;
  logic [TermW-1:0] terms_q;
  logic [SpanW-1:0] span_q;
  logic [RootCountW-1:0] limit_q;

  // Prelude
  logic [PreludeW-1:0] prelude_q;
  logic [PreludeW-1:0] result_q;
  logic quot_valid_in;
  logic [QuotInW-1:0] quot_value;
  logic [LraW-1:0] distance;
  logic quot_valid;
  logic [BinW-1:0] quot;
  logic [LraW-1:0] quot_rem;
  logic [BinW-1:0] ghost_one_q;
  logic [BinW-1:0] ghost_two_q;
  logic [BinW-1:0] zone_bin_q[MaxZones];
  logic [LraW-1:0] zone_lead_q[MaxZones];
  logic [BinW-1:0] term_offset[MaxTerms];

  // Group reads
  logic [ZoneW-1:0] zone_q;
  logic [BinW-1:0] zone_start_q;
  logic [PdpWordW-1:0] term_word_q[MaxTerms];
  logic [1:0] term_shift_q[MaxTerms];
  logic [TermW-1:0] term_q;
  logic prefetch_q;
  logic first_group_q;
  logic [PdpWordW-1:0] group_q;
  logic [SpanW-1:0] group_timing_q;
  logic [SamplesPerBeat-1:0] issue_member;
  logic next_member;
  logic group_issue;

  // Combined metric
  logic zone_peak;
  logic [MetricW-1:0] best_metric;
  logic [BinW-1:0] best_offset;

  // Ghost reads
  logic [BinW-1:0] peak_bin_q;
  logic [MetricW-1:0] peak_metric_q;
  logic [ZoneW-1:0] peak_zone_q;
  logic [BinW-1:0] ghost_bin;
  ghost_tag_t ghost_issue;
  ghost_tag_t ghost_read_q;
  logic [PdpW-1:0] ghost_value;
  logic [PdpW-1:0] ghost_best_q;
  logic [TermW-1:0] ghost_term_q;
  logic [BinW-1:0] ghost_best_bin_q;
  logic ghost_done_q;

  // Timing
  logic [ZoneW-1:0] timing_zone_q[3];
  logic [MetricW-1:0] timing_metric_q[3];
  logic [GhostW-1:0] timing_ghost_q[3];
  logic [2:0] timing_valid_q;
  logic signed [LraW+1:0] lead_raw;
  logic [LraW-1:0] lead_q;
  logic [BinW-1:0] moved_q;
  logic [SpanW-1:0] moved_lag_q;
  logic [SpanW:0] timing_sum;
  logic [SpanW-1:0] timing_q;

  // Noise pass
  logic noise_last;
  logic noise_busy;
  logic [PdpWordW-1:0] noise_raddr;
  logic [PdpW+BinW-1:0] noise_sum;
  logic [CountW-1:0] noise_count;

  // Threshold pass
  logic table_we;
  logic [TableIdxW-1:0] table_waddr;
  logic right_start;
  logic zone_done;

  // --------------------------------------------------------------------------
  // Sequencing
  // --------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      RsIdle:       if (start_i) state_d = RsSetup;
      RsSetup:      state_d = RsPrelude;
      RsPrelude:    if (prelude_q == PreludeW'(zones_q) + PreludeW'(1)) state_d = RsPreludeEnd;
      RsPreludeEnd: if (result_q == PreludeW'(zones_q) + PreludeW'(2)) state_d = RsZoneSetup;
      RsZoneSetup:  state_d = RsZoneRead;
      RsZoneRead:
      if (group_issue && term_q == terms_q - TermW'(1) && !next_member) begin
        state_d = RsZoneDrain;
      end
      RsZoneDrain:  if (zone_peak) state_d = RsGhost;
      RsGhost: begin
        if (term_q == terms_q - TermW'(1)) begin
          state_d = (zone_q == zones_q - ZoneW'(1)) ? RsZoneEnd : RsZoneSetup;
        end
      end
      RsZoneEnd:    if (tail_q == 2'd3) state_d = RsNoise;
      RsNoise:      if (noise_last) state_d = RsNoiseEnd;
      RsNoiseEnd:   if (tail_q == 2'd1) state_d = RsThresh;
      RsThresh:     if (zone_done) state_d = RsIdle;
      default:      state_d = RsIdle;
    endcase
    if (kill_i) begin
      state_d = RsIdle;
    end
  end

  // The zone end waits for the last ghost and timing results, then clears
  // the noise sum in its final cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= RsIdle;
      tail_q  <= '0;
    end else begin
      state_q <= state_d;
      if (state_q != state_d) begin
        tail_q <= '0;
      end else if ((state_q == RsZoneEnd && !ghost_read_q.valid && !ghost_done_q &&
                    timing_valid_q == '0) ||
                   (state_q == RsNoiseEnd && !noise_busy)) begin
        tail_q <= tail_q + 2'd1;
      end else if (state_q == RsZoneEnd && tail_q != '0) begin
        tail_q <= tail_q + 2'd1;
      end
    end
  end

  assign busy_o = (state_q != RsIdle);
  assign done_o = (state_q == RsThresh) && zone_done;

  // --------------------------------------------------------------------------
  // Root settings
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (start_i && state_q == RsIdle) begin
      terms_q     <= (cs_set_i == CS_TYPE_B) ? TermW'(5) : TermW'(3);
      ncs_q       <= ncs_i;
      preambles_q <= preambles_i;
      threshold_q <= threshold_i;
      window_q    <= window_i;
      root_q      <= root_i;
      base_q      <= base_i;
      zones_q     <= zones_i;
      du_q        <= du_i;
      negative_q  <= negative_i;
    end
    if (state_q == RsSetup) begin
      span_q <= SpanW'(ncs_q) << 10;
      if (base_q >= preambles_q) begin
        limit_q <= '0;
      end else if (preambles_q - base_q < PreambleW'(zones_q)) begin
        limit_q <= RootCountW'(preambles_q - base_q);
      end else begin
        limit_q <= RootCountW'(zones_q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Prelude: ghost offsets and zone starts
  // --------------------------------------------------------------------------

  // g_1 and g_2 are round(du N / L) and round(2 du N / L), each taken as
  // floor((x + 419) / 839). Zone v starts at bin n_v = ceil(D N / L) with
  // D = (L - C_v) mod L, and its first bin lies n_v L - D N behind zero lag.
  assign zone_index_o = (state_q == RsPrelude && prelude_q >= PreludeW'(2)) ?
      ZoneW'(prelude_q - PreludeW'(2)) : timing_zone_q[0];
  assign distance = (zone_start_i == '0) ? '0 : LraW'(LraLong) - zone_start_i;
  assign quot_valid_in = (state_q == RsPrelude);

  always_comb begin
    if (prelude_q == '0) begin
      quot_value = (QuotInW'(du_q) << 10) + QuotInW'(HalfLength);
    end else if (prelude_q == PreludeW'(1)) begin
      quot_value = (QuotInW'(du_q) << 11) + QuotInW'(HalfLength);
    end else begin
      quot_value = (QuotInW'(distance) << 10) + QuotInW'(LraLong - 1);
    end
  end

  lnt_det_quot u_quot (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(quot_valid_in),
      .value_i(quot_value),
      .valid_o(quot_valid),
      .quot_o (quot),
      .rem_o  (quot_rem)
  );

  always_ff @(posedge clk_i) begin
    if (state_q == RsSetup) begin
      prelude_q <= '0;
      result_q  <= '0;
    end else begin
      if (state_q == RsPrelude) begin
        prelude_q <= prelude_q + PreludeW'(1);
      end
      if (quot_valid) begin
        result_q <= result_q + PreludeW'(1);
      end
    end
    if (quot_valid) begin
      if (result_q == '0) begin
        ghost_one_q <= quot;
      end else if (result_q == PreludeW'(1)) begin
        ghost_two_q <= quot;
      end else begin
        zone_bin_q[ZoneW'(result_q-PreludeW'(2))]  <= quot;
        zone_lead_q[ZoneW'(result_q-PreludeW'(2))] <= LraW'(LraLong - 1) - quot_rem;
      end
    end
  end

  // Terms in tie order: k = 0, -1, +1, -2, +2
  assign term_offset[0] = '0;
  assign term_offset[1] = -ghost_one_q;
  assign term_offset[2] = ghost_one_q;
  assign term_offset[3] = -ghost_two_q;
  assign term_offset[4] = ghost_two_q;

  // --------------------------------------------------------------------------
  // Group read issue
  // --------------------------------------------------------------------------

  // Each term first reads the word holding its first bin, then one word per
  // group of four zone bins. A group ends the zone when the bin after it
  // lies outside the zone.
  always_comb begin
    for (int i = 0; i < SamplesPerBeat; i++) begin
      issue_member[i] = (group_timing_q + SpanW'(i * LraLong) < span_q);
    end
  end

  assign next_member = (group_timing_q + SpanW'(SamplesPerBeat * LraLong) < span_q);
  assign group_issue = (state_q == RsZoneRead) && !prefetch_q;

  always_ff @(posedge clk_i) begin
    if (state_q == RsZoneSetup) begin
      zone_start_q   <= zone_bin_q[zone_q];
      group_timing_q <= SpanW'(zone_lead_q[zone_q]);
      for (int t = 0; t < MaxTerms; t++) begin
        logic [BinW-1:0] first_bin;
        first_bin = zone_bin_q[zone_q] + term_offset[t];
        term_word_q[t]  <= first_bin[BinW-1:2];
        term_shift_q[t] <= first_bin[1:0];
      end
      term_q        <= '0;
      prefetch_q    <= 1'b1;
      first_group_q <= 1'b1;
      group_q       <= '0;
    end else if (state_q == RsZoneRead) begin
      if (term_q == terms_q - TermW'(1)) begin
        term_q <= '0;
        prefetch_q <= 1'b0;
        if (!prefetch_q) begin
          first_group_q  <= 1'b0;
          group_q        <= group_q + PdpWordW'(1);
          group_timing_q <= group_timing_q + SpanW'(SamplesPerBeat * LraLong);
        end
      end else begin
        term_q <= term_q + TermW'(1);
      end
    end else if (state_q == RsZoneDrain) begin
      term_q <= '0;
    end else if (state_q == RsGhost) begin
      term_q <= term_q + TermW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zone_q <= '0;
    end else if (state_q == RsSetup) begin
      zone_q <= '0;
    end else if (state_q == RsGhost && state_d == RsZoneSetup) begin
      zone_q <= zone_q + ZoneW'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Combined metric and zone peak
  // --------------------------------------------------------------------------
  lnt_det_metric u_metric (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .kill_i             (kill_i),
      .issue_valid_i      (state_q == RsZoneRead),
      .issue_prefetch_i   (prefetch_q),
      .issue_term_i       (term_q),
      .issue_first_term_i (term_q == '0),
      .issue_last_term_i  (term_q == terms_q - TermW'(1)),
      .issue_first_group_i(first_group_q),
      .issue_last_group_i (!next_member),
      .issue_member_i     (issue_member),
      .issue_offset_i     (BinW'(group_q) << 2),
      .term_shift_i       (term_shift_q),
      .ram_rdata_i        (ram_rdata_i),
      .peak_valid_o       (zone_peak),
      .peak_metric_o      (best_metric),
      .peak_offset_o      (best_offset)
  );

  // --------------------------------------------------------------------------
  // Ghost reads
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (zone_peak) begin
      peak_bin_q    <= zone_start_q + best_offset;
      peak_metric_q <= best_metric;
      peak_zone_q   <= zone_q;
    end
  end

  assign ghost_bin = peak_bin_q + term_offset[term_q];

  always_comb begin
    ghost_issue = '{valid: (state_q == RsGhost), term: term_q, bin: ghost_bin};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghost_read_q <= '0;
      ghost_done_q <= 1'b0;
    end else if (kill_i) begin
      ghost_read_q <= '0;
      ghost_done_q <= 1'b0;
    end else begin
      ghost_read_q <= ghost_issue;
      ghost_done_q <= ghost_read_q.valid && (ghost_read_q.term == terms_q - TermW'(1));
    end
  end

  assign ghost_value = ram_rdata_i[ghost_read_q.bin[1:0]*PdpW+:PdpW];

  // Terms come in tie order, so only a larger value replaces the best
  always_ff @(posedge clk_i) begin
    if (ghost_read_q.valid) begin
      if (ghost_read_q.term == '0 || ghost_value > ghost_best_q) begin
        ghost_best_q     <= ghost_value;
        ghost_term_q     <= ghost_read_q.term;
        ghost_best_bin_q <= ghost_read_q.bin;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Timing
  // --------------------------------------------------------------------------

  // w = (m L + c N) mod (L N), with m the bin of the ghost term and
  // c = (C_v - k du) mod L
  always_comb begin
    logic signed [LraW+1:0] moved_shift;
    unique case (ghost_term_q)
      TermW'(1): moved_shift = -$signed((LraW + 2)'(du_q));
      TermW'(2): moved_shift = $signed((LraW + 2)'(du_q));
      TermW'(3): moved_shift = -$signed((LraW + 2)'(du_q) << 1);
      TermW'(4): moved_shift = $signed((LraW + 2)'(du_q) << 1);
      default:   moved_shift = '0;
    endcase
    lead_raw = $signed((LraW + 2)'(zone_start_i)) - moved_shift;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timing_valid_q <= '0;
    end else if (kill_i) begin
      timing_valid_q <= '0;
    end else begin
      timing_valid_q <= {timing_valid_q[1:0], ghost_done_q};
    end
  end

  always_ff @(posedge clk_i) begin
    if (ghost_done_q) begin
      timing_zone_q[0]   <= peak_zone_q;
      timing_metric_q[0] <= peak_metric_q;
      unique case (ghost_term_q)
        TermW'(1): timing_ghost_q[0] <= negative_q ? GhostW'(1) : -GhostW'(1);
        TermW'(2): timing_ghost_q[0] <= negative_q ? -GhostW'(1) : GhostW'(1);
        TermW'(3): timing_ghost_q[0] <= negative_q ? GhostW'(2) : -GhostW'(2);
        TermW'(4): timing_ghost_q[0] <= negative_q ? -GhostW'(2) : GhostW'(2);
        default:   timing_ghost_q[0] <= '0;
      endcase
      moved_q <= ghost_best_bin_q;
    end
    if (timing_valid_q[0]) begin
      timing_zone_q[1]   <= timing_zone_q[0];
      timing_metric_q[1] <= timing_metric_q[0];
      timing_ghost_q[1]  <= timing_ghost_q[0];
      if (lead_raw < 0) begin
        lead_q <= LraW'(lead_raw + (LraW + 2)'(LraLong));
      end else if (lead_raw >= (LraW + 2)'(LraLong)) begin
        lead_q <= LraW'(lead_raw - (LraW + 2)'(LraLong));
      end else begin
        lead_q <= LraW'(lead_raw);
      end
      moved_lag_q <= SpanW'(moved_q) * SpanW'(LraLong);
    end
    if (timing_valid_q[1]) begin
      timing_zone_q[2] <= timing_zone_q[1];
      timing_metric_q[2] <= timing_metric_q[1];
      timing_ghost_q[2] <= timing_ghost_q[1];
      timing_q           <= (timing_sum >= (SpanW + 1)'(Period)) ?
          SpanW'(timing_sum - (SpanW + 1)'(Period)) : SpanW'(timing_sum);
    end
  end

  assign timing_sum = (SpanW + 1)'(moved_lag_q) + ((SpanW + 1)'(lead_q) << 10);

  assign table_we = timing_valid_q[2];
  assign table_waddr = TableIdxW'(timing_zone_q[2]);

  // --------------------------------------------------------------------------
  // Noise pass
  // --------------------------------------------------------------------------

  // The ghost bins of every peak are marked in the peak map, so the noise
  // pass leaves out their windows as well
  lnt_det_noise u_noise (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .map_clear_i(state_q == RsSetup),
      .mark_i     (ghost_issue.valid),
      .mark_bin_i (ghost_bin),
      .clear_i    (state_q == RsZoneEnd),
      .issue_i    (state_q == RsNoise),
      .fold_i     (state_q == RsNoiseEnd && tail_q == 2'd0),
      .window_i   (window_q),
      .word_mask_i(PdpWordW'(Words - 1)),
      .last_o     (noise_last),
      .busy_o     (noise_busy),
      .ram_raddr_o(noise_raddr),
      .ram_rdata_i(ram_rdata_i),
      .noise_o    (noise_sum),
      .count_o    (noise_count)
  );

  // --------------------------------------------------------------------------
  // Threshold pass
  // --------------------------------------------------------------------------
  assign right_start   = (state_q == RsNoiseEnd) && (tail_q == 2'd1) && !kill_i;

  assign noise_valid_o = (state_q == RsNoiseEnd) && (tail_q == 2'd1);
  assign noise_o       = noise_sum;
  assign count_o       = noise_count;

  lnt_det_zone #(
      .Restricted(1'b1),
      .Depth     (TableDepth)
  ) u_zone (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .we_i       (table_we),
      .waddr_i    (table_waddr),
      .wpower_i   (timing_metric_q[2]),
      .wtiming_i  (timing_q),
      .wghost_i   (timing_ghost_q[2]),
      .start_i    (right_start),
      .limit_i    (limit_q),
      .base_i     ((PreambleW + 1)'(base_q)),
      .noise_i    (noise_sum),
      .count_i    (noise_count),
      .threshold_i(threshold_q),
      .terms_i    (terms_q),
      .root_i     (root_q),
      .done_o     (zone_done),
      .rec_valid_o(rec_valid_o),
      .rec_o      (rec_o)
  );

  // --------------------------------------------------------------------------
  // Profile read port
  // --------------------------------------------------------------------------
  assign ram_re_o = (state_q == RsZoneRead) || (state_q == RsGhost) || (state_q == RsNoise);

  always_comb begin
    unique case (state_q)
      RsZoneRead: ram_raddr_o = term_word_q[term_q] + (prefetch_q ? '0 : group_q + PdpWordW'(1));
      RsGhost:    ram_raddr_o = ghost_bin[BinW-1:2];
      default:    ram_raddr_o = noise_raddr;
    endcase
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(StartWhenIdle_A, start_i |-> state_q == RsIdle)
  `LNT_ASSERT(ZonesInRange_A, state_q == RsSetup |-> zones_q != '0 && zones_q <= ZoneW'(MaxZones))
  `LNT_ASSERT(DistanceInRange_A, state_q == RsSetup |-> du_q != '0 && du_q <= DuW'(LraLong / 2))
  `LNT_ASSERT(StartInRange_A,
              state_q == RsPrelude && prelude_q >= PreludeW'(2) |-> zone_start_i < LraW'(LraLong))
  `LNT_ASSERT(OneZoneInTiming_A, ghost_done_q |-> timing_valid_q == '0)
  `LNT_ASSERT(PeakAfterTiming_A, zone_peak |-> !ghost_read_q.valid && !ghost_done_q)
  `LNT_COVER(
      GhostWraps_C,
      ghost_issue.valid && (ghost_bin < BinW'(window_q) || ghost_bin > BinW'(Bins - 1) - BinW'(window_q)))
  `LNT_COVER(ZoneNotSearched_C, table_we && PreambleW'(timing_zone_q[2]) + base_q >= preambles_q)
  `LNT_COVER(GhostTie_C,
             ghost_read_q.valid && ghost_read_q.term != '0 && ghost_value == ghost_best_q)
  for (genvar g = -2; g <= 2; g++) begin : gen_ghost_cover
    `LNT_COVER(GhostReported_C, rec_valid_o && rec_o[6:4] == GhostW'(g))
  end

endmodule
