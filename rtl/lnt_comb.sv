// ============================================================================
// lnt_comb.sv : coherent combiner
// ============================================================================

`include "lnt_assert.svh"

module lnt_comb #(
    parameter int unsigned NumStreams = 16
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only some context fields are needed
    input  lnt_prach_pkg::occ_ctx_t   ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                      flush_i,
    output logic                      busy_o,
    output logic                      done_o,
    output lnt_prach_pkg::buf_req_t   buf_req_o   [NumStreams],
    input  lnt_prach_pkg::buf_word_t  buf_rdata_i [NumStreams],
    output logic                      beat_valid_o,
    input  logic                      beat_ready_i,
    output lnt_prach_pkg::comb_meta_t beat_meta_o,
    output lnt_prach_pkg::iq15_t      beat_data_o [NumStreams][lnt_prach_pkg::SamplesPerBeat],
    input  logic                      wb_valid_i,
    output logic                      wb_ready_o,
    input  lnt_prach_pkg::buf_req_t   wb_req_i    [NumStreams]
);

  import lnt_prach_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned BankSel = $clog2(NumStreams);
  localparam int unsigned SumW = MantW + 4;
  localparam int unsigned ShiftW = 5;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned BeatDataW = NumStreams * SamplesPerBeat * $bits(iq15_t);
  localparam int unsigned OutW = BeatDataW + $bits(comb_meta_t);
  localparam int unsigned TotalW = 12;

  typedef logic signed [SumW-1:0] sum_t;

  // --------------------------------------------------------------------------
  // Occasion state
  // --------------------------------------------------------------------------
  logic busy_q;
  logic issue_end_q;
  logic [2:0] streams_log2_q;
  logic [StreamW-1:0] last_stream_q;
  lra_e lra_q;
  logic [SymbolW-1:0] ncoh_q;
  logic [SymbolW-1:0] last_group_q;
  logic [2:0] norm_shift_q;
  logic [1:0] first_sample_q;
  logic [BeatW-1:0] first_beat_q;
  logic [BeatW-1:0] last_beat_q;
  logic [1:0] last_sample_q;
  stream_exp_t stream_exp_q;
  logic [TotalW-1:0] total_beats;
  logic [TotalW-1:0] total_beats_q;
  logic count_load_q;
  logic [TotalW-1:0] popped_q;
  logic [TotalW-1:0] written_q;
  logic [BeatW-1:0] ctx_first_beat;
  logic [BeatW-1:0] ctx_last_beat;
  logic [LraW:0] ctx_last_sc;
  logic [2:0] ctx_norm_shift;
  logic take_start;
  logic beat_pop;
  logic wb_take;

  assign take_start = start_i && !busy_q;
  assign ctx_last_sc = (LraW + 1)'(ctx_i.cfg.kbar) + (LraW + 1)'(lra_length(
      ctx_i.cfg.lra
  )) - (LraW + 1)'(1);
  assign ctx_first_beat = BeatW'(ctx_i.cfg.kbar >> 2);
  assign ctx_last_beat = BeatW'(ctx_last_sc >> 2);

  // Shift c of the group sum, the bit length of NCOH - 1
  always_comb begin
    unique case (ctx_i.cfg.ncoh)
      4'd0, 4'd1: ctx_norm_shift = 3'd0;
      4'd2: ctx_norm_shift = 3'd1;
      4'd3, 4'd4: ctx_norm_shift = 3'd2;
      4'd5, 4'd6, 4'd7, 4'd8: ctx_norm_shift = 3'd3;
      default: ctx_norm_shift = 3'd4;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streams_log2_q <= '0;
      last_stream_q  <= '0;
      lra_q          <= LRA_139;
      ncoh_q         <= '0;
      last_group_q   <= '0;
      norm_shift_q   <= '0;
      first_sample_q <= '0;
      first_beat_q   <= '0;
      last_beat_q    <= '0;
      last_sample_q  <= '0;
      stream_exp_q   <= '0;
    end else if (take_start) begin
      streams_log2_q <= ctx_i.cfg.streams_log2;
      last_stream_q <= StreamW'((1 << ctx_i.cfg.streams_log2) - 1);
      lra_q <= ctx_i.cfg.lra;
      ncoh_q <= ctx_i.cfg.ncoh;
      last_group_q <= ctx_i.cfg.groups - 1'b1;
      norm_shift_q <= ctx_norm_shift;
      first_sample_q <= ctx_i.cfg.kbar[1:0];
      first_beat_q <= ctx_first_beat;
      last_beat_q <= ctx_last_beat;
      last_sample_q <= ctx_last_sc[1:0];
      stream_exp_q <= ctx_i.stream_exp;
    end
  end

  // Beat count of the occasion, taken from the occasion registers one cycle
  // after the start. Completion is held off in that cycle.
  assign total_beats = (TotalW'(last_group_q) + 1'b1) *
      (TotalW'(last_beat_q) - TotalW'(first_beat_q) + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_load_q  <= 1'b0;
      total_beats_q <= '0;
    end else begin
      count_load_q <= take_start;
      if (count_load_q) begin
        total_beats_q <= total_beats;
      end
    end
  end

  `LNT_ASSERT(CountOperandsHeld_A, !take_start |=> $stable(last_group_q) && $stable(last_beat_q)
                                   && $stable(first_beat_q))

  assign done_o = busy_q && !count_load_q && (popped_q == total_beats_q) &&
      (written_q == total_beats_q);
  assign busy_o = busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= 1'b0;
    end else if (flush_i || done_o) begin
      busy_q <= 1'b0;
    end else if (take_start) begin
      busy_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Read schedule: group, beat, then symbol of the group
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [BankAddrW-1:0] addr;
    logic [StreamW-1:0]   bank_base;
    logic                 first;
    logic                 last;
    comb_meta_t           meta;
  } read_t;

  logic req_valid_q;
  logic [SymbolW-1:0] req_group_q;
  logic [BeatW-1:0] req_beat_q;
  logic [SymbolW-1:0] req_step_q;
  logic [SymbolW-1:0] req_symbol_q;
  logic [SymbolW-1:0] group_symbol_q;
  logic req_push;
  logic req_first;
  logic req_last_step;
  logic req_last_beat;
  logic req_last_group;
  logic [OutCountW-1:0] credit_used_q;
  logic [OutCountW-1:0] fifo_count;
  logic credit_free;
  logic [SymbolW-1:0] next_symbol;
  logic [StreamW-1:0] req_bank_base_q;
  logic [BankAddrW-1:0] req_row_addr_q;
  logic [RowW-1:0] next_row;
  read_t req_entry;
  comb_meta_t req_meta;
  logic read_queue_ready;
  logic read_valid;
  read_t read_entry;
  logic read_issue;

  // A beat takes an output slot when its first read is queued
  assign credit_free    = (credit_used_q < OutCountW'(OutDepth));
  assign req_first      = (req_step_q == '0);
  assign req_last_step  = (req_step_q == ncoh_q - 1'b1);
  assign req_last_beat  = (req_beat_q == last_beat_q);
  assign req_last_group = (req_group_q == last_group_q);
  assign req_push       = req_valid_q && read_queue_ready && (!req_first || credit_free);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q    <= 1'b0;
      issue_end_q    <= 1'b0;
      req_group_q    <= '0;
      req_beat_q     <= '0;
      req_step_q     <= '0;
      req_symbol_q   <= '0;
      group_symbol_q <= '0;
    end else if (flush_i) begin
      req_valid_q <= 1'b0;
      issue_end_q <= 1'b0;
    end else if (take_start) begin
      req_valid_q    <= 1'b1;
      issue_end_q    <= 1'b0;
      req_group_q    <= '0;
      req_beat_q     <= ctx_first_beat;
      req_step_q     <= '0;
      req_symbol_q   <= '0;
      group_symbol_q <= '0;
    end else if (req_push) begin
      req_symbol_q <= next_symbol;
      if (!req_last_step) begin
        req_step_q <= req_step_q + 1'b1;
      end else if (!req_last_beat) begin
        req_step_q <= '0;
        req_beat_q <= req_beat_q + 1'b1;
      end else if (!req_last_group) begin
        req_step_q     <= '0;
        group_symbol_q <= group_symbol_q + ncoh_q;
        req_beat_q     <= first_beat_q;
        req_group_q    <= req_group_q + 1'b1;
      end else begin
        req_valid_q <= 1'b0;
        issue_end_q <= 1'b1;
      end
    end
  end

  // Rows of one symbol sit in consecutive banks of one bank row. The bank row
  // address is set up with the symbol, so only the beat is added later.
  always_comb begin
    next_symbol = req_symbol_q;
    if (take_start) begin
      next_symbol = '0;
    end else if (req_push) begin
      if (!req_last_step) begin
        next_symbol = req_symbol_q + 1'b1;
      end else if (!req_last_beat) begin
        next_symbol = group_symbol_q;
      end else if (!req_last_group) begin
        next_symbol = group_symbol_q + ncoh_q;
      end
    end
    next_row = RowW'(next_symbol) << (take_start ? ctx_i.cfg.streams_log2 : streams_log2_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_bank_base_q <= '0;
      req_row_addr_q  <= '0;
    end else begin
      req_bank_base_q <= StreamW'(next_row[BankSel-1:0]);
      req_row_addr_q <= BankAddrW'(next_row >> BankSel) * BankAddrW'(row_beats(
          take_start ? ctx_i.cfg.lra : lra_q
      ));
    end
  end

  `LNT_ASSERT(RowOperandsHeld_A, !req_push && !take_start |=> $stable(req_symbol_q) && $stable
                                 (streams_log2_q) && $stable(lra_q))

  always_comb begin
    req_meta             = '0;
    req_meta.group       = req_group_q;
    req_meta.beat        = req_beat_q;
    req_meta.last        = req_last_beat && req_last_group;
    req_meta.in_sequence = '1;
    for (int sample = 0; sample < SamplesPerBeat; sample ++) begin
      if (req_beat_q == first_beat_q && 2'(sample) < first_sample_q) begin
        req_meta.in_sequence[sample] = 1'b0;
      end
      if (req_last_beat && 2'(sample) > last_sample_q) begin
        req_meta.in_sequence[sample] = 1'b0;
      end
    end
    req_entry.addr      = req_row_addr_q + BankAddrW'(req_beat_q);
    req_entry.bank_base = req_bank_base_q;
    req_entry.first     = req_first;
    req_entry.last      = req_last_step;
    req_entry.meta      = req_meta;
  end

  // --------------------------------------------------------------------------
  // Bank ports
  // --------------------------------------------------------------------------
  // Reads wait in a short queue, so that a write-back, which takes the ports
  // first, only holds the queue and never the schedule above.
  lnt_fifo #(
      .Width($bits(read_t)),
      .Depth(2)
  ) u_read_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i || take_start),
      .in_valid_i (req_push),
      .in_ready_o (read_queue_ready),
      .in_data_i  (req_entry),
      .out_valid_o(read_valid),
      .out_ready_i(!wb_valid_i),
      .out_data_o (read_entry),
      .count_o    ()
  );

  assign read_issue = read_valid && !wb_valid_i;

  logic port_en_q[NumStreams];
  logic port_we_q[NumStreams];
  logic [BankAddrW-1:0] port_addr_q[NumStreams];
  buf_word_t port_wdata_q[NumStreams];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < NumStreams; bank++) begin
        port_en_q[bank] <= 1'b0;
        port_we_q[bank] <= 1'b0;
      end
    end else begin
      for (int bank = 0; bank < NumStreams; bank++) begin
        if (flush_i) begin
          port_en_q[bank] <= 1'b0;
          port_we_q[bank] <= 1'b0;
        end else if (wb_valid_i) begin
          port_en_q[bank] <= wb_req_i[bank].en;
          port_we_q[bank] <= wb_req_i[bank].we;
        end else begin
          port_en_q[bank] <= read_issue &&
              ((StreamW'(bank) & ~last_stream_q) == read_entry.bank_base);
          port_we_q[bank] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int bank = 0; bank < NumStreams; bank++) begin
      if (wb_valid_i) begin
        port_addr_q[bank]  <= wb_req_i[bank].addr;
        port_wdata_q[bank] <= wb_req_i[bank].wdata;
      end else if (read_issue) begin
        port_addr_q[bank] <= read_entry.addr;
      end
    end
  end

  always_comb begin
    for (int bank = 0; bank < NumStreams; bank++) begin
      buf_req_o[bank].en    = port_en_q[bank];
      buf_req_o[bank].we    = port_we_q[bank];
      buf_req_o[bank].addr  = port_addr_q[bank];
      buf_req_o[bank].wdata = port_wdata_q[bank];
    end
  end

  assign wb_ready_o = busy_q;
  assign wb_take    = wb_valid_i && wb_ready_o;

  // --------------------------------------------------------------------------
  // Alignment
  // --------------------------------------------------------------------------
  logic port_valid_q;
  logic port_first_q;
  logic port_last_q;
  logic [StreamW-1:0] port_bank_base_q;
  comb_meta_t port_meta_q;
  logic rd_valid_q;
  logic rd_first_q;
  logic rd_last_q;
  logic [StreamW-1:0] rd_bank_base_q;
  comb_meta_t rd_meta_q;
  sum_t aligned[NumStreams][SamplesPerBeat][2];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_valid_q <= 1'b0;
      rd_valid_q   <= 1'b0;
    end else if (flush_i) begin
      port_valid_q <= 1'b0;
      rd_valid_q   <= 1'b0;
    end else begin
      port_valid_q <= read_issue;
      rd_valid_q   <= port_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      port_first_q     <= read_entry.first;
      port_last_q      <= read_entry.last;
      port_bank_base_q <= read_entry.bank_base;
      port_meta_q      <= read_entry.meta;
    end
    if (port_valid_q) begin
      rd_first_q     <= port_first_q;
      rd_last_q      <= port_last_q;
      rd_bank_base_q <= port_bank_base_q;
      rd_meta_q      <= port_meta_q;
    end
  end

  function automatic sum_t align(logic signed [MantW-1:0] value, logic [ShiftW-1:0] shift);
    logic signed [MantW+1:0] wide;
    if (shift == '0) begin
      return SumW'(value);
    end
    wide = ((MantW + 2)'(value) + ((MantW + 2)'(1) <<< (shift - 1'b1))) >>> shift;
    return SumW'(wide);
  endfunction

  // Read words are registered per stream before alignment
  logic word_valid_q;
  logic word_first_q;
  logic word_last_q;
  comb_meta_t word_meta_q;
  wexp_t word_exp_q[NumStreams];
  iq15_t word_sample_q[NumStreams][SamplesPerBeat];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q <= 1'b0;
    end else if (flush_i) begin
      word_valid_q <= 1'b0;
    end else begin
      word_valid_q <= rd_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      word_first_q <= rd_first_q;
      word_last_q  <= rd_last_q;
      word_meta_q  <= rd_meta_q;
      for (int stream = 0; stream < NumStreams; stream++) begin
        logic [BankSel-1:0] bank;
        bank = BankSel'((StreamW'(stream) & last_stream_q) | rd_bank_base_q);
        word_exp_q[stream] <= buf_rdata_i[bank].exponent;
        for (int sample = 0; sample < SamplesPerBeat; sample ++) begin
          word_sample_q[stream][sample] <= buf_rdata_i[bank].sample[sample];
        end
      end
    end
  end

  always_comb begin
    for (int stream = 0; stream < NumStreams; stream++) begin
      logic [ShiftW-1:0] shift;
      if (stream_exp_q[stream] > word_exp_q[stream]) begin
        shift = stream_exp_q[stream] - word_exp_q[stream];
      end else begin
        shift = '0;
      end
      if (shift > ShiftW'(MantW + 1)) begin
        shift = ShiftW'(MantW + 1);
      end
      for (int sample = 0; sample < SamplesPerBeat; sample ++) begin
        if (StreamW'(stream) <= last_stream_q) begin
          aligned[stream][sample][0] = align(word_sample_q[stream][sample].i, shift);
          aligned[stream][sample][1] = align(word_sample_q[stream][sample].q, shift);
        end else begin
          aligned[stream][sample][0] = '0;
          aligned[stream][sample][1] = '0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Group sum and normalization
  // --------------------------------------------------------------------------
  logic al_valid_q;
  logic al_first_q;
  logic al_last_q;
  comb_meta_t al_meta_q;
  sum_t al_q[NumStreams][SamplesPerBeat][2];
  sum_t sum_q[NumStreams][SamplesPerBeat][2];
  sum_t total[NumStreams][SamplesPerBeat][2];
  iq15_t norm[NumStreams][SamplesPerBeat];
  logic [OutW-1:0] fifo_in;
  logic [OutW-1:0] fifo_out;
  logic fifo_push;
  logic fifo_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      al_valid_q <= 1'b0;
    end else if (flush_i) begin
      al_valid_q <= 1'b0;
    end else begin
      al_valid_q <= word_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_valid_q) begin
      al_first_q <= word_first_q;
      al_last_q  <= word_last_q;
      al_meta_q  <= word_meta_q;
      al_q       <= aligned;
    end
  end

  function automatic logic signed [MantW-1:0] round_sat15(sum_t value, logic [2:0] shift);
    sum_t rounded;
    if (shift == '0) begin
      rounded = value;
    end else begin
      rounded = (value + (SumW'(1) <<< (shift - 1'b1))) >>> shift;
    end
    if (rounded > SumW'(16383)) begin
      return MantW'(16383);
    end
    if (rounded < -SumW'(16384)) begin
      return -MantW'(16384);
    end
    return MantW'(rounded);
  endfunction

  always_comb begin
    for (int stream = 0; stream < NumStreams; stream++) begin
      for (int sample = 0; sample < SamplesPerBeat; sample ++) begin
        for (int part = 0; part < 2; part++) begin
          total[stream][sample][part] = al_first_q ? al_q[stream][sample][part] :
              sum_q[stream][sample][part] + al_q[stream][sample][part];
        end
        if (al_meta_q.in_sequence[sample]) begin
          norm[stream][sample].i = round_sat15(total[stream][sample][0], norm_shift_q);
          norm[stream][sample].q = round_sat15(total[stream][sample][1], norm_shift_q);
        end else begin
          norm[stream][sample] = '0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (al_valid_q) begin
      sum_q <= total;
    end
  end

  always_comb begin
    for (int stream = 0; stream < NumStreams; stream++) begin
      for (int sample = 0; sample < SamplesPerBeat; sample ++) begin
        fifo_in[(stream*SamplesPerBeat+sample)*$bits(iq15_t)+:$bits(iq15_t)] = norm[stream][sample];
      end
    end
    fifo_in[OutW-1-:$bits(comb_meta_t)] = al_meta_q;
  end

  assign fifo_push = al_valid_q && al_last_q;

  // --------------------------------------------------------------------------
  // Output queue
  // --------------------------------------------------------------------------
  lnt_fifo #(
      .Width(OutW),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i || take_start),
      .in_valid_i (fifo_push),
      .in_ready_o (fifo_ready),
      .in_data_i  (fifo_in),
      .out_valid_o(beat_valid_o),
      .out_ready_i(beat_ready_i),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  assign beat_pop    = beat_valid_o && beat_ready_i;
  assign beat_meta_o = fifo_out[OutW-1-:$bits(comb_meta_t)];

  always_comb begin
    for (int stream = 0; stream < NumStreams; stream++) begin
      for (int sample = 0; sample < SamplesPerBeat; sample ++) begin
        beat_data_o[stream][sample] =
            fifo_out[(stream*SamplesPerBeat+sample)*$bits(iq15_t)+:$bits(iq15_t)];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Credits and completion counts
  // --------------------------------------------------------------------------
  // The whitener writes each beat back in one request, so the occasion is
  // complete once as many write-backs as beats have been taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_used_q <= '0;
      popped_q      <= '0;
      written_q     <= '0;
    end else if (flush_i || take_start) begin
      credit_used_q <= '0;
      popped_q      <= '0;
      written_q     <= '0;
    end else begin
      credit_used_q <= credit_used_q + OutCountW'(req_push && req_first) - OutCountW'(beat_pop);
      popped_q      <= popped_q + TotalW'(beat_pop);
      written_q     <= written_q + TotalW'(wb_take);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  logic [OutW-1:0] beat_flat;

  assign beat_flat = fifo_out;

  `LNT_ASSERT(StartIdle_A, start_i |-> !busy_o)
  `LNT_ASSERT(BeatStable_A, beat_valid_o && !beat_ready_i && !flush_i |=> beat_valid_o && $stable
                            (beat_flat))
  `LNT_ASSERT(PushRoom_A, fifo_push |-> fifo_ready)
  `LNT_ASSERT(CreditBound_A, 32'(fifo_count) <= 32'(credit_used_q))
  `LNT_ASSERT(WbWhileBusy_A, wb_valid_i |-> busy_q)
  `LNT_ASSERT(WbBound_A, !count_load_q |-> written_q <= total_beats_q)
  `LNT_ASSERT(IssueEnd_A, issue_end_q |-> !req_valid_q)
  `LNT_COVER(WbCollision_C, read_valid && wb_valid_i)

endmodule
