// ============================================================================
// lnt_ingress_row.sv : row checks and row tracking of the ingress
// ============================================================================

`include "lnt_assert.svh"

module lnt_ingress_row
  import lnt_prach_pkg::*;
#(
    parameter int unsigned RowCountW = 10
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // occasion, loaded at the packet start
    input  logic                         start_i,
    input  logic        [PortsLog2W-1:0] index_log2_i,
    input  logic        [   SymbolW-1:0] symbols_i,
    input  lra_e                         lra_i,
    input  logic        [ RowCountW-1:0] row_total_i,
    // beat in the first stage
    input  logic        [     PortW-1:0] index_i,
    input  logic        [   SymbolW-1:0] symbol_i,
    input  logic                         last_i,
    input  logic                         write_i,
    // check results
    output logic                         row_start_o,
    output logic                         row_first_o,
    output logic        [     BeatW-1:0] beat_o,
    output logic                         err_o,
    output occ_status_e                  status_o
);

  localparam int unsigned SeenW = $clog2(MaxPortRows);

  logic in_row_d, in_row_q;
  logic [  PortW-1:0] row_index_q;
  logic [SymbolW-1:0] row_symbol_q;
  logic [BeatW-1:0] beat_d, beat_q;
  logic [RowCountW-1:0] rows_d, rows_q;
  logic [MaxPortRows-1:0] seen_d, seen_q;
  logic [MaxSymbols-1:0] sym_seen_d, sym_seen_q;
  logic             row_first_q;
  logic             index_ok;
  logic             symbol_ok;
  logic [SeenW-1:0] seen_idx;
  logic             row_end;
  logic             seen_hit;
  logic             sym_hit;

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------

  // The seen flags are kept per symbol and index, 64 per symbol, so the
  // flag of a row needs no multiply by the row count of the occasion
  assign index_ok = ((PortW + 1)'(index_i) < ((PortW + 1)'(1) << index_log2_i));
  assign symbol_ok = (symbol_i < symbols_i);
  assign seen_idx = {symbol_i, index_i};
  assign seen_hit = (32'(seen_idx) < MaxPortRows) && seen_q[seen_idx];
  assign sym_hit = (32'(symbol_i) < MaxSymbols) && sym_seen_q[symbol_i];

  assign row_start_o = !in_row_q;
  assign beat_o = row_start_o ? '0 : beat_q;
  assign row_end = (beat_o == row_beats(lra_i) - BeatW'(1));
  assign row_first_o = row_start_o ? !sym_hit : row_first_q;

  // Once every row is in, any further beat is an overrun, whatever its index,
  // symbol or TLAST, so that check comes first.
  always_comb begin
    err_o = 1'b1;
    status_o = ST_OK;
    if (row_start_o && (rows_q == row_total_i)) begin
      status_o = ST_OVERRUN;
    end else if (!(index_ok && symbol_ok)) begin
      status_o = ST_ROW_RANGE;
    end else if (!row_start_o && ((index_i != row_index_q) || (symbol_i != row_symbol_q))) begin
      status_o = ST_ROW_LENGTH;
    end else if (last_i && !row_end) begin
      status_o = ST_ROW_LENGTH;
    end else if (row_start_o && seen_hit) begin
      status_o = ST_ROW_DUP;
    end else if (last_i && (rows_q + RowCountW'(1) != row_total_i)) begin
      status_o = ST_ROWS_MISSING;
    end else begin
      err_o = 1'b0;
    end
  end

  // --------------------------------------------------------------------------
  // Row state
  // --------------------------------------------------------------------------

  always_comb begin
    in_row_d   = in_row_q;
    beat_d     = beat_q;
    rows_d     = rows_q;
    seen_d     = seen_q;
    sym_seen_d = sym_seen_q;
    if (start_i) begin
      in_row_d   = 1'b0;
      beat_d     = '0;
      rows_d     = '0;
      seen_d     = '0;
      sym_seen_d = '0;
    end else if (write_i) begin
      if (row_start_o) begin
        seen_d[seen_idx] = 1'b1;
        sym_seen_d[symbol_i] = 1'b1;
      end
      if (row_end) begin
        in_row_d = 1'b0;
        rows_d   = rows_q + RowCountW'(1);
      end else begin
        in_row_d = 1'b1;
        beat_d   = beat_o + BeatW'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_row_q     <= 1'b0;
      row_index_q  <= '0;
      row_symbol_q <= '0;
      row_first_q  <= 1'b0;
      beat_q       <= '0;
      rows_q       <= '0;
      seen_q       <= '0;
      sym_seen_q   <= '0;
    end else begin
      in_row_q   <= in_row_d;
      beat_q     <= beat_d;
      rows_q     <= rows_d;
      seen_q     <= seen_d;
      sym_seen_q <= sym_seen_d;
      if (write_i && row_start_o) begin
        row_index_q  <= index_i;
        row_symbol_q <= symbol_i;
        row_first_q  <= !sym_hit;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(SeenIndexFits_A, MaxSymbols * (2 ** PortW) <= 2 ** SeenW)
  `LNT_ASSERT(WriteInRange_A, write_i |-> index_ok && symbol_ok && (32'(seen_idx) < MaxPortRows))
  `LNT_ASSERT(WriteNotDuplicate_A, write_i && row_start_o |-> !seen_hit)
  `LNT_ASSERT(RowsBounded_A, rows_q <= row_total_i)
  `LNT_ASSERT(IndexLog2Legal_A, 32'(index_log2_i) <= MaxPortsLog2)
  `LNT_COVER(LaterRowOfSymbol_C, write_i && row_start_o && sym_hit)

endmodule
