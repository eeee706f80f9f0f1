// ============================================================================
// lnt_cov_read.sv : row reader of the covariance accumulator
// ============================================================================

`include "lnt_assert.svh"

module lnt_cov_read
  import lnt_prach_pkg::*;
#(
    parameter  int unsigned NumStreams   = 16,
    localparam int unsigned StreamCountW = StreamW + 1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           start_i,
    input  occ_ctx_t                       ctx_i,
    input  lra_e                           lra_i,
    input  logic        [       KbarW-1:0] kbar_i,
    input  cov_src_e                       cov_src_i,
    input  logic        [     SymbolW-1:0] symbols_i,
    input  logic        [StreamCountW-1:0] streams_i,
    input  stream_exp_t                    stream_exp_i,
    input  logic                           accumulate_i,
    output buf_req_t                       buf_req_o   [NumStreams],
    input  buf_word_t                      buf_rdata_i [NumStreams],
    input  logic                           ready_i,
    output logic                           valid_o,
    output iq15_t                          sample_o    [NumStreams],
    output logic                           idle_o
);

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  localparam int unsigned BankW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned SubW = $clog2(SamplesPerBeat);

  // One contiguous stretch of subcarriers read in every row
  typedef struct packed {
    logic [BeatW-1:0] first_beat;
    logic [SubW-1:0]  first_sub;
    logic [BeatW-1:0] last_beat;
    logic [SubW-1:0]  last_sub;
  } span_t;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  // Row spans
  logic [LraW-1:0] start_length;
  logic [LraW:0] start_sequence_end;
  logic [LraW:0] start_high_first;
  logic [KbarW-1:0] start_low_last;
  logic start_has_low;
  logic start_has_high;
  span_t sequence_span;
  span_t low_span;
  span_t high_span;
  span_t start_span[2];
  logic start_two_spans;
  span_t span_q[2];
  logic two_spans_q;
  logic span_sel_q;
  span_t cur_span;

  // Reader
  logic reading_q;
  logic [SymbolW-1:0] symbol_q;
  logic [BeatW-1:0] beat_q;
  logic [RowW-1:0] symbol_row_q;
  logic [BankAddrW-1:0] block_addr_q;
  logic [RowW-1:0] next_symbol_row;
  logic read_issue;
  logic [SubW-1:0] read_first_sub;
  logic [SubW-1:0] read_last_sub;

  logic word_valid_q;
  logic [SubW-1:0] word_sub_q;
  logic [SubW-1:0] word_last_sub_q;
  logic [BankW-1:0] word_bank_q;
  logic pick;
  logic pick_last;

  logic raw_valid_q;
  iq15_t raw_sample_q[NumStreams];
  logic [WordExpW-1:0] raw_shift_q[NumStreams];

  // --------------------------------------------------------------------------
  // Row spans
  // --------------------------------------------------------------------------
  // LRA, kbar and source come from the context at the start
  logic unused_ctx;
  assign unused_ctx = ^ctx_i;

  // The sequence source reads one span per row. The preamble-free source reads
  // the guard subcarriers below kbar and those above the sequence, which are
  // one span when kbar is 0 or the sequence ends the row, and two otherwise.
  assign start_length = lra_length(ctx_i.cfg.lra);
  assign start_sequence_end = (LraW + 1)'(ctx_i.cfg.kbar) + (LraW + 1)'(start_length - LraW'(1));
  assign start_high_first = (LraW + 1)'(ctx_i.cfg.kbar) + (LraW + 1)'(start_length);
  assign start_low_last = ctx_i.cfg.kbar - KbarW'(1);
  assign start_has_low = (ctx_i.cfg.kbar != '0);
  assign start_has_high = ((start_high_first >> SubW) < (LraW + 1)'(row_beats(ctx_i.cfg.lra)));

  always_comb begin
    sequence_span = '{
        first_beat: BeatW'(ctx_i.cfg.kbar >> SubW),
        first_sub: ctx_i.cfg.kbar[SubW-1:0],
        last_beat: BeatW'(start_sequence_end >> SubW),
        last_sub: start_sequence_end[SubW-1:0]
    };
    low_span = '{
        first_beat: '0,
        first_sub: '0,
        last_beat: BeatW'(start_low_last >> SubW),
        last_sub: start_low_last[SubW-1:0]
    };
    high_span = '{
        first_beat: BeatW'(start_high_first >> SubW),
        first_sub: start_high_first[SubW-1:0],
        last_beat: row_beats(ctx_i.cfg.lra) - BeatW'(1),
        last_sub: SubW'(SamplesPerBeat - 1)
    };

    start_span[0] = sequence_span;
    start_span[1] = high_span;
    start_two_spans = 1'b0;
    if (ctx_i.cfg.cov_src == COV_FREE) begin
      start_span[0]   = start_has_low ? low_span : high_span;
      start_two_spans = start_has_low && start_has_high;
    end
  end

  // --------------------------------------------------------------------------
  // Bank reads
  // --------------------------------------------------------------------------
  // Symbol s of stream a is row s * streams + a, so a symbol starts at bank
  // (s * streams) mod NumStreams and every stream of it shares one address.
  assign read_issue = reading_q && (!word_valid_q || pick_last);
  assign cur_span = span_q[span_sel_q];
  assign read_first_sub = (beat_q == cur_span.first_beat) ? cur_span.first_sub : '0;
  assign read_last_sub = (beat_q == cur_span.last_beat) ? cur_span.last_sub :
      SubW'(SamplesPerBeat - 1);
  assign next_symbol_row = symbol_row_q + RowW'(streams_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q    <= 1'b0;
      symbol_q     <= '0;
      beat_q       <= '0;
      symbol_row_q <= '0;
      block_addr_q <= '0;
      span_q[0]    <= '0;
      span_q[1]    <= '0;
      two_spans_q  <= 1'b0;
      span_sel_q   <= 1'b0;
    end else if (flush_i) begin
      reading_q <= 1'b0;
    end else if (start_i) begin
      reading_q    <= 1'b1;
      symbol_q     <= '0;
      beat_q       <= start_span[0].first_beat;
      symbol_row_q <= '0;
      block_addr_q <= '0;
      span_q       <= start_span;
      two_spans_q  <= start_two_spans;
      span_sel_q   <= 1'b0;
    end else if (read_issue) begin
      if ((beat_q == cur_span.last_beat) && two_spans_q && !span_sel_q) begin
        beat_q     <= span_q[1].first_beat;
        span_sel_q <= 1'b1;
      end else if (beat_q == cur_span.last_beat) begin
        beat_q       <= span_q[0].first_beat;
        span_sel_q   <= 1'b0;
        symbol_q     <= symbol_q + SymbolW'(1);
        symbol_row_q <= next_symbol_row;
        if ((next_symbol_row >> BankW) != (symbol_row_q >> BankW)) begin
          block_addr_q <= block_addr_q + BankAddrW'(row_beats(lra_i));
        end
        if (symbol_q == symbols_i - SymbolW'(1)) begin
          reading_q <= 1'b0;
        end
      end else begin
        beat_q <= beat_q + BeatW'(1);
      end
    end
  end

  for (genvar b = 0; b < NumStreams; b++) begin : gen_bank
    logic selected;

    // A word exponent never exceeds its stream exponent
    `LNT_ASSERT(AlignNotNegative,
                pick && ((BankW'(b) & ~BankW'(streams_i - StreamCountW'(1))) == word_bank_q) |->
                stream_exp_i[BankW'(b) & BankW'(streams_i - StreamCountW'(1))] >=
                buf_rdata_i[b].exponent)

    assign selected = ((BankW'(b) & ~BankW'(streams_i - StreamCountW'(1))) == BankW'(symbol_row_q));
    always_comb begin
      buf_req_o[b]      = '0;
      buf_req_o[b].en   = read_issue && selected;
      buf_req_o[b].addr = read_issue ? block_addr_q + BankAddrW'(beat_q) : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Word slots
  // --------------------------------------------------------------------------
  assign pick = word_valid_q && ready_i;
  assign pick_last = pick && (word_sub_q == word_last_sub_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_valid_q    <= 1'b0;
      word_sub_q      <= '0;
      word_last_sub_q <= '0;
      word_bank_q     <= '0;
    end else if (flush_i) begin
      word_valid_q <= 1'b0;
    end else if (read_issue) begin
      word_valid_q    <= 1'b1;
      word_sub_q      <= read_first_sub;
      word_last_sub_q <= read_last_sub;
      word_bank_q     <= BankW'(symbol_row_q);
    end else if (pick_last) begin
      word_valid_q <= 1'b0;
    end else if (pick) begin
      word_sub_q <= word_sub_q + SubW'(1);
    end
  end

  // One subcarrier of every stream with its alignment shift
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raw_valid_q <= 1'b0;
      for (int a = 0; a < NumStreams; a++) begin
        raw_sample_q[a] <= '0;
        raw_shift_q[a]  <= '0;
      end
    end else if (flush_i) begin
      raw_valid_q <= 1'b0;
    end else if (ready_i) begin
      raw_valid_q <= pick;
      for (int a = 0; a < NumStreams; a++) begin
        raw_sample_q[a] <= '0;
        raw_shift_q[a]  <= '0;
        if (pick && (StreamCountW'(a) < streams_i)) begin
          raw_sample_q[a] <= buf_rdata_i[word_bank_q|BankW'(a)].sample[word_sub_q];
          raw_shift_q[a]  <= stream_exp_i[a] - buf_rdata_i[word_bank_q|BankW'(a)].exponent;
        end
      end
    end
  end

  always_comb begin
    for (int a = 0; a < NumStreams; a++) begin
      sample_o[a].i = align(raw_sample_q[a].i, raw_shift_q[a]);
      sample_o[a].q = align(raw_sample_q[a].q, raw_shift_q[a]);
    end
  end

  function automatic logic signed [MantW-1:0] align(logic signed [MantW-1:0] value,
                                                    logic [WordExpW-1:0] shift);
    logic signed [MantW:0] sum;
    if (shift == '0) begin
      return value;
    end else if (shift >= WordExpW'(MantW)) begin
      return '0;
    end
    sum = (MantW + 1)'(value) + ((MantW + 1)'(1) <<< (shift - WordExpW'(1)));
    return MantW'(sum >>> shift);
  endfunction

  assign valid_o = raw_valid_q;
  assign idle_o  = !reading_q && !word_valid_q && !raw_valid_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(StartWhenIdle, start_i |-> !reading_q)
  `LNT_COVER(FreeTwoSpans, read_issue && span_sel_q)

  // --------------------------------------------------------------------------
  // Source checks
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  localparam int unsigned PickCountW = 14;

  logic [BeatW-1:0] check_beat_q;
  logic [PickCountW-1:0] check_picks_q;
  logic [LraW:0] check_sub;
  logic [LraW:0] check_length;
  logic [LraW:0] check_sequence_end;
  logic check_in_sequence;
  logic [LraW:0] check_row_subs;
  logic [LraW:0] check_row_picks;
  logic [PickCountW-1:0] check_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      check_beat_q  <= '0;
      check_picks_q <= '0;
    end else begin
      if (read_issue) begin
        check_beat_q <= beat_q;
      end
      if (!accumulate_i || flush_i) begin
        check_picks_q <= '0;
      end else if (pick) begin
        check_picks_q <= check_picks_q + PickCountW'(1);
      end
    end
  end

  assign check_sub = (LraW + 1)'({check_beat_q, word_sub_q});
  assign check_length = (LraW + 1)'(lra_length(lra_i));
  assign check_sequence_end = (LraW + 1)'(kbar_i) + check_length - (LraW + 1)'(1);
  assign check_in_sequence = (check_sub >= (LraW + 1)'(kbar_i)) &&
      (check_sub <= check_sequence_end);
  assign check_row_subs = (LraW + 1)'(row_beats(lra_i)) * (LraW + 1)'(SamplesPerBeat);
  assign check_row_picks = (cov_src_i == COV_FREE) ? check_row_subs - check_length : check_length;
  assign check_total = PickCountW'(check_row_picks) * PickCountW'(symbols_i);

  // Every picked subcarrier belongs to the occasion's source
  `LNT_ASSERT(FreeSkipsSequence, pick && (cov_src_i == COV_FREE) |-> !check_in_sequence)
  `LNT_ASSERT(SequenceOnly, pick && (cov_src_i == COV_SEQUENCE) |-> check_in_sequence)

  // Every row gives all of its source subcarriers
  `LNT_ASSERT(PickCount, accumulate_i && idle_o |-> check_picks_q == check_total)
`endif

endmodule
