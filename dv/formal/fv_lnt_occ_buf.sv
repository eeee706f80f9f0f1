// ============================================================================
// fv_lnt_occ_buf.sv : formal harness for lnt_occ_buf owner records
// ============================================================================

`include "lnt_assert.svh"

module fv_lnt_occ_buf
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams = 2
) (
    input logic           clk_i,
    input logic           rst_ni,
    input buf_req_t       in_req_i            [NumStreams],
    input logic           in_half_i,
    input buf_req_t       proc_req_i          [         2][NumStreams],
    input rexp_wr_t       rexp_wr_i,
    input logic           rexp_wr_half_i,
    input logic           claim_i,
    input logic           claim_half_i,
    input entry_t         claim_index_i,
    input logic           in_handover_i,
    input logic           in_release_i,
    input logic           in_half_sel_i,
    input entry_t         in_index_i,
    input logic     [1:0] proc_release_i,
    input entry_t         proc_release_index_i[         2]
);

  localparam int unsigned NumHalves = 2;
  localparam logic [1:0] OwnerFree = 2'd0;
  localparam logic [1:0] OwnerIngress = 2'd1;
  localparam logic [1:0] OwnerProc = 2'd2;

  buf_word_t            proc_rdata [         2] [NumStreams];
  buf_word_t            in_rdata   [NumStreams];
  wexp_t                rexp_rd    [         2];
  logic      [RowW-1:0] rexp_rd_row[         2];
  logic      [     1:0] half_free;

  assign rexp_rd_row[0] = '0;
  assign rexp_rd_row[1] = '0;

  lnt_occ_buf #(
      .NumStreams(NumStreams),
      .Lanes     (2)
  ) u_buf (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .clk_mem_i     (clk_i),
      .in_req_i      (in_req_i),
      .in_half_i     (in_half_i),
      .in_rdata_o    (in_rdata),
      .proc_req_i    (proc_req_i),
      .proc_rdata_o  (proc_rdata),
      .rexp_wr_i     (rexp_wr_i),
      .rexp_wr_half_i(rexp_wr_half_i),
      .rexp_rd_half_i(1'b0),
      .rexp_rd_row_i (rexp_rd_row),
      .rexp_rd_o     (rexp_rd),
      .claim_i       (claim_i),
      .claim_half_i  (claim_half_i),

      .claim_index_i(claim_index_i),
      .in_handover_i(in_handover_i),
      .in_release_i (in_release_i),
      .in_half_sel_i(in_half_sel_i),

      .in_index_i    (in_index_i),
      .proc_release_i(proc_release_i),

      .proc_release_index_i(proc_release_index_i),
      .half_free_o         (half_free),
      .half_proc_o         (),
      .half_index_o        ()
  );

  // --------------------------------------------------------------------------
  // Reset
  // --------------------------------------------------------------------------

  // The solver starts from an arbitrary state, so the first cycle is held in
  // reset. This is the only register that relies on an initial value.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // --------------------------------------------------------------------------
  // Owner records and bank requests
  // --------------------------------------------------------------------------

  logic     [1:0] owner      [NumHalves];
  entry_t         owner_index[NumHalves];
  buf_req_t       bank_req   [NumHalves] [NumStreams];
  logic           bank_in_sel[NumHalves] [NumStreams];

  for (genvar h = 0; h < NumHalves; h++) begin : gen_probe
    assign owner[h]       = u_buf.owner_q[h];

    assign owner_index[h] = u_buf.owner_idx_q[h];
    for (genvar b = 0; b < NumStreams; b++) begin : gen_bank
      assign bank_req[h][b]    = u_buf.gen_half[h].gen_bank[b].req;
      assign bank_in_sel[h][b] = u_buf.gen_half[h].gen_bank[b].in_sel;
    end
  end

  // --------------------------------------------------------------------------
  // Previous cycle
  // --------------------------------------------------------------------------

  logic                   past_valid_q;
  logic   [          1:0] owner_q        [NumHalves];
  entry_t                 owner_index_q  [NumHalves];
  logic   [NumHalves-1:0] claim_q;
  logic   [NumHalves-1:0] handover_q;
  logic   [NumHalves-1:0] in_release_q;
  logic   [NumHalves-1:0] proc_release_q;
  entry_t                 claim_index_q;
  logic   [NumHalves-1:0] in_named;
  logic   [NumHalves-1:0] proc_named;

  // A request counts only if it names the owner's queue entry
  for (genvar h = 0; h < NumHalves; h++) begin : gen_named
    assign in_named[h]   = (in_half_sel_i == 1'(h)) && (in_index_i == owner_index[h]);
    assign proc_named[h] = proc_release_index_i[h] == owner_index[h];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q   <= 1'b0;
      claim_q        <= '0;
      handover_q     <= '0;
      in_release_q   <= '0;
      proc_release_q <= '0;

      claim_index_q  <= '0;
      for (int h = 0; h < NumHalves; h++) begin
        owner_q[h]       <= OwnerFree;

        owner_index_q[h] <= '0;
      end
    end else begin
      past_valid_q  <= 1'b1;

      claim_index_q <= claim_index_i;
      for (int h = 0; h < NumHalves; h++) begin
        owner_q[h]        <= owner[h];

        owner_index_q[h]  <= owner_index[h];
        claim_q[h]        <= claim_i && (claim_half_i == 1'(h));
        handover_q[h]     <= in_handover_i && in_named[h];
        in_release_q[h]   <= in_release_i && in_named[h];
        proc_release_q[h] <= proc_release_i[h] && proc_named[h];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Port contracts
  // --------------------------------------------------------------------------

  // Ingress reads and writes only a half it owns and processing port h
  // writes only half h while it owns it. Both are checked in simulation on
  // the other side.
  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int b = 0; b < NumStreams; b++) begin
        assume (!in_req_i[b].en || owner[in_half_i] == OwnerIngress);
      end
      for (int h = 0; h < NumHalves; h++) begin
        for (int b = 0; b < NumStreams; b++) begin
          assume (!(proc_req_i[h][b].en && proc_req_i[h][b].we) || owner[h] == OwnerProc);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic [NumHalves-1:0] owner_legal;
  logic [NumHalves-1:0] claim_legal;
  logic [NumHalves-1:0] handover_legal;
  logic [NumHalves-1:0] release_legal;
  logic [NumHalves-1:0] record_stable;
  logic [NumHalves-1:0] free_flag_legal;
  logic [NumHalves-1:0] write_owned;

  always_comb begin
    for (int h = 0; h < NumHalves; h++) begin
      owner_legal[h] = owner[h] != 2'd3;
      claim_legal[h] = !past_valid_q || owner[h] != OwnerIngress || owner_q[h] == OwnerIngress
          || (owner_q[h] == OwnerFree && claim_q[h] && owner_index[h] == claim_index_q);
      handover_legal[h] = !past_valid_q || owner[h] != OwnerProc || owner_q[h] == OwnerProc
          || (owner_q[h] == OwnerIngress && handover_q[h]);
      release_legal[h] = !past_valid_q || owner[h] != OwnerFree || owner_q[h] == OwnerFree
          || (owner_q[h] == OwnerIngress && in_release_q[h])
          || (owner_q[h] == OwnerProc && proc_release_q[h]);
      record_stable[h] = !past_valid_q || owner_q[h] == OwnerFree
          || owner_index[h] == owner_index_q[h];
      free_flag_legal[h] = half_free[h] == (owner[h] == OwnerFree);
      write_owned[h] = 1'b1;
      for (int b = 0; b < NumStreams; b++) begin
        if (bank_req[h][b].en && bank_req[h][b].we) begin
          write_owned[h] &= bank_in_sel[h][b] ? (owner[h] == OwnerIngress) :
              (owner[h] == OwnerProc);
        end
      end
    end
  end

  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      assert (owner_legal == '1);
      assert (claim_legal == '1);
      assert (handover_legal == '1);
      assert (release_legal == '1);
      assert (record_stable == '1);
      assert (free_flag_legal == '1);
      assert (write_owned == '1);
    end
  end

  `LNT_ASSERT(OneOwner_A, owner_legal == '1)
  `LNT_ASSERT(ClaimOnlyFree_A, claim_legal == '1)
  `LNT_ASSERT(HandoverByOwner_A, handover_legal == '1)
  `LNT_ASSERT(ReleaseByOwner_A, release_legal == '1)
  `LNT_ASSERT(RecordStable_A, record_stable == '1)
  `LNT_ASSERT(FreeFlag_A, free_flag_legal == '1)
  `LNT_ASSERT(WriteOwned_A, write_owned == '1)

endmodule
