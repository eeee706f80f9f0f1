// ============================================================================
// DFFHQx4_ASAP7_75t_R.sv : flop model for Verilator netlist runs
// ============================================================================

// The sequential UDP of the platform model is built by Verilator as a blocking
// assignment, which races between clock domains. This model keeps the cell
// function with a nonblocking assignment.
module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);

  always_ff @(posedge CLK) begin
    Q <= D;
  end

endmodule
