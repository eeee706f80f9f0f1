// ============================================================================
// lnt_ifft_swap.sv : exchange of a lane bit with a time bit
// ============================================================================

`include "lnt_assert.svh"

module lnt_ifft_swap #(
    parameter int unsigned Lanes      = 2,
    parameter int unsigned LaneBit    = 0,
    parameter int unsigned LongBit    = 7,
    parameter int unsigned ShortBit   = 5,
    parameter int unsigned LongDelay  = 128,
    parameter int unsigned ShortDelay = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic step_i,
    input logic long_i,
    input logic [lnt_ifft_pkg::AgeW-1:0] age_i,
    input lnt_ifft_pkg::side_t in_side_i,
    input lnt_prach_pkg::cplx18_t [Lanes-1:0][lnt_prach_pkg::SamplesPerBeat-1:0] in_data_i,
    output lnt_ifft_pkg::side_t out_side_o,
    output lnt_prach_pkg::cplx18_t [Lanes-1:0][lnt_prach_pkg::SamplesPerBeat-1:0] out_data_o
);

  import lnt_prach_pkg::cplx18_t;
  import lnt_ifft_pkg::*;

  localparam int unsigned Samples = lnt_prach_pkg::SamplesPerBeat;
  localparam int unsigned Pairs = Samples / 2;
  localparam int unsigned PairW = Lanes * Pairs * $bits(cplx18_t);

  typedef cplx18_t [Lanes-1:0][Samples-1:0] beat_t;
  typedef cplx18_t [Lanes-1:0][Pairs-1:0] half_t;

  half_t upper_in;
  half_t lower_in;
  half_t lower_delayed;
  half_t upper_switched;
  half_t lower_switched;
  half_t upper_delayed;
  side_t line_side;
  logic  time_bit;
  logic  crossed;
  logic  line_valid;
  side_t out_side_q;
  beat_t out_data_q;

  // --------------------------------------------------------------------------
  // Lane pairs
  // --------------------------------------------------------------------------

  // Upper lanes have the exchanged bit clear, lower lanes have it set
  function automatic int unsigned upper_pos(int unsigned pair);
    return (LaneBit == 0) ? 2 * pair : pair;
  endfunction

  function automatic int unsigned lower_pos(int unsigned pair);
    return upper_pos(pair) + (1 << LaneBit);
  endfunction

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int pair = 0; pair < Pairs; pair++) begin
        upper_in[lane][pair] = in_data_i[lane][upper_pos(pair)];
        lower_in[lane][pair] = in_data_i[lane][lower_pos(pair)];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Delay, switch, delay
  // --------------------------------------------------------------------------

  lnt_ifft_delay #(
      .Width     (PairW),
      .Depth     (LongDelay),
      .ShortDepth(ShortDelay)
  ) u_lower_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (step_i),
      .short_i(!long_i),
      .wdata_i(lower_in),
      .rdata_o(lower_delayed)
  );

  assign time_bit = long_i ? in_side_i.index[LongBit] : in_side_i.index[ShortBit];
  assign crossed = in_side_i.valid && time_bit;
  assign upper_switched = crossed ? lower_delayed : upper_in;
  assign lower_switched = crossed ? upper_in : lower_delayed;

  lnt_ifft_delay #(
      .Width     (PairW + $bits(side_t)),
      .Depth     (LongDelay),
      .ShortDepth(ShortDelay)
  ) u_upper_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (step_i),
      .short_i(!long_i),
      .wdata_i({in_side_i, upper_switched}),
      .rdata_o({line_side, upper_delayed})
  );

  assign line_valid = line_side.valid && (32'(age_i) >= (long_i ? LongDelay : ShortDelay));

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_side_q <= '0;
    end else if (step_i) begin
      out_side_q       <= line_side;
      out_side_q.valid <= line_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int pair = 0; pair < Pairs; pair++) begin
          out_data_q[lane][upper_pos(pair)] <= upper_delayed[lane][pair];
          out_data_q[lane][lower_pos(pair)] <= lower_switched[lane][pair];
        end
      end
    end
  end

  assign out_side_o = out_side_q;
  assign out_data_o = out_data_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(LaneBitRange_A, LaneBit < 2)
  `LNT_ASSERT(SizeMatches_A, step_i && line_valid |-> line_side.is_long == long_i)

endmodule
