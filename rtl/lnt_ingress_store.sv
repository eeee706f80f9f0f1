// ============================================================================
// lnt_ingress_store.sv : ingress storage format and direct-mode buffer write
// ============================================================================

`include "lnt_assert.svh"

module lnt_ingress_store
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams = 16,
    parameter int unsigned SatCountW  = 13
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // occasion, loaded at the packet start
    input  logic                                 start_i,
    input  logic                                 beam_i,
    input  logic                                 half_i,
    input  logic        [                   2:0] streams_log2_i,
    input  lra_e                                 lra_i,
    input  logic        [             KbarW-1:0] kbar_i,
    input  cov_src_e                             cov_src_i,
    // beat in the first stage
    input  logic                                 work_i,
    input  logic                                 write_i,
    input  logic        [         AxisDataW-1:0] data_i,
    input  logic        [           StreamW-1:0] stream_i,
    input  logic        [           SymbolW-1:0] symbol_i,
    input  logic        [            InExpW-1:0] exp_i,
    input  logic        [             BeatW-1:0] beat_i,
    output logic        [    SamplesPerBeat-1:0] fit_o,
    output logic                                 track_o,
    // occasion summary
    output stream_exp_t                          stream_exp_o,
    output logic        [         SatCountW-1:0] sat_count_o,
    // direct-mode buffer write
    output logic                                 write_pending_o,
    output buf_req_t                             req_o,
    output logic                                 half_o,
    output logic        [$clog2(NumStreams)-1:0] bank_o
);

  localparam int unsigned BankSelW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned RowHighW = RowW - BankSelW;
  localparam logic [SatCountW-1:0] SatMax = '1;
  localparam logic signed [InSampleW:0] MantMax = (InSampleW + 1)'(2 ** (MantW - 1) - 1);
  localparam logic [InExpW-1:0] ExpMax = '1;

  // Word format
  iq16_t [SamplesPerBeat-1:0] in;
  iq15_t [SamplesPerBeat-1:0] mant;
  logic                       fits;
  logic  [SamplesPerBeat-1:0] in_seq;
  logic  [SamplesPerBeat-1:0] in_fit;
  logic  [SamplesPerBeat-1:0] wide;
  logic                       sets_exp;
  logic                       sat;
  wexp_t                      wexp;
  logic  [          RowW-1:0] row;
  logic  [      RowHighW-1:0] row_high;
  logic  [     BankAddrW-1:0] addr;
  logic                       direct_write;

  // Occasion summary
  stream_exp_t stream_exp_d, stream_exp_q;
  logic [SatCountW-1:0] sat_count_d, sat_count_q;

  // Buffer write
  logic                      buf_en_q;
  logic      [BankAddrW-1:0] buf_addr_q;
  buf_word_t                 buf_word_q;
  logic                      buf_half_q;
  logic      [ BankSelW-1:0] buf_bank_q;

  // --------------------------------------------------------------------------
  // Storage format
  // --------------------------------------------------------------------------

  assign in = data_i;

  // Sequence lanes of the beat
  always_comb begin
    for (int j = 0; j < SamplesPerBeat; j++) begin
      logic [BeatW+1:0] subcarrier;
      subcarrier = {beat_i, 2'(j)};
      in_seq[j] = (subcarrier >= (BeatW + 2)'(kbar_i))
               && (subcarrier < (BeatW + 2)'(kbar_i) + (BeatW + 2)'(lra_length(lra_i)));
    end
  end

  // Fit set and exponent words per covariance source. Guard lanes decide
  // nothing with the sequence source, whose later units read them as zero.
  assign in_fit   = (cov_src_i == COV_FREE) ? '1 : in_seq;
  assign sets_exp = (cov_src_i == COV_FREE) || (|in_seq);
  assign fit_o    = in_fit;
  assign track_o  = sets_exp;

  always_comb begin
    sat = 1'b0;
    for (int j = 0; j < SamplesPerBeat; j++) begin
      wide[j] = (in[j].i[InSampleW-1] != in[j].i[InSampleW-2])
                || (in[j].q[InSampleW-1] != in[j].q[InSampleW-2]);
      sat = sat || (in[j].i == 16'sh7fff) || (in[j].i == 16'sh8000)
                || (in[j].q == 16'sh7fff) || (in[j].q == 16'sh8000);
    end
    sat = sat && (exp_i == ExpMax);
  end

  assign fits = !(|(wide & in_fit));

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
      if (fits) begin
        mant[j].i = limit(in[j].i);
        mant[j].q = limit(in[j].q);
      end else begin
        mant[j].i = halve(in[j].i);
        mant[j].q = halve(in[j].q);
      end
    end
  end

  assign wexp = WordExpW'(exp_i) + WordExpW'(!fits);

  // Bank address from the row and beat
  assign row = RowW'((RowW'(symbol_i) << streams_log2_i) | RowW'(stream_i));
  assign row_high = row[RowW-1:BankSelW];
  assign addr = ((lra_i == LRA_839) ? BankAddrW'(row_high) * BankAddrW'(RowBeatsLong)
                                    : BankAddrW'(row_high) * BankAddrW'(RowBeatsShort))
                + BankAddrW'(beat_i);

  // --------------------------------------------------------------------------
  // Stream exponents and saturation count
  // --------------------------------------------------------------------------

  assign direct_write = write_i && !beam_i;

  always_comb begin
    stream_exp_d = stream_exp_q;
    sat_count_d  = sat_count_q;
    if (start_i) begin
      stream_exp_d = '0;
      sat_count_d  = '0;
    end else if (work_i) begin
      if (direct_write && sets_exp && (wexp > stream_exp_q[stream_i])) begin
        stream_exp_d[stream_i] = wexp;
      end
      if (sat && (sat_count_q != SatMax)) begin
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

  assign stream_exp_o = stream_exp_q;
  assign sat_count_o  = sat_count_q;

  // --------------------------------------------------------------------------
  // Buffer write
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buf_en_q <= 1'b0;
    end else begin
      buf_en_q <= direct_write;
    end
  end

  always_ff @(posedge clk_i) begin
    if (direct_write) begin
      buf_addr_q          <= addr;
      buf_word_q.pad      <= '0;
      buf_word_q.exponent <= wexp;
      buf_word_q.sample   <= mant;
      buf_half_q          <= half_i;
      buf_bank_q          <= row[BankSelW-1:0];
    end
  end

  assign write_pending_o = buf_en_q;
  assign req_o.en        = buf_en_q;
  assign req_o.we        = buf_en_q;
  assign req_o.addr      = buf_addr_q;
  assign req_o.wdata     = buf_word_q;
  assign half_o          = buf_half_q;
  assign bank_o          = buf_bank_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(WriteInsideRow_A, buf_en_q |-> 32'(buf_addr_q) < BankDepth)
  `LNT_ASSERT(WriteOnlyWorking_A, write_i |-> work_i && !start_i)
  `LNT_ASSERT(SatCountHeld_A, !start_i && (sat_count_q == SatMax) |=> (sat_count_q == SatMax))
  `LNT_ASSERT(DirectExpOnly_A, beam_i |-> stream_exp_d == stream_exp_q || start_i)
  `LNT_COVER(SaturatedBeat_C, write_i && sat)
  `LNT_COVER(StoreShiftAtTop_C, write_i && !fits && (exp_i == ExpMax))
  `LNT_COVER(FreeGuardShift_C, write_i && (cov_src_i == COV_FREE) && !fits && !(|(wide & in_seq)))
  `LNT_COVER(FreeGuardSetsExp_C,
             write_i && (cov_src_i == COV_FREE) && !(|in_seq) && (wexp > stream_exp_q[stream_i]))

endmodule
