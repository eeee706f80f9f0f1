// ============================================================================
// lnt_det_noise.sv : peak map and noise floor pass of a scan
// ============================================================================

`include "lnt_assert.svh"

module lnt_det_noise
  import lnt_prach_pkg::*;
#(
    localparam int unsigned BankWordW = SamplesPerBeat * PdpW
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 kill_i,
    input  logic                 map_clear_i,
    input  logic                 mark_i,
    input  logic [     BinW-1:0] mark_bin_i,
    input  logic                 clear_i,
    input  logic                 issue_i,
    input  logic                 fold_i,
    input  logic [  WindowW-1:0] window_i,
    input  logic [ PdpWordW-1:0] word_mask_i,
    output logic                 last_o,
    output logic                 busy_o,
    output logic [ PdpWordW-1:0] ram_raddr_o,
    input  logic [BankWordW-1:0] ram_rdata_i,
    output logic [PdpW+BinW-1:0] noise_o,
    output logic [   CountW-1:0] count_o
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned Bins = NfftLong;
  localparam int unsigned StepW = BinW + 1;
  localparam int unsigned CoverW = WindowW + 1;
  localparam int unsigned NoiseW = PdpW + BinW;
  localparam int unsigned NoiseLowW = NoiseW / 2;
  localparam int unsigned NoiseHighW = NoiseW - NoiseLowW;

  // Peak map
  logic [Bins-1:0] peak_map_q;

  // Issue
  logic signed [StepW-1:0] word_q;
  logic [PdpWordW-1:0] nibble_index;
  logic [PdpWordW-1:0] nibble_next;
  logic noise_read_valid_q;
  logic noise_read_sum_q;
  logic [2*SamplesPerBeat-1:0] noise_read_map_q;

  // Window mask
  logic [SamplesPerBeat-1:0] ahead;
  logic [CoverW-1:0] cover_q;
  logic [CoverW-1:0] cover_d;
  logic [SamplesPerBeat-1:0] covered;
  logic [PdpW-1:0] outside[SamplesPerBeat];
  logic [2:0] outside_count;

  // Sum
  logic noise_mask_valid_q;
  logic [PdpW-1:0] noise_mask_q[SamplesPerBeat];
  logic noise_pair_valid_q;
  logic [PdpW:0] noise_pair_q[2];
  logic noise_word_valid_q;
  logic [PdpW+1:0] noise_word_q;
  logic [NoiseLowW:0] noise_low_sum;
  logic [NoiseLowW-1:0] noise_low_q;
  logic [NoiseHighW-1:0] noise_high_q;
  logic noise_carry_q;
  logic [CountW-1:0] count_q;

  // --------------------------------------------------------------------------
  // Peak map
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      peak_map_q <= '0;
    end else if (map_clear_i) begin
      peak_map_q <= '0;
    end else if (mark_i) begin
      peak_map_q[mark_bin_i] <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Noise pass issue
  // --------------------------------------------------------------------------

  // A bin is inside the window set when a peak lies within WINDOW bins. The
  // peak map is read WINDOW bins ahead and a counter holds the window open,
  // starting far enough before bin 0 to catch windows that wrap.
  assign nibble_index = (PdpWordW'(word_q) + PdpWordW'(window_i >> 2)) & word_mask_i;
  assign nibble_next = (nibble_index + PdpWordW'(1)) & word_mask_i;
  assign last_o = (word_q == StepW'(word_mask_i));
  assign ram_raddr_o = PdpWordW'(word_q) & word_mask_i;

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      word_q <= -StepW'((2 * window_i + 3) >> 2);
    end else if (issue_i) begin
      word_q <= word_q + StepW'(1);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      noise_read_valid_q <= 1'b0;
      noise_mask_valid_q <= 1'b0;
      noise_pair_valid_q <= 1'b0;
      noise_word_valid_q <= 1'b0;
    end else if (kill_i) begin
      noise_read_valid_q <= 1'b0;
      noise_mask_valid_q <= 1'b0;
      noise_pair_valid_q <= 1'b0;
      noise_word_valid_q <= 1'b0;
    end else begin
      noise_read_valid_q <= issue_i;
      noise_mask_valid_q <= noise_read_valid_q && noise_read_sum_q;
      noise_pair_valid_q <= noise_mask_valid_q;
      noise_word_valid_q <= noise_pair_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    noise_read_sum_q <= !word_q[StepW-1];
    noise_read_map_q <= {
      peak_map_q[nibble_next*SamplesPerBeat+:SamplesPerBeat],
      peak_map_q[nibble_index*SamplesPerBeat+:SamplesPerBeat]
    };
  end

  assign busy_o = noise_read_valid_q || noise_mask_valid_q || noise_pair_valid_q ||
      noise_word_valid_q;

  // --------------------------------------------------------------------------
  // Window mask
  // --------------------------------------------------------------------------
  assign ahead = SamplesPerBeat'(noise_read_map_q >> window_i[1:0]);

  always_comb begin
    logic [CoverW-1:0] open;
    open = cover_q;
    outside_count = '0;
    for (int p = 0; p < SamplesPerBeat; p++) begin
      covered[p] = ahead[p] || (open != '0);
      if (ahead[p]) begin
        open = CoverW'(2 * window_i);
      end else if (open != '0) begin
        open = open - CoverW'(1);
      end
      outside[p] = covered[p] ? '0 : ram_rdata_i[p*PdpW+:PdpW];
      outside_count = outside_count + 3'(!covered[p]);
    end
    cover_d = open;
  end

  always_ff @(posedge clk_i) begin
    if (clear_i) begin
      cover_q <= '0;
    end else if (noise_read_valid_q) begin
      cover_q <= cover_d;
    end
    noise_mask_q <= outside;
  end

  // --------------------------------------------------------------------------
  // Noise sum
  // --------------------------------------------------------------------------

  // The sum keeps its carry between halves in a flop, folded in at the end
  assign noise_low_sum = {1'b0, noise_low_q} + (NoiseLowW + 1)'(noise_word_q[NoiseLowW-1:0]);

  always_ff @(posedge clk_i) begin
    noise_pair_q[0] <= (PdpW + 1)'(noise_mask_q[0]) + (PdpW + 1)'(noise_mask_q[1]);
    noise_pair_q[1] <= (PdpW + 1)'(noise_mask_q[2]) + (PdpW + 1)'(noise_mask_q[3]);
    noise_word_q    <= (PdpW + 2)'(noise_pair_q[0]) + (PdpW + 2)'(noise_pair_q[1]);
    if (clear_i) begin
      noise_low_q   <= '0;
      noise_high_q  <= '0;
      noise_carry_q <= 1'b0;
      count_q       <= '0;
    end else begin
      if (noise_word_valid_q) begin
        noise_low_q <= noise_low_sum[NoiseLowW-1:0];
        noise_high_q  <= noise_high_q + NoiseHighW'(noise_word_q[PdpW+1:NoiseLowW]) +
            NoiseHighW'(noise_carry_q);
        noise_carry_q <= noise_low_sum[NoiseLowW];
      end else if (fold_i && !noise_pair_valid_q) begin
        noise_high_q  <= noise_high_q + NoiseHighW'(noise_carry_q);
        noise_carry_q <= 1'b0;
      end
      if (noise_read_valid_q && noise_read_sum_q) begin
        count_q <= count_q + CountW'(outside_count);
      end
    end
  end

  assign noise_o = {noise_high_q, noise_low_q};
  assign count_o = count_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(IssueAfterClear_A, issue_i |-> !clear_i)
  `LNT_ASSERT(NoMarkInPass_A, issue_i |-> !mark_i)
  `LNT_ASSERT(FoldAfterIssue_A, fold_i |-> !issue_i)
  `LNT_COVER(WindowWraps_C, noise_read_valid_q && !noise_read_sum_q && covered != '0)

endmodule
