// ============================================================================
// DFFASRHQNx1_ASAP7_75t_R.sv : set/reset flop model for Verilator netlist runs
// ============================================================================

// Same function as the platform model, set over reset as in its UDP table,
// written with nonblocking assignments for Verilator. The netlist ties one of
// SETN and RESETN high, so the edge list covers every case it uses.
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);

  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= !D;
    end
  end

endmodule
