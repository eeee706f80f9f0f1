// ============================================================================
// fv_ram_free.sv : RAM stand-in with free read data for proofs
// ============================================================================

// Takes the place of lnt_ram_1r1w where the stored words cannot affect the
// proved properties. The read data is left undriven and the proof script
// turns it into a free input with setundef.
module lnt_ram_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64
) (
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                     clk_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     re_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [        Width-1:0] rdata_o
);

endmodule
