// ============================================================================
// lnt_ifft_sdf.sv : feedback butterfly stage with twiddle product
// ============================================================================

`include "lnt_assert.svh"

module lnt_ifft_sdf #(
    parameter int unsigned Lanes = 2,
    parameter int unsigned Stage = 0
) (
    input logic clk_i,
    input logic rst_ni,
    input logic step_i,
    input logic [lnt_ifft_pkg::AgeW-1:0] age_i,
    input lnt_ifft_pkg::side_t in_side_i,
    input lnt_prach_pkg::cplx18_t [Lanes-1:0][lnt_prach_pkg::SamplesPerBeat-1:0] in_data_i,
    output lnt_ifft_pkg::side_t out_side_o,
    output lnt_prach_pkg::cplx18_t [Lanes-1:0][lnt_prach_pkg::SamplesPerBeat-1:0] out_data_o
);

  import lnt_prach_pkg::cplx18_t;
  import lnt_ifft_pkg::*;

  localparam int unsigned Samples = lnt_prach_pkg::SamplesPerBeat;
  localparam int unsigned Delay = 128 >> Stage;
  localparam int unsigned PhaseBit = 7 - Stage;
  localparam bit LongOnly = (Stage < 2);
  localparam int unsigned DataW = Lanes * Samples * $bits(diff_t);
  localparam int unsigned LineW = DataW + $bits(side_t);

  typedef cplx18_t [Lanes-1:0][Samples-1:0] beat_t;
  typedef diff_t [Lanes-1:0][Samples-1:0] wide_beat_t;

  side_t                   line_side;
  wide_beat_t              line_data;
  logic                    line_valid;
  logic                    second_half;
  wide_beat_t              write_data;
  wide_beat_t              bfly_data;
  side_t                   bfly_side;
  logic                    twiddle_apply;
  logic       [IndexW-1:0] offset;
  twiddle_t                twiddle       [Samples];

  side_t                   mul_side_q;
  wide_beat_t              mul_data_q;
  twiddle_t                mul_twiddle_q [Samples];
  side_t                   prod_side_q;
  products_t               prod_q        [  Lanes] [Samples];
  side_t                   out_side_q;
  beat_t                   out_data_q;

  // --------------------------------------------------------------------------
  // Delay line
  // --------------------------------------------------------------------------

  lnt_ifft_delay #(
      .Width(LineW),
      .Depth(Delay)
  ) u_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (step_i),
      .short_i(1'b0),
      .wdata_i({in_side_i, write_data}),
      .rdata_o({line_side, line_data})
  );

  // Slots not yet written since reset or a size change read as empty
  assign line_valid = line_side.valid && (32'(age_i) >= Delay);

  // --------------------------------------------------------------------------
  // Butterfly
  // --------------------------------------------------------------------------

  assign second_half = in_side_i.valid && in_side_i.index[PhaseBit] &&
      (!LongOnly || in_side_i.is_long);

  always_comb begin
    bfly_side       = line_side;
    bfly_side.valid = line_valid;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int pos = 0; pos < Samples; pos++) begin
        if (second_half) begin
          // Only raw inputs wait in the line in the first half, so 18 bits suffice
          write_data[lane][pos] = bfly_diff(narrow(line_data[lane][pos]), in_data_i[lane][pos]);
          bfly_data[lane][pos] =
              widen(bfly_sum(narrow(line_data[lane][pos]), in_data_i[lane][pos]));
        end else begin
          write_data[lane][pos] = widen(in_data_i[lane][pos]);
          bfly_data[lane][pos]  = line_data[lane][pos];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Twiddle lookup
  // --------------------------------------------------------------------------

  assign twiddle_apply = bfly_side.valid && bfly_side.index[PhaseBit] &&
      (!LongOnly || bfly_side.is_long);
  assign offset = bfly_side.index & IndexW'(Delay - 1);

  for (genvar pos = 0; pos < Samples; pos++) begin : gen_twiddle
    logic [8:0] table_index;
    logic signed [TwiddleW-1:0] table_cos;
    logic signed [TwiddleW-1:0] table_sin;

    assign table_index = 9'(((32'(offset) << 2) + pos) << Stage);

    lnt_ifft_twiddle u_table (
        .index_i(table_index),
        .cos_o  (table_cos),
        .sin_o  (table_sin)
    );

    always_comb begin
      if (!bfly_side.valid) begin
        twiddle[pos] = '0;
      end else if (twiddle_apply) begin
        twiddle[pos] = '{re: table_cos, im: table_sin};
      end else begin
        twiddle[pos] = TwiddleOne;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Twiddle product
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_side_q  <= '0;
      prod_side_q <= '0;
      out_side_q  <= '0;
    end else if (step_i) begin
      mul_side_q  <= bfly_side;
      prod_side_q <= mul_side_q;
      out_side_q  <= prod_side_q;
    end
  end

  // Operands are zero for empty slots
  always_ff @(posedge clk_i) begin
    if (step_i) begin
      mul_data_q    <= bfly_side.valid ? bfly_data : '0;
      mul_twiddle_q <= twiddle;
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int pos = 0; pos < Samples; pos++) begin
          prod_q[lane][pos].rr <= mul_data_q[lane][pos].re * mul_twiddle_q[pos].re;
          prod_q[lane][pos].ii <= mul_data_q[lane][pos].im * mul_twiddle_q[pos].im;
          prod_q[lane][pos].ri <= mul_data_q[lane][pos].re * mul_twiddle_q[pos].im;
          prod_q[lane][pos].ir <= mul_data_q[lane][pos].im * mul_twiddle_q[pos].re;
          out_data_q[lane][pos].re <= round_diff(prod_q[lane][pos].rr, prod_q[lane][pos].ii);
          out_data_q[lane][pos].im <= round_sum(prod_q[lane][pos].ri, prod_q[lane][pos].ir);
        end
      end
    end
  end

  assign out_side_o = out_side_q;
  assign out_data_o = out_data_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(StageRange_A, Stage < 8)
  `LNT_ASSERT(PartnerPresent_A, step_i && second_half |-> line_valid)
  `LNT_ASSERT(PartnerIndex_A,
              step_i && second_half |-> line_side.index == (in_side_i.index ^ IndexW'(Delay)))

endmodule
