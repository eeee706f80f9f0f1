// ============================================================================
// lnt_ingress.sv : sample stream sink and occasion matching
// ============================================================================

`include "lnt_assert.svh"

module lnt_ingress
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams  = 16,
    parameter int unsigned NumContexts = MaxContexts
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            domain_en_i,
    output logic                            wake_o,
    output logic                            active_o,
    // sample stream
    input  logic                            s_axis_tvalid_i,
    output logic                            s_axis_tready_o,
    input  logic          [  AxisDataW-1:0] s_axis_tdata_i,
    input  logic          [  AxisUserW-1:0] s_axis_tuser_i,
    input  logic                            s_axis_tlast_i,
    // descriptor pool and contexts
    input  occ_cfg_t                        entry_cfg_i      [QueueDepth],
    input  logic          [ QueueDepth-1:0] entry_waiting_i,
    input  logic          [ QueueDepth-1:0] entry_older_i    [QueueDepth],
    input  logic          [ QueueDepth-1:0] aborted_i,
    input  logic          [NumContexts-1:0] ctx_enable_i,
    input  logic          [NumContexts-1:0] ctx_resetting_i,
    output logic                            data_adv_o,
    output entry_t                          data_adv_entry_o,
    output logic          [NumContexts-1:0] discard_o,
    output logic                            discard_unknown_o,
    output logic          [NumContexts-1:0] ctx_open_o,
    output logic          [ QueueDepth-1:0] entry_held_o,
    // buffer ownership
    input  logic          [            1:0] half_free_i,
    output logic                            claim_o,
    output logic                            claim_half_o,
    output entry_t                          claim_index_o,
    output logic                            handover_o,
    output logic                            release_o,
    output logic                            own_half_o,
    output entry_t                          own_index_o,
    // buffer port of the ingress half
    output buf_req_t                        buf_req_o        [NumStreams],
    output logic                            buf_half_o,
    // beam datapath
    output logic                            beam_wake_o,
    output logic                            beam_start_o,
    output beam_occ_t                       beam_occ_o,
    output logic                            beam_valid_o,
    input  logic                            beam_ready_i,
    output beam_beat_t                      beam_beat_o,
    input  logic                            beam_busy_i,
    input  stream_exp_t                     beam_exp_i,
    input  buf_req_t                        beam_req_i       [NumStreams],
    // occasion results
    output logic                            done_valid_o,
    input  logic                            done_ready_i,
    output ingress_done_t                   done_o
);

  localparam int unsigned BankSelW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned RowCountW = $clog2(MaxPortRows + 1);
  localparam int unsigned SatCountW = 13;
  localparam int unsigned CtxSelW = (NumContexts > 1) ? $clog2(NumContexts) : 1;

  typedef enum logic [2:0] {
    StIdle    = 3'd0,
    StMatch   = 3'd1,
    StOpen    = 3'd2,
    StClose   = 3'd3,
    StDiscard = 3'd4
  } state_e;

  // Input slice
  logic                         accept;
  logic                         pop;
  logic                         beat_valid_q;
  logic                         skid_valid_q;
  logic       [  AxisDataW-1:0] beat_data_q;
  axis_user_t                   beat_user_q;
  logic                         beat_last_q;
  logic                         first_ready;
  logic                         port_first_q;
  logic                         beat_same;
  logic                         beat_known;
  logic                         beat_ctx_ok;

  // Queue view
  logic                         match;
  entry_t                       match_idx;
  logic       [ QueueDepth-1:0] skip;
  logic       [NumContexts-1:0] head_beam_ctx;
  logic                         abort_valid;
  logic       [ QueueDepth-1:0] abort_wait;
  logic       [ QueueDepth-1:0] pending;
  logic       [ QueueDepth-1:0] owed_entries;
  logic       [ QueueDepth-1:0] held;
  logic                         beat_held;
  logic       [NumContexts-1:0] ctx_pending;
  logic                         owed;
  logic                         adv_valid;
  entry_t                       adv_entry;
  entry_t                       adv_entry_d;
  logic                         half_avail;
  logic                         half_pick;
  logic                         resolve;

  // Strobes
  logic                         data_adv_d;
  logic                         claim_d;
  logic       [NumContexts-1:0] discard_d;
  logic                         discard_unknown_d;
  logic       [NumContexts-1:0] discard_q;
  logic                         discard_unknown_q;
  logic                         handover_d;
  logic                         release_d;

  // Packet state
  state_e state_d, state_q;
  logic     [     TagW-1:0] tag_d;
  logic     [     TagW-1:0] tag_q;
  context_t                 ctx_d;
  context_t                 ctx_q;
  context_t                 pkt_ctx_q;
  entry_t                   pkt_idx_q;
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
  logic [TimeoutW-1:0] lead_d, lead_q;
  logic gap_cycle;
  logic skid_load;
  occ_status_e status_d, status_q;
  logic pend_d, pend_q;
  logic                  beam_q;
  logic [PortsLog2W-1:0] index_log2_q;
  logic wait_d, wait_q;
  logic                               head_beam;
  logic                               pace;
  logic                               start_pkt;
  logic                               pkt_error;
  occ_status_e                        pkt_error_status;
  logic                               pkt_close;
  logic                               discarding;
  logic                               timeout_hit;
  logic                               abort_hit;

  // First stage
  logic                               s1_valid_q;
  logic          [     AxisDataW-1:0] s1_data_q;
  logic          [       StreamW-1:0] s1_stream_q;
  logic          [               1:0] s1_port_high_q;
  logic          [       SymbolW-1:0] s1_symbol_q;
  logic          [        InExpW-1:0] s1_exp_q;
  logic                               s1_last_q;
  logic                               s1_hold;
  logic                               s1_block;
  logic                               s1_work;

  // Row tracking
  logic          [         PortW-1:0] s1_index;
  logic                               s1_start;
  logic                               s1_first;
  logic          [         BeatW-1:0] s1_beat;
  logic                               s1_err;
  occ_status_e                        s1_status;
  logic                               s1_write;

  // Storage format and buffer write
  logic          [SamplesPerBeat-1:0] s1_in_fit;
  logic                               s1_sets_exp;
  stream_exp_t                        stream_exp_q;
  logic          [     SatCountW-1:0] sat_count_q;
  logic                               buf_en_q;
  buf_req_t                           direct_req;
  logic                               buf_half_q;
  logic          [      BankSelW-1:0] buf_bank_q;

  // Beam datapath
  logic                               beam_start;
  beam_occ_t                          beam_occ;
  logic                               beam_load;
  beam_beat_t                         beam_beat;
  logic                               beam_hold;
  logic                               beam_drained;
  logic                               beam_close;
  logic                               beam_open;

  // Occasion results
  logic                               pkt_decide;
  logic                               pkt_take;
  ingress_done_t                      pkt_result;
  logic                               done_valid_q;

  // --------------------------------------------------------------------------
  // Input slice
  // --------------------------------------------------------------------------

  // A beat belongs to the open or discarded packet only with the same tag
  // and context. ctx_q names the packet being matched or discarded, which
  // during a beam drain can differ from pkt_ctx_q, the context of the drain.
  assign beat_same = (beat_user_q.tag == tag_q) && (beat_user_q.ctx == ctx_q);
  assign beat_known = 32'(beat_user_q.ctx) < NumContexts;
  assign beat_ctx_ok = ctx_enable_i[CtxSelW'(beat_user_q.ctx)] &&
      !ctx_resetting_i[CtxSelW'(beat_user_q.ctx)];
  assign pop = beat_valid_q && ((((state_q == StOpen) || (state_q == StDiscard)) && beat_same)
                               || start_pkt) && !s1_block;

  // The first beat after TLAST needs a free half and a closed previous
  // packet, judged on the state of the next cycle
  assign first_ready = half_avail && (state_d == StIdle) && !pend_d && !wait_d;

  // A beam-mode packet is taken at most every other cycle. Before its first
  // beat is matched, the slice assumes the mode of the oldest waiting
  // descriptor of the context that the beat names.
  assign head_beam = entry_cfg_i[match_idx].ports_log2 != '0;
  assign pace = (state_q == StOpen) || (state_q == StClose);

  lnt_ingress_slice #(
      .NumContexts(NumContexts)
  ) u_slice (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tready_o(s_axis_tready_o),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .accept_o       (accept),
      .active_i       (active_o),
      .first_ready_i  (first_ready),
      .pace_open_i    (pace),
      .pace_beam_i    (beam_q),
      .head_beam_i    (head_beam_ctx),
      .port_first_o   (port_first_q),
      .beat_valid_o   (beat_valid_q),
      .beat_data_o    (beat_data_q),
      .beat_user_o    (beat_user_q),
      .beat_last_o    (beat_last_q),
      .pop_i          (pop),
      .skid_valid_o   (skid_valid_q)
  );

  // --------------------------------------------------------------------------
  // Waiting descriptors and strobes
  // --------------------------------------------------------------------------

  lnt_ingress_queue #(
      .NumContexts(NumContexts)
  ) u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .entry_cfg_i     (entry_cfg_i),
      .entry_waiting_i (entry_waiting_i),
      .entry_older_i   (entry_older_i),
      .aborted_i       (aborted_i),
      .data_adv_o      (data_adv_o),
      .data_adv_entry_o(data_adv_entry_o),
      .pending_i       (pending),
      .held_i          (held),
      .beat_ctx_i      (beat_user_q.ctx),
      .beat_tag_i      (beat_user_q.tag),
      .match_o         (match),
      .match_idx_o     (match_idx),
      .skip_o          (skip),
      .head_beam_o     (head_beam_ctx),
      .beat_held_o     (beat_held),
      .abort_valid_o   (abort_valid),
      .abort_o         (abort_wait),
      .half_free_i     (half_free_i),
      .half_avail_o    (half_avail),
      .half_pick_o     (half_pick),
      .data_adv_i      (data_adv_d),
      .data_adv_entry_i(adv_entry_d),
      .claim_i         (claim_d),
      .handover_i      (handover_d),
      .release_i       (release_d),
      .pkt_half_i      (pkt_half_q),
      .pkt_idx_i       (pkt_idx_q),
      .claim_o         (claim_o),
      .claim_half_o    (claim_half_o),
      .claim_index_o   (claim_index_o),
      .handover_o      (handover_o),
      .release_o       (release_o),
      .own_half_o      (own_half_o),
      .own_index_o     (own_index_o)
  );

  // Discard counts leave from flops
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      discard_q         <= '0;
      discard_unknown_q <= 1'b0;
    end else begin
      discard_q         <= discard_d;
      discard_unknown_q <= discard_unknown_d;
    end
  end

  assign discard_o = discard_q;
  assign discard_unknown_o = discard_unknown_q;

  // --------------------------------------------------------------------------
  // Packet control
  // --------------------------------------------------------------------------

  // Gap timer. Only the cycles in which the source could have sent a beat
  // are counted, because in beam mode TREADY is low in every other cycle.
  // The count runs at the port from the acceptance of a first beat, while
  // that beat still waits to be judged, and restarts at every accepted beat.
  assign gap_cycle = s_axis_tready_o && !s_axis_tvalid_i && !port_first_q;

  // A gap that ends before the packet starts is kept for it. That is the gap
  // ended by a beat taken into the skid register behind the waiting first
  // beat, or by a beat accepted in the start cycle.
  assign skid_load = accept && beat_valid_q && !pop;

  always_comb begin
    timer_d = timer_q;
    lead_d  = lead_q;
    if (accept) begin
      timer_d = '0;
    end else if (gap_cycle && (timer_q != '1)) begin
      timer_d = timer_q + TimeoutW'(1);
    end
    if (start_pkt && !skid_valid_q) begin
      lead_d = accept ? timer_q : '0;
    end else if (skid_load) begin
      lead_d = timer_q;
    end
  end

  // The timeout is acted on a cycle after the count reaches TIMEOUT, when
  // the last beat before the gap has reached the first stage and is checked
  // ahead of it
  assign timeout_hit = (state_q == StOpen) && good_q && (timeout_q != '0)
                       && ((timer_q >= timeout_q) || (lead_q >= timeout_q));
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

  assign pkt_close = (state_q == StClose) && !s1_valid_q && good_q && !abort_hit
                     && (!beam_q || beam_drained);

  // A beat at the slice output is matched in the cycle it arrives, and a
  // matched first beat is taken at once. The older waiting entries of its
  // context are skipped and owe MISSING_DATA results, which leave in the
  // background. A cycle with an abort of a waiting entry changes the waiting
  // list, so the beat is judged in the next cycle.
  assign resolve = ((state_q == StIdle) || (state_q == StMatch)) && beat_valid_q && !abort_valid
                   && !beat_held;
  assign pkt_decide = pkt_error || pkt_close;

  always_comb begin
    state_d           = state_q;
    tag_d             = tag_q;
    ctx_d             = ctx_q;
    good_d            = good_q;
    truncate_d        = truncate_q;
    status_d          = status_q;
    pend_d            = pend_q;
    wait_d            = wait_q;
    start_pkt         = 1'b0;
    data_adv_d        = 1'b0;
    adv_entry_d       = match_idx;
    claim_d           = 1'b0;
    discard_d         = '0;
    discard_unknown_d = 1'b0;
    handover_d        = 1'b0;
    release_d         = 1'b0;

    unique case (state_q)
      StIdle, StMatch: begin
        if (!beat_valid_q) begin
          state_d = StIdle;
        end else if (!resolve) begin
          state_d = state_q;
        end else if (!beat_known || !beat_ctx_ok || !match) begin
          // Unknown, disabled or resetting context, or no waiting descriptor
          // of the context with the tag
          if (beat_known) begin
            discard_d[CtxSelW'(beat_user_q.ctx)] = 1'b1;
          end else begin
            discard_unknown_d = 1'b1;
          end
          tag_d   = beat_user_q.tag;
          ctx_d   = beat_user_q.ctx;
          state_d = StDiscard;
        end else begin
          state_d = StMatch;
          if (half_avail && !pend_q && !wait_q) begin
            start_pkt  = 1'b1;
            claim_d    = 1'b1;
            data_adv_d = 1'b1;
            tag_d      = beat_user_q.tag;
            ctx_d      = beat_user_q.ctx;
            good_d     = 1'b1;
            truncate_d = 1'b0;
            status_d   = ST_OK;
            state_d    = beat_last_q ? StClose : StOpen;
          end
        end
      end

      StOpen: begin
        if (beat_valid_q && !beat_same) begin
          truncate_d = 1'b1;
          state_d    = StClose;
        end else if (pop && beat_last_q) begin
          state_d = StClose;
        end
      end

      StClose: begin
        if (!s1_valid_q && !good_q) begin
          state_d = StIdle;
        end
      end

      StDiscard: begin
        if ((beat_valid_q && !beat_same) || (pop && beat_last_q)) begin
          state_d = StIdle;
        end
      end

      default: state_d = StIdle;
    endcase

    // Mid-packet error: result with the first failing status, half released.
    // A beam-mode half is released only once the beam datapath has made its
    // last write, and the result waits with it to keep the result order.
    if (pkt_error) begin
      good_d   = 1'b0;
      status_d = pkt_error_status;
      if (beam_q) begin
        wait_d = 1'b1;
      end else begin
        pend_d    = 1'b1;
        release_d = 1'b1;
      end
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
    if (wait_q && beam_drained) begin
      wait_d    = 1'b0;
      pend_d    = 1'b1;
      release_d = 1'b1;
    end

    if (pend_q && pkt_take) begin
      pend_d = 1'b0;
    end

    // Owed results advance in the cycles that no packet start takes
    if (!start_pkt && adv_valid) begin
      data_adv_d  = 1'b1;
      adv_entry_d = adv_entry;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      tag_q          <= '0;
      ctx_q          <= '0;
      pkt_ctx_q      <= '0;
      good_q         <= 1'b0;
      truncate_q     <= 1'b0;
      timer_q        <= '0;
      lead_q         <= '0;
      status_q       <= ST_OK;
      pend_q         <= 1'b0;
      wait_q         <= 1'b0;
      beam_q         <= 1'b0;
      index_log2_q   <= '0;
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
      ctx_q      <= ctx_d;
      good_q     <= good_d;
      truncate_q <= truncate_d;
      timer_q    <= timer_d;
      lead_q     <= lead_d;
      status_q   <= status_d;
      pend_q     <= pend_d;
      wait_q     <= wait_d;
      if (start_pkt) begin
        pkt_ctx_q <= beat_user_q.ctx;
        pkt_idx_q <= match_idx;
        pkt_half_q <= half_pick;
        streams_log2_q <= entry_cfg_i[match_idx].streams_log2;
        symbols_q <= entry_cfg_i[match_idx].symbols;
        lra_q <= entry_cfg_i[match_idx].lra;
        kbar_q <= entry_cfg_i[match_idx].kbar;
        cov_src_q <= entry_cfg_i[match_idx].cov_src;
        timeout_q <= entry_cfg_i[match_idx].timeout;
        beam_q <= head_beam;
        if (head_beam) begin
          index_log2_q <= entry_cfg_i[match_idx].ports_log2;
          row_total_q  <= RowCountW'(entry_cfg_i[match_idx].symbols) << entry_cfg_i[match_idx].ports_log2;
        end else begin
          index_log2_q <= PortsLog2W'(entry_cfg_i[match_idx].streams_log2);
          row_total_q  <= RowCountW'(entry_cfg_i[match_idx].symbols)
                          << entry_cfg_i[match_idx].streams_log2;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // First stage: beat checks
  // --------------------------------------------------------------------------

  // A beam-mode beat stays in the first stage while the beat register of the
  // beam datapath is full, and is checked only when it can move on
  assign s1_hold  = beam_q && beam_hold;
  assign s1_block = s1_valid_q && good_q && s1_hold;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_last_q  <= 1'b0;
    end else begin
      s1_valid_q <= (pop && (((state_q == StOpen) && good_q) || start_pkt)) || s1_block;
      if (pop) begin
        s1_last_q <= beat_last_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pop) begin
      s1_data_q      <= beat_data_q;
      s1_stream_q    <= beat_user_q.stream;
      s1_port_high_q <= beat_user_q.port_high;
      s1_symbol_q    <= beat_user_q.symbol;
      s1_exp_q       <= beat_user_q.exponent;
    end
  end

  assign s1_work  = s1_valid_q && good_q && !s1_hold;

  // The port index extends the stream index in beam mode only
  assign s1_index = {beam_q ? s1_port_high_q : 2'b00, s1_stream_q};

  lnt_ingress_row #(
      .RowCountW(RowCountW)
  ) u_row (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_pkt),
      .index_log2_i(index_log2_q),
      .symbols_i   (symbols_q),
      .lra_i       (lra_q),
      .row_total_i (row_total_q),
      .index_i     (s1_index),
      .symbol_i    (s1_symbol_q),
      .last_i      (s1_last_q),
      .write_i     (s1_write),
      .row_start_o (s1_start),
      .row_first_o (s1_first),
      .beat_o      (s1_beat),
      .err_o       (s1_err),
      .status_o    (s1_status)
  );

  // An abort in the same cycle releases the half, so the beat is dropped
  assign s1_write  = s1_work && !s1_err && !abort_hit;
  assign beam_load = s1_write && beam_q;

  // --------------------------------------------------------------------------
  // Storage format and buffer write
  // --------------------------------------------------------------------------

  lnt_ingress_store #(
      .NumStreams(NumStreams),
      .SatCountW (SatCountW)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (start_pkt),
      .beam_i         (beam_q),
      .half_i         (pkt_half_q),
      .streams_log2_i (streams_log2_q),
      .lra_i          (lra_q),
      .kbar_i         (kbar_q),
      .cov_src_i      (cov_src_q),
      .work_i         (s1_work),
      .write_i        (s1_write),
      .data_i         (s1_data_q),
      .stream_i       (s1_stream_q),
      .symbol_i       (s1_symbol_q),
      .exp_i          (s1_exp_q),
      .beat_i         (s1_beat),
      .fit_o          (s1_in_fit),
      .track_o        (s1_sets_exp),
      .stream_exp_o   (stream_exp_q),
      .sat_count_o    (sat_count_q),
      .write_pending_o(buf_en_q),
      .req_o          (direct_req),
      .half_o         (buf_half_q),
      .bank_o         (buf_bank_q)
  );

  // --------------------------------------------------------------------------
  // Beam datapath
  // --------------------------------------------------------------------------

  assign beam_start = start_pkt && head_beam;
  assign beam_close = beam_q && (pkt_close || (wait_q && beam_drained));

  always_comb begin
    beam_occ.half         = half_pick;
    beam_occ.streams_log2 = entry_cfg_i[match_idx].streams_log2;
    beam_occ.lra          = entry_cfg_i[match_idx].lra;
    beam_occ.ctx          = entry_cfg_i[match_idx].ctx;
    beam_occ.wset         = entry_cfg_i[match_idx].wset;
  end

  always_comb begin
    beam_beat.row_start = s1_start;
    beam_beat.first     = s1_first;
    beam_beat.port      = s1_index;
    beam_beat.symbol    = s1_symbol_q;
    beam_beat.beat      = s1_beat;
    beam_beat.exponent  = s1_exp_q;
    beam_beat.fit       = s1_in_fit;
    beam_beat.track     = s1_sets_exp;
    beam_beat.data      = s1_data_q;
  end

  lnt_ingress_beam #(
      .NumStreams(NumStreams)
  ) u_beam (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .start_i      (beam_start),
      .occ_i        (beam_occ),
      .close_i      (beam_close),
      .open_o       (beam_open),
      .hold_o       (beam_hold),
      .drained_o    (beam_drained),
      .load_i       (beam_load),
      .beat_i       (beam_beat),
      .occ_start_o  (beam_start_o),
      .occ_o        (beam_occ_o),
      .beat_valid_o (beam_valid_o),
      .beat_ready_i (beam_ready_i),
      .beat_o       (beam_beat_o),
      .busy_i       (beam_busy_i),
      .beam_sel_i   (beam_q),
      .direct_req_i (direct_req),
      .direct_half_i(buf_half_q),
      .direct_bank_i(buf_bank_q),
      .beam_req_i   (beam_req_i),
      .buf_req_o    (buf_req_o),
      .buf_half_o   (buf_half_o)
  );

  assign beam_wake_o = beam_open;

  // --------------------------------------------------------------------------
  // Occasion results
  // --------------------------------------------------------------------------

  always_comb begin
    pkt_result.entry      = pkt_idx_q;
    pkt_result.half       = pkt_half_q;
    pkt_result.status     = status_q;
    pkt_result.sat_count  = 16'(sat_count_q);
    pkt_result.stream_exp = beam_q ? beam_exp_i : stream_exp_q;
  end

  lnt_ingress_result #(
      .NumContexts(NumContexts)
  ) u_result (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .entry_cfg_i   (entry_cfg_i),
      .entry_older_i (entry_older_i),
      .start_i       (start_pkt),
      .skip_i        (skip),
      .aborted_i     (abort_wait),
      .pending_o     (pending),
      .ctx_pending_o (ctx_pending),
      .owed_o        (owed),
      .owed_entries_o(owed_entries),
      .adv_valid_o   (adv_valid),
      .adv_entry_o   (adv_entry),
      .adv_grant_i   (!start_pkt),
      .pkt_decide_i  (pkt_decide),
      .pkt_open_i    (pend_q || wait_q),
      .pkt_valid_i   (pend_q),
      .pkt_result_i  (pkt_result),
      .pkt_take_o    (pkt_take),
      .done_valid_o  (done_valid_q),
      .done_ready_i  (done_ready_i),
      .done_o        (done_o)
  );

  assign done_valid_o = done_valid_q;

  // Entries with a result still inside the ingress
  always_comb begin
    held = owed_entries;
    if (done_valid_q) begin
      held[done_o.entry] = 1'b1;
    end
    if (pend_q || wait_q) begin
      held[pkt_idx_q] = 1'b1;
    end
  end

  assign entry_held_o = held;

  // --------------------------------------------------------------------------
  // Power
  // --------------------------------------------------------------------------

  // A packet that is only being discarded waits for beats and needs no clock
  // until TVALID wakes the domain again.
  assign discarding = (state_q == StDiscard) || ((state_q == StOpen) && !good_q);
  assign active_o = ((state_q != StIdle) && !discarding) || beat_valid_q || skid_valid_q
                    || s1_valid_q || buf_en_q || owed || pend_q || wait_q || beam_open;
  assign wake_o = active_o;

  // --------------------------------------------------------------------------
  // Open occasion per context
  // --------------------------------------------------------------------------

  // From the start of a matched packet until its half is handed over or
  // released, and while an entry of the context decided without data is not
  // yet advanced. A context reset waits for this. The results that follow
  // may wait behind other contexts, which the pool covers by retiring the
  // entry. The packet's own context register is used, because a discarded
  // first beat of another context overwrites ctx_q while a beam drain runs.
  always_comb begin
    logic pkt_live;
    pkt_live = (((state_q == StOpen) || (state_q == StClose)) && good_q) || wait_q;
    for (int c = 0; c < NumContexts; c++) begin
      ctx_open_o[c] = (pkt_live && pkt_ctx_q == context_t'(c)) || ctx_pending[c];
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(FirstBeatNeedsHalf_A, s_axis_tready_o && port_first_q |-> $past(half_avail))
  `LNT_ASSERT(
      FirstBeatJudgedAtOnce_A,
      accept && port_first_q |=> abort_valid || beat_held || start_pkt || (|discard_d) || discard_unknown_d)
  `LNT_ASSERT(
      GapCounted_A,
      s_axis_tready_o && !s_axis_tvalid_i && !port_first_q && (timer_q != '1) |=> timer_q == $past
      (timer_q) + TimeoutW'(1))
  `LNT_ASSERT(
      StrobesWhileActive_A,
      data_adv_d || claim_d || (|discard_d) || discard_unknown_d || handover_d || release_d |-> active_o)
  `LNT_ASSERT(
      StrobesClocked_A,
      data_adv_o || claim_o || (|discard_o) || discard_unknown_o || handover_o || release_o || done_valid_q |-> domain_en_i)
  `LNT_ASSERT(ReadyOnlyWhenEnabled_A, s_axis_tready_o |-> domain_en_i)
  `LNT_ASSERT(StartWithStageFree_A, start_pkt |-> !(s1_valid_q && good_q))
  `LNT_ASSERT(DrainOnlyBeam_A, wait_q |-> beam_q && !good_q)
  `LNT_ASSERT(BeamOpenClocked_A, beam_open |-> domain_en_i)
  `LNT_ASSERT(BeamModeLegal_A,
              start_pkt && head_beam |-> 32'(entry_cfg_i[match_idx].ports_log2) <= MaxPortsLog2)
  `LNT_ASSERT(DrainKeepsContextOpen_A, wait_q |-> ctx_open_o[CtxSelW'(entry_cfg_i[pkt_idx_q].ctx)])
  `LNT_ASSERT(PacketContext_A, start_pkt |=> pkt_ctx_q == entry_cfg_i[pkt_idx_q].ctx)
  `LNT_COVER(BeamDropDrained_C, wait_q && beam_drained)
  `LNT_COVER(DrainBesideDiscard_C, wait_q && (state_q == StDiscard) && (ctx_q != pkt_ctx_q))
  `LNT_COVER(BeamStageHeld_C, s1_block)
  `LNT_COVER(Truncated_C, pkt_close && truncate_q)
  `LNT_COVER(
      TruncatedByContext_C,
      (state_q == StOpen) && good_q && beat_valid_q && !beat_same && beat_user_q.tag == tag_q)
  `LNT_COVER(DiscardUnknown_C, discard_unknown_d)
  `LNT_COVER(DiscardResetting_C,
             |discard_d && beat_known && ctx_resetting_i[CtxSelW'(beat_user_q.ctx)])
  `LNT_COVER(Timeout_C, timeout_hit)
  `LNT_COVER(MissingData_C, start_pkt && (skip != '0))
  `LNT_COVER(AbortWhileOpen_C, abort_valid && (state_q == StOpen) && good_q)
  `LNT_COVER(TimeoutOneCycle_C, timeout_hit && (timeout_q == TimeoutW'(1)))
  `LNT_COVER(TimeoutAfterFirstBeat_C, timeout_hit && $past(start_pkt))
  `LNT_COVER(TimeoutBeforeStart_C, timeout_hit && (timer_q < timeout_q))
  `LNT_COVER(FirstBeatBehindOneBeat_C, resolve && beat_last_q && s_axis_tvalid_i)
  `LNT_COVER(
      LongOneStream_C,
      start_pkt && (entry_cfg_i[match_idx].lra == LRA_839) && (entry_cfg_i[match_idx].streams_log2 == '0))
  `LNT_COVER(FirstBeatHeld_C, s_axis_tvalid_i && !s_axis_tready_o && port_first_q && !half_avail)

`ifndef SYNTHESIS
  // Held waiting entries of the context named by the beat at the slice output
  logic [QueueDepth-1:0] beat_ctx_held;

  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      beat_ctx_held[e] = held[e] && entry_waiting_i[e] && (entry_cfg_i[e].ctx == beat_user_q.ctx);
    end
  end

  `LNT_COVER(DiscardBesideHeld_C, resolve && !match && (beat_ctx_held != '0))
`endif

endmodule
