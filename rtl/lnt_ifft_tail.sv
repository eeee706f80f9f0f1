// ============================================================================
// lnt_ifft_tail.sv : last two butterfly stages within one beat
// ============================================================================

`include "lnt_assert.svh"

module lnt_ifft_tail #(
    parameter int unsigned Lanes = 2
) (
    input  logic                                                                  clk_i,
    input  logic                                                                  rst_ni,
    input  logic                                                                  step_i,
    input  lnt_ifft_pkg::side_t                                                   in_side_i,
    input  lnt_prach_pkg::cplx18_t [Lanes-1:0][lnt_prach_pkg::SamplesPerBeat-1:0] in_data_i,
    output lnt_ifft_pkg::side_t                                                   out_side_o,
    output lnt_prach_pkg::cplx18_t [Lanes-1:0][lnt_prach_pkg::SamplesPerBeat-1:0] out_data_o
);

  import lnt_prach_pkg::cplx18_t;
  import lnt_ifft_pkg::*;

  localparam int unsigned Samples = lnt_prach_pkg::SamplesPerBeat;

  typedef cplx18_t [Lanes-1:0][Samples-1:0] beat_t;

  beat_t span2;
  beat_t span1;
  side_t span2_side_q;
  beat_t span2_q;
  side_t span1_side_q;
  beat_t span1_q;

  // --------------------------------------------------------------------------
  // Span 2, +j on the upper difference
  // --------------------------------------------------------------------------

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      span2[lane][0] = bfly_sum(in_data_i[lane][0], in_data_i[lane][2]);
      span2[lane][1] = bfly_sum(in_data_i[lane][1], in_data_i[lane][3]);
      span2[lane][2] = bfly_diff(in_data_i[lane][0], in_data_i[lane][2]);
      span2[lane][3] = bfly_diff_turned(in_data_i[lane][1], in_data_i[lane][3]);
    end
  end

  // --------------------------------------------------------------------------
  // Span 1, no twiddle
  // --------------------------------------------------------------------------

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      span1[lane][0] = bfly_sum(span2_q[lane][0], span2_q[lane][1]);
      span1[lane][1] = bfly_diff(span2_q[lane][0], span2_q[lane][1]);
      span1[lane][2] = bfly_sum(span2_q[lane][2], span2_q[lane][3]);
      span1[lane][3] = bfly_diff(span2_q[lane][2], span2_q[lane][3]);
    end
  end

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      span2_side_q <= '0;
      span1_side_q <= '0;
    end else if (step_i) begin
      span2_side_q <= in_side_i;
      span1_side_q <= span2_side_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_i && in_side_i.valid) begin
      span2_q <= span2;
    end
    if (step_i && span2_side_q.valid) begin
      span1_q <= span1;
    end
  end

  assign out_side_o = span1_side_q;
  assign out_data_o = span1_q;

  `LNT_ASSERT_KNOWN(SideKnown_A, span1_side_q.valid)

endmodule
