// ============================================================================
// lnt_seq_xf_pad.sv : transform slice and completion after a flush
// ============================================================================

`include "lnt_assert.svh"

module lnt_seq_xf_pad
  import lnt_prach_pkg::*;
#(
    parameter int unsigned Lanes = 2
) (
    input  logic     clk_i,
    input  logic     rst_ni,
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

  typedef cplx18_t [Lanes-1:0][SamplesPerBeat-1:0] xf_beat_t;

  typedef struct packed {
    xf_beat_t data;
    xf_meta_t meta;
    logic     long_xf;
    logic     first;
    logic     last;
  } beat_t;

  // Slice
  beat_t in_beat;
  beat_t beat_q;
  beat_t skid_q;
  logic  in_fire;
  logic  pop;
  logic  beat_load;
  logic  beat_from_skid;
  logic beat_valid_d, beat_valid_q;
  logic skid_valid_d, skid_valid_q;
  logic ready_d, ready_q;

  // Transform tracking
  logic                      out_fire;
  logic                      open_q;
  logic                      pad_q;
  logic                      long_q;
  xf_meta_t                  meta_q;
  logic     [BeatCountW-1:0] count_q;
  logic     [BeatCountW-1:0] last_beat;
  logic                      pad_last;

  // --------------------------------------------------------------------------
  // Slice
  // --------------------------------------------------------------------------

  // Both sides of the slice are registered, so the inverse FFT ready never
  // reaches the correlator in the same cycle. The enables of the two clock
  // domains are applied to the handshakes at the top level.
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      for (int p = 0; p < SamplesPerBeat; p++) begin
        in_beat.data[l][p] = in_data_i[l][p];
      end
    end
    in_beat.meta    = in_meta_i;
    in_beat.long_xf = in_long_i;
    in_beat.first   = in_first_i;
    in_beat.last    = in_last_i;
  end

  assign in_fire = in_valid_i && ready_q && !flush_i;
  assign pop = beat_valid_q && !pad_q && !flush_i && out_ready_i;

  // A flush drops the beats in the slice, which belong to the flushed occasion
  always_comb begin
    beat_valid_d   = beat_valid_q;
    skid_valid_d   = skid_valid_q;
    beat_load      = 1'b0;
    beat_from_skid = 1'b0;
    if (flush_i) begin
      beat_valid_d = 1'b0;
      skid_valid_d = 1'b0;
    end else if (!beat_valid_q || pop) begin
      if (skid_valid_q) begin
        beat_load      = 1'b1;
        beat_from_skid = 1'b1;
        beat_valid_d   = 1'b1;
        skid_valid_d   = 1'b0;
      end else begin
        beat_load    = in_fire;
        beat_valid_d = in_fire;
      end
    end else if (in_fire) begin
      skid_valid_d = 1'b1;
    end
  end

  assign ready_d = !skid_valid_d && !flush_i && !pad_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      ready_q      <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_d;
      skid_valid_q <= skid_valid_d;
      ready_q      <= ready_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_load) begin
      beat_q <= beat_from_skid ? skid_q : in_beat;
    end
    if (in_fire && beat_valid_q && !pop) begin
      skid_q <= in_beat;
    end
  end

  assign in_ready_o = ready_q;

  // --------------------------------------------------------------------------
  // Output and padding
  // --------------------------------------------------------------------------

  // A transform cut short by a flush is completed with zero beats, because the
  // inverse FFT has no flush and would otherwise merge it with the next one.
  assign last_beat  = long_q ? LastBeatLong : LastBeatShort;
  assign pad_last   = (count_q == last_beat);

  always_comb begin
    if (pad_q) begin
      out_valid_o = 1'b1;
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
      out_valid_o = beat_valid_q && !flush_i;
      out_meta_o  = beat_q.meta;
      out_long_o  = beat_q.long_xf;
      out_first_o = beat_q.first;
      out_last_o  = beat_q.last;
      for (int l = 0; l < Lanes; l++) begin
        for (int p = 0; p < SamplesPerBeat; p++) begin
          out_data_o[l][p] = beat_q.data[l][p];
        end
      end
    end
  end

  assign out_fire = out_valid_o && out_ready_i;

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

  assign busy_o = pad_q || beat_valid_q || skid_valid_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(OutStable_A, out_valid_o && !out_ready_i && !flush_i |=> $stable(out_meta_o))
  `LNT_ASSERT(FirstOpens_A, out_fire && !open_q |-> out_first_o)
  `LNT_ASSERT(NoFirstInside_A, out_fire && open_q |-> !out_first_o)
  `LNT_ASSERT(NoFireOnFlushCycle_A, flush_i |-> !out_fire && !in_fire)
  `LNT_ASSERT(SkidBehindBeat_A, skid_valid_q |-> beat_valid_q)
  `LNT_ASSERT(NoTakeWhenFull_A, skid_valid_q |-> !ready_q)
  `LNT_COVER(Padded_C, pad_q && out_fire && out_last_o)

endmodule
