// ============================================================================
// lnt_seq_xf_pad.sv : transform completion after a correlator flush
// ============================================================================

`include "lnt_assert.svh"

module lnt_seq_xf_pad
  import lnt_prach_pkg::*;
#(
    parameter int unsigned Lanes = 2
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  logic     src_en_i,
    input  logic     dst_en_i,
    input  logic     flush_i,
    output logic     busy_o,
    // from the correlator
    input  logic     in_valid_i,
    output logic     in_ready_o,
    input  cplx18_t  in_data_i  [Lanes][SamplesPerBeat],
    input  xf_meta_t in_meta_i,
    input  logic     in_long_i,
    input  logic     in_first_i,
    input  logic     in_last_i,
    // to the inverse FFT
    output logic     out_valid_o,
    input  logic     out_ready_i,
    output cplx18_t  out_data_o [Lanes][SamplesPerBeat],
    output xf_meta_t out_meta_o,
    output logic     out_long_o,
    output logic     out_first_o,
    output logic     out_last_o
);

  localparam int unsigned BeatCountW = $clog2(NfftLong / SamplesPerBeat);
  localparam logic [BeatCountW-1:0] LastBeatLong = BeatCountW'(NfftLong / SamplesPerBeat - 1);
  localparam logic [BeatCountW-1:0] LastBeatShort = BeatCountW'(NfftShort / SamplesPerBeat - 1);

  logic                      link;
  logic                      pass_valid;
  logic                      out_fire;
  logic                      open_q;
  logic                      pad_q;
  logic                      long_q;
  xf_meta_t                  meta_q;
  logic     [BeatCountW-1:0] count_q;
  logic     [BeatCountW-1:0] last_beat;
  logic                      pad_last;

  // --------------------------------------------------------------------------
  // Pass-through and padding
  // --------------------------------------------------------------------------

  // A transform cut short by a flush is completed with zero beats, because the
  // inverse FFT has no flush and would otherwise merge it with the next one.
  assign link = src_en_i && dst_en_i && !flush_i && !pad_q;
  assign pass_valid = in_valid_i && link;
  assign last_beat = long_q ? LastBeatLong : LastBeatShort;
  assign pad_last = (count_q == last_beat);

  always_comb begin
    if (pad_q) begin
      out_valid_o = dst_en_i;
      out_meta_o  = meta_q;
      out_long_o  = long_q;
      out_first_o = 1'b0;
      out_last_o  = pad_last;
      for (int l = 0; l < Lanes; l++) begin
        for (int p = 0; p < SamplesPerBeat; p++) begin
          out_data_o[l][p] = '0;
        end
      end
    end else begin
      out_valid_o = pass_valid;
      out_meta_o  = in_meta_i;
      out_long_o  = in_long_i;
      out_first_o = in_first_i;
      out_last_o  = in_last_i;
      out_data_o  = in_data_i;
    end
  end

  assign in_ready_o = out_ready_i && link;
  assign out_fire   = out_valid_o && out_ready_i;

  // --------------------------------------------------------------------------
  // Transform tracking
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      pad_q   <= 1'b0;
      long_q  <= 1'b0;
      meta_q  <= '0;
      count_q <= '0;
    end else begin
      if (out_fire) begin
        if (out_last_o) begin
          open_q <= 1'b0;
          pad_q  <= 1'b0;
        end else begin
          open_q <= 1'b1;
        end
        if (out_first_o) begin
          count_q <= BeatCountW'(1);
          long_q  <= out_long_o;
          meta_q  <= out_meta_o;
        end else begin
          count_q <= count_q + BeatCountW'(1);
        end
      end
      if (flush_i && open_q) begin
        pad_q <= 1'b1;
      end
    end
  end

  assign busy_o = pad_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(OutStable_A, out_valid_o && !out_ready_i && !flush_i |=> $stable(out_meta_o))
  `LNT_ASSERT(FirstOpens_A, out_fire && !open_q |-> out_first_o)
  `LNT_ASSERT(NoFirstInside_A, out_fire && open_q |-> !out_first_o)
  `LNT_ASSERT(NoPadOnFlushCycle_A, flush_i |-> !in_ready_o)
  `LNT_COVER(Padded_C, pad_q && out_fire && out_last_o)

endmodule
