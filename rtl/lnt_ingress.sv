// ============================================================================
// lnt_ingress.sv : sample stream sink and occasion matching
// ============================================================================

`include "lnt_assert.svh"

module lnt_ingress
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams = 16
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   domain_en_i,
    output logic                                   wake_o,
    output logic                                   active_o,
    // sample stream
    input  logic                                   s_axis_tvalid_i,
    output logic                                   s_axis_tready_o,
    input  logic          [         AxisDataW-1:0] s_axis_tdata_i,
    input  logic          [         AxisUserW-1:0] s_axis_tuser_i,
    input  logic                                   s_axis_tlast_i,
    // descriptor queue
    input  occ_cfg_t                               entry_cfg_i    [QueueDepth],
    input  logic          [           QueueIdxW:0] wr_ptr_i,
    input  logic          [           QueueIdxW:0] data_ptr_i,
    output logic                                   data_adv_o,
    input  logic          [        QueueDepth-1:0] aborted_i,
    output logic                                   discard_o,
    // buffer ownership
    input  logic          [                   1:0] half_free_i,
    output logic                                   claim_o,
    output logic                                   claim_half_o,
    output logic          [              TagW-1:0] claim_tag_o,
    output logic          [         QueueIdxW-1:0] claim_index_o,
    output logic                                   handover_o,
    output logic                                   release_o,
    output logic                                   own_half_o,
    output logic          [              TagW-1:0] own_tag_o,
    output logic          [         QueueIdxW-1:0] own_index_o,
    // buffer write port
    output buf_req_t                               buf_req_o,
    output logic                                   buf_half_o,
    output logic          [$clog2(NumStreams)-1:0] buf_bank_o,
    // occasion results
    output logic                                   done_valid_o,
    input  logic                                   done_ready_i,
    output ingress_done_t                          done_o
);

  localparam int unsigned BankSelW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned RowHighW = RowW - BankSelW;
  localparam int unsigned RowCountW = RowW + 1;
  localparam int unsigned SatCountW = 16;
  localparam logic signed [InSampleW:0] MantMax = (InSampleW + 1)'(2 ** (MantW - 1) - 1);
  localparam logic [InExpW-1:0] ExpMax = '1;

  typedef enum logic [2:0] {
    StIdle    = 3'd0,
    StMatch   = 3'd1,
    StOpen    = 3'd2,
    StClose   = 3'd3,
    StDiscard = 3'd4
  } state_e;

  // Input slice
  logic accept;
  logic pop;
  logic beat_valid_d, beat_valid_q;
  logic skid_valid_d, skid_valid_q;
  logic       [AxisDataW-1:0] beat_data_q;
  axis_user_t                 beat_user_q;
  logic                       beat_last_q;
  logic       [AxisDataW-1:0] skid_data_q;
  axis_user_t                 skid_user_q;
  logic                       skid_last_q;
  logic                       beat_load;
  logic                       beat_from_skid;
  logic ready_d, ready_q;
  logic first_ready;
  logic port_first_d, port_first_q;
  logic                  beat_tag_eq;

  // Queue view
  logic [ QueueIdxW-1:0] head_idx;
  logic                  head_valid;
  logic                  head_abort;
  logic                  head_match;
  logic                  later_match;
  logic [   QueueIdxW:0] waiting_count;
  logic [QueueDepth-1:0] waiting;
  logic [QueueDepth-1:0] tag_hit;
  logic [      TagW-1:0] head_tag;
  logic                  can_emit;
  logic [           1:0] half_open;
  logic                  half_avail;
  logic                  half_pick;
  logic                  resolve;

  // Registered strobes
  logic data_adv_d, data_adv_q;
  logic claim_d, claim_q;
  logic discard_d, discard_q;
  logic handover_d, handover_q;
  logic release_d, release_q;
  logic                 claim_half_q;
  logic [     TagW-1:0] claim_tag_q;
  logic [QueueIdxW-1:0] claim_idx_q;
  logic                 own_half_q;
  logic [     TagW-1:0] own_tag_q;
  logic [QueueIdxW-1:0] own_idx_q;

  // Packet state
  state_e state_d, state_q;
  logic     [     TagW-1:0] tag_d;
  logic     [     TagW-1:0] tag_q;
  logic     [QueueIdxW-1:0] pkt_idx_q;
  logic                     pkt_half_q;
  logic     [          2:0] streams_log2_q;
  logic     [  SymbolW-1:0] symbols_q;
  lra_e                     lra_q;
  logic     [    KbarW-1:0] kbar_q;
  cov_src_e                 cov_src_q;
  logic     [ TimeoutW-1:0] timeout_q;
  logic     [RowCountW-1:0] row_total_q;
  logic good_d, good_q;
  logic truncate_d, truncate_q;
  logic [TimeoutW-1:0] timer_d, timer_q;
  occ_status_e status_d, status_q;
  logic pend_d, pend_q;
  logic                        start_pkt;
  logic                        pkt_error;
  occ_status_e                 pkt_error_status;
  logic                        pkt_close;
  logic                        discarding;
  logic                        timeout_hit;
  logic                        abort_hit;

  // First stage
  logic                        s1_valid_q;
  logic        [AxisDataW-1:0] s1_data_q;
  logic        [  StreamW-1:0] s1_stream_q;
  logic        [  SymbolW-1:0] s1_symbol_q;
  logic        [   InExpW-1:0] s1_exp_q;
  logic                        s1_last_q;
  logic                        s1_work;

  // Row tracking
  logic in_row_d, in_row_q;
  logic [StreamW-1:0] row_stream_q;
  logic [SymbolW-1:0] row_symbol_q;
  logic [BeatW-1:0] beat_d, beat_q;
  logic [RowCountW-1:0] rows_d, rows_q;
  logic [MaxRows-1:0] seen_d, seen_q;
  logic                             s1_stream_ok;
  logic                             s1_symbol_ok;
  logic                             s1_start;
  logic        [         BeatW-1:0] s1_beat;
  logic                             s1_row_end;
  logic        [          RowW-1:0] s1_row;
  logic                             s1_err;
  occ_status_e                      s1_status;
  logic                             s1_write;

  // Word format
  iq16_t       [SamplesPerBeat-1:0] s1_in;
  iq15_t       [SamplesPerBeat-1:0] s1_mant;
  logic                             s1_fits;
  logic        [SamplesPerBeat-1:0] s1_in_seq;
  logic        [SamplesPerBeat-1:0] s1_in_fit;
  logic        [SamplesPerBeat-1:0] s1_wide;
  logic                             s1_sets_exp;
  logic                             s1_sat;
  wexp_t                            s1_wexp;
  logic        [     BankAddrW-1:0] s1_addr;
  logic        [      RowHighW-1:0] s1_row_high;

  // Occasion summary
  stream_exp_t stream_exp_d, stream_exp_q;
  logic [SatCountW-1:0] sat_count_d, sat_count_q;

  // Buffer write and result registers
  logic                      buf_en_q;
  logic      [BankAddrW-1:0] buf_addr_q;
  buf_word_t                 buf_word_q;
  logic                      buf_half_q;
  logic      [ BankSelW-1:0] buf_bank_q;
  logic done_valid_d, done_valid_q;
  ingress_done_t done_d, done_q;
  logic        emit_head;
  occ_status_e emit_status;

  // --------------------------------------------------------------------------
  // Input slice
  // --------------------------------------------------------------------------

  // Every beat is registered before its tag is looked at, and TREADY comes
  // from a flop. The skid register takes the beat that arrives while the beat
  // register waits, so a packet streams at full rate and TREADY only falls
  // when both registers are full.
  assign accept = s_axis_tvalid_i && ready_q;
  assign beat_tag_eq = (beat_user_q.tag == tag_q);
  assign pop = beat_valid_q && ((((state_q == StOpen) || (state_q == StDiscard)) && beat_tag_eq)
                               || start_pkt);

  always_comb begin
    beat_valid_d   = beat_valid_q;
    skid_valid_d   = skid_valid_q;
    beat_load      = 1'b0;
    beat_from_skid = 1'b0;
    if (!beat_valid_q || pop) begin
      if (skid_valid_q) begin
        beat_load      = 1'b1;
        beat_from_skid = 1'b1;
        beat_valid_d   = 1'b1;
        skid_valid_d   = 1'b0;
      end else begin
        beat_load    = accept;
        beat_valid_d = accept;
      end
    end else if (accept) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      beat_user_q  <= '0;
      beat_last_q  <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_d;
      skid_valid_q <= skid_valid_d;
      if (beat_load) begin
        beat_user_q <= beat_from_skid ? skid_user_q : axis_user_t'(s_axis_tuser_i);
        beat_last_q <= beat_from_skid ? skid_last_q : s_axis_tlast_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_load) begin
      beat_data_q <= beat_from_skid ? skid_data_q : s_axis_tdata_i;
    end
    if (accept && beat_valid_q && !pop) begin
      skid_data_q <= s_axis_tdata_i;
      skid_user_q <= axis_user_t'(s_axis_tuser_i);
      skid_last_q <= s_axis_tlast_i;
    end
  end

  // The port sees the first beat of a packet coming after a beat with TLAST.
  // That beat is refused while no half is free or the previous packet is
  // still being closed, so that the packet streams without a gap once its
  // first beat is in. The first beat after a tag change cannot be told apart
  // before it is registered and waits in the slice instead.
  always_comb begin
    port_first_d = port_first_q;
    if (accept) begin
      port_first_d = s_axis_tlast_i;
    end
  end

  // TREADY is computed a cycle ahead. It is low in the wake cycle because
  // the last clock edge before gating saw neither activity nor TVALID, and
  // it is high only in cycles that the power controller was asked to clock.
  assign first_ready = half_avail && (state_d == StIdle) && !pend_d;
  assign ready_d = (active_o || s_axis_tvalid_i) && !skid_valid_d && !(port_first_d && !first_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      port_first_q <= 1'b1;
    end else begin
      ready_q      <= ready_d;
      port_first_q <= port_first_d;
    end
  end

  assign s_axis_tready_o = ready_q;

  // --------------------------------------------------------------------------
  // Waiting descriptors
  // --------------------------------------------------------------------------

  // The queue sees an advance one cycle after it is decided, so the advance
  // in flight is added here to keep one resolution per cycle
  assign head_idx = data_ptr_i[QueueIdxW-1:0] + QueueIdxW'(data_adv_q);
  assign waiting_count = wr_ptr_i - data_ptr_i - (QueueIdxW + 1)'(data_adv_q);
  assign head_valid = (waiting_count != '0);
  assign head_tag = entry_cfg_i[head_idx].tag;

  // A packet is matched on the tag of the beat at the slice output
  always_comb begin
    for (int i = 0; i < QueueDepth; i++) begin
      logic [QueueIdxW:0] offset;
      offset = {1'b0, QueueIdxW'(QueueIdxW'(i) - head_idx)};
      waiting[i] = (offset < waiting_count);
      tag_hit[i] = (entry_cfg_i[i].tag == beat_user_q.tag);
    end
  end

  assign head_abort = head_valid && aborted_i[head_idx];
  assign head_match = head_valid && (head_tag == beat_user_q.tag);
  assign later_match = |(waiting & tag_hit & ~(QueueDepth'(1) << head_idx));

  assign can_emit = (!done_valid_q || done_ready_i) && !pend_q;

  // A half claimed in the previous cycle still shows as free
  always_comb begin
    half_open = half_free_i;
    if (claim_q) begin
      half_open[claim_half_q] = 1'b0;
    end
  end

  assign half_avail = |half_open;
  assign half_pick = !half_open[0];

  // --------------------------------------------------------------------------
  // Packet control
  // --------------------------------------------------------------------------

  assign timeout_hit = (state_q == StOpen) && good_q && (timeout_q != '0) && !s1_valid_q
                       && !pop && (timer_q + TimeoutW'(1) >= timeout_q);
  assign abort_hit = ((state_q == StOpen) || (state_q == StClose)) && good_q
                     && aborted_i[pkt_idx_q];

  // The first failing check of the oldest beat wins
  always_comb begin
    pkt_error = 1'b0;
    pkt_error_status = ST_OK;
    if (s1_work && s1_err) begin
      pkt_error = 1'b1;
      pkt_error_status = s1_status;
    end else if (timeout_hit) begin
      pkt_error = 1'b1;
      pkt_error_status = ST_TIMEOUT;
    end else if (abort_hit) begin
      pkt_error = 1'b1;
      pkt_error_status = ST_ABORTED;
    end
  end

  assign pkt_close = (state_q == StClose) && !s1_valid_q && good_q && !abort_hit;

  // A beat at the slice output is matched in the cycle it arrives, and a
  // matched first beat is taken at once. An abort of the waiting head with no
  // beat present moves to StMatch first, so that every strobe below is raised
  // while active_o keeps the clock running for the cycle that follows.
  assign resolve   = ((state_q == StIdle) && beat_valid_q) || (state_q == StMatch);

  always_comb begin
    state_d     = state_q;
    tag_d       = tag_q;
    good_d      = good_q;
    truncate_d  = truncate_q;
    timer_d     = timer_q;
    status_d    = status_q;
    pend_d      = pend_q;
    start_pkt   = 1'b0;
    emit_head   = 1'b0;
    emit_status = ST_MISSING_DATA;
    data_adv_d  = 1'b0;
    claim_d     = 1'b0;
    discard_d   = 1'b0;
    handover_d  = 1'b0;
    release_d   = 1'b0;

    unique case (state_q)
      StIdle, StMatch: begin
        if (!resolve) begin
          if (head_abort) begin
            state_d = StMatch;
          end
        end else if (head_abort) begin
          state_d = StMatch;
          if (can_emit) begin
            emit_head   = 1'b1;
            emit_status = ST_ABORTED;
            data_adv_d  = 1'b1;
          end
        end else if (!beat_valid_q) begin
          state_d = StIdle;
        end else if (head_match) begin
          state_d = StMatch;
          if (half_avail && !pend_q) begin
            start_pkt  = 1'b1;
            claim_d    = 1'b1;
            data_adv_d = 1'b1;
            tag_d      = beat_user_q.tag;
            good_d     = 1'b1;
            truncate_d = 1'b0;
            timer_d    = '0;
            status_d   = ST_OK;
            state_d    = StOpen;
          end
        end else if (later_match) begin
          // One waiting descriptor is resolved per cycle
          state_d = StMatch;
          if (can_emit) begin
            emit_head   = 1'b1;
            emit_status = ST_MISSING_DATA;
            data_adv_d  = 1'b1;
          end
        end else begin
          discard_d = 1'b1;
          tag_d     = beat_user_q.tag;
          state_d   = StDiscard;
        end
      end

      StOpen: begin
        if (beat_valid_q && !beat_tag_eq) begin
          truncate_d = 1'b1;
          state_d    = StClose;
        end else if (pop && beat_last_q) begin
          state_d = StClose;
        end
        if (pop) begin
          timer_d = '0;
        end else if (good_q) begin
          timer_d = timer_q + TimeoutW'(1);
        end
      end

      StClose: begin
        if (!s1_valid_q && !good_q) begin
          state_d = StIdle;
        end
      end

      StDiscard: begin
        if ((beat_valid_q && !beat_tag_eq) || (pop && beat_last_q)) begin
          state_d = StIdle;
        end
      end

      default: state_d = StIdle;
    endcase

    // Mid-packet error: result with the first failing status, half released
    if (pkt_error) begin
      good_d    = 1'b0;
      status_d  = pkt_error_status;
      pend_d    = 1'b1;
      release_d = 1'b1;
    end else if (pkt_close) begin
      good_d   = 1'b0;
      status_d = truncate_q ? ST_TRUNCATED : ST_OK;
      pend_d   = 1'b1;
      if (truncate_q) begin
        release_d = 1'b1;
      end else begin
        handover_d = 1'b1;
      end
    end
    if (state_q == StClose && pkt_close) begin
      state_d = StIdle;
    end

    // Pending packet result leaves when the output register is free
    if (pend_q && (!done_valid_q || done_ready_i)) begin
      pend_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      tag_q          <= '0;
      good_q         <= 1'b0;
      truncate_q     <= 1'b0;
      timer_q        <= '0;
      status_q       <= ST_OK;
      pend_q         <= 1'b0;
      pkt_idx_q      <= '0;
      pkt_half_q     <= 1'b0;
      streams_log2_q <= '0;
      symbols_q      <= '0;
      lra_q          <= LRA_139;
      kbar_q         <= '0;
      cov_src_q      <= COV_SEQUENCE;
      timeout_q      <= '0;
      row_total_q    <= '0;
    end else begin
      state_q    <= state_d;
      tag_q      <= tag_d;
      good_q     <= good_d;
      truncate_q <= truncate_d;
      timer_q    <= timer_d;
      status_q   <= status_d;
      pend_q     <= pend_d;
      if (start_pkt) begin
        pkt_idx_q <= head_idx;
        pkt_half_q <= half_pick;
        streams_log2_q <= entry_cfg_i[head_idx].streams_log2;
        symbols_q <= entry_cfg_i[head_idx].symbols;
        lra_q <= entry_cfg_i[head_idx].lra;
        kbar_q <= entry_cfg_i[head_idx].kbar;
        cov_src_q <= entry_cfg_i[head_idx].cov_src;
        timeout_q <= entry_cfg_i[head_idx].timeout;
        row_total_q    <= RowCountW'(entry_cfg_i[head_idx].symbols)
                          << entry_cfg_i[head_idx].streams_log2;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Strobes to the queue and the buffer
  // --------------------------------------------------------------------------

  // Every strobe leaves from a flop together with the identity it refers to,
  // so no port of this unit depends on another port in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_adv_q   <= 1'b0;
      claim_q      <= 1'b0;
      claim_half_q <= 1'b0;
      claim_tag_q  <= '0;
      claim_idx_q  <= '0;
      discard_q    <= 1'b0;
      handover_q   <= 1'b0;
      release_q    <= 1'b0;
      own_half_q   <= 1'b0;
      own_tag_q    <= '0;
      own_idx_q    <= '0;
    end else begin
      data_adv_q <= data_adv_d;
      claim_q    <= claim_d;
      discard_q  <= discard_d;
      handover_q <= handover_d;
      release_q  <= release_d;
      if (claim_d) begin
        claim_half_q <= half_pick;
        claim_tag_q  <= beat_user_q.tag;
        claim_idx_q  <= head_idx;
      end
      if (handover_d || release_d) begin
        own_half_q <= pkt_half_q;
        own_tag_q  <= tag_q;
        own_idx_q  <= pkt_idx_q;
      end
    end
  end

  assign data_adv_o    = data_adv_q;
  assign claim_o       = claim_q;
  assign claim_half_o  = claim_half_q;
  assign claim_tag_o   = claim_tag_q;
  assign claim_index_o = claim_idx_q;
  assign discard_o     = discard_q;
  assign handover_o    = handover_q;
  assign release_o     = release_q;
  assign own_half_o    = own_half_q;
  assign own_tag_o     = own_tag_q;
  assign own_index_o   = own_idx_q;

  // --------------------------------------------------------------------------
  // First stage: beat checks
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= pop && (((state_q == StOpen) && good_q) || start_pkt);
      s1_last_q  <= beat_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      s1_data_q   <= beat_data_q;
      s1_stream_q <= beat_user_q.stream;
      s1_symbol_q <= beat_user_q.symbol;
      s1_exp_q    <= beat_user_q.exponent;
    end
  end

  assign s1_work = s1_valid_q && good_q;

  assign s1_stream_ok = ((StreamW + 1)'(s1_stream_q) < ((StreamW + 1)'(1) << streams_log2_q));
  assign s1_symbol_ok = (s1_symbol_q < symbols_q);
  assign s1_row = RowW'((RowW'(s1_symbol_q) << streams_log2_q) | RowW'(s1_stream_q));
  assign s1_start = !in_row_q;
  assign s1_beat = s1_start ? '0 : beat_q;
  assign s1_row_end = (s1_beat == row_beats(lra_q) - BeatW'(1));

  // Once every row is in, any further beat is an overrun, whatever its stream,
  // symbol or TLAST, so that check comes first.
  always_comb begin
    s1_err = 1'b1;
    s1_status = ST_OK;
    if (s1_start && (rows_q == row_total_q)) begin
      s1_status = ST_OVERRUN;
    end else if (!(s1_stream_ok && s1_symbol_ok)) begin
      s1_status = ST_ROW_RANGE;
    end else if (!s1_start && ((s1_stream_q != row_stream_q)
                               || (s1_symbol_q != row_symbol_q))) begin
      s1_status = ST_ROW_LENGTH;
    end else if (s1_last_q && !s1_row_end) begin
      s1_status = ST_ROW_LENGTH;
    end else if (s1_start && seen_q[s1_row]) begin
      s1_status = ST_ROW_DUP;
    end else if (s1_last_q && (rows_q + RowCountW'(1) != row_total_q)) begin
      s1_status = ST_ROWS_MISSING;
    end else begin
      s1_err = 1'b0;
    end
  end

  // An abort in the same cycle releases the half, so the beat is dropped
  assign s1_write = s1_work && !s1_err && !abort_hit;

  // Row state
  always_comb begin
    in_row_d = in_row_q;
    beat_d   = beat_q;
    rows_d   = rows_q;
    seen_d   = seen_q;
    if (start_pkt) begin
      in_row_d = 1'b0;
      beat_d   = '0;
      rows_d   = '0;
      seen_d   = '0;
    end else if (s1_write) begin
      if (s1_start) begin
        seen_d[s1_row] = 1'b1;
      end
      if (s1_row_end) begin
        in_row_d = 1'b0;
        rows_d   = rows_q + RowCountW'(1);
      end else begin
        in_row_d = 1'b1;
        beat_d   = s1_beat + BeatW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_row_q     <= 1'b0;
      row_stream_q <= '0;
      row_symbol_q <= '0;
      beat_q       <= '0;
      rows_q       <= '0;
      seen_q       <= '0;
    end else begin
      in_row_q <= in_row_d;
      beat_q   <= beat_d;
      rows_q   <= rows_d;
      seen_q   <= seen_d;
      if (s1_write && s1_start) begin
        row_stream_q <= s1_stream_q;
        row_symbol_q <= s1_symbol_q;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Storage format
  // --------------------------------------------------------------------------

  assign s1_in = s1_data_q;

  // Sequence lanes of the beat
  always_comb begin
    for (int j = 0; j < SamplesPerBeat; j++) begin
      logic [BeatW+1:0] subcarrier;
      subcarrier = {s1_beat, 2'(j)};
      s1_in_seq[j] = (subcarrier >= (BeatW + 2)'(kbar_q))
                  && (subcarrier < (BeatW + 2)'(kbar_q) + (BeatW + 2)'(lra_length(lra_q)));
    end
  end

  // Fit set and exponent words per covariance source. Guard lanes decide
  // nothing with the sequence source, whose later units read them as zero.
  assign s1_in_fit   = (cov_src_q == COV_FREE) ? '1 : s1_in_seq;
  assign s1_sets_exp = (cov_src_q == COV_FREE) || (|s1_in_seq);

  always_comb begin
    s1_sat = 1'b0;
    for (int j = 0; j < SamplesPerBeat; j++) begin
      s1_wide[j] = (s1_in[j].i[InSampleW-1] != s1_in[j].i[InSampleW-2])
                   || (s1_in[j].q[InSampleW-1] != s1_in[j].q[InSampleW-2]);
      s1_sat = s1_sat || (s1_in[j].i == 16'sh7fff) || (s1_in[j].i == 16'sh8000)
                      || (s1_in[j].q == 16'sh7fff) || (s1_in[j].q == 16'sh8000);
    end
    s1_sat = s1_sat && (s1_exp_q == ExpMax);
  end

  assign s1_fits = !(|(s1_wide & s1_in_fit));

  // Half-up rounding by one bit saturates only at +32767
  function automatic logic signed [MantW-1:0] halve(logic signed [InSampleW-1:0] value);
    logic signed [InSampleW:0] sum;
    sum = ((InSampleW + 1)'(value) + (InSampleW + 1)'(1)) >>> 1;
    return (sum > MantMax) ? MantW'(MantMax) : MantW'(sum);
  endfunction

  function automatic logic signed [MantW-1:0] limit(logic signed [InSampleW-1:0] value);
    if (value > InSampleW'(MantMax)) begin
      return MantW'(MantMax);
    end else if (value < -InSampleW'(MantMax) - InSampleW'(1)) begin
      return MantW'(-MantMax - (InSampleW + 1)'(1));
    end
    return value[MantW-1:0];
  endfunction

  always_comb begin
    for (int j = 0; j < SamplesPerBeat; j++) begin
      if (s1_fits) begin
        s1_mant[j].i = limit(s1_in[j].i);
        s1_mant[j].q = limit(s1_in[j].q);
      end else begin
        s1_mant[j].i = halve(s1_in[j].i);
        s1_mant[j].q = halve(s1_in[j].q);
      end
    end
  end

  assign s1_wexp = WordExpW'(s1_exp_q) + WordExpW'(!s1_fits);

  // Bank address from the row and beat
  assign s1_row_high = s1_row[RowW-1:BankSelW];
  assign s1_addr = ((lra_q == LRA_839) ? BankAddrW'(s1_row_high) * BankAddrW'(RowBeatsLong)
                                       : BankAddrW'(s1_row_high) * BankAddrW'(RowBeatsShort))
                   + BankAddrW'(s1_beat);

  // --------------------------------------------------------------------------
  // Stream exponents and saturation count
  // --------------------------------------------------------------------------

  always_comb begin
    stream_exp_d = stream_exp_q;
    sat_count_d  = sat_count_q;
    if (start_pkt) begin
      stream_exp_d = '0;
      sat_count_d  = '0;
    end else if (s1_work) begin
      if (s1_write && s1_sets_exp && (s1_wexp > stream_exp_q[s1_stream_q])) begin
        stream_exp_d[s1_stream_q] = s1_wexp;
      end
      if (s1_sat && (sat_count_q != '1)) begin
        sat_count_d = sat_count_q + SatCountW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_exp_q <= '0;
      sat_count_q  <= '0;
    end else begin
      stream_exp_q <= stream_exp_d;
      sat_count_q  <= sat_count_d;
    end
  end

  // --------------------------------------------------------------------------
  // Buffer write
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_en_q <= 1'b0;
    end else begin
      buf_en_q <= s1_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_write) begin
      buf_addr_q          <= s1_addr;
      buf_word_q.pad      <= '0;
      buf_word_q.exponent <= s1_wexp;
      buf_word_q.sample   <= s1_mant;
      buf_half_q          <= pkt_half_q;
      buf_bank_q          <= s1_row[BankSelW-1:0];
    end
  end

  assign buf_req_o.en    = buf_en_q;
  assign buf_req_o.we    = buf_en_q;
  assign buf_req_o.addr  = buf_addr_q;
  assign buf_req_o.wdata = buf_word_q;
  assign buf_half_o = buf_half_q;
  assign buf_bank_o = buf_bank_q;

  // --------------------------------------------------------------------------
  // Occasion results
  // --------------------------------------------------------------------------

  always_comb begin
    done_valid_d = done_valid_q && !done_ready_i;
    done_d = done_q;
    if (emit_head) begin
      done_valid_d      = 1'b1;
      done_d.tag        = head_tag;
      done_d.half       = 1'b0;
      done_d.status     = emit_status;
      done_d.sat_count  = '0;
      done_d.stream_exp = '0;
    end else if (pend_q && (!done_valid_q || done_ready_i)) begin
      done_valid_d      = 1'b1;
      done_d.tag        = tag_q;
      done_d.half       = pkt_half_q;
      done_d.status     = status_q;
      done_d.sat_count  = sat_count_q;
      done_d.stream_exp = stream_exp_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= done_valid_d;
      done_q       <= done_d;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;

  // --------------------------------------------------------------------------
  // Power
  // --------------------------------------------------------------------------

  // A packet that is only being discarded waits for beats and needs no clock
  // until TVALID wakes the domain again.
  assign discarding = (state_q == StDiscard) || ((state_q == StOpen) && !good_q);
  assign active_o = ((state_q != StIdle) && !discarding) || beat_valid_q || skid_valid_q
                    || s1_valid_q || buf_en_q || done_valid_q || pend_q;
  assign wake_o = active_o;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(StreamStable_A, s_axis_tvalid_i && !s_axis_tready_o |=> $stable
                              ({s_axis_tdata_i, s_axis_tuser_i, s_axis_tlast_i}))
  `LNT_ASSERT(SkidBehindHead_A, skid_valid_q |-> beat_valid_q)
  `LNT_ASSERT(NoAcceptWhenFull_A, skid_valid_q |-> !s_axis_tready_o)
  `LNT_ASSERT(FirstBeatNeedsHalf_A, s_axis_tready_o && port_first_q |-> $past(half_avail))
  `LNT_ASSERT(DoneStable_A, done_valid_q && !done_ready_i |=> done_valid_q && $stable(done_q))
  `LNT_ASSERT(OneResultSource_A, !(emit_head && pend_q))
  `LNT_ASSERT(AdvanceOnlyWaiting_A, data_adv_d |-> head_valid)
  `LNT_ASSERT(ClaimNeedsHalf_A, claim_d |-> half_open[half_pick])
  `LNT_ASSERT(
      StrobesWhileActive_A,
      data_adv_d || claim_d || discard_d || handover_d || release_d || done_valid_d |-> active_o)
  `LNT_ASSERT(
      StrobesClocked_A,
      data_adv_q || claim_q || discard_q || handover_q || release_q || done_valid_q |-> domain_en_i)
  `LNT_ASSERT(WriteInsideRow_A, buf_en_q |-> 32'(buf_addr_q) < BankDepth)
  `LNT_ASSERT(ReadyOnlyWhenEnabled_A, s_axis_tready_o |-> domain_en_i)
  `LNT_COVER(Truncated_C, pkt_close && truncate_q)
  `LNT_COVER(Timeout_C, timeout_hit)
  `LNT_COVER(MissingData_C, emit_head && emit_status == ST_MISSING_DATA)
  `LNT_COVER(SaturatedBeat_C, s1_write && s1_sat)
  `LNT_COVER(StoreShiftAtTop_C, s1_write && !s1_fits && (s1_exp_q == ExpMax))
  `LNT_COVER(
      LongOneStream_C,
      start_pkt && (entry_cfg_i[head_idx].lra == LRA_839) && (entry_cfg_i[head_idx].streams_log2 == '0))
  `LNT_COVER(SkidUsed_C, skid_valid_q && pop)
  `LNT_COVER(FreeGuardShift_C,
             s1_write && (cov_src_q == COV_FREE) && !s1_fits && !(|(s1_wide & s1_in_seq)))
  `LNT_COVER(
      FreeGuardSetsExp_C,
      s1_write && (cov_src_q == COV_FREE) && !(|s1_in_seq) && (s1_wexp > stream_exp_q[s1_stream_q]))
  `LNT_COVER(FirstBeatHeld_C, s_axis_tvalid_i && !s_axis_tready_o && port_first_q && !half_avail)

endmodule
