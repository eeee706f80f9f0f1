// ============================================================================
// lnt_pwr.sv : clock gating and gated-cycle counters
// ============================================================================

`include "lnt_assert.svh"

module lnt_pwr #(
    parameter int unsigned NumDomains = lnt_prach_pkg::NumDomains
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               test_en_i,
    input  lnt_prach_pkg::domain_mask_t        req_i,
    output logic                               clk_o        [NumDomains],
    output lnt_prach_pkg::domain_mask_t        en_o,
    output logic                        [31:0] gated_count_o[NumDomains]
);

  import lnt_prach_pkg::*;

  localparam int unsigned GatedCountW = 32;

  domain_mask_t en_q;
  logic [GatedCountW-1:0] gated_q[NumDomains];

  // --------------------------------------------------------------------------
  // Enables and clock gates
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      en_q <= '0;
    end else begin
      en_q <= req_i;
    end
  end

  assign en_o = en_q;

  for (genvar d = 0; d < NumDomains; d++) begin : gen_gate
    lnt_clk_gate u_gate (
        .clk_i    (clk_i),
        .en_i     (en_q[d]),
        .test_en_i(test_en_i),
        .clk_o    (clk_o[d])
    );
  end

  // --------------------------------------------------------------------------
  // Gated-cycle counters
  // --------------------------------------------------------------------------

  // One counter per domain, so that every count is read straight from flops
  // and the register read path holds no adder
  for (genvar d = 0; d < NumDomains; d++) begin : gen_count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        gated_q[d] <= '0;
      end else if (!en_q[d]) begin
        gated_q[d] <= gated_q[d] + GatedCountW'(1);
      end
    end

    assign gated_count_o[d] = gated_q[d];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(DomainCount_A, NumDomains <= 16)
  `LNT_ASSERT_KNOWN(RequestKnown_A, req_i)
  `LNT_ASSERT(EnableFollowsRequest_A, ##1 en_q == $past(req_i))

endmodule
