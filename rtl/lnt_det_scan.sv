// ============================================================================
// lnt_det_scan.sv : profile scan, zone peaks and noise floor
// ============================================================================

`include "lnt_assert.svh"

module lnt_det_scan
  import lnt_prach_pkg::*;
#(
    localparam int unsigned BankWordW = SamplesPerBeat * PdpW
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  start_i,
    input  logic                  kill_i,
    input  lra_e                  lra_i,
    input  logic [      LraW-1:0] ncs_i,
    input  logic [RootCountW-1:0] shifts_i,
    input  logic [ PreambleW-1:0] preambles_i,
    input  logic [ThresholdW-1:0] threshold_i,
    input  logic [   WindowW-1:0] window_i,
    input  logic [RootCountW-1:0] root_i,
    output logic                  busy_o,
    output logic                  done_o,
    output logic                  ram_re_o,
    output logic [  PdpWordW-1:0] ram_raddr_o,
    input  logic [ BankWordW-1:0] ram_rdata_i,
    output logic                  noise_valid_o,
    output logic [ PdpW+BinW-1:0] noise_o,
    output logic [    CountW-1:0] count_o,
    output logic                  rec_valid_o,
    output logic [   RecordW-1:0] rec_o
);

  // --------------------------------------------------------------------------
  // Widths and constants
  // --------------------------------------------------------------------------
  localparam int unsigned SpanW = TimingW;
  localparam int unsigned ZoneIdxW = LraW;
  localparam int unsigned StepW = BinW + 1;
  localparam int unsigned TableDepth = MaxPreambles;
  localparam int unsigned TableIdxW = $clog2(TableDepth);
  localparam int unsigned BaseW = 2 * RootCountW;
  localparam logic [SpanW-1:0] PeriodShort = SpanW'(LraShort * NfftShort);
  localparam logic [SpanW-1:0] PeriodLong = SpanW'(LraLong * NfftLong);

  typedef enum logic [2:0] {
    ScanIdle,
    ScanSetup,
    ScanLimit,
    ScanPeak,
    ScanPeakEnd,
    ScanNoise,
    ScanNoiseEnd,
    ScanThresh
  } scan_state_e;

  typedef struct packed {
    logic                valid;
    logic                member;
    logic [ZoneIdxW-1:0] zone;
    logic [SpanW-1:0]    timing;
    logic [BinW-1:0]     bin;
  } peak_tag_t;

  typedef struct packed {
    logic [PdpW-1:0]  power;
    logic [SpanW-1:0] timing;
  } table_entry_t;

  typedef struct packed {
    table_entry_t    entry;
    logic [BinW-1:0] bin;
  } peak_t;

  // Control
  scan_state_e state_q;
  scan_state_e state_d;
  logic [StepW-1:0] step_q;
  logic [1:0] tail_q;

  // Root settings
  lra_e lra_q;
  logic [LraW-1:0] ncs_q;
  logic [RootCountW-1:0] shifts_q;
  logic [PreambleW-1:0] preambles_q;
  logic [ThresholdW-1:0] threshold_q;
  logic [WindowW-1:0] window_q;
  logic [RootCountW-1:0] root_q;
  logic [LraW-1:0] length_q;
  logic [BinW-1:0] bin_mask_q;
  logic [SpanW-1:0] period_q;
  logic [SpanW-1:0] span_q;
  logic [SpanW-1:0] span_step_q;
  logic [BaseW-1:0] base_q;
  logic [RootCountW-1:0] limit_q;
  logic last_issue;

  // Peak pass
  logic [BinW-1:0] bin_q;
  logic [SpanW-1:0] remain_q;
  logic [ZoneIdxW-1:0] zone_q;
  logic [SpanW-1:0] timing0_q;
  logic signed [SpanW:0] remain_next;
  logic upper_member;
  logic zero_member;
  peak_tag_t peak_issue;
  peak_tag_t peak_read_q;
  peak_tag_t peak_cmp_q;
  logic [PdpW-1:0] peak_bin_word;
  logic [PdpW-1:0] peak_power_q;
  logic current_valid_q;
  logic [ZoneIdxW-1:0] current_zone_q;
  peak_t current_q;
  peak_t zero_q;
  peak_t candidate;
  logic commit_valid;
  logic [ZoneIdxW-1:0] commit_zone;
  peak_t commit_peak;

  // Noise pass
  logic [PdpWordW-1:0] word_mask;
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

  function automatic logic better(table_entry_t candidate_peak, table_entry_t best);
    return (candidate_peak.power > best.power) ||
        ((candidate_peak.power == best.power) && (candidate_peak.timing < best.timing));
  endfunction

  // --------------------------------------------------------------------------
  // Sequencing
  // --------------------------------------------------------------------------
  assign last_issue = (state_q == ScanPeak) ? (step_q == StepW'(bin_mask_q)) : noise_last;

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ScanIdle:     if (start_i) state_d = ScanSetup;
      ScanSetup:    state_d = ScanLimit;
      ScanLimit:    state_d = ScanPeak;
      ScanPeak:     if (last_issue) state_d = ScanPeakEnd;
      ScanPeakEnd:  if (tail_q == 2'd2) state_d = ScanNoise;
      ScanNoise:    if (last_issue) state_d = ScanNoiseEnd;
      ScanNoiseEnd: if (tail_q == 2'd1) state_d = ScanThresh;
      ScanThresh:   if (zone_done) state_d = ScanIdle;
      default:      state_d = ScanIdle;
    endcase
    if (kill_i) begin
      state_d = ScanIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ScanIdle;
      step_q  <= '0;
      tail_q  <= '0;
    end else begin
      state_q <= state_d;
      if (state_q != state_d) begin
        step_q <= '0;
      end else if (state_q == ScanPeak) begin
        step_q <= step_q + StepW'(1);
      end
      if (state_q != state_d) begin
        tail_q <= '0;
      end else if ((state_q == ScanPeakEnd && !peak_read_q.valid && !peak_cmp_q.valid) ||
                   (state_q == ScanNoiseEnd && !noise_busy)) begin
        tail_q <= tail_q + 2'd1;
      end
    end
  end

  assign busy_o = (state_q != ScanIdle);
  assign done_o = (state_q == ScanThresh) && zone_done;

  // --------------------------------------------------------------------------
  // Root settings
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (start_i && state_q == ScanIdle) begin
      lra_q       <= lra_i;
      ncs_q       <= ncs_i;
      shifts_q    <= shifts_i;
      preambles_q <= preambles_i;
      threshold_q <= threshold_i;
      window_q    <= window_i;
      root_q      <= root_i;
    end
    if (state_q == ScanSetup) begin
      length_q <= lra_length(lra_q);
      bin_mask_q <= (lra_q == LRA_839) ? BinW'(NfftLong - 1) : BinW'(NfftShort - 1);
      period_q <= (lra_q == LRA_839) ? PeriodLong : PeriodShort;
      span_q      <= (lra_q == LRA_839) ?
          SpanW'((ncs_q == '0) ? LraW'(LraLong) : ncs_q) << 10 :
          SpanW'((ncs_q == '0) ? LraW'(LraShort) : ncs_q) << 8;
      base_q <= BaseW'(root_q) * BaseW'(shifts_q);
    end
    if (state_q == ScanLimit) begin
      span_step_q <= span_q - SpanW'(length_q);
      if (base_q >= BaseW'(preambles_q)) begin
        limit_q <= '0;
      end else if (BaseW'(preambles_q) - base_q < BaseW'(shifts_q)) begin
        limit_q <= RootCountW'(BaseW'(preambles_q) - base_q);
      end else begin
        limit_q <= shifts_q;
      end
    end
  end

  `LNT_ASSERT(BaseOperandsHeld_A, !(start_i && state_q == ScanIdle) |=> $stable(root_q) && $stable
                                  (shifts_q))

  // --------------------------------------------------------------------------
  // Peak pass issue
  // --------------------------------------------------------------------------

  // Bins are visited as n = 0, N-1, N-2, ..., 1. The lag d = (N - n) x L then
  // grows by L per bin, and zone v >= 1 holds the bins with d in
  // ((v-1) x NCS' x N, v x NCS' x N] at timing v x NCS' x N - d. Zone 0 holds
  // the bins with n x L below NCS' x N, tracked by its own timing counter.
  assign remain_next  = {1'b0, remain_q} - (SpanW + 1)'(length_q);
  assign upper_member = (zone_q != '0) && (zone_q < ZoneIdxW'(shifts_q));
  assign zero_member  = (timing0_q < span_q);

  always_comb begin
    peak_issue = '{
        valid: (state_q == ScanPeak),
        member: upper_member || zero_member,
        zone: upper_member ? zone_q : '0,
        timing: upper_member ? remain_q : timing0_q,
        bin: bin_q
    };
  end

  always_ff @(posedge clk_i) begin
    if (state_q == ScanLimit) begin
      bin_q     <= '0;
      remain_q  <= '0;
      zone_q    <= '0;
      timing0_q <= '0;
    end else if (state_q == ScanPeak) begin
      bin_q <= (bin_q - BinW'(1)) & bin_mask_q;
      if (remain_next < 0) begin
        remain_q <= remain_q + span_step_q;
        zone_q   <= zone_q + ZoneIdxW'(1);
      end else begin
        remain_q <= remain_next[SpanW-1:0];
      end
      timing0_q <= ((step_q == '0) ? period_q : timing0_q) - SpanW'(length_q);
    end
  end

  // --------------------------------------------------------------------------
  // Peak pass compare
  // --------------------------------------------------------------------------
  assign peak_bin_word = ram_rdata_i[peak_read_q.bin[1:0]*PdpW+:PdpW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_read_q <= '0;
      peak_cmp_q  <= '0;
    end else if (kill_i) begin
      peak_read_q <= '0;
      peak_cmp_q  <= '0;
    end else begin
      peak_read_q <= peak_issue;
      peak_cmp_q  <= peak_read_q;
    end
  end

  always_ff @(posedge clk_i) begin
    peak_power_q <= peak_bin_word;
  end

  assign candidate = '{
          entry: '{power: peak_power_q, timing: peak_cmp_q.timing},
          bin: peak_cmp_q.bin
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      current_valid_q <= 1'b0;
    end else if (state_q == ScanLimit || kill_i) begin
      current_valid_q <= 1'b0;
    end else if (peak_cmp_q.valid && peak_cmp_q.member && peak_cmp_q.zone != '0) begin
      current_valid_q <= 1'b1;
    end
  end

  // Zones 1 and up are visited in order, so only the open zone is kept.
  // Zone 0 is split between the first and the last bins of the pass.
  always_ff @(posedge clk_i) begin
    if (peak_cmp_q.valid && peak_cmp_q.member) begin
      if (peak_cmp_q.zone == '0) begin
        if (peak_cmp_q.bin == '0 || better(candidate.entry, zero_q.entry)) begin
          zero_q <= candidate;
        end
      end else if (!current_valid_q || peak_cmp_q.zone != current_zone_q || better(
              candidate.entry, current_q.entry
          )) begin
        current_q      <= candidate;
        current_zone_q <= peak_cmp_q.zone;
      end
    end
  end

  always_comb begin
    commit_valid = 1'b0;
    commit_zone  = current_zone_q;
    commit_peak  = current_q;
    if (peak_cmp_q.valid && peak_cmp_q.member && peak_cmp_q.zone != '0 && current_valid_q &&
        peak_cmp_q.zone != current_zone_q) begin
      commit_valid = 1'b1;
    end
    if (state_q == ScanPeakEnd && tail_q == 2'd0 && !peak_read_q.valid && !peak_cmp_q.valid) begin
      commit_valid = current_valid_q;
    end
    if (state_q == ScanPeakEnd && tail_q == 2'd1) begin
      commit_valid = 1'b1;
      commit_zone  = '0;
      commit_peak  = zero_q;
    end
  end

  assign table_we = commit_valid && (commit_zone < ZoneIdxW'(limit_q));
  assign table_waddr = TableIdxW'(commit_zone);

  // --------------------------------------------------------------------------
  // Noise pass
  // --------------------------------------------------------------------------
  assign word_mask = PdpWordW'(bin_mask_q >> 2);

  lnt_det_noise u_noise (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .map_clear_i(state_q == ScanSetup),
      .mark_i     (commit_valid),
      .mark_bin_i (commit_peak.bin),
      .clear_i    (state_q == ScanPeakEnd),
      .issue_i    (state_q == ScanNoise),
      .fold_i     (state_q == ScanNoiseEnd && tail_q == 2'd0),
      .window_i   (window_q),
      .word_mask_i(word_mask),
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
  assign right_start   = (state_q == ScanNoiseEnd) && (tail_q == 2'd1) && !kill_i;

  // Root noise figure, final from here to the next ScanPeakEnd
  assign noise_valid_o = (state_q == ScanNoiseEnd) && (tail_q == 2'd1);
  assign noise_o       = noise_sum;
  assign count_o       = noise_count;

  lnt_det_zone #(
      .Depth(TableDepth)
  ) u_zone (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .kill_i     (kill_i),
      .we_i       (table_we),
      .waddr_i    (table_waddr),
      .wpower_i   (commit_peak.entry.power),
      .wtiming_i  (commit_peak.entry.timing),
      .wghost_i   ('0),
      .start_i    (right_start),
      .limit_i    (limit_q),
      .base_i     ((PreambleW + 1)'(base_q)),
      .noise_i    (noise_sum),
      .count_i    (noise_count),
      .threshold_i(threshold_q),
      .terms_i    (3'd1),
      .root_i     (root_q),
      .done_o     (zone_done),
      .rec_valid_o(rec_valid_o),
      .rec_o      (rec_o)
  );

  // --------------------------------------------------------------------------
  // Profile read port
  // --------------------------------------------------------------------------
  assign ram_re_o = (state_q == ScanPeak) || (state_q == ScanNoise);
  assign ram_raddr_o = (state_q == ScanPeak) ? bin_q[BinW-1:2] : noise_raddr;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(StartWhenIdle_A, start_i |-> state_q == ScanIdle)
  `LNT_ASSERT(OneWrapPerBin_A, state_q == ScanPeak |-> span_step_q < span_q)
  `LNT_ASSERT(TableIndexInRange_A, table_we |-> commit_zone < ZoneIdxW'(TableDepth))
  `LNT_COVER(
      TieInZone_C,
      peak_cmp_q.valid && current_valid_q && peak_cmp_q.zone == current_zone_q && candidate.entry.power == current_q.entry.power)
  `LNT_COVER(PeakFirstBin_C, table_we && commit_peak.entry.timing < SpanW'(length_q))
  `LNT_COVER(PeakLastBin_C, table_we && commit_peak.entry.timing + SpanW'(length_q) >= span_q)

endmodule
