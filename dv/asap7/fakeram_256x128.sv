// ============================================================================
// fakeram_256x128.sv : ASAP7 single-port macro simulation model
// ============================================================================

module fakeram_256x128 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  7:0] addr_in,
    input  logic [127:0] wd_in,
    output logic [127:0] rd_out
);

  logic [127:0] mem[256];

  // The output is left undefined after a write or an idle cycle, so that a
  // wrapper relying on it fails in simulation.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
      rd_out       <= 'x;
    end else if (ce_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
