// ============================================================================
// lnt_ifft_sdf.sv : radix-2^2 feedback butterfly stage
// ============================================================================

`include "lnt_assert.svh"

module lnt_ifft_sdf #(
    parameter int unsigned Lanes = 2,
    parameter int unsigned Stage = 0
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
  localparam int unsigned Delay = 128 >> Stage;
  localparam int unsigned PhaseBit = 7 - Stage;
  localparam bit LongOnly = (Stage < 2);
  localparam bit Twiddled = (Stage % 2 == 1);
  localparam int unsigned LineW = Lanes * Samples * $bits(cplx18_t) + $bits(side_t);

  typedef cplx18_t [Lanes-1:0][Samples-1:0] beat_t;

  logic  step_q;
  logic  active;
  logic  line_step;
  side_t line_side;
  beat_t line_data;
  logic  line_valid;
  logic  second_half;
  logic  turn;
  beat_t write_data;
  side_t bfly_side;
  beat_t bfly_data;
  side_t stage_side;
  beat_t stage_data;

  // --------------------------------------------------------------------------
  // Stage step
  // --------------------------------------------------------------------------

  // The stage steps one cycle after the input register of lnt_ifft, from a
  // flop of its own so that the step fans out inside the stage. It resets to
  // one so that the stage first takes the empty input register.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q <= 1'b1;
    end else begin
      step_q <= step_i;
    end
  end

  // --------------------------------------------------------------------------
  // Delay line
  // --------------------------------------------------------------------------

  // The first two stages only serve 1024 points. For 256 points their line
  // holds still and the stage is bypassed.
  assign active    = !LongOnly || long_i;
  assign line_step = step_q && active;

  lnt_ifft_delay #(
      .Width(LineW),
      .Depth(Delay)
  ) u_line (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .step_i (line_step),
      .short_i(1'b0),
      .wdata_i({in_side_i, write_data}),
      .rdata_o({line_side, line_data})
  );

  // Slots not yet written since reset or a size change read as empty
  assign line_valid  = active && line_side.valid && (32'(age_i) >= Delay);

  // --------------------------------------------------------------------------
  // Butterfly
  // --------------------------------------------------------------------------

  assign second_half = in_side_i.valid && in_side_i.index[PhaseBit];

  if (Twiddled) begin : gen_straight
    assign turn = 1'b0;
  end else begin : gen_turn
    // Upper half of each difference span
    assign turn = in_side_i.index[PhaseBit-1];
  end

  always_comb begin
    bfly_side       = line_side;
    bfly_side.valid = line_valid;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int pos = 0; pos < Samples; pos++) begin
        if (second_half) begin
          write_data[lane][pos] = turn ? bfly_diff_turned(line_data[lane][pos], in_data_i[lane][pos]
              ) : bfly_diff(line_data[lane][pos], in_data_i[lane][pos]);
          bfly_data[lane][pos] = bfly_sum(line_data[lane][pos], in_data_i[lane][pos]);
        end else begin
          write_data[lane][pos] = in_data_i[lane][pos];
          bfly_data[lane][pos]  = line_data[lane][pos];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage output
  // --------------------------------------------------------------------------

  if (Twiddled) begin : gen_twiddle

    localparam int unsigned OffsetW = (PhaseBit > 0) ? PhaseBit : 1;
    localparam int unsigned Multiples = 3;

    logic      [OffsetW-1:0]              offset;
    logic      [        1:0]              quarter;
    twiddle_t  [Samples-1:0]              twiddle;
    logic                                 issue;

    side_t                                mul_side_q;
    beat_t                                mul_data_q;
    twiddle_t  [Samples-1:0]              mul_twiddle_q;
    side_t                                prod_side_q;
    products_t [  Lanes-1:0][Samples-1:0] prod_q;
    side_t                                out_side_q;
    beat_t                                out_data_q;

    // ------------------------------------------------------------------------
    // Twiddle lookup
    // ------------------------------------------------------------------------

    if (PhaseBit > 0) begin : gen_offset
      assign offset = bfly_side.index[PhaseBit-1:0];
    end else begin : gen_no_offset
      assign offset = '0;
    end

    assign quarter = bfly_side.index[PhaseBit+1:PhaseBit];

    // One table per multiple and position, shared by the lanes
    for (genvar pos = 0; pos < Samples; pos++) begin : gen_position
      twiddle_t [Multiples-1:0] by_multiple;

      for (genvar multiple = 1; multiple <= Multiples; multiple++) begin : gen_multiple
        lnt_ifft_twiddle #(
            .Stage   (Stage),
            .Position(pos),
            .Multiple(multiple),
            .OffsetW (OffsetW)
        ) u_table (
            .offset_i (offset),
            .twiddle_o(by_multiple[multiple-1])
        );
      end

      // Quarters 0 to 3 of the block take the multiples 0, 2, 1 and 3
      always_comb begin
        unique case (quarter)
          2'd1:    twiddle[pos] = by_multiple[1];
          2'd2:    twiddle[pos] = by_multiple[0];
          2'd3:    twiddle[pos] = by_multiple[2];
          default: twiddle[pos] = TwiddleOne;
        endcase
      end
    end

    // ------------------------------------------------------------------------
    // Twiddle product
    // ------------------------------------------------------------------------

    // Operand registers load only for a valid beat, so the multipliers are
    // quiet between transforms
    assign issue = step_q && bfly_side.valid;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        mul_side_q  <= '0;
        prod_side_q <= '0;
        out_side_q  <= '0;
      end else if (step_q) begin
        mul_side_q  <= bfly_side;
        prod_side_q <= mul_side_q;
        out_side_q  <= prod_side_q;
      end
    end

    always_ff @(posedge clk_i) begin
      if (issue) begin
        mul_data_q    <= bfly_data;
        mul_twiddle_q <= twiddle;
      end
    end

    always_ff @(posedge clk_i) begin
      if (step_q && mul_side_q.valid) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          for (int pos = 0; pos < Samples; pos++) begin
            prod_q[lane][pos].rr <= mul_data_q[lane][pos].re * mul_twiddle_q[pos].re;
            prod_q[lane][pos].ii <= mul_data_q[lane][pos].im * mul_twiddle_q[pos].im;
            prod_q[lane][pos].ri <= mul_data_q[lane][pos].re * mul_twiddle_q[pos].im;
            prod_q[lane][pos].ir <= mul_data_q[lane][pos].im * mul_twiddle_q[pos].re;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (step_q && prod_side_q.valid) begin
        for (int lane = 0; lane < Lanes; lane++) begin
          for (int pos = 0; pos < Samples; pos++) begin
            out_data_q[lane][pos].re <= round_diff(prod_q[lane][pos].rr, prod_q[lane][pos].ii);
            out_data_q[lane][pos].im <= round_sum(prod_q[lane][pos].ri, prod_q[lane][pos].ir);
          end
        end
      end
    end

    assign stage_side = out_side_q;
    assign stage_data = out_data_q;

    `LNT_ASSERT(OperandsHeld_A, !issue |=> $stable(mul_data_q) && $stable(mul_twiddle_q))

  end else begin : gen_plain

    side_t out_side_q;
    beat_t out_data_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_side_q <= '0;
      end else if (step_q) begin
        out_side_q <= bfly_side;
      end
    end

    always_ff @(posedge clk_i) begin
      if (step_q && bfly_side.valid) begin
        out_data_q <= bfly_data;
      end
    end

    assign stage_side = out_side_q;
    assign stage_data = out_data_q;

  end

  assign out_side_o = active ? stage_side : in_side_i;
  assign out_data_o = active ? stage_data : in_data_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(StageRange_A, Stage < 8)
  `LNT_ASSERT(PartnerPresent_A, step_q && second_half |-> line_valid)
  `LNT_ASSERT(PartnerIndex_A,
              step_q && second_half |-> line_side.index == (in_side_i.index ^ IndexW'(Delay)))
  `LNT_ASSERT(BypassEmpty_A, !active |-> !stage_side.valid)

endmodule
