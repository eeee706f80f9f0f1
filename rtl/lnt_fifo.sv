// ============================================================================
// lnt_fifo.sv : flop-based synchronous FIFO
// ============================================================================

`include "lnt_assert.svh"

module lnt_fifo #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       flush_i,
    input  logic                       in_valid_i,
    output logic                       in_ready_o,
    input  logic [          Width-1:0] in_data_i,
    output logic                       out_valid_o,
    input  logic                       out_ready_i,
    output logic [          Width-1:0] out_data_o,
    output logic [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic [Width-1:0] storage_q[Depth];
  logic [PtrWidth-1:0] write_ptr_d;
  logic [PtrWidth-1:0] write_ptr_q;
  logic [PtrWidth-1:0] read_ptr_d;
  logic [PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_d;
  logic [CountWidth-1:0] count_q;
  logic ready_d;
  logic ready_q;
  logic push;
  logic pop;
  logic stall;

  // --------------------------------------------------------------------------
  // Handshake
  // --------------------------------------------------------------------------

  // Ready comes from a flop so that nothing is accepted during reset
  assign in_ready_o  = ready_q;
  assign out_valid_o = (count_q != '0);
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;
  assign stall       = out_valid_o && !out_ready_i;
  assign out_data_o  = storage_q[read_ptr_q];
  assign count_o     = count_q;

  // --------------------------------------------------------------------------
  // Pointers and count
  // --------------------------------------------------------------------------

  // A flush drops the contents and any push in the same cycle
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    count_d     = count_q;

    if (flush_i) begin
      write_ptr_d = '0;
      read_ptr_d  = '0;
      count_d     = '0;
    end else begin
      if (push) begin
        write_ptr_d = (write_ptr_q == LastPtr) ? '0 : write_ptr_q + PtrWidth'(1);
      end
      if (pop) begin
        read_ptr_d = (read_ptr_q == LastPtr) ? '0 : read_ptr_q + PtrWidth'(1);
      end
      if (push && !pop) begin
        count_d = count_q + CountWidth'(1);
      end else if (pop && !push) begin
        count_d = count_q - CountWidth'(1);
      end
    end

    ready_d = (count_d != FullCount);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
      ready_q     <= 1'b0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      count_q     <= count_d;
      ready_q     <= ready_d;
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i) begin
    if (push && !flush_i) begin
      storage_q[write_ptr_q] <= in_data_i;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(DepthMin_A, Depth >= 1)
  `LNT_ASSERT_INIT(WidthMin_A, Width >= 1)
  `LNT_ASSERT_KNOWN(ControlKnown_A, {flush_i, in_valid_i, out_ready_i})
  `LNT_ASSERT(ReadyMatchesCount_A, ##1 in_ready_o == (count_q != FullCount))
  `LNT_ASSERT(NoPushWhenFull_A, push |-> count_q != FullCount)
  `LNT_ASSERT(NoPopWhenEmpty_A, pop |-> count_q != '0)
  `LNT_ASSERT(OutputStable_A, stall && !flush_i |=> out_valid_o && $stable(out_data_o))
  `LNT_ASSERT(PointersMatchCount_A,
              (write_ptr_q == read_ptr_q) == (count_q == '0 || count_q == FullCount))

endmodule
