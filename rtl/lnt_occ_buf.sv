// ============================================================================
// lnt_occ_buf.sv : ping-pong occasion buffer with owner records
// ============================================================================

`include "lnt_assert.svh"

module lnt_occ_buf
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams = 16,
    parameter int unsigned Lanes = 2
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 clk_mem_i,
    // ingress port, one request per bank of the ingress half
    input  buf_req_t             in_req_i            [NumStreams],
    input  logic                 in_half_i,
    output buf_word_t            in_rdata_o          [NumStreams],
    // processing ports, one per half
    input  buf_req_t             proc_req_i          [         2][NumStreams],
    output buf_word_t            proc_rdata_o        [         2][NumStreams],
    // row exponent table
    input  rexp_wr_t             rexp_wr_i,
    input  logic                 rexp_wr_half_i,
    input  logic                 rexp_rd_half_i,
    input  logic      [RowW-1:0] rexp_rd_row_i       [     Lanes],
    output wexp_t                rexp_rd_o           [     Lanes],
    // owner records
    input  logic                 claim_i,
    input  logic                 claim_half_i,
    input  entry_t               claim_index_i,
    input  logic                 in_handover_i,
    input  logic                 in_release_i,
    input  logic                 in_half_sel_i,
    input  entry_t               in_index_i,
    input  logic      [     1:0] proc_release_i,
    input  entry_t               proc_release_index_i[         2],
    output logic      [     1:0] half_free_o,
    output logic      [     1:0] half_proc_o,
    output entry_t               half_index_o        [         2]
);

  localparam int unsigned NumHalves = 2;

  typedef enum logic [1:0] {
    OwnerFree    = 2'd0,
    OwnerIngress = 2'd1,
    OwnerProc    = 2'd2
  } owner_e;

  owner_e                     owner_d    [NumHalves];
  owner_e                     owner_q    [NumHalves];
  entry_t                     owner_idx_d[NumHalves];
  entry_t                     owner_idx_q[NumHalves];
  logic      [ NumHalves-1:0] in_match;
  logic      [ NumHalves-1:0] proc_match;
  logic      [NumStreams-1:0] in_en;
  logic      [NumStreams-1:0] in_we;
  buf_word_t                  bank_rdata [NumHalves] [NumStreams];

  wexp_t                      rexp_q     [NumHalves] [   MaxRows];

  // --------------------------------------------------------------------------
  // Owner records
  // --------------------------------------------------------------------------

  // Releases carry the queue entry of the occasion, so a stale release for
  // an earlier occasion of a reused half is ignored. The entry alone names
  // the occasion, because tags repeat across contexts.
  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      owner_d[h] = owner_q[h];
      owner_idx_d[h] = owner_idx_q[h];

      in_match[h] = (owner_q[h] == OwnerIngress) && (in_half_sel_i == 1'(h))
                    && (owner_idx_q[h] == in_index_i);
      proc_match[h] = (owner_q[h] == OwnerProc) && (owner_idx_q[h] == proc_release_index_i[h]);

      if (in_handover_i && in_match[h]) begin
        owner_d[h] = OwnerProc;
      end
      if (in_release_i && in_match[h]) begin
        owner_d[h] = OwnerFree;
      end
      if (proc_release_i[h] && proc_match[h]) begin
        owner_d[h] = OwnerFree;
      end
      if (claim_i && (claim_half_i == 1'(h)) && (owner_q[h] == OwnerFree)) begin
        owner_d[h]     = OwnerIngress;
        owner_idx_d[h] = claim_index_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int h = 0; h < NumHalves; h++) begin
        owner_q[h]     <= OwnerFree;
        owner_idx_q[h] <= '0;
      end
    end else begin
      for (int h = 0; h < NumHalves; h++) begin
        owner_q[h]     <= owner_d[h];
        owner_idx_q[h] <= owner_idx_d[h];
      end
    end
  end

  for (genvar h = 0; h < NumHalves; h++) begin : gen_status
    assign half_free_o[h]  = (owner_q[h] == OwnerFree);
    assign half_proc_o[h]  = (owner_q[h] == OwnerProc);
    assign half_index_o[h] = owner_idx_q[h];
  end

  // --------------------------------------------------------------------------
  // Banks
  // --------------------------------------------------------------------------

  for (genvar h = 0; h < NumHalves; h++) begin : gen_half
    for (genvar b = 0; b < NumStreams; b++) begin : gen_bank
      logic                 in_sel;
      buf_req_t             req;
      logic     [WordW-1:0] rdata;

      assign in_sel = in_req_i[b].en && (in_half_i == 1'(h));
      assign req = in_sel ? in_req_i[b] : proc_req_i[h][b];

      lnt_ram_sp #(
          .Depth(BankDepth),
          .Width(WordW)
      ) u_bank (
          .clk_i  (clk_mem_i),
          .en_i   (req.en),
          .we_i   (req.we),
          .addr_i (req.addr),
          .wdata_i(req.wdata),
          .rdata_o(rdata)
      );

      assign bank_rdata[h][b]   = buf_word_t'(rdata);
      assign proc_rdata_o[h][b] = bank_rdata[h][b];

      // Ingress and processing never share a half
      `LNT_ASSERT(PortCollision_A, !(in_sel && proc_req_i[h][b].en))
      `LNT_ASSERT(ProcWriteOwned_A,
                  proc_req_i[h][b].en && proc_req_i[h][b].we |-> owner_q[h] == OwnerProc)
    end
  end

  // The ingress half stays the same from a read until its data is taken
  for (genvar b = 0; b < NumStreams; b++) begin : gen_in_rdata
    assign in_rdata_o[b] = bank_rdata[in_half_i][b];
    assign in_en[b] = in_req_i[b].en;
    assign in_we[b] = in_req_i[b].en && in_req_i[b].we;
  end

  // --------------------------------------------------------------------------
  // Row exponent table
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_mem_i) begin
    if (rexp_wr_i.we && (32'(rexp_wr_i.row) < MaxRows)) begin
      rexp_q[rexp_wr_half_i][rexp_wr_i.row] <= rexp_wr_i.exponent;
    end
  end

  // Registered read, so the exponent of a row asked for in one cycle is
  // given in the next
  for (genvar l = 0; l < Lanes; l++) begin : gen_rexp_read
    wexp_t rexp_rd_q;

    always_ff @(posedge clk_mem_i) begin
      rexp_rd_q <= (32'(rexp_rd_row_i[l]) < MaxRows) ? rexp_q[rexp_rd_half_i][rexp_rd_row_i[l]] : '0;
    end

    assign rexp_rd_o[l] = rexp_rd_q;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  for (genvar h = 0; h < NumHalves; h++) begin : gen_owner_checks
    `LNT_ASSERT(OwnerLegal_A, owner_q[h] inside {OwnerFree, OwnerIngress, OwnerProc})
    `LNT_ASSERT(ClaimFree_A, claim_i && (claim_half_i == 1'(h)) |-> owner_q[h] == OwnerFree)
    `LNT_ASSERT(HandoverOwned_A, in_handover_i && (in_half_sel_i == 1'(h)) |-> in_match[h])
    `LNT_ASSERT(IngressReleaseOwned_A, in_release_i && (in_half_sel_i == 1'(h)) |-> in_match[h])
    `LNT_ASSERT(NoTwoOwners_A,
                !(claim_i && (claim_half_i == 1'(h)) && (in_handover_i || in_release_i)
                  && (in_half_sel_i == 1'(h))))
    `LNT_COVER(StaleRelease_C, proc_release_i[h] && !proc_match[h])
  end

  `LNT_ASSERT(IngressWriteOwned_A, (|in_we) |-> owner_q[in_half_i] == OwnerIngress)
  `LNT_ASSERT(IngressReadOwned_A, (|in_en) |-> owner_q[in_half_i] == OwnerIngress)
  `LNT_ASSERT(IngressHalfHeld_A, (|(in_en & ~in_we)) |=> $stable(in_half_i))
  `LNT_ASSERT(RexpWriteOwned_A, rexp_wr_i.we |-> owner_q[rexp_wr_half_i] == OwnerProc)
  `LNT_ASSERT_KNOWN(OwnerControlKnown_A, {claim_i, in_handover_i, in_release_i, proc_release_i})

endmodule
