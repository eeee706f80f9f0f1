// ============================================================================
// lnt_beam_lane.sv : beam MAC lane with block-floating accumulate
// ============================================================================

`include "lnt_assert.svh"

module lnt_beam_lane
  import lnt_prach_pkg::*;
#(
    // Width of a sum or difference of two parts
    parameter int unsigned OperandW = lnt_prach_pkg::InSampleW + 1
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    // row weights of the lane's two beams
    input  logic                                          weight_load_i,
    input  logic      [       WeightW-1:0]                weight_low_i,
    input  logic      [       WeightW-1:0]                weight_high_i,
    // multiply in the next cycle, with the upper beam's weight if high
    input  logic                                          issue_i,
    input  logic                                          issue_high_i,
    input  logic      [SamplesPerBeat-1:0][InSampleW-1:0] sample_re_i,
    input  logic      [SamplesPerBeat-1:0][ OperandW-1:0] sample_sum_i,
    input  logic      [SamplesPerBeat-1:0][ OperandW-1:0] sample_diff_i,
    // sum stage
    input  logic                                          read_i,
    input  iq15_t     [SamplesPerBeat-1:0]                stored_i,
    input  wexp_t                                         stored_exp_i,
    // align stage, one cycle ahead
    input  logic                                          first_i,
    input  logic      [        InExpW-1:0]                exponent_i,
    // add stage
    input  logic      [SamplesPerBeat-1:0]                fit_i,
    // fitted word, one cycle after the fit stage
    output logic                                          valid_o,
    output buf_word_t                                     word_o
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned Parts = 2 * SamplesPerBeat;
  localparam int unsigned ProductW = InSampleW + OperandW;
  // The complex parts are exact in this width, whatever the wrap of the terms
  localparam int unsigned SumW = ProductW;
  localparam int unsigned ProductShift = InSampleW - 1;
  // A rounded product lies in [-65535, 65536] and a sum in [-81919, 81919]
  localparam int unsigned PartW = SumW - ProductShift;
  localparam int unsigned ShiftW = WordExpW + 1;
  localparam int unsigned FitSteps = PartW - MantW;
  localparam int unsigned StepW = $clog2(FitSteps + 1);
  localparam logic signed [PartW-1:0] MantMax = PartW'(2 ** (MantW - 1) - 1);
  localparam logic signed [PartW-1:0] MantMin = -PartW'(2 ** (MantW - 1));
  localparam logic signed [SumW-1:0] ProductHalf = SumW'(2 ** (ProductShift - 1));
  localparam int unsigned ExpMax = 24;

  typedef logic signed [PartW-1:0] part_t;

  // Carry that rounds fl(value, n) half to even, the carry out of the low n
  // bits of value + 2^(n-1) - 1 + value[n]
  function automatic logic even_carry(part_t value, logic [ShiftW-1:0] n);
    logic signed [PartW:0] doubled;
    logic        [    1:0] lsb_half;
    logic                  sticky;
    doubled  = {value, 1'b0};
    lsb_half = 2'(doubled >>> n);
    sticky   = |(doubled & ~({(PartW + 1) {1'b1}} << n));
    return lsb_half[0] & (lsb_half[1] | sticky);
  endfunction

  // Valid per stage
  logic mul_valid_q;
  logic sum_valid_q;
  logic align_valid_q;
  logic add_valid_q;
  logic fit_valid_q;
  logic word_valid_q;

  // Operands and products
  iq16_t weight_low_q;
  iq16_t weight_high_q;
  iq16_t weight_op_q;
  logic signed [OperandW-1:0] weight_sum_q;
  logic [SamplesPerBeat-1:0][InSampleW-1:0] sample_re_q;
  logic [SamplesPerBeat-1:0][OperandW-1:0] sample_sum_q;
  logic [SamplesPerBeat-1:0][OperandW-1:0] sample_diff_q;
  logic signed [ProductW-1:0] term_sum_q[SamplesPerBeat];
  logic signed [ProductW-1:0] term_re_q[SamplesPerBeat];
  logic signed [ProductW-1:0] term_im_q[SamplesPerBeat];

  // Sum stage
  logic [Parts-1:0] product_tie;
  part_t product_d[Parts];
  part_t product_q[Parts];
  iq15_t [SamplesPerBeat-1:0] stored_q;
  wexp_t stored_exp_q;

  // Align stage
  logic first_q;
  logic [InExpW-1:0] exponent_q;
  wexp_t base_exp;
  logic signed [ShiftW-1:0] gap;
  logic stored_top;
  logic [ShiftW-1:0] distance;
  part_t kept_d[Parts];
  part_t kept_q[Parts];
  part_t shifted_d[Parts];
  part_t shifted_q[Parts];
  logic [Parts-1:0] round_up_d;
  logic [Parts-1:0] round_up_q;
  wexp_t align_exp_d;
  wexp_t align_exp_q;

  // Add stage
  part_t total_d[Parts];
  part_t total_q[Parts];
  logic [FitSteps-1:0] wide;
  logic [StepW-1:0] step_d;
  logic [StepW-1:0] step_q;
  wexp_t total_exp_q;

  // Fit stage
  buf_word_t word_d;
  buf_word_t word_q;
  logic [Parts-1:0] clipped;

  // --------------------------------------------------------------------------
  // Stage valids
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q   <= 1'b0;
      sum_valid_q   <= 1'b0;
      align_valid_q <= 1'b0;
      add_valid_q   <= 1'b0;
      fit_valid_q   <= 1'b0;
      word_valid_q  <= 1'b0;
    end else begin
      mul_valid_q   <= issue_i;
      sum_valid_q   <= mul_valid_q;
      align_valid_q <= sum_valid_q;
      add_valid_q   <= align_valid_q;
      fit_valid_q   <= add_valid_q;
      word_valid_q  <= fit_valid_q;
    end
  end

  // --------------------------------------------------------------------------
  // Weights and multiply
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (weight_load_i) begin
      weight_low_q  <= weight_low_i;
      weight_high_q <= weight_high_i;
    end
  end

  // Operands are zero in every cycle without a multiply. The upper beams
  // keep the samples that the lower beams took in the cycle before.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_op_q   <= '0;
      weight_sum_q  <= '0;
      sample_re_q   <= '0;
      sample_sum_q  <= '0;
      sample_diff_q <= '0;
    end else if (issue_i && issue_high_i) begin
      weight_op_q  <= weight_high_q;
      weight_sum_q <= OperandW'(weight_high_q.i) + OperandW'(weight_high_q.q);
    end else if (issue_i) begin
      weight_op_q   <= weight_low_q;
      weight_sum_q  <= OperandW'(weight_low_q.i) + OperandW'(weight_low_q.q);
      sample_re_q   <= sample_re_i;
      sample_sum_q  <= sample_sum_i;
      sample_diff_q <= sample_diff_i;
    end else begin
      weight_op_q   <= '0;
      weight_sum_q  <= '0;
      sample_re_q   <= '0;
      sample_sum_q  <= '0;
      sample_diff_q <= '0;
    end
  end

  // Three products per complex sample:
  //   x_r (w_r + w_i) - w_i (x_r + x_i) = w_r x_r - w_i x_i
  //   x_r (w_r + w_i) + w_r (x_i - x_r) = w_r x_i + w_i x_r
  always_ff @(posedge clk_i) begin
    for (int j = 0; j < SamplesPerBeat; j++) begin
      term_sum_q[j] <= $signed(sample_re_q[j]) * weight_sum_q;
      term_re_q[j]  <= weight_op_q.q * $signed(sample_sum_q[j]);
      term_im_q[j]  <= weight_op_q.i * $signed(sample_diff_q[j]);
    end
  end

  // --------------------------------------------------------------------------
  // Sum stage
  // --------------------------------------------------------------------------

  // Complex products rounded at 15 bits, half to even. The half goes into
  // the sum of the terms and an exact half then clears the LSB, which equals
  // the carry-in of bit 15 but keeps the sum off a second adder.
  always_comb begin
    for (int j = 0; j < SamplesPerBeat; j++) begin
      logic signed [SumW-1:0] sum_re;
      logic signed [SumW-1:0] sum_im;
      sum_re = term_sum_q[j] - term_re_q[j] + ProductHalf;
      sum_im = term_sum_q[j] + term_im_q[j] + ProductHalf;
      product_tie[2*j] = (sum_re[ProductShift-1:0] == '0);
      product_tie[2*j+1] = (sum_im[ProductShift-1:0] == '0);
      product_d[2*j] = part_t'(sum_re >>> ProductShift) & ~part_t'(product_tie[2*j]);
      product_d[2*j+1] = part_t'(sum_im >>> ProductShift) & ~part_t'(product_tie[2*j+1]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
    end else begin
      first_q <= first_i;
    end
  end

  always_ff @(posedge clk_i) begin
    product_q  <= product_d;
    exponent_q <= exponent_i;
    if (read_i) begin
      stored_q     <= stored_i;
      stored_exp_q <= stored_exp_i;
    end
  end

  // --------------------------------------------------------------------------
  // Align stage
  // --------------------------------------------------------------------------

  // Only the side with the smaller exponent is rounded, so each part needs
  // one shifter and its half-to-even carry goes into the add. A first row
  // takes the stored side as zero at exponent zero.
  always_comb begin
    base_exp = first_q ? '0 : stored_exp_q;
    gap = ShiftW'(base_exp) - ShiftW'(exponent_q);
    stored_top = (gap >= 0);
    distance = stored_top ? gap : -gap;
    align_exp_d = stored_top ? base_exp : WordExpW'(exponent_q);
    for (int k = 0; k < Parts; k++) begin
      part_t stored_part;
      part_t source;
      if (first_q) begin
        stored_part = '0;
      end else if (k % 2 == 0) begin
        stored_part = part_t'(stored_q[k/2].i);
      end else begin
        stored_part = part_t'(stored_q[k/2].q);
      end
      source = stored_top ? product_q[k] : stored_part;
      kept_d[k] = stored_top ? stored_part : product_q[k];
      shifted_d[k] = source >>> distance;
      round_up_d[k] = even_carry(source, distance);
    end
  end

  always_ff @(posedge clk_i) begin
    kept_q      <= kept_d;
    shifted_q   <= shifted_d;
    round_up_q  <= round_up_d;
    align_exp_q <= align_exp_d;
  end

  // --------------------------------------------------------------------------
  // Add stage
  // --------------------------------------------------------------------------

  // Each fit part asks for the steps that bring it to 15 bits, and the word
  // takes the largest
  always_comb begin
    wide = '0;
    for (int k = 0; k < Parts; k++) begin
      total_d[k] = kept_q[k] + shifted_q[k] + part_t'(round_up_q[k]);
      for (int s = 0; s < FitSteps; s++) begin
        part_t top;
        top = total_d[k] >>> (MantW - 1 + s);
        if (fit_i[k/2] && (top != '0) && (top != '1)) begin
          wide[s] = 1'b1;
        end
      end
    end
    step_d = '0;
    for (int s = 0; s < FitSteps; s++) begin
      if (wide[s]) begin
        step_d = StepW'(s + 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    total_q     <= total_d;
    step_q      <= step_d;
    total_exp_q <= align_exp_q;
  end

  // --------------------------------------------------------------------------
  // Fit stage
  // --------------------------------------------------------------------------
  always_comb begin
    word_d.pad      = '0;
    word_d.exponent = total_exp_q + WordExpW'(step_q);
    for (int k = 0; k < Parts; k++) begin
      part_t                   rounded;
      logic signed [MantW-1:0] stored;
      rounded = (total_q[k] >>> step_q) + part_t'(even_carry(total_q[k], ShiftW'(step_q)));
      clipped[k] = 1'b1;
      if (rounded > MantMax) begin
        stored = MantW'(MantMax);
      end else if (rounded < MantMin) begin
        stored = MantW'(MantMin);
      end else begin
        stored = rounded[MantW-1:0];
        clipped[k] = 1'b0;
      end
      if (k % 2 == 0) begin
        word_d.sample[k/2].i = stored;
      end else begin
        word_d.sample[k/2].q = stored;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    word_q <= word_d;
  end

  assign valid_o = word_valid_q;
  assign word_o  = word_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT_INIT(FitStepsFit_A, FitSteps == 3)
  `LNT_ASSERT_INIT(OperandWidth_A, OperandW == InSampleW + 1)
  `LNT_ASSERT_KNOWN(IssueKnown_A, {issue_i, read_i, weight_load_i})
  `LNT_ASSERT(
      OperandZeroWhenIdle_A,
      !mul_valid_q |-> {weight_op_q, weight_sum_q, sample_re_q, sample_sum_q, sample_diff_q} == '0)
  `LNT_ASSERT(UpperAfterLower_A, issue_i && issue_high_i |-> mul_valid_q)
  `LNT_ASSERT(ReadInSumStage_A, read_i |-> sum_valid_q)
  `LNT_ASSERT(WeightsHeldInMultiply_A, issue_i |-> !weight_load_i)
  `LNT_ASSERT(ExponentBound_A, word_valid_q |-> word_q.exponent <= WordExpW'(ExpMax))
  `LNT_COVER(ExponentRiseByBeat_C,
             align_valid_q && !first_q && (stored_exp_q < WordExpW'(exponent_q)))
  `LNT_COVER(ExponentRiseByFit_C, fit_valid_q && (step_q != '0))
  `LNT_COVER(WordSaturated_C, fit_valid_q && (|clipped))

endmodule
