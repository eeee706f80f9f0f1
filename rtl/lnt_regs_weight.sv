// ============================================================================
// lnt_regs_weight.sv : weight window requests and set lock
// ============================================================================

`include "lnt_assert.svh"

module lnt_regs_weight
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumContexts = 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    // APB transfer in decode
    input  logic                          decode_i,
    input  logic                          access_i,
    input  logic                          pwrite_i,
    input  logic        [           31:0] pwdata_i,
    input  logic        [            3:0] pstrb_i,
    input  logic                          waddr_sel_i,
    input  logic                          wdata_sel_i,
    input  logic                          wcmd_sel_i,
    input  logic                          refused_i,
    input  context_t                      ctx_i,
    output logic                          set_locked_o,
    output logic                          read_start_o,
    output logic                          read_wait_o,
    output logic                          read_done_o,
    // weight domain
    output weight_req_t                   weight_req_o,
    input  logic        [WeightAddrW-1:0] waddr_i        [NumContexts],
    input  logic        [ WeightSets-1:0] weight_lock_i  [NumContexts],
    input  logic                          weight_rvalid_i
);

  localparam int unsigned WsetBit = WeightAddrW - 1;

  weight_req_t weight_req_q;
  logic        read_start;
  logic        read_wait_q;

  // --------------------------------------------------------------------------
  // Set lock
  // --------------------------------------------------------------------------

  // A lock released in this cycle still refuses the write. The set is the
  // one that the addressed context's WADDR names.
  always_comb begin
    set_locked_o = 1'b0;
    for (int c = 0; c < NumContexts; c++) begin
      if (ctx_i == ContextW'(c)) begin
        set_locked_o = weight_lock_i[c][waddr_i[c][WsetBit]];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------

  // The request is registered from the setup-phase decode and performed by
  // the weight domain at the end of the access phase. A refused WDATA write
  // sends nothing.
  assign read_start = decode_i && !pwrite_i && wdata_sel_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      weight_req_q <= '0;
    end else begin
      weight_req_q.addr_we   <= decode_i && pwrite_i && waddr_sel_i;
      weight_req_q.data_we   <= decode_i && pwrite_i && !refused_i && wdata_sel_i;
      weight_req_q.data_re   <= read_start;
      weight_req_q.ready_set <= '0;
      if (decode_i) begin
        weight_req_q.ctx <= ctx_i;
      end
      if (decode_i && pwrite_i && wcmd_sel_i) begin
        weight_req_q.ready_set <= pwdata_i[WeightSets-1:0] & {WeightSets{pstrb_i[0]}};
      end
      if (decode_i && pwrite_i && (waddr_sel_i || wdata_sel_i)) begin
        weight_req_q.wdata <= pwdata_i;
        weight_req_q.strb  <= pstrb_i;
      end
    end
  end

  assign weight_req_o = weight_req_q;

  // --------------------------------------------------------------------------
  // Read wait
  // --------------------------------------------------------------------------

  // A WDATA read holds its access phase until the weight memory answers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_wait_q <= 1'b0;
    end else begin
      read_wait_q <= read_start || (read_wait_q && !weight_rvalid_i);
    end
  end

  assign read_start_o = read_start;
  assign read_wait_o  = read_wait_q;
  assign read_done_o  = read_wait_q && weight_rvalid_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  logic weight_req_any;

  assign weight_req_any = weight_req_q.addr_we || weight_req_q.data_we || weight_req_q.data_re ||
      weight_req_q.ready_set != '0;

  `LNT_ASSERT_INIT(SetsFitByte_A, WeightSets <= 8)
  `LNT_ASSERT_INIT(ContextsFit_A, NumContexts <= MaxContexts)
  `LNT_ASSERT(ContextInRange_A, weight_req_any |-> 32'(weight_req_q.ctx) < NumContexts)
  `LNT_ASSERT(WeightReqInAccess_A, weight_req_any |-> access_i)
  `LNT_ASSERT(WeightReqPulse_A, weight_req_any |=> !weight_req_any)
  `LNT_ASSERT(WeightDataInTime_A, weight_req_q.data_re |=> weight_rvalid_i)
  `LNT_ASSERT(WeightDataExpected_A, weight_rvalid_i |-> read_wait_q)
  `LNT_ASSERT(WeightReadHeld_A, read_wait_q |-> access_i)
  `LNT_COVER(WeightRead_C, read_done_o)
  `LNT_COVER(WeightReadLate_C, read_start && access_i)

endmodule
