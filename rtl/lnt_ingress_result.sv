// ============================================================================
// lnt_ingress_result.sv : ingress results in processing order
// ============================================================================

`include "lnt_assert.svh"

module lnt_ingress_result
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumContexts = MaxContexts
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // descriptor pool
    input  occ_cfg_t                        entry_cfg_i   [QueueDepth],
    input  logic          [ QueueDepth-1:0] entry_older_i [QueueDepth],
    // outcomes decided without data
    input  logic                            start_i,
    input  logic          [ QueueDepth-1:0] skip_i,
    input  logic          [ QueueDepth-1:0] aborted_i,
    output logic          [ QueueDepth-1:0] pending_o,
    output logic          [NumContexts-1:0] ctx_pending_o,
    output logic                            owed_o,
    output logic          [ QueueDepth-1:0] owed_entries_o,
    // background advance towards the pool
    output logic                            adv_valid_o,
    output entry_t                          adv_entry_o,
    input  logic                            adv_grant_i,
    // packet result
    input  logic                            pkt_decide_i,
    input  logic                            pkt_open_i,
    input  logic                            pkt_valid_i,
    input  ingress_done_t                   pkt_result_i,
    output logic                            pkt_take_o,
    // occasion results
    output logic                            done_valid_o,
    input  logic                            done_ready_i,
    output ingress_done_t                   done_o
);

  logic          [QueueDepth-1:0] older_than   [QueueDepth];
  logic          [QueueDepth-1:0] missing_q;
  logic          [QueueDepth-1:0] decided;
  logic          [QueueDepth-1:0] head;
  entry_t                         head_idx;
  logic                           head_ready;
  logic                           pkt_first;
  logic                           out_free;
  logic                           emit;
  logic          [QueueDepth-1:0] emit_bit;
  logic          [QueueDepth-1:0] adv_bit;
  entry_t                         adv_idx;
  logic          [QueueDepth-1:0] owed_d;
  logic          [QueueDepth-1:0] owed_q;
  logic          [QueueDepth-1:0] pending_d;
  logic          [QueueDepth-1:0] pending_q;
  logic          [QueueDepth-1:0] abort_d;
  logic          [QueueDepth-1:0] abort_q;
  logic          [QueueDepth-1:0] prior_d      [QueueDepth];
  logic          [QueueDepth-1:0] prior_q      [QueueDepth];
  logic          [QueueDepth-1:0] pkt_prior_d;
  logic          [QueueDepth-1:0] pkt_prior_q;
  logic                           done_valid_d;
  logic                           done_valid_q;
  ingress_done_t                  done_d;
  ingress_done_t                  done_q;

  // --------------------------------------------------------------------------
  // Order of the owed results
  // --------------------------------------------------------------------------

  // prior_q[e] marks the owed entries decided before entry e. Entries
  // decided in one cycle are ordered by push age, which is the push order
  // within a context. The entries skipped by a packet start are taken in
  // from a flop, to keep the start decision off this matrix, and go ahead
  // of an abort taken in the same cycle, which was decided a cycle later.
  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      for (int i = 0; i < QueueDepth; i++) begin
        older_than[e][i] = entry_older_i[i][e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      missing_q <= '0;
    end else begin
      missing_q <= start_i ? skip_i : '0;
    end
  end

  assign decided = missing_q | aborted_i;

  always_comb begin
    head_idx = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      head[e] = owed_q[e] && ((prior_q[e] & owed_q) == '0);
      if (head[e]) begin
        head_idx = head_idx | entry_t'(e);
      end
    end
  end

  // A result leaves only after its advance, so the pool never sees a result
  // of an entry that it still counts as waiting
  assign head_ready = (head & ~pending_q) != '0;

  // The packet result follows the owed results decided before it
  assign pkt_first  = (pkt_prior_q & owed_q) != '0;
  assign out_free   = !done_valid_q || done_ready_i;
  assign emit       = out_free && head_ready && (!pkt_open_i || pkt_first);
  assign pkt_take_o = out_free && pkt_valid_i && !pkt_first;
  assign emit_bit   = emit ? head : '0;

  // --------------------------------------------------------------------------
  // Background advance
  // --------------------------------------------------------------------------

  always_comb begin
    adv_idx = '0;
    for (int e = QueueDepth - 1; e >= 0; e--) begin
      if (pending_q[e]) begin
        adv_idx = entry_t'(e);
      end
    end
    adv_bit = '0;
    if (adv_grant_i && (pending_q != '0)) begin
      adv_bit[adv_idx] = 1'b1;
    end
  end

  assign adv_valid_o = pending_q != '0;
  assign adv_entry_o = adv_idx;

  // --------------------------------------------------------------------------
  // Owed state
  // --------------------------------------------------------------------------

  always_comb begin
    owed_d      = (owed_q & ~emit_bit) | decided;
    pending_d   = (pending_q & ~adv_bit) | decided;
    abort_d     = (abort_q & ~decided) | aborted_i;
    pkt_prior_d = pkt_prior_q & ~emit_bit;
    if (pkt_decide_i) begin
      pkt_prior_d = (owed_q & ~emit_bit) | decided;
    end
    for (int e = 0; e < QueueDepth; e++) begin
      prior_d[e] = prior_q[e] & ~emit_bit;
      if (aborted_i[e]) begin
        prior_d[e] = (owed_q & ~emit_bit) | missing_q | (aborted_i & older_than[e]);
      end else if (missing_q[e]) begin
        prior_d[e] = (owed_q & ~emit_bit) | (missing_q & older_than[e]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q      <= '0;
      pending_q   <= '0;
      abort_q     <= '0;
      pkt_prior_q <= '0;
      for (int e = 0; e < QueueDepth; e++) begin
        prior_q[e] <= '0;
      end
    end else begin
      owed_q      <= owed_d;
      pending_q   <= pending_d;
      abort_q     <= abort_d;
      pkt_prior_q <= pkt_prior_d;
      for (int e = 0; e < QueueDepth; e++) begin
        prior_q[e] <= prior_d[e];
      end
    end
  end

  assign pending_o = pending_q | missing_q;
  assign owed_o    = (owed_q != '0) || done_valid_q;
  assign owed_entries_o = owed_q;

  // A context reset waits for the advances of its entries
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_pending_o[c] = 1'b0;
      for (int e = 0; e < QueueDepth; e++) begin
        if (pending_o[e] && (entry_cfg_i[e].ctx == context_t'(c))) begin
          ctx_pending_o[c] = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Result register
  // --------------------------------------------------------------------------

  always_comb begin
    done_valid_d = done_valid_q && !done_ready_i;
    done_d       = done_q;
    if (emit) begin
      done_valid_d      = 1'b1;
      done_d.entry      = head_idx;
      done_d.half       = 1'b0;
      done_d.status     = abort_q[head_idx] ? ST_ABORTED : ST_MISSING_DATA;
      done_d.sat_count  = '0;
      done_d.stream_exp = '0;
    end else if (pkt_take_o) begin
      done_valid_d = 1'b1;
      done_d       = pkt_result_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_q       <= '0;
    end else begin
      done_valid_q <= done_valid_d;
      done_q       <= done_d;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o       = done_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(DoneStable_A, done_valid_q && !done_ready_i |=> done_valid_q && $stable(done_q))
  `LNT_ASSERT(OneResultSource_A, !(emit && pkt_take_o))
  `LNT_ASSERT(OneHead_A, $onehot0(head))
  `LNT_ASSERT(HeadWhileOwed_A, (owed_q != '0) |-> (head != '0))
  `LNT_ASSERT(DecidedOnce_A, (decided & owed_q) == '0)
  `LNT_ASSERT(NoDoubleDecision_A, (missing_q & aborted_i) == '0)
  `LNT_ASSERT(SkipOnlyWaiting_A, start_i |-> (skip_i & pending_o) == '0)
  `LNT_ASSERT(PendingOwed_A, (pending_q & ~owed_q) == '0)
  `LNT_ASSERT(PacketAfterDecision_A, pkt_valid_i |-> pkt_open_i)
  `LNT_COVER(OwedAheadOfPacket_C, pkt_valid_i && pkt_first && emit)
  `LNT_COVER(OwedBehindPacket_C, pkt_valid_i && !pkt_first && (owed_q != '0))

endmodule
