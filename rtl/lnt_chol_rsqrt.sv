// ============================================================================
// lnt_chol_rsqrt.sv : pivot reciprocal square root
// ============================================================================

`include "lnt_assert.svh"

module lnt_chol_rsqrt #(
    parameter int unsigned PivotW = 56
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        flush_i,
    input  logic                                        start_i,
    input  logic signed [                   PivotW-1:0] pivot_i,
    output logic                                        busy_o,
    output logic                                        done_o,
    output logic                                        fail_o,
    output logic        [                          4:0] shift_o,
    output logic        [                         23:0] recip_o,
    output logic        [                         15:0] recip_mant_o,
    output logic        [lnt_prach_pkg::FactorExpW-1:0] recip_exp_o,
    output logic        [                         15:0] diag_mant_o
);

  // --------------------------------------------------------------------------
  // Widths and steps
  // --------------------------------------------------------------------------
  localparam int unsigned MagW = 48;
  localparam int unsigned MantW = 24;
  localparam int unsigned OperandW = 25;
  localparam int unsigned LowW = 13;
  localparam int unsigned HighW = OperandW - LowW;
  localparam int unsigned ProductW = 2 * OperandW;
  localparam int unsigned StepW = 5;
  localparam int unsigned MinPivotLog2 = 30;
  localparam int unsigned ThreeHalves = 3 * (1 << 22);

  // One multiply takes three cycles from operand load to product register
  localparam logic [StepW-1:0] StepNorm = StepW'(1);
  localparam logic [StepW-1:0] StepScale = StepW'(2);
  localparam logic [StepW-1:0] StepSlope = StepW'(3);
  localparam logic [StepW-1:0] StepSquare = StepW'(6);
  localparam logic [StepW-1:0] StepResidual = StepW'(9);
  localparam logic [StepW-1:0] StepNewton = StepW'(12);
  localparam logic [StepW-1:0] StepDiag = StepW'(15);
  localparam logic [StepW-1:0] StepFinish = StepW'(18);

  logic                             busy_q;
  logic        [         StepW-1:0] step_q;
  logic signed [        PivotW-1:0] pivot_q;
  logic                             small_q;
  logic        [               4:0] shift_q;
  logic        [         MantW-1:0] mant_q;
  logic        [         MantW-1:0] seed_q;
  logic        [         MantW-1:0] seed0_q;
  logic        [         MantW-1:0] recip_q;

  logic                             mul_load;
  logic        [      OperandW-1:0] mul_a_d;
  logic        [      OperandW-1:0] mul_b_d;
  logic        [      OperandW-1:0] mul_a_q;
  logic        [      OperandW-1:0] mul_b_q;
  logic        [ OperandW+LowW-1:0] part_low_q;
  logic        [OperandW+HighW-1:0] part_high_q;
  logic        [      ProductW-1:0] product_q;

  logic        [               5:0] length;
  logic        [               5:0] table_index;
  logic        [              23:0] table_seed;
  logic        [              17:0] table_slope;
  logic        [         MantW-1:0] seed0;
  logic        [      OperandW-1:0] newton_factor;
  logic        [              16:0] recip_round;
  logic        [              15:0] diag_round;
  logic        [               4:0] exp_base;

  // --------------------------------------------------------------------------
  // Normalization
  // --------------------------------------------------------------------------
  always_comb begin
    length = '0;
    for (int b = 0; b < MagW; b++) begin
      if (pivot_q[b]) begin
        length = 6'(b + 1);
      end
    end
  end

  assign table_index = mant_q[MantW-1-:6];

  lnt_chol_rsqrt_table u_table (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(busy_q && (step_q == StepSlope) && !small_q),
      .index_i(table_index),
      .seed_o (table_seed),
      .slope_o(table_slope)
  );

  // --------------------------------------------------------------------------
  // Newton-Raphson operands
  // --------------------------------------------------------------------------
  assign seed0 = seed_q - MantW'(product_q[ProductW-1:18]);
  assign newton_factor = OperandW'(ThreeHalves) - OperandW'(product_q[ProductW-1:24]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      step_q  <= '0;
      pivot_q <= '0;
      small_q <= 1'b0;
      shift_q <= '0;
      mant_q  <= '0;
      seed_q  <= '0;
      seed0_q <= '0;
      recip_q <= '0;
    end else if (flush_i) begin
      busy_q <= 1'b0;
      step_q <= '0;
    end else if (start_i) begin
      busy_q  <= 1'b1;
      step_q  <= StepNorm;
      pivot_q <= pivot_i;
    end else if (busy_q) begin
      step_q <= step_q + StepW'(1);
      unique case (step_q)
        StepNorm: begin
          small_q <= pivot_q[PivotW-1] || (pivot_q[PivotW-2:MinPivotLog2] == '0);
          shift_q <= 5'((length + 6'd1) >> 1);
        end
        StepScale: begin
          if ({shift_q, 1'b0} >= 6'd24) begin
            mant_q <= MantW'(pivot_q >>> ({shift_q, 1'b0} - 6'd24));
          end else begin
            mant_q <= MantW'(pivot_q <<< (6'd24 - {shift_q, 1'b0}));
          end
        end
        StepSlope: begin
          seed_q <= table_seed;
        end
        StepSquare: begin
          seed0_q <= seed0;
        end
        StepDiag: begin
          recip_q <= MantW'(product_q[ProductW-1:23]);
        end
        StepFinish: begin
          busy_q <= 1'b0;
          step_q <= '0;
        end
        default: ;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Shared multiplier
  // --------------------------------------------------------------------------

  // Operands load only in the five multiply steps and only for a pivot
  // above the limit, and hold their value otherwise
  always_comb begin
    mul_load = 1'b0;
    mul_a_d  = mul_a_q;
    mul_b_d  = mul_b_q;
    if (busy_q && !start_i && !small_q) begin
      unique case (step_q)
        StepSlope: begin
          mul_load = 1'b1;
          mul_a_d  = OperandW'(table_slope);
          mul_b_d  = OperandW'(mant_q[17:0]);
        end
        StepSquare: begin
          mul_load = 1'b1;
          mul_a_d  = OperandW'(seed0);
          mul_b_d  = OperandW'(seed0);
        end
        StepResidual: begin
          mul_load = 1'b1;
          mul_a_d  = OperandW'(mant_q);
          mul_b_d  = OperandW'(product_q[ProductW-1:22]);
        end
        StepNewton: begin
          mul_load = 1'b1;
          mul_a_d  = OperandW'(seed0_q);
          mul_b_d  = newton_factor;
        end
        StepDiag: begin
          mul_load = 1'b1;
          mul_a_d  = OperandW'(mant_q);
          mul_b_d  = OperandW'(product_q[ProductW-1:23]);
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_a_q <= '0;
      mul_b_q <= '0;
    end else if (mul_load && !flush_i) begin
      mul_a_q <= mul_a_d;
      mul_b_q <= mul_b_d;
    end
  end

  `LNT_ASSERT(OperandsHeld_A, !mul_load || flush_i |=> $stable(mul_a_q) && $stable(mul_b_q))

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_low_q  <= '0;
      part_high_q <= '0;
      product_q   <= '0;
    end else begin
      part_low_q  <= mul_a_q * mul_b_q[LowW-1:0];
      part_high_q <= mul_a_q * mul_b_q[OperandW-1:LowW];
      product_q   <= (ProductW'(part_high_q) << LowW) + ProductW'(part_low_q);
    end
  end

  // --------------------------------------------------------------------------
  // Results
  // --------------------------------------------------------------------------
  assign exp_base = 5'd24 - shift_q;
  assign recip_round = 17'((recip_q + MantW'(64)) >> 7);
  assign diag_round = (product_q >= (ProductW'(32767) << 31) + (ProductW'(1) << 30)) ?
      16'd32767 : 16'((product_q + (ProductW'(1) << 30)) >> 31);

  always_comb begin
    recip_mant_o = recip_round[15:0];
    recip_exp_o  = exp_base;
    if (recip_round[16]) begin
      recip_mant_o = 16'h8000;
      recip_exp_o  = exp_base + 5'd1;
    end
  end

  assign busy_o = busy_q;
  assign done_o = busy_q && (step_q == StepFinish);
  assign fail_o = small_q || (recip_exp_o > 5'd15);
  assign shift_o = shift_q;
  assign recip_o = recip_q;
  assign diag_mant_o = diag_round;

  `LNT_ASSERT(NoStartWhileBusy, start_i |-> !busy_q)
  `LNT_ASSERT(PivotPositiveWhenUsed, done_o && !fail_o |-> pivot_q > 0)
  `LNT_ASSERT(NewtonFactorPositive,
              busy_q && !small_q && (step_q == StepNewton) |-> !newton_factor[OperandW-1])

endmodule
