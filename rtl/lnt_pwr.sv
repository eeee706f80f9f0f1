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
    input  logic                        [ 3:0] gated_sel_i,
    output logic                        [31:0] gated_count_o
);

  import lnt_prach_pkg::*;

  localparam int unsigned GatedCountW = 32;

  domain_mask_t en_q;
  logic [GatedCountW-1:0] cycle_q;
  logic [GatedCountW-1:0] cycle_next;
  logic [GatedCountW-1:0] base_q[NumDomains];
  logic [GatedCountW-1:0] read_base;
  logic read_gated;
  logic offset_clk_en;
  logic offset_clk;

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

  // Each domain keeps one offset. While the domain is gated its count is
  // offset + cycle_q, while it runs the count is the offset alone, so the
  // offset only moves when the enable changes.
  assign cycle_next = cycle_q + GatedCountW'(1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_next;
    end
  end

  // The offsets only take a clock edge when some enable changes
  assign offset_clk_en = |(req_i ^ en_q);

  lnt_clk_gate u_offset_gate (
      .clk_i    (clk_i),
      .en_i     (offset_clk_en),
      .test_en_i(test_en_i),
      .clk_o    (offset_clk)
  );

  for (genvar d = 0; d < NumDomains; d++) begin : gen_count
    always_ff @(posedge offset_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        base_q[d] <= '0;
      end else if (req_i[d] && !en_q[d]) begin
        base_q[d] <= base_q[d] + cycle_next;
      end else if (!req_i[d] && en_q[d]) begin
        base_q[d] <= base_q[d] - cycle_next;
      end
    end
  end

  // Read port
  always_comb begin
    read_base  = '0;
    read_gated = 1'b0;
    for (int d = 0; d < NumDomains; d++) begin
      if (gated_sel_i == 4'(d)) begin
        read_base  = base_q[d];
        read_gated = !en_q[d];
      end
    end
  end

  assign gated_count_o = read_base + (read_gated ? cycle_q : '0);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(DomainCount_A, NumDomains <= 16)
  `LNT_ASSERT_KNOWN(RequestKnown_A, req_i)
  `LNT_ASSERT(EnableFollowsRequest_A, ##1 en_q == $past(req_i))

endmodule
