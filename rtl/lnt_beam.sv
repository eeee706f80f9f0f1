// ============================================================================
// lnt_beam.sv : beam-domain front end
// ============================================================================

`include "lnt_assert.svh"

module lnt_beam
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams  = 16,
    parameter int unsigned NumContexts = 4
) (
    input  logic                                        rst_ni,
    input  logic                                        clk_beam_i,
    input  logic                                        clk_weight_i,
    // weight registers
    input  weight_req_t                                 weight_req_i,
    output logic        [WeightAddrW-1:0]               waddr_o         [NumContexts],
    output logic        [   ApbDataW-1:0]               weight_rdata_o,
    output logic                                        weight_rvalid_o,
    output logic        [ WeightSets-1:0]               weight_ready_o  [NumContexts],
    output logic        [ WeightSets-1:0][MaxPorts-1:0] weight_written_o[NumContexts],
    output logic                                        weight_clk_req_o,
    // occasion and beats
    input  logic                                        occ_start_i,
    input  beam_occ_t                                   occ_i,
    input  logic                                        beat_valid_i,
    output logic                                        beat_ready_o,
    input  beam_beat_t                                  beat_i,
    output logic                                        busy_o,
    output logic                                        clk_req_o,
    output stream_exp_t                                 beam_exp_o,
    // ingress side of the occasion buffer
    output buf_req_t                                    buf_req_o       [ NumStreams],
    /* verilator lint_off UNUSEDSIGNAL */  // the pad bits of a buffer word carry nothing
    input  buf_word_t                                   buf_rdata_i     [ NumStreams]
    /* verilator lint_on UNUSEDSIGNAL */
);

  // --------------------------------------------------------------------------
  // Widths and timing
  // --------------------------------------------------------------------------
  // Named apart from the Lanes parameter that the unit synthesis sets on
  // every top, which read_slang applies to a local parameter as well
  localparam int unsigned MacLanes = NumStreams / 2;
  localparam int unsigned BankSelW = $clog2(NumStreams);
  localparam int unsigned LaneSelW = (MacLanes > 1) ? $clog2(MacLanes) : 1;
  localparam int unsigned RowHighW = RowW - BankSelW;
  localparam logic [BankSelW-1:0] HighBase = BankSelW'(MacLanes);
  localparam int unsigned OperandW = InSampleW + 1;

  // A word is read in the multiply cycle of its half and written five
  // cycles later. Beats are taken at least two cycles apart, and never five
  // cycles apart, so a bank never sees a read and a write in one cycle.
  localparam int unsigned ReadToWrite = 5;
  localparam int unsigned AcceptGap = ReadToWrite;
  // The weight clock stays requested for this many cycles after a row end
  // or an occasion start, waiting for the weight load of the next row
  localparam int unsigned ExpectCycles = 7;
  localparam int unsigned ExpectW = $clog2(ExpectCycles + 1);

  // One multiply cycle of a beat: the lower beams, or the upper beams when
  // the occasion has as many beams as the build has streams. The beat
  // exponent and fit mask travel beside it up to the stages that use them.
  typedef struct packed {
    logic                 valid;
    logic                 high;
    logic                 first;
    logic                 track;
    logic [BankSelW-1:0]  base;
    logic [BankAddrW-1:0] addr;
  } op_t;

  // Occasion view
  logic [2:0] lane_log2;
  logic full_d, full_q;
  logic [BankSelW-1:0] group_mask_q;
  logic [MacLanes-1:0] low_lanes_d, low_lanes_q;
  logic [2:0] streams_log2_q;
  lra_e lra_q;
  logic wset_q;
  context_t ctx_q;

  // Beat acceptance
  logic accept;
  logic ready_d, ready_q;
  logic [AcceptGap-2:0] accept_hist_q;
  logic row_end;
  logic [RowW-1:0] beat_row;
  logic [RowHighW-1:0] beat_row_high;
  logic [BankAddrW-1:0] beat_addr;

  // Row weight loads
  logic need_row_d, need_row_q;
  logic loaded_d, loaded_q;
  logic load_start;
  logic load_issue;
  logic [PortW-1:0] load_port;
  logic load_req_d, load_req_q;
  logic load_wait_q;
  logic load_grant;
  logic [PortW-1:0] load_port_q;
  logic [ExpectW-1:0] expect_d, expect_q;
  logic weight_clocked_q;
  logic [NumStreams-1:0][WeightW-1:0] row_weights;

  // Operation pipeline
  logic issue_low;
  logic issue_high;
  op_t op_d, op_q;
  op_t sum_q;
  op_t align_q;
  op_t add_q;
  op_t fit_q;
  logic [InExpW-1:0] op_exp_d, op_exp_q;
  logic [InExpW-1:0] sum_exp_q;
  logic [SamplesPerBeat-1:0] op_fit_d, op_fit_q;
  logic [SamplesPerBeat-1:0] sum_fit_q;
  logic [SamplesPerBeat-1:0] align_fit_q;
  logic [SamplesPerBeat-1:0] add_fit_q;
  logic write_valid_q;
  logic write_high_q;
  logic write_first_q;
  logic write_track_q;
  iq16_t [SamplesPerBeat-1:0] beat_samples;
  logic [SamplesPerBeat-1:0][InSampleW-1:0] sample_re;
  logic [SamplesPerBeat-1:0][OperandW-1:0] sample_sum;
  logic [SamplesPerBeat-1:0][OperandW-1:0] sample_diff;
  logic [MacLanes-1:0] lane_issue;
  logic [MacLanes-1:0] lane_read;
  buf_word_t lane_rdata[MacLanes];
  logic [MacLanes-1:0] lane_valid;
  buf_word_t lane_word[MacLanes];

  // Bank requests
  logic [NumStreams-1:0] read_banks;
  logic [NumStreams-1:0] write_banks;
  logic [NumStreams-1:0] bank_en_q;
  logic [NumStreams-1:0] bank_we_q;
  logic [BankAddrW-1:0] read_addr_d, read_addr_q;
  logic [BankAddrW-1:0] write_addr_q;

  // Stream exponents
  stream_exp_t beam_exp_d, beam_exp_q;

  // --------------------------------------------------------------------------
  // Occasion view
  // --------------------------------------------------------------------------

  // The beams of one multiply cycle use 2^lane_log2 lanes and as many banks
  // from a base that is a multiple of that count. The view is taken at the
  // start, so no port path runs through occ_i.
  assign full_d = (32'(occ_i.streams_log2) >= BankSelW);
  assign lane_log2 = full_d ? 3'(BankSelW - 1) : occ_i.streams_log2;

  always_comb begin
    for (int l = 0; l < MacLanes; l++) begin
      low_lanes_d[l] = ((l >> lane_log2) == 0);
    end
  end

  always_ff @(posedge clk_beam_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_q         <= 1'b0;
      group_mask_q   <= '0;
      low_lanes_q    <= '0;
      streams_log2_q <= '0;
      lra_q          <= LRA_139;
      wset_q         <= 1'b0;
      ctx_q          <= '0;
    end else if (occ_start_i) begin
      full_q         <= full_d;
      group_mask_q   <= ~BankSelW'((1 << lane_log2) - 1);
      low_lanes_q    <= low_lanes_d;
      streams_log2_q <= occ_i.streams_log2;
      lra_q          <= occ_i.lra;
      wset_q         <= occ_i.wset;
      ctx_q          <= occ_i.ctx;
    end
  end

  function automatic logic [NumStreams-1:0] group_banks(logic [BankSelW-1:0] base,
                                                        logic [BankSelW-1:0] mask);
    for (int k = 0; k < NumStreams; k++) begin
      group_banks[k] = ((BankSelW'(k) & mask) == base);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Beat acceptance
  // --------------------------------------------------------------------------
  assign accept = beat_valid_i && ready_q;
  assign row_end = accept && (beat_i.beat == row_beats(lra_q) - BeatW'(1));

  // Beam b of symbol s is row s x B + b, so the beams of a beat share one
  // address in consecutive banks
  assign beat_row = RowW'(RowW'(beat_i.symbol) << streams_log2_q);
  assign beat_row_high = beat_row[RowW-1:BankSelW];
  assign beat_addr = ((lra_q == LRA_839) ? BankAddrW'(beat_row_high) * BankAddrW'(RowBeatsLong)
                                             : BankAddrW'(beat_row_high) * BankAddrW'(RowBeatsShort))
                     + BankAddrW'(beat_i.beat);

  // Ready comes from a flop. It stays low after a row end until the weights
  // of the next row's port are in the lanes.
  assign ready_d = (!need_row_d || loaded_d) && !accept && !accept_hist_q[AcceptGap-2];

  always_ff @(posedge clk_beam_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q       <= 1'b0;
      accept_hist_q <= '0;
    end else begin
      ready_q       <= ready_d;
      accept_hist_q <= {accept_hist_q[AcceptGap-3:0], accept};
    end
  end

  assign beat_ready_o = ready_q;

  // --------------------------------------------------------------------------
  // Row weight loads
  // --------------------------------------------------------------------------

  // The first beat of a row waits while the weights of its port are read.
  // The weight clock is requested ahead from a row end, so the read goes out
  // in the cycle the row start beat shows up. Otherwise the load waits for
  // the weight clock it requests.
  assign load_start = beat_valid_i && need_row_q && !loaded_q && !load_req_q && !load_wait_q
                      && !occ_start_i;
  assign load_issue = (load_start || load_req_q) && weight_clocked_q;
  assign load_port = load_req_q ? load_port_q : beat_i.port;

  always_comb begin
    need_row_d = need_row_q;
    loaded_d   = loaded_q;
    load_req_d = load_req_q;
    expect_d   = (expect_q != '0) ? expect_q - ExpectW'(1) : '0;
    if (accept) begin
      need_row_d = row_end;
      loaded_d   = 1'b0;
    end
    if (load_wait_q) begin
      loaded_d = 1'b1;
    end
    if (load_grant) begin
      load_req_d = 1'b0;
      expect_d   = '0;
    end else if (load_start) begin
      load_req_d = 1'b1;
    end
    if (row_end) begin
      expect_d = ExpectW'(ExpectCycles);
    end
    if (occ_start_i) begin
      need_row_d = 1'b1;
      loaded_d   = 1'b0;
      load_req_d = 1'b0;
      expect_d   = ExpectW'(ExpectCycles);
    end
  end

  always_ff @(posedge clk_beam_i or negedge rst_ni) begin
    if (!rst_ni) begin
      need_row_q       <= 1'b1;
      loaded_q         <= 1'b0;
      load_req_q       <= 1'b0;
      load_wait_q      <= 1'b0;
      load_port_q      <= '0;
      expect_q         <= '0;
      weight_clocked_q <= 1'b0;
    end else begin
      need_row_q       <= need_row_d;
      loaded_q         <= loaded_d;
      load_req_q       <= load_req_d;
      load_wait_q      <= load_grant && !occ_start_i;
      expect_q         <= expect_d;
      weight_clocked_q <= weight_clk_req_o;
      if (load_start) begin
        load_port_q <= beat_i.port;
      end
    end
  end

  assign weight_clk_req_o = (expect_q != '0) || load_req_q;

  lnt_beam_weights #(
      .NumStreams (NumStreams),
      .NumContexts(NumContexts)
  ) u_weights (
      .clk_i         (clk_weight_i),
      .rst_ni        (rst_ni),
      .req_i         (weight_req_i),
      .waddr_o       (waddr_o),
      .rdata_o       (weight_rdata_o),
      .rvalid_o      (weight_rvalid_o),
      .ready_o       (weight_ready_o),
      .written_o     (weight_written_o),
      .load_i        (load_issue),
      .load_ctx_i    (ctx_q),
      .load_set_i    (wset_q),
      .load_port_i   (load_port),
      .load_grant_o  (load_grant),
      .load_weights_o(row_weights)
  );

  // --------------------------------------------------------------------------
  // Operation pipeline
  // --------------------------------------------------------------------------

  assign beat_samples = beat_i.data;

  // An accepted beat multiplies its lower beams in the next cycle and, with
  // all beams in use, its upper beams in the cycle after
  assign issue_low = accept;
  assign issue_high = op_q.valid && !op_q.high && full_q;

  always_comb begin
    op_d       = op_q;
    op_d.valid = 1'b0;
    op_exp_d   = op_exp_q;
    op_fit_d   = op_fit_q;
    lane_issue = '0;
    if (issue_low) begin
      op_d.valid = 1'b1;
      op_d.high  = 1'b0;
      op_d.first = beat_i.first;
      op_d.track = beat_i.track;
      op_d.base  = beat_row[BankSelW-1:0];
      op_d.addr  = beat_addr;
      op_exp_d   = beat_i.exponent;
      op_fit_d   = beat_i.fit;
      lane_issue = low_lanes_q;
    end else if (issue_high) begin
      op_d.valid = 1'b1;
      op_d.high  = 1'b1;
      op_d.base  = HighBase;
      lane_issue = '1;
    end
  end

  // Sample operands, registered in each lane with its issue
  always_comb begin
    for (int j = 0; j < SamplesPerBeat; j++) begin
      sample_re[j]   = beat_samples[j].i;
      sample_sum[j]  = OperandW'(beat_samples[j].i) + OperandW'(beat_samples[j].q);
      sample_diff[j] = OperandW'(beat_samples[j].q) - OperandW'(beat_samples[j].i);
    end
  end

  // Metadata is held while no beat is in the stage
  always_ff @(posedge clk_beam_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_q          <= '0;
      op_exp_q      <= '0;
      op_fit_q      <= '0;
      sum_q         <= '0;
      align_q       <= '0;
      add_q         <= '0;
      fit_q         <= '0;
      write_valid_q <= 1'b0;
      write_high_q  <= 1'b0;
      write_first_q <= 1'b0;
      write_track_q <= 1'b0;
    end else begin
      op_q          <= op_d;
      op_exp_q      <= op_exp_d;
      op_fit_q      <= op_fit_d;
      sum_q         <= op_q;
      align_q       <= sum_q;
      add_q         <= align_q;
      fit_q         <= add_q;
      write_valid_q <= fit_q.valid;
      write_high_q  <= fit_q.high;
      write_first_q <= fit_q.first;
      write_track_q <= fit_q.track;
    end
  end

  always_ff @(posedge clk_beam_i) begin
    sum_exp_q   <= op_exp_q;
    sum_fit_q   <= op_fit_q;
    align_fit_q <= sum_fit_q;
    add_fit_q   <= align_fit_q;
  end

  // Read data of the sum stage, bank base + l to lane l
  always_comb begin
    for (int l = 0; l < MacLanes; l++) begin
      lane_rdata[l] = buf_rdata_i[sum_q.base|BankSelW'(l)];
      lane_read[l]  = sum_q.valid && !sum_q.first && (sum_q.high || low_lanes_q[l]);
    end
  end

  for (genvar l = 0; l < MacLanes; l++) begin : gen_lane
    lnt_beam_lane u_lane (
        .clk_i        (clk_beam_i),
        .rst_ni       (rst_ni),
        .weight_load_i(load_wait_q),
        .weight_low_i (row_weights[l]),
        .weight_high_i(row_weights[l+MacLanes]),
        .issue_i      (lane_issue[l]),
        .issue_high_i (issue_high),
        .sample_re_i  (sample_re),
        .sample_sum_i (sample_sum),
        .sample_diff_i(sample_diff),
        .read_i       (lane_read[l]),
        .stored_i     (lane_rdata[l].sample),
        .stored_exp_i (lane_rdata[l].exponent),
        .first_i      (sum_q.first),
        .exponent_i   (sum_exp_q),
        .fit_i        (add_fit_q),
        .valid_o      (lane_valid[l]),
        .word_o       (lane_word[l])
    );
  end

  // --------------------------------------------------------------------------
  // Bank requests
  // --------------------------------------------------------------------------

  // Reads go out with the multiply cycle, skipped for the first row of a
  // symbol, and writes one cycle after the fit stage
  assign read_banks  = op_d.valid && !op_d.first ? group_banks(op_d.base, group_mask_q) : '0;
  assign write_banks = fit_q.valid ? group_banks(fit_q.base, group_mask_q) : '0;
  assign read_addr_d = op_d.valid ? op_d.addr : read_addr_q;

  always_ff @(posedge clk_beam_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_en_q    <= '0;
      bank_we_q    <= '0;
      read_addr_q  <= '0;
      write_addr_q <= '0;
    end else begin
      bank_en_q   <= read_banks | write_banks;
      bank_we_q   <= write_banks;
      read_addr_q <= read_addr_d;
      if (fit_q.valid) begin
        write_addr_q <= fit_q.addr;
      end
    end
  end

  for (genvar k = 0; k < NumStreams; k++) begin : gen_bank
    logic [LaneSelW-1:0] lane;

    assign lane = LaneSelW'(BankSelW'(k) & ~group_mask_q);

    assign buf_req_o[k].en    = bank_en_q[k];
    assign buf_req_o[k].we    = bank_we_q[k];
    assign buf_req_o[k].addr  = bank_we_q[k] ? write_addr_q : read_addr_q;
    assign buf_req_o[k].wdata = lane_word[lane];
  end

  // --------------------------------------------------------------------------
  // Stream exponents
  // --------------------------------------------------------------------------

  // Beam b is lane b mod MacLanes, in the lower or the upper multiply cycle
  always_comb begin
    beam_exp_d = beam_exp_q;
    if (occ_start_i) begin
      beam_exp_d = '0;
    end else if (write_valid_q && write_track_q) begin
      for (int b = 0; b < NumStreams; b++) begin
        if (((b >= MacLanes) == write_high_q) && lane_valid[b%MacLanes]
            && (lane_word[b%MacLanes].exponent > beam_exp_q[b])) begin
          beam_exp_d[b] = lane_word[b%MacLanes].exponent;
        end
      end
    end
  end

  always_ff @(posedge clk_beam_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beam_exp_q <= '0;
    end else begin
      beam_exp_q <= beam_exp_d;
    end
  end

  assign beam_exp_o = beam_exp_q;

  // --------------------------------------------------------------------------
  // Activity
  // --------------------------------------------------------------------------
  assign busy_o = op_q.valid || sum_q.valid || align_q.valid || add_q.valid || fit_q.valid
                  || write_valid_q;
  assign clk_req_o = busy_o || load_req_q || load_wait_q || (expect_q != '0);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT_INIT(StreamsEven_A, (NumStreams >= 2) && (NumStreams == 2 ** BankSelW))
  `LNT_ASSERT_INIT(ReadToWriteBelowRow_A, ReadToWrite < 2 * RowBeatsShort)
  `LNT_ASSERT_INIT(ReadToWriteOdd_A, ReadToWrite % 2 == 1)

  `LNT_ASSERT_CLK(ControlKnown_A, !$isunknown({beat_valid_i, occ_start_i}), clk_beam_i, rst_ni)
  `LNT_ASSERT_CLK(BeatKnown_A, beat_valid_i |-> !$isunknown(beat_i), clk_beam_i, rst_ni)
  // A dropped packet may take its beat back
  `LNT_ASSERT_CLK(BeatStable_A, beat_valid_i && !beat_ready_o |=> !beat_valid_i || $stable(beat_i),
                  clk_beam_i, rst_ni)
  `LNT_ASSERT_CLK(BeatCadence_A, accept |=> !beat_ready_o, clk_beam_i, rst_ni)
  `LNT_ASSERT_CLK(NoBankClash_A, accept |-> !$past(accept, AcceptGap), clk_beam_i, rst_ni)
  `LNT_ASSERT_CLK(RowStartExpected_A, accept |-> beat_i.row_start == need_row_q, clk_beam_i, rst_ni)
  `LNT_ASSERT_CLK(RowWeightsLoaded_A,
                  accept && beat_i.row_start |-> loaded_q && (load_port_q == beat_i.port),
                  clk_beam_i, rst_ni)
  `LNT_ASSERT_CLK(WeightsHeldInBeat_A, load_wait_q |-> !accept, clk_beam_i, rst_ni)
  `LNT_ASSERT_CLK(OneIssue_A, !(issue_low && issue_high), clk_beam_i, rst_ni)
  `LNT_ASSERT_CLK(LoadClocked_A, load_grant |-> weight_clocked_q, clk_beam_i, rst_ni)
  `LNT_ASSERT_CLK(StartWhenIdle_A, occ_start_i |-> !busy_o, clk_beam_i, rst_ni)
  `LNT_ASSERT_CLK(OccasionHeld_A, busy_o |-> $stable(occ_i), clk_beam_i, rst_ni)
  `LNT_ASSERT_CLK(ReadWriteApart_A, (read_banks & write_banks) == '0, clk_beam_i, rst_ni)
  `LNT_ASSERT_CLK(LanesInStep_A, lane_valid != '0 |-> write_valid_q, clk_beam_i, rst_ni)
  `LNT_ASSERT_CLK(BusyClocked_A, busy_o |-> clk_req_o, clk_beam_i, rst_ni)

  for (genvar k = 0; k < NumStreams; k++) begin : gen_bank_check
    // The write of a word follows its own read and no other access to it
    `LNT_ASSERT_CLK(WriteAfterRead_A,
                    bank_en_q[k] && bank_we_q[k] && !write_first_q |-> $past(
                        bank_en_q[k] && !bank_we_q[k], ReadToWrite
                    ) && ($past(
                        read_addr_q, ReadToWrite
                    ) == write_addr_q),
                    clk_beam_i, rst_ni)
    `LNT_ASSERT_CLK(WriteInHalf_A, bank_en_q[k] |-> 32'(buf_req_o[k].addr) < BankDepth, clk_beam_i,
                    rst_ni)
  end

  `LNT_COVER_CLK(FirstRow_C, accept && beat_i.row_start && beat_i.first, clk_beam_i, rst_ni)
  `LNT_COVER_CLK(LaterRow_C, accept && beat_i.row_start && !beat_i.first, clk_beam_i, rst_ni)
  `LNT_COVER_CLK(ExponentRise_C, write_valid_q && write_track_q && (beam_exp_d != beam_exp_q),
                 clk_beam_i, rst_ni)
  `LNT_COVER_CLK(RowBubble_C, beat_valid_i && need_row_q && !beat_ready_o, clk_beam_i, rst_ni)
  `LNT_COVER_CLK(LoadAtRowStart_C, load_start && load_grant, clk_beam_i, rst_ni)
  `LNT_COVER_CLK(LoadWaitsForClock_C, load_start && !weight_clocked_q, clk_beam_i, rst_ni)
  `LNT_COVER_CLK(LoadWaitsForRead_C, load_issue && !load_grant, clk_beam_i, rst_ni)
  `LNT_COVER_CLK(UpperBeams_C, issue_high, clk_beam_i, rst_ni)
  `LNT_COVER_CLK(Drain_C, busy_o && !beat_valid_i ##1 !busy_o, clk_beam_i, rst_ni)
  `LNT_COVER_CLK(SourceGap_C, ready_q && !beat_valid_i && busy_o, clk_beam_i, rst_ni)

endmodule
