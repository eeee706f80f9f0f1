// ============================================================================
// fv_lnt_wr_mem.sv : AXI4 write memory responder for report harnesses
// ============================================================================

`include "lnt_assert.svh"

module fv_lnt_wr_mem #(
    parameter int unsigned OpenW  = 4,
    parameter bit          Shaped = 1'b0
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             awvalid_i,
    input  logic             awready_i,
    input  logic             wvalid_i,
    input  logic             wready_i,
    input  logic             wlast_i,
    input  logic             bvalid_i,
    input  logic [      1:0] bresp_i,
    input  logic             bready_i,
    output logic             bvalid_o,
    output logic [      1:0] bresp_o,
    output logic             aw_accept_o,
    output logic             w_accept_o,
    output logic             wlast_accept_o,
    output logic             b_accept_o,
    output logic             b_error_o,
    output logic [OpenW-1:0] aw_open_o,
    output logic [OpenW-1:0] w_open_o
);

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;

  logic [OpenW-1:0] aw_open_q;
  logic [OpenW-1:0] w_open_q;
  logic             burst_due;

  assign burst_due = aw_open_q != '0 && w_open_q != '0;

  // --------------------------------------------------------------------------
  // Response
  // --------------------------------------------------------------------------

  // A response follows both the address and the last data beat of a burst.
  // With Shaped the free response is masked to that rule and EXOKAY reads as
  // OKAY, which suits a random testbench. Otherwise the free response is
  // passed on and the rule is assumed below.
  if (Shaped) begin : gen_shaped
    assign bvalid_o = bvalid_i && burst_due;
    assign bresp_o  = (bresp_i == RespExOkay) ? RespOkay : bresp_i;
  end else begin : gen_free
    assign bvalid_o = bvalid_i;
    assign bresp_o  = bresp_i;
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  assign aw_accept_o    = awvalid_i && awready_i;
  assign w_accept_o     = wvalid_i && wready_i;
  assign wlast_accept_o = w_accept_o && wlast_i;
  assign b_accept_o     = bvalid_o && bready_i;
  assign b_error_o      = b_accept_o && bresp_o != RespOkay;

  // --------------------------------------------------------------------------
  // Open bursts
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
    end else begin
      aw_open_q <= aw_open_q + OpenW'(aw_accept_o) - OpenW'(b_accept_o);
      w_open_q  <= w_open_q + OpenW'(wlast_accept_o) - OpenW'(b_accept_o);
    end
  end

  assign aw_open_o = aw_open_q;
  assign w_open_o  = w_open_q;

  // --------------------------------------------------------------------------
  // Response contract
  // --------------------------------------------------------------------------

  if (!Shaped) begin : gen_contract
    always @(posedge clk_i) begin
      if (rst_ni) begin
        assume (!bvalid_i || burst_due);
        assume (bresp_i != RespExOkay);
      end
    end
  end

  `LNT_ASSERT(ResponseDue_A, !bvalid_o || burst_due)
  `LNT_ASSERT(AwOpenNoWrap_A, aw_open_q != '1 || !aw_accept_o || b_accept_o)
  `LNT_ASSERT(WOpenNoWrap_A, w_open_q != '1 || !wlast_accept_o || b_accept_o)

endmodule
