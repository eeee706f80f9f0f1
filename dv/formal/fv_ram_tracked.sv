// ============================================================================
// fv_ram_tracked.sv : RAM stand-in keeping one tracked word for proofs
// ============================================================================

// Takes the place of lnt_ram_1r1w where the proof needs the stored data at
// one address only. The address is a free constant, so a proof that checks
// the data read from it holds for every address. Reads of any other address
// return free data, which the proof script turns into a free input.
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

  localparam int unsigned AddrW = $clog2(Depth);

  logic [AddrW-1:0] tracked;
  logic [AddrW-1:0] tracked_q;
  logic [AddrW-1:0] tracked_free;
  logic [Width-1:0] word_q;
  logic [Width-1:0] rdata_q;
  logic [Width-1:0] other_data;

  // The address is taken from a free input in the first cycle and held after
  // it. This is the only register that relies on an initial value.
  logic held_q = 1'b0;

  assign tracked = held_q ? tracked_q : tracked_free;

  always_ff @(posedge clk_i) begin
    held_q    <= 1'b1;
    tracked_q <= tracked;
  end

  // Read before write on an address collision, as in the wrapper
  always_ff @(posedge clk_i) begin
    if (we_i && waddr_i == tracked) begin
      word_q <= wdata_i;
    end
    if (re_i) begin
      rdata_q <= (raddr_i == tracked) ? word_q : other_data;
    end
  end

  assign rdata_o = rdata_q;

endmodule
