// ============================================================================
// lnt_ifft.sv : pipelined inverse FFT
// ============================================================================

`include "lnt_assert.svh"

module lnt_ifft #(
    parameter int unsigned Lanes = 2
) (
    input logic clk_i,
    input logic rst_ni,
    output logic busy_o,
    input logic in_valid_i,
    output logic in_ready_o,
    input lnt_prach_pkg::cplx18_t in_data_i[Lanes][lnt_prach_pkg::SamplesPerBeat],
    input lnt_prach_pkg::xf_meta_t in_meta_i,
    input logic in_long_i,
    input logic in_first_i,
    input logic in_last_i,
    output logic out_valid_o,
    input logic out_ready_i,
    output lnt_prach_pkg::cplx18_t out_data_o[Lanes][lnt_prach_pkg::SamplesPerBeat],
    output logic [lnt_prach_pkg::PdpWordW-1:0] out_word_o,
    output lnt_prach_pkg::xf_meta_t out_meta_o,
    output logic out_first_o,
    output logic out_last_o
);

  import lnt_prach_pkg::*;
  import lnt_ifft_pkg::side_t;
  import lnt_ifft_pkg::IndexW;
  import lnt_ifft_pkg::AgeW;

  localparam int unsigned Samples = SamplesPerBeat;
  localparam int unsigned SdfStages = 8;
  localparam int unsigned OccupancyW = 11;
  localparam int unsigned MetaDepth = 8;
  localparam int unsigned OutDepth = 3;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam logic [IndexW-1:0] LastShort = IndexW'(NfftShort / Samples - 1);
  localparam logic [IndexW-1:0] LastLong = IndexW'(NfftLong / Samples - 1);
  localparam logic [AgeW-1:0] AgeMax = '1;

  typedef cplx18_t [Lanes-1:0][Samples-1:0] beat_t;

  typedef struct packed {
    beat_t               data;
    logic [PdpWordW-1:0] word;
    logic                first;
    logic                last;
  } out_beat_t;

  // Pipeline control
  logic                       step;
  logic                       stage_step_q;
  logic                       push;
  logic                       room;
  logic      [ OutCountW-1:0] out_count;
  logic                       out_fifo_ready;
  logic                       accept;
  logic                       pad;
  logic                       enter;
  logic                       enter_last;
  logic                       entry_long;
  logic                       size_change;
  logic                       size_block;
  logic                       meta_ready;
  logic                       meta_valid;
  logic                       out_pop;
  logic                       open_q;
  logic                       fill_q;
  logic                       long_q;
  logic      [    IndexW-1:0] index_q;
  logic      [OccupancyW-1:0] count_q;
  logic      [      AgeW-1:0] age_q;

  // Datapath
  beat_t                      in_beat;
  side_t                      in_side_q;
  beat_t                      in_data_q;
  side_t                      sdf_side       [SdfStages+1];
  beat_t                      sdf_data       [SdfStages+1];
  side_t                      tail_side;
  beat_t                      tail_data;
  side_t                      swap_side;
  beat_t                      swap_data;
  side_t                      last_side;
  beat_t                      last_data;
  logic      [  PdpWordW-1:0] word;
  out_beat_t                  push_beat;
  out_beat_t                  pop_beat;

  // --------------------------------------------------------------------------
  // Input and stepping
  // --------------------------------------------------------------------------

  // The pipeline steps while the output buffer has room, except inside a
  // transform whose next beat is missing, so the beats of a transform stay
  // contiguous in steps. A first beat inside an open transform ends it, and
  // the rest is padded with zeros before that beat is taken.
  // The output swaps have size-dependent delays, so a transform of the other
  // size waits until the pipeline is empty
  assign size_change = in_long_i != long_q;
  assign size_block = size_change && (count_q != '0);
  assign in_ready_o = room && !fill_q && (open_q ? !in_first_i : (!size_block && meta_ready));
  assign accept = in_valid_i && in_ready_o;
  assign pad = room && open_q && (fill_q || (in_valid_i && in_first_i));
  assign enter = accept || pad;
  assign step = room && (!open_q || enter);

  // Stages step one cycle after the input register, from a flop, because
  // step reaches every stage register and depends on the sequencer. Each
  // butterfly stage keeps that flop itself. Room counts the push already in
  // flight, hence the third output entry. The flop resets to one so that the
  // stages first take the empty input register, which keeps age_q equal to
  // their own step count.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_step_q <= 1'b1;
    end else begin
      stage_step_q <= step;
    end
  end

  assign push = stage_step_q && last_side.valid;
  assign room = (out_count + OutCountW'(push)) < OutCountW'(OutDepth);
  assign entry_long = open_q ? long_q : in_long_i;
  assign enter_last = entry_long ? (index_q == LastLong) : (index_q == LastShort);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q  <= 1'b0;
      fill_q  <= 1'b0;
      long_q  <= 1'b0;
      index_q <= '0;
      age_q   <= '0;
    end else begin
      if (enter) begin
        open_q  <= !enter_last;
        fill_q  <= pad && !enter_last;
        index_q <= enter_last ? '0 : index_q + IndexW'(1);
      end
      if (accept && !open_q) begin
        long_q <= in_long_i;
      end
      if (accept && !open_q && size_change) begin
        age_q <= '0;
      end else if (step && age_q != AgeMax) begin
        age_q <= age_q + AgeW'(1);
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int pos = 0; pos < Samples; pos++) begin
        in_beat[lane][pos] = accept ? in_data_i[lane][pos] : '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_side_q <= '0;
    end else if (step) begin
      in_side_q.valid   <= enter;
      in_side_q.is_long <= entry_long;
      in_side_q.index   <= index_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step) begin
      in_data_q <= in_beat;
    end
  end

  // --------------------------------------------------------------------------
  // Butterfly stages
  // --------------------------------------------------------------------------

  assign sdf_side[0] = in_side_q;
  assign sdf_data[0] = in_data_q;

  // Even stages turn by +j and odd stages multiply by the twiddles of their
  // pair. Stages 0 and 1 are bypassed for 256 points.
  for (genvar stage = 0; stage < SdfStages; stage++) begin : gen_sdf
    lnt_ifft_sdf #(
        .Lanes(Lanes),
        .Stage(stage)
    ) u_sdf (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .step_i    (step),
        .long_i    (long_q),
        .age_i     (age_q),
        .in_side_i (sdf_side[stage]),
        .in_data_i (sdf_data[stage]),
        .out_side_o(sdf_side[stage+1]),
        .out_data_o(sdf_data[stage+1])
    );
  end

  lnt_ifft_tail #(
      .Lanes(Lanes)
  ) u_tail (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .step_i    (stage_step_q),
      .in_side_i (sdf_side[SdfStages]),
      .in_data_i (sdf_data[SdfStages]),
      .out_side_o(tail_side),
      .out_data_o(tail_data)
  );

  // --------------------------------------------------------------------------
  // Output order
  // --------------------------------------------------------------------------

  // Lane bit 0 takes the top index bit and lane bit 1 the next, so that every
  // beat holds four consecutive bins
  lnt_ifft_swap #(
      .Lanes     (Lanes),
      .LaneBit   (0),
      .LongBit   (7),
      .ShortBit  (5),
      .LongDelay (128),
      .ShortDelay(32)
  ) u_swap_top (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .step_i    (stage_step_q),
      .long_i    (long_q),
      .age_i     (age_q),
      .in_side_i (tail_side),
      .in_data_i (tail_data),
      .out_side_o(swap_side),
      .out_data_o(swap_data)
  );

  lnt_ifft_swap #(
      .Lanes     (Lanes),
      .LaneBit   (1),
      .LongBit   (6),
      .ShortBit  (4),
      .LongDelay (64),
      .ShortDelay(16)
  ) u_swap_next (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .step_i    (stage_step_q),
      .long_i    (long_q),
      .age_i     (age_q),
      .in_side_i (swap_side),
      .in_data_i (swap_data),
      .out_side_o(last_side),
      .out_data_o(last_data)
  );

  // Word address is the index with the two moved bits on top of the reversed rest
  always_comb begin
    word = '0;
    if (last_side.is_long) begin
      word[7] = last_side.index[7];
      word[6] = last_side.index[6];
      for (int bit_index = 0; bit_index < 6; bit_index++) begin
        word[bit_index] = last_side.index[5-bit_index];
      end
    end else begin
      word[5] = last_side.index[5];
      word[4] = last_side.index[4];
      for (int bit_index = 0; bit_index < 4; bit_index++) begin
        word[bit_index] = last_side.index[3-bit_index];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output buffer
  // --------------------------------------------------------------------------

  assign push_beat.data = last_data;
  assign push_beat.word = word;
  assign push_beat.first = (last_side.index == '0);
  assign push_beat.last  = last_side.is_long ? (last_side.index == LastLong) :
      (last_side.index == LastShort);

  lnt_fifo #(
      .Width($bits(out_beat_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (push),
      .in_ready_o (out_fifo_ready),
      .in_data_i  (push_beat),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (pop_beat),
      .count_o    (out_count)
  );

  lnt_fifo #(
      .Width($bits(xf_meta_t)),
      .Depth(MetaDepth)
  ) u_meta_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (accept && !open_q),
      .in_ready_o (meta_ready),
      .in_data_i  (in_meta_i),
      .out_valid_o(meta_valid),
      .out_ready_i(out_pop && pop_beat.last),
      .out_data_o (out_meta_o),
      .count_o    ()
  );

  assign out_pop     = out_valid_o && out_ready_i;
  assign out_word_o  = pop_beat.word;
  assign out_first_o = pop_beat.first;
  assign out_last_o  = pop_beat.last;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int pos = 0; pos < Samples; pos++) begin
        out_data_o[lane][pos] = pop_beat.data[lane][pos];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Occupancy
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (enter && !out_pop) begin
      count_q <= count_q + OccupancyW'(1);
    end else if (out_pop && !enter) begin
      count_q <= count_q - OccupancyW'(1);
    end
  end

  assign busy_o = open_q || (count_q != '0);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(LanesRange_A, Lanes == 1 || Lanes == 2)
  `LNT_ASSERT_KNOWN(InputControlKnown_A, {in_valid_i, out_ready_i})
  `LNT_ASSERT(FirstMarksStart_A, accept |-> in_first_i == !open_q)
  `LNT_ASSERT(LastMarksEnd_A, accept |-> in_last_i == enter_last)
  `LNT_ASSERT(LongConstant_A, accept && open_q |-> in_long_i == long_q)
  `LNT_ASSERT(OutputStable_A, out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_word_o)
                              && $stable(out_meta_o) && $stable(out_first_o) && $stable(out_last_o))
  `LNT_ASSERT(MetaPresent_A, out_valid_o |-> meta_valid)
  `LNT_ASSERT(CountNoWrap_A, count_q != '1)
  `LNT_ASSERT(PushHasRoom_A, push |-> out_fifo_ready)
  `LNT_COVER(TransformPadded_C, pad && !fill_q)
  `LNT_COVER(InputGap_C, room && open_q && !in_valid_i)
  `LNT_COVER(SizeChangeWait_C, in_valid_i && !open_q && size_block)

endmodule
