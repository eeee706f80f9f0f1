// ============================================================================
// lnt_det_thresh.sv : zone threshold test and detection records
// ============================================================================

`include "lnt_assert.svh"

module lnt_det_thresh
  import lnt_prach_pkg::*;
#(
    parameter  bit          Restricted = 1'b0,
    localparam int unsigned PowerW     = Restricted ? PdpW + 3 : PdpW
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  kill_i,
    input  logic                  root_valid_i,
    input  logic [ PdpW+BinW-1:0] noise_i,
    input  logic [    CountW-1:0] count_i,
    input  logic [ThresholdW-1:0] threshold_i,
    input  logic [           2:0] terms_i,
    input  logic [RootCountW-1:0] root_i,
    output logic                  ready_o,
    input  logic                  zone_valid_i,
    input  logic [RootCountW-1:0] zone_shift_i,
    input  logic [   PreambleW:0] zone_preamble_i,
    input  logic [    PowerW-1:0] zone_power_i,
    input  logic [   TimingW-1:0] zone_timing_i,
    input  logic [    GhostW-1:0] zone_ghost_i,
    output logic                  busy_o,
    output logic                  rec_valid_o,
    output logic [   RecordW-1:0] rec_o
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned NoiseW = PdpW + BinW;
  localparam int unsigned ScaledW = Restricted ? NoiseW + 3 : NoiseW;
  localparam int unsigned LeftW = PowerW + CountW;
  localparam int unsigned RightW = ScaledW + ThresholdW;
  localparam int unsigned LimitW = RightW - 8;
  localparam int unsigned SplitW = 30;
  localparam int unsigned MultLatency = 4;
  localparam int unsigned NormLatency = 2;
  localparam int unsigned CompareLatency = MultLatency + 1;
  localparam int unsigned PowerDelay = CompareLatency - NormLatency;

  typedef struct packed {
    logic [RootCountW-1:0] shift;
    logic [PreambleW:0]    preamble;
    logic [TimingW-1:0]    timing;
    logic [GhostW-1:0]     ghost;
  } zone_side_t;

  // Root constants
  logic [CountW-1:0] count_q;
  logic [RootCountW-1:0] root_q;
  logic scaled_valid;
  logic [ScaledW-1:0] scaled_noise;
  logic right_valid;
  // The low byte of T x S falls away against the factor 256 on the left
  /* verilator lint_off UNUSEDSIGNAL */
  logic [RightW-1:0] right_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [LimitW-1:0] limit_q;
  logic ready_q;
  logic noise_norm_valid;
  logic [PowerMantW-1:0] noise_mant;
  logic [PowerExpW-1:0] noise_exp;
  logic [PowerMantW-1:0] noise_mant_q;
  logic [PowerExpW-1:0] noise_exp_q;

  // Zone pipeline
  logic [CompareLatency-1:0] valid_q;
  zone_side_t side_q[CompareLatency];
  logic left_valid;
  logic [LeftW-1:0] left_product;
  logic power_norm_valid;
  logic [PowerMantW-1:0] power_mant;
  logic [PowerExpW-1:0] power_exp;
  logic [PowerMantW-1:0] power_mant_q[PowerDelay];
  logic [PowerExpW-1:0] power_exp_q[PowerDelay];
  logic over_q;
  logic greater_high_q;
  logic equal_high_q;
  logic greater_low_q;
  logic detect;
  logic [RecordW-1:0] rec_q;
  logic rec_valid_q;

  // --------------------------------------------------------------------------
  // Root constants
  // --------------------------------------------------------------------------

  // The restricted sets compare against T x S, formed as S + 2 S or S + 4 S
  // in a stage of its own
  if (Restricted) begin : gen_scaled
    logic scale_valid_q;
    logic [ScaledW-1:0] scaled_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        scale_valid_q <= 1'b0;
      end else begin
        scale_valid_q <= root_valid_i && !kill_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (root_valid_i) begin
        scaled_q <= ScaledW'(noise_i) + ((terms_i == 3'd5) ? (ScaledW'(noise_i) << 2) :
            (terms_i == 3'd3) ? (ScaledW'(noise_i) << 1) : '0);
      end
    end

    assign scaled_valid = scale_valid_q;
    assign scaled_noise = scaled_q;

    `LNT_ASSERT(TermCount_A, root_valid_i |-> terms_i == 3'd3 || terms_i == 3'd5)
  end else begin : gen_unscaled
    assign scaled_valid = root_valid_i;
    assign scaled_noise = noise_i;

    `LNT_ASSERT(TermCount_A, root_valid_i |-> terms_i == 3'd1)
  end

  lnt_det_mult #(
      .AWidth(ScaledW),
      .BWidth(ThresholdW)
  ) u_right (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (scaled_valid),
      .a_i      (scaled_noise),
      .b_i      (threshold_i),
      .valid_o  (right_valid),
      .product_o(right_product)
  );

  lnt_det_norm #(
      .ValueW(NoiseW)
  ) u_noise_norm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(root_valid_i),
      .value_i(noise_i),
      .valid_o(noise_norm_valid),
      .mant_o (noise_mant),
      .exp_o  (noise_exp)
  );

  always_ff @(posedge clk_i) begin
    if (root_valid_i) begin
      count_q <= count_i;
      root_q  <= root_i;
    end
    if (right_valid) begin
      limit_q <= right_product[RightW-1:8];
    end
    if (noise_norm_valid) begin
      noise_mant_q <= noise_mant;
      noise_exp_q  <= noise_exp;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else if (root_valid_i || kill_i) begin
      ready_q <= 1'b0;
    end else if (right_valid) begin
      ready_q <= 1'b1;
    end
  end

  assign ready_o = ready_q;

  // --------------------------------------------------------------------------
  // Peak power times noise count
  // --------------------------------------------------------------------------
  lnt_det_mult #(
      .AWidth(PowerW),
      .BWidth(CountW)
  ) u_left (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (zone_valid_i),
      .a_i      (zone_power_i),
      .b_i      (count_q),
      .valid_o  (left_valid),
      .product_o(left_product)
  );

  lnt_det_norm #(
      .ValueW(PowerW)
  ) u_power_norm (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(zone_valid_i),
      .value_i(zone_power_i),
      .valid_o(power_norm_valid),
      .mant_o (power_mant),
      .exp_o  (power_exp)
  );

  // --------------------------------------------------------------------------
  // Sideband delay
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    side_q[0] <= '{
        shift: zone_shift_i,
        preamble: zone_preamble_i,
        timing: zone_timing_i,
        ghost: zone_ghost_i
    };
    for (int s = 1; s < CompareLatency; s++) begin
      side_q[s] <= side_q[s-1];
    end
    power_mant_q[0] <= power_mant;
    power_exp_q[0]  <= power_exp;
    for (int s = 1; s < PowerDelay; s++) begin
      power_mant_q[s] <= power_mant_q[s-1];
      power_exp_q[s]  <= power_exp_q[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else if (kill_i) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[CompareLatency-2:0], zone_valid_i};
    end
  end

  // --------------------------------------------------------------------------
  // Comparison
  // --------------------------------------------------------------------------

  // P x n_out x 256 > T x S holds exactly when P x n_out > floor(T x S / 256)
  always_ff @(posedge clk_i) begin
    over_q         <= (limit_q[LimitW-1:LeftW] != '0);
    greater_high_q <= left_product[LeftW-1:SplitW] > limit_q[LeftW-1:SplitW];
    equal_high_q   <= left_product[LeftW-1:SplitW] == limit_q[LeftW-1:SplitW];
    greater_low_q  <= left_product[SplitW-1:0] > limit_q[SplitW-1:0];
  end

  assign detect = !over_q && (greater_high_q || (equal_high_q && greater_low_q));

  // --------------------------------------------------------------------------
  // Detection record
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    rec_q          <= '0;
    rec_q[3:0]     <= REC_DETECTION;
    rec_q[6:4]     <= side_q[CompareLatency-1].ghost;
    rec_q[15:8]    <= 8'(side_q[CompareLatency-1].preamble);
    rec_q[22:16]   <= root_q;
    rec_q[30:24]   <= side_q[CompareLatency-1].shift;
    rec_q[51:32]   <= side_q[CompareLatency-1].timing;
    rec_q[62:52]   <= count_q;
    rec_q[87:64]   <= power_mant_q[PowerDelay-1];
    rec_q[93:88]   <= power_exp_q[PowerDelay-1];
    rec_q[119:96]  <= noise_mant_q;
    rec_q[125:120] <= noise_exp_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= valid_q[CompareLatency-1] && detect && !kill_i;
    end
  end

  assign rec_valid_o = rec_valid_q;
  assign rec_o       = rec_q;
  assign busy_o      = (valid_q != '0) || rec_valid_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(LeftAligned_A, valid_q[MultLatency-1] |-> left_valid)
  `LNT_ASSERT(PowerAligned_A, valid_q[NormLatency-1] |-> power_norm_valid)
  `LNT_ASSERT(ZoneAfterRoot_A, zone_valid_i |-> ready_q)

endmodule
