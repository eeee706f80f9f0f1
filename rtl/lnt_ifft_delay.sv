// ============================================================================
// lnt_ifft_delay.sv : step-enabled delay line of the inverse FFT
// ============================================================================

`include "lnt_assert.svh"

module lnt_ifft_delay #(
    parameter int unsigned Width      = 64,
    parameter int unsigned Depth      = 8,
    parameter int unsigned ShortDepth = Depth
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             step_i,
    input  logic             short_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] rdata_o
);

  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseRam = (Depth * Width > MaxFlopBits);
  localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1;
  localparam logic [PtrW-1:0] LastLong = PtrW'(Depth - 1);
  localparam logic [PtrW-1:0] LastShort = PtrW'(ShortDepth - 1);

  logic [PtrW-1:0] ptr_d;
  logic [PtrW-1:0] ptr_q;

  // --------------------------------------------------------------------------
  // Slot pointer
  // --------------------------------------------------------------------------

  // The pointer may sit above the short length after a size change, hence >=
  if (Depth > 1) begin : gen_wrap
    logic [PtrW-1:0] last;

    assign last  = short_i ? LastShort : LastLong;
    assign ptr_d = (ptr_q >= last) ? '0 : ptr_q + PtrW'(1);
  end else begin : gen_single
    // A one-slot line has a single length
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_short;
    /* verilator lint_on UNUSEDSIGNAL */

    assign unused_short = short_i;
    assign ptr_d        = '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
    end else if (step_i) begin
      ptr_q <= ptr_d;
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  if (UseRam) begin : gen_ram

    // Read one step ahead, so the oldest word is on rdata_o when it is replaced
    lnt_ram_1r1w #(
        .Depth(Depth),
        .Width(Width)
    ) u_ram (
        .clk_i  (clk_i),
        .we_i   (step_i),
        .waddr_i(ptr_q),
        .wdata_i(wdata_i),
        .re_i   (step_i),
        .raddr_i(ptr_d),
        .rdata_o(rdata_o)
    );

  end else begin : gen_flops

    logic [Width-1:0] mem_q[Depth];

    always_ff @(posedge clk_i) begin
      if (step_i) begin
        mem_q[ptr_q] <= wdata_i;
      end
    end

    assign rdata_o = mem_q[ptr_q];

  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(ShortDepthRange_A, ShortDepth >= 1 && ShortDepth <= Depth)
  `LNT_ASSERT_INIT(RamDepthMin_A, !UseRam || ShortDepth >= 2)
  `LNT_ASSERT(PointerInRange_A, 32'(ptr_q) < Depth)

endmodule
