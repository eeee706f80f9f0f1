// ============================================================================
// lnt_ram_sp.sv : single-port RAM wrapper
// ============================================================================

`include "lnt_assert.svh"

module lnt_ram_sp #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 128
) (
    input  logic                     clk_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);

  // Arrays above the synthesis flop limit go to macros
`ifdef LNT_ASAP7
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = (Depth * Width > MaxFlopBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  logic read;

  assign read = en_i && !we_i;

  if (UseMacro) begin : gen_macro

    // ------------------------------------------------------------------------
    // ASAP7 macro tiling
    // ------------------------------------------------------------------------

    localparam int unsigned TileDepth = 256;
    localparam int unsigned TileWidth = 128;
    localparam int unsigned TileAddrWidth = 8;
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * TileWidth;

    logic [TileAddrWidth-1:0] tile_addr;
    logic [RowWidth-1:0] row;
    logic [RowWidth-1:0] row_q;
    logic [PadWidth-1:0] wdata_pad;
    logic [Rows-1:0][PadWidth-1:0] rdata_rows;
    /* verilator lint_off UNUSEDSIGNAL */  // padding bits of the last column are never read
    logic [PadWidth-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */
    logic read_q;
    logic [Width-1:0] hold_q;

    // Address split
    if (AddrWidth > TileAddrWidth) begin : gen_rows
      assign tile_addr = addr_i[TileAddrWidth-1:0];
      assign row = addr_i[AddrWidth-1:TileAddrWidth];
    end else begin : gen_single_row
      assign tile_addr = TileAddrWidth'(addr_i);
      assign row = '0;
    end

    assign wdata_pad = PadWidth'(wdata_i);

    // Macro array
    for (genvar row_index = 0; row_index < Rows; row_index++) begin : gen_row
      logic tile_enable;

      assign tile_enable = en_i && (row == RowWidth'(row_index));

      for (genvar col_index = 0; col_index < Cols; col_index++) begin : gen_col
        fakeram_256x128 u_macro (
            .clk    (clk_i),
            .ce_in  (tile_enable),
            .we_in  (we_i),
            .addr_in(tile_addr),
            .wd_in  (wdata_pad[col_index*TileWidth+:TileWidth]),
            .rd_out (rdata_rows[row_index][col_index*TileWidth+:TileWidth])
        );
      end
    end

    // Output hold
    // The macro output is not defined after a write or an idle cycle, so the
    // last read word is kept in flops and shown until the next read.
    always_ff @(posedge clk_i) begin
      read_q <= read;
      if (read) begin
        row_q <= row;
      end
      if (read_q && !read) begin
        hold_q <= rdata_o;
      end
    end

    assign rdata_pad = rdata_rows[row_q];
    assign rdata_o   = read_q ? rdata_pad[Width-1:0] : hold_q;

  end else begin : gen_flops

    // ------------------------------------------------------------------------
    // Behavioral array
    // ------------------------------------------------------------------------

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        mem_q[addr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;

  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  // Every check looks one edge ahead, so the first clock edge is never
  // checked. A gated domain whose reset was already low at time zero only
  // takes its reset values at that edge.

  `LNT_ASSERT_INIT(DepthMin_A, Depth >= 2)
  `LNT_ASSERT_INIT(WidthMin_A, Width >= 1)
  `LNT_ASSERT_CLK(EnableKnown_A, 1'b1 |=> !$isunknown(en_i), clk_i, 1'b1)
  `LNT_ASSERT_CLK(AccessKnown_A, 1'b1 |=> !(en_i) || (!$isunknown({we_i, addr_i})), clk_i, 1'b1)
  `LNT_ASSERT_CLK(AddrInRange_A, 1'b1 |=> !(en_i) || (32'(addr_i) < Depth), clk_i, 1'b1)

endmodule
