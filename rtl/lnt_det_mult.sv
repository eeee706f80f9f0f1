// ============================================================================
// lnt_det_mult.sv : pipelined unsigned multiplier for the threshold test
// ============================================================================

`include "lnt_assert.svh"

module lnt_det_mult #(
    parameter int unsigned AWidth = 48,
    parameter int unsigned BWidth = 11
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     valid_i,
    input  logic [       AWidth-1:0] a_i,
    input  logic [       BWidth-1:0] b_i,
    output logic                     valid_o,
    output logic [AWidth+BWidth-1:0] product_o
);

  // --------------------------------------------------------------------------
  // Widths
  // --------------------------------------------------------------------------
  localparam int unsigned ChunkW = 16;
  localparam int unsigned Chunks = (AWidth + ChunkW - 1) / ChunkW;
  localparam int unsigned PartialW = ChunkW + BWidth;
  localparam int unsigned ProductW = AWidth + BWidth;
  localparam int unsigned SegmentW = 32;
  localparam int unsigned Segments = (ProductW + SegmentW - 1) / SegmentW;
  localparam int unsigned SumW = Segments * SegmentW + 2 * ChunkW;

  logic [AWidth-1:0] a_q;
  logic [BWidth-1:0] b_q;
  logic [Chunks*ChunkW-1:0] a_pad;
  logic [PartialW-1:0] partial_q[Chunks];
  logic [SumW-1:0] even_sum;
  logic [SumW-1:0] odd_sum;
  logic [SegmentW:0] segment_q[Segments];
  // The top segment is wider than the product, its upper bits stay zero
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Segments*SegmentW-1:0] result_d;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ProductW-1:0] product_q;
  logic [3:0] valid_q;

  // --------------------------------------------------------------------------
  // Operands
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      a_q <= a_i;
      b_q <= b_i;
    end
  end

  assign a_pad = (Chunks * ChunkW)'(a_q);

  // --------------------------------------------------------------------------
  // Partial products
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Chunks; k++) begin
      partial_q[k] <= PartialW'(a_pad[k*ChunkW+:ChunkW] * b_q);
    end
  end

  `LNT_ASSERT(OperandsHeld_A, !valid_i |=> $stable(a_q) && $stable(b_q))

  // --------------------------------------------------------------------------
  // Segment sums
  // --------------------------------------------------------------------------

  // Even and odd partial products do not overlap among themselves, so the
  // whole product is one add of two concatenations, done in 32-bit segments.
  always_comb begin
    even_sum = '0;
    odd_sum  = '0;
    for (int k = 0; k < Chunks; k++) begin
      if (k % 2 == 0) begin
        even_sum[k*ChunkW+:PartialW] = partial_q[k];
      end else begin
        odd_sum[k*ChunkW+:PartialW] = partial_q[k];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < Segments; s++) begin
      segment_q[s] <= {1'b0, even_sum[s*SegmentW+:SegmentW]} +
          {1'b0, odd_sum[s*SegmentW+:SegmentW]};
    end
  end

  // --------------------------------------------------------------------------
  // Carry resolution
  // --------------------------------------------------------------------------
  always_comb begin
    logic carry;
    carry = 1'b0;
    for (int s = 0; s < Segments; s++) begin
      result_d[s*SegmentW+:SegmentW] = segment_q[s][SegmentW-1:0] + SegmentW'(carry);
      carry = segment_q[s][SegmentW] || ((segment_q[s][SegmentW-1:0] == '1) && carry);
    end
  end

  always_ff @(posedge clk_i) begin
    product_q <= result_d[ProductW-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], valid_i};
    end
  end

  assign valid_o   = valid_q[3];
  assign product_o = product_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT_INIT(OperandWidth_A, BWidth <= ChunkW)
  `LNT_ASSERT_KNOWN(ValidKnown_A, valid_i)

endmodule
