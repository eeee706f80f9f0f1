// ============================================================================
// lnt_det_acc.sv : power delay profile accumulator
// ============================================================================

`include "lnt_assert.svh"

module lnt_det_acc
  import lnt_prach_pkg::*;
#(
    parameter  int unsigned Lanes     = 2,
    localparam int unsigned ShiftW    = 6,
    localparam int unsigned BankWordW = SamplesPerBeat * PdpW
) (
    input logic clk_i,
    input logic rst_ni,
    input logic beat_valid_i,
    input cplx18_t beat_data_i[Lanes][SamplesPerBeat],
    input logic beat_lane1_i,
    input logic [ShiftW-1:0] beat_shift_i[Lanes],
    input logic [PdpWordW-1:0] beat_word_i,
    input logic beat_bank_i,
    input logic beat_first_i,
    output logic ram_re_o,
    output logic ram_rbank_o,
    output logic [PdpWordW-1:0] ram_raddr_o,
    input logic [BankWordW-1:0] ram_rdata_i[2],
    output logic ram_we_o,
    output logic ram_wbank_o,
    output logic [PdpWordW-1:0] ram_waddr_o,
    output logic [BankWordW-1:0] ram_wdata_o,
    output logic [1:0] inflight_o
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned Bins = SamplesPerBeat;
  localparam int unsigned MagW = XfW;
  localparam int unsigned HalfW = MagW / 2;
  localparam int unsigned SquareW = 2 * MagW;
  localparam int unsigned TermW = SquareW + 1;
  localparam int unsigned LowW = PdpW / 2;
  localparam int unsigned HighW = PdpW - LowW;
  localparam int unsigned TermHighW = TermW - LowW;
  localparam int unsigned FrontStages = 6;

  typedef struct packed {
    logic [PdpWordW-1:0] word;
    logic                bank;
    logic                first;
    logic                lane1;
  } side_t;

  typedef struct packed {
    logic [HighW-1:0] high;
    logic [LowW-1:0]  low;
  } bin_t;

  typedef struct packed {
    logic                valid;
    logic [PdpWordW-1:0] word;
    logic                bank;
  } tap_t;

  // Squares and scaling
  logic [FrontStages-1:0] valid_q;
  logic [Lanes-1:0] operand_load;
  side_t side_q[FrontStages];
  logic [ShiftW-1:0] shift_q[4][Lanes];
  logic [Lanes-1:0][Bins-1:0][MagW-1:0] abs_re_q;
  logic [Lanes-1:0][Bins-1:0][MagW-1:0] abs_im_q;
  logic [SquareW/2-1:0] re_hh_q[Lanes][Bins];
  logic [SquareW/2-1:0] re_hl_q[Lanes][Bins];
  logic [SquareW/2-1:0] re_ll_q[Lanes][Bins];
  logic [SquareW/2-1:0] im_hh_q[Lanes][Bins];
  logic [SquareW/2-1:0] im_hl_q[Lanes][Bins];
  logic [SquareW/2-1:0] im_ll_q[Lanes][Bins];
  logic [SquareW-1:0] re_sq_q[Lanes][Bins];
  logic [SquareW-1:0] im_sq_q[Lanes][Bins];
  logic [SquareW-1:0] mag_q[Lanes][Bins];
  logic [SquareW-1:0] trunc_q[Lanes][Bins];
  logic [Lanes-1:0] exact_q;
  logic [SquareW-1:0] round_q[Lanes][Bins];

  // Read-modify-write
  tap_t read_q;
  logic read_first_q;
  logic [TermW-1:0] term_q[Bins];
  tap_t low_stage_q;
  logic low_first_q;
  logic [TermW-1:0] low_term_q[Bins];
  bin_t ram_bin[Bins];
  bin_t low_old[Bins];
  logic [LowW:0] low_sum[Bins];
  tap_t high_stage_q;
  logic high_first_q;
  logic [LowW-1:0] high_low_q[Bins];
  logic [Bins-1:0] high_carry_q;
  logic [TermHighW-1:0] high_term_q[Bins];
  bin_t high_ram_q[Bins];
  bin_t high_old[Bins];
  logic [HighW:0] high_sum[Bins];
  logic [Bins-1:0] high_carry;
  tap_t write_stage_q;
  bin_t write_q[Bins];
  tap_t hist1_stage_q;
  bin_t hist1_q[Bins];
  tap_t hist2_stage_q;
  bin_t hist2_q[Bins];

  function automatic logic [MagW-1:0] magnitude(logic signed [XfW-1:0] value);
    return value[XfW-1] ? MagW'(-value) : MagW'(value);
  endfunction

  function automatic logic tap_match(tap_t tap, logic bank, logic [PdpWordW-1:0] word);
    return tap.valid && (tap.bank == bank) && (tap.word == word);
  endfunction

  // --------------------------------------------------------------------------
  // Front pipeline control
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[FrontStages-2:0], beat_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    side_q[0] <= '{
        word: beat_word_i,
        bank: beat_bank_i,
        first: beat_first_i,
        lane1: beat_lane1_i
    };
    for (int s = 1; s < FrontStages; s++) begin
      side_q[s] <= side_q[s-1];
    end
    for (int l = 0; l < Lanes; l++) begin
      shift_q[0][l] <= beat_shift_i[l];
      shift_q[1][l] <= shift_q[0][l];
      shift_q[2][l] <= shift_q[1][l];
      shift_q[3][l] <= shift_q[2][l];
    end
  end

  // --------------------------------------------------------------------------
  // Magnitudes and partial squares
  // --------------------------------------------------------------------------

  // Operands load only with a beat, and lane 1 only when it carries a
  // transform, so that the squarers see no change while idle
  always_comb begin
    for (int l = 0; l < Lanes; l++) begin
      operand_load[l] = beat_valid_i && ((l == 0) || beat_lane1_i);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      if (operand_load[l]) begin
        for (int p = 0; p < Bins; p++) begin
          abs_re_q[l][p] <= magnitude(beat_data_i[l][p].re);
          abs_im_q[l][p] <= magnitude(beat_data_i[l][p].im);
        end
      end
    end
  end

  // The 18-bit square is split into 9-bit halves to fit two stages
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      for (int p = 0; p < Bins; p++) begin
        re_hh_q[l][p] <= abs_re_q[l][p][MagW-1:HalfW] * abs_re_q[l][p][MagW-1:HalfW];
        re_hl_q[l][p] <= abs_re_q[l][p][MagW-1:HalfW] * abs_re_q[l][p][HalfW-1:0];
        re_ll_q[l][p] <= abs_re_q[l][p][HalfW-1:0] * abs_re_q[l][p][HalfW-1:0];
        im_hh_q[l][p] <= abs_im_q[l][p][MagW-1:HalfW] * abs_im_q[l][p][MagW-1:HalfW];
        im_hl_q[l][p] <= abs_im_q[l][p][MagW-1:HalfW] * abs_im_q[l][p][HalfW-1:0];
        im_ll_q[l][p] <= abs_im_q[l][p][HalfW-1:0] * abs_im_q[l][p][HalfW-1:0];

        re_sq_q[l][p] <= {re_hh_q[l][p], re_ll_q[l][p]} + (SquareW'(re_hl_q[l][p]) << (HalfW + 1));
        im_sq_q[l][p] <= {im_hh_q[l][p], im_ll_q[l][p]} + (SquareW'(im_hl_q[l][p]) << (HalfW + 1));

        mag_q[l][p]   <= re_sq_q[l][p] + im_sq_q[l][p];
      end
    end
  end

  for (genvar l = 0; l < Lanes; l++) begin : gen_operand_check
    `LNT_ASSERT(SquareOperandsHeld_A,
                !operand_load[l] |=> $stable(abs_re_q[l]) && $stable(abs_im_q[l]))
  end

  // --------------------------------------------------------------------------
  // Exponent alignment
  // --------------------------------------------------------------------------

  // rnd(x, n) is formed as (floor(x / 2^(n-1)) + 1) / 2, so the shift and the
  // rounding add sit in separate stages
  always_ff @(posedge clk_i) begin
    for (int l = 0; l < Lanes; l++) begin
      exact_q[l] <= (shift_q[3][l] == '0);
      for (int p = 0; p < Bins; p++) begin
        if (shift_q[3][l] == '0) begin
          trunc_q[l][p] <= mag_q[l][p];
        end else begin
          trunc_q[l][p] <= mag_q[l][p] >> (shift_q[3][l] - ShiftW'(1));
        end
        if (exact_q[l]) begin
          round_q[l][p] <= trunc_q[l][p];
        end else begin
          round_q[l][p] <= (trunc_q[l][p] + SquareW'(1)) >> 1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Lane sum
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Bins; p++) begin
      if (Lanes > 1 && side_q[FrontStages-1].lane1) begin
        term_q[p] <= TermW'(round_q[0][p]) + TermW'(round_q[Lanes-1][p]);
      end else begin
        term_q[p] <= TermW'(round_q[0][p]);
      end
    end
    read_first_q <= side_q[FrontStages-1].first;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= '0;
    end else begin
      read_q <= '{
          valid: valid_q[FrontStages-1],
          word: side_q[FrontStages-1].word,
          bank: side_q[FrontStages-1].bank
      };
    end
  end

  assign ram_re_o    = read_q.valid;
  assign ram_rbank_o = read_q.bank;
  assign ram_raddr_o = read_q.word;

  // --------------------------------------------------------------------------
  // Low half
  // --------------------------------------------------------------------------

  // A word can recur on the next beat when one transform ends and the next
  // begins, so the three writes not yet visible to the read are forwarded.
  // The first transform of a root overwrites the stale profile.
  always_comb begin
    for (int p = 0; p < Bins; p++) begin
      ram_bin[p] = ram_rdata_i[low_stage_q.bank][p*PdpW+:PdpW];
      if (low_first_q) begin
        low_old[p] = '0;
      end else if (tap_match(high_stage_q, low_stage_q.bank, low_stage_q.word)) begin
        low_old[p] = '{high: '0, low: high_low_q[p]};
      end else if (tap_match(write_stage_q, low_stage_q.bank, low_stage_q.word)) begin
        low_old[p] = write_q[p];
      end else if (tap_match(hist1_stage_q, low_stage_q.bank, low_stage_q.word)) begin
        low_old[p] = hist1_q[p];
      end else begin
        low_old[p] = ram_bin[p];
      end
      low_sum[p] = {1'b0, low_old[p].low} + {1'b0, low_term_q[p][LowW-1:0]};
    end
  end

  always_ff @(posedge clk_i) begin
    low_first_q  <= read_first_q;
    low_term_q   <= term_q;
    high_first_q <= low_first_q;
    for (int p = 0; p < Bins; p++) begin
      high_low_q[p]   <= low_sum[p][LowW-1:0];
      high_carry_q[p] <= low_sum[p][LowW];
      high_term_q[p]  <= low_term_q[p][TermW-1:LowW];
      high_ram_q[p]   <= ram_bin[p];
    end
  end

  // --------------------------------------------------------------------------
  // High half
  // --------------------------------------------------------------------------
  always_comb begin
    for (int p = 0; p < Bins; p++) begin
      if (high_first_q) begin
        high_old[p] = '0;
      end else if (tap_match(write_stage_q, high_stage_q.bank, high_stage_q.word)) begin
        high_old[p] = write_q[p];
      end else if (tap_match(hist1_stage_q, high_stage_q.bank, high_stage_q.word)) begin
        high_old[p] = hist1_q[p];
      end else if (tap_match(hist2_stage_q, high_stage_q.bank, high_stage_q.word)) begin
        high_old[p] = hist2_q[p];
      end else begin
        high_old[p] = high_ram_q[p];
      end
      high_sum[p] = {1'b0, high_old[p].high} + (HighW + 1)'(high_term_q[p]) +
          (HighW + 1)'(high_carry_q[p]);
      high_carry[p] = high_sum[p][HighW];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Bins; p++) begin
      write_q[p] <= '{high: high_sum[p][HighW-1:0], low: high_low_q[p]};
      hist1_q[p] <= write_q[p];
      hist2_q[p] <= hist1_q[p];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_stage_q   <= '0;
      high_stage_q  <= '0;
      write_stage_q <= '0;
      hist1_stage_q <= '0;
      hist2_stage_q <= '0;
    end else begin
      low_stage_q   <= read_q;
      high_stage_q  <= low_stage_q;
      write_stage_q <= high_stage_q;
      hist1_stage_q <= write_stage_q;
      hist2_stage_q <= hist1_stage_q;
    end
  end

  // --------------------------------------------------------------------------
  // Write port and occupancy
  // --------------------------------------------------------------------------
  always_comb begin
    ram_wdata_o = '0;
    for (int p = 0; p < Bins; p++) begin
      ram_wdata_o[p*PdpW+:PdpW] = write_q[p];
    end
  end

  assign ram_we_o    = write_stage_q.valid;
  assign ram_wbank_o = write_stage_q.bank;
  assign ram_waddr_o = write_stage_q.word;

  always_comb begin
    inflight_o = '0;
    for (int s = 0; s < FrontStages; s++) begin
      inflight_o[side_q[s].bank] |= valid_q[s];
    end
    inflight_o[read_q.bank] |= read_q.valid;
    inflight_o[low_stage_q.bank] |= low_stage_q.valid;
    inflight_o[high_stage_q.bank] |= high_stage_q.valid;
    inflight_o[write_stage_q.bank] |= write_stage_q.valid;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT_KNOWN(BeatValidKnown_A, beat_valid_i)
  `LNT_ASSERT(ShiftRange_A, beat_valid_i |-> beat_shift_i[0] <= ShiftW'(62))
  `LNT_ASSERT(WriteFollowsRead_A, ram_we_o |-> $past(ram_re_o, 3))
  `LNT_ASSERT(ProfileBound_A, high_stage_q.valid |-> high_carry == '0)
  `LNT_COVER(ForwardNext_C, low_stage_q.valid && tap_match(high_stage_q, low_stage_q.bank,
                                                           low_stage_q.word))
  `LNT_COVER(ForwardThird_C, high_stage_q.valid && tap_match(hist2_stage_q, high_stage_q.bank,
                                                             high_stage_q.word))

endmodule
