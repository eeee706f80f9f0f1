// ============================================================================
// lnt_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

`include "lnt_assert.svh"

module lnt_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64
) (
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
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

  if (UseMacro) begin : gen_macro

    // ------------------------------------------------------------------------
    // ASAP7 macro selection
    // ------------------------------------------------------------------------

    // Footprints in 0.001 um^2 from the platform LEF
    localparam int unsigned Area128x64 = 280_896;
    localparam int unsigned Area64x64 = 234_080;
    localparam int unsigned Area32x46 = 102_144;

    localparam int unsigned Tiles128x64 = ((Depth + 127) / 128) * ((Width + 63) / 64);
    localparam int unsigned Tiles64x64 = ((Depth + 63) / 64) * ((Width + 63) / 64);
    localparam int unsigned Tiles32x46 = ((Depth + 31) / 32) * ((Width + 45) / 46);

    localparam int unsigned Total128x64 = Tiles128x64 * Area128x64;
    localparam int unsigned Total64x64 = Tiles64x64 * Area64x64;
    localparam int unsigned Total32x46 = Tiles32x46 * Area32x46;

    localparam bit Use32x46 = (Total32x46 < Total64x64) && (Total32x46 < Total128x64);
    localparam bit Use64x64 = !Use32x46 && (Total64x64 < Total128x64);

    localparam int unsigned TileDepth = Use32x46 ? 32 : (Use64x64 ? 64 : 128);
    localparam int unsigned TileWidth = Use32x46 ? 46 : 64;
    localparam int unsigned TileAddrWidth = $clog2(TileDepth);
    localparam int unsigned Rows = (Depth + TileDepth - 1) / TileDepth;
    localparam int unsigned Cols = (Width + TileWidth - 1) / TileWidth;
    localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned PadWidth = Cols * TileWidth;

    logic [TileAddrWidth-1:0] tile_waddr;
    logic [TileAddrWidth-1:0] tile_raddr;
    logic [RowWidth-1:0] write_row;
    logic [RowWidth-1:0] read_row;
    logic [RowWidth-1:0] read_row_q;
    logic [PadWidth-1:0] wdata_pad;
    logic [PadWidth-1:0] wmask_pad;
    logic [Rows-1:0][PadWidth-1:0] rdata_rows;
    /* verilator lint_off UNUSEDSIGNAL */  // padding bits of the last column are never read
    logic [PadWidth-1:0] rdata_pad;
    /* verilator lint_on UNUSEDSIGNAL */
    logic read_q;
    logic [Width-1:0] hold_q;

    // Address split
    if (AddrWidth > TileAddrWidth) begin : gen_rows
      assign tile_waddr = waddr_i[TileAddrWidth-1:0];
      assign tile_raddr = raddr_i[TileAddrWidth-1:0];
      assign write_row  = waddr_i[AddrWidth-1:TileAddrWidth];
      assign read_row   = raddr_i[AddrWidth-1:TileAddrWidth];
    end else begin : gen_single_row
      assign tile_waddr = TileAddrWidth'(waddr_i);
      assign tile_raddr = TileAddrWidth'(raddr_i);
      assign write_row  = '0;
      assign read_row   = '0;
    end

    // Padding bits are never written
    assign wdata_pad = PadWidth'(wdata_i);
    assign wmask_pad = PadWidth'({Width{1'b1}});

    // Macro array
    for (genvar row_index = 0; row_index < Rows; row_index++) begin : gen_row
      logic write_enable;
      logic read_enable;

      assign write_enable = we_i && (write_row == RowWidth'(row_index));
      assign read_enable  = re_i && (read_row == RowWidth'(row_index));

      for (genvar col_index = 0; col_index < Cols; col_index++) begin : gen_col
        if (Use32x46) begin : gen_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (tile_raddr),
              .rdata_out(rdata_rows[row_index][col_index*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[col_index*TileWidth+:TileWidth]),
              .wmask_in (wmask_pad[col_index*TileWidth+:TileWidth])
          );
        end else if (Use64x64) begin : gen_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (tile_raddr),
              .rdata_out(rdata_rows[row_index][col_index*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[col_index*TileWidth+:TileWidth]),
              .wmask_in (wmask_pad[col_index*TileWidth+:TileWidth])
          );
        end else begin : gen_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .ren_in   (read_enable),
              .raddr_in (tile_raddr),
              .rdata_out(rdata_rows[row_index][col_index*TileWidth+:TileWidth]),
              .wclk     (clk_i),
              .wen_in   (write_enable),
              .waddr_in (tile_waddr),
              .wdata_in (wdata_pad[col_index*TileWidth+:TileWidth]),
              .wmask_in (wmask_pad[col_index*TileWidth+:TileWidth])
          );
        end
      end
    end

    // Output hold
    // The macro output is not defined after a cycle without a read, so the
    // last read word is kept in flops and shown until the next read.
    always_ff @(posedge clk_i) begin
      read_q <= re_i;
      if (re_i) begin
        read_row_q <= read_row;
      end
      if (read_q && !re_i) begin
        hold_q <= rdata_o;
      end
    end

    assign rdata_pad = rdata_rows[read_row_q];
    assign rdata_o   = read_q ? rdata_pad[Width-1:0] : hold_q;

  end else begin : gen_flops

    // ------------------------------------------------------------------------
    // Behavioral array
    // ------------------------------------------------------------------------

    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    // Read before write on an address collision
    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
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
  `LNT_ASSERT_CLK(EnableKnown_A, 1'b1 |=> !$isunknown({we_i, re_i}), clk_i, 1'b1)
  `LNT_ASSERT_CLK(WriteAddrInRange_A, 1'b1 |=> !(we_i) || (32'(waddr_i) < Depth), clk_i, 1'b1)
  `LNT_ASSERT_CLK(ReadAddrInRange_A, 1'b1 |=> !(re_i) || (32'(raddr_i) < Depth), clk_i, 1'b1)

endmodule
