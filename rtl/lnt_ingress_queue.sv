// ============================================================================
// lnt_ingress_queue.sv : waiting descriptors, buffer halves and ingress strobes
// ============================================================================

`include "lnt_assert.svh"

module lnt_ingress_queue
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumContexts = MaxContexts
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // descriptor pool
    input  occ_cfg_t                   entry_cfg_i     [QueueDepth],
    input  logic     [ QueueDepth-1:0] entry_waiting_i,
    input  logic     [ QueueDepth-1:0] entry_older_i   [QueueDepth],
    input  logic     [ QueueDepth-1:0] aborted_i,
    output logic                       data_adv_o,
    output entry_t                     data_adv_entry_o,
    input  logic     [ QueueDepth-1:0] pending_i,
    input  logic     [ QueueDepth-1:0] held_i,
    // match of the beat at the slice output
    input  context_t                   beat_ctx_i,
    input  logic     [       TagW-1:0] beat_tag_i,
    output logic                       match_o,
    output entry_t                     match_idx_o,
    output logic     [ QueueDepth-1:0] skip_o,
    output logic     [NumContexts-1:0] head_beam_o,
    output logic                       beat_held_o,
    // aborted waiting entries
    output logic                       abort_valid_o,
    output logic     [ QueueDepth-1:0] abort_o,
    // buffer halves
    input  logic     [            1:0] half_free_i,
    output logic                       half_avail_o,
    output logic                       half_pick_o,
    // strobes decided by the packet control
    input  logic                       data_adv_i,
    input  entry_t                     data_adv_entry_i,
    input  logic                       claim_i,
    input  logic                       handover_i,
    input  logic                       release_i,
    input  logic                       pkt_half_i,
    input  entry_t                     pkt_idx_i,
    // buffer ownership
    output logic                       claim_o,
    output logic                       claim_half_o,
    output entry_t                     claim_index_o,
    output logic                       handover_o,
    output logic                       release_o,
    output logic                       own_half_o,
    output entry_t                     own_index_o
);


  logic   [QueueDepth-1:0] waiting;
  logic   [QueueDepth-1:0] in_ctx           [NumContexts];
  logic   [QueueDepth-1:0] head_onehot      [NumContexts];
  logic   [QueueDepth-1:0] older_than       [ QueueDepth];
  logic   [QueueDepth-1:0] tag_hit;
  logic   [QueueDepth-1:0] beat_cand;
  logic   [QueueDepth-1:0] match_hit;
  logic   [QueueDepth-1:0] held_upto;
  logic   [QueueDepth-1:0] skip;
  logic   [QueueDepth-1:0] abort_wait;
  entry_t                  match_idx;
  logic   [           1:0] half_open;
  logic                    half_pick;
  logic                    data_adv_q;
  entry_t                  data_adv_entry_q;
  logic                    claim_q;
  logic                    handover_q;
  logic                    release_q;
  logic                    claim_half_q;
  entry_t                  claim_idx_q;
  logic                    own_half_q;
  entry_t                  own_idx_q;

  // --------------------------------------------------------------------------
  // Waiting descriptors
  // --------------------------------------------------------------------------

  // The pool sees an advance one cycle after it is decided, and the entries
  // decided without data are advanced one per cycle after their decision.
  // Both are taken out here, so that no entry is decided twice.
  always_comb begin
    waiting = entry_waiting_i & ~pending_i;
    if (data_adv_q) begin
      waiting[data_adv_entry_q] = 1'b0;
    end
  end

  // The head of a context is its oldest waiting entry, found by the age
  // matrix of the pool
  always_comb begin
    for (int e = 0; e < QueueDepth; e++) begin
      for (int i = 0; i < QueueDepth; i++) begin
        older_than[e][i] = entry_older_i[i][e];
      end
      tag_hit[e] = entry_cfg_i[e].tag == beat_tag_i;
    end
    for (int c = 0; c < NumContexts; c++) begin
      for (int e = 0; e < QueueDepth; e++) begin
        in_ctx[c][e] = waiting[e] && (entry_cfg_i[e].ctx == context_t'(c));
      end
      for (int e = 0; e < QueueDepth; e++) begin
        head_onehot[c][e] = in_ctx[c][e] && ((in_ctx[c] & older_than[e]) == '0);
      end
      head_beam_o[c] = 1'b0;
      for (int e = 0; e < QueueDepth; e++) begin
        if (head_onehot[c][e] && entry_cfg_i[e].ports_log2 != '0) begin
          head_beam_o[c] = 1'b1;
        end
      end
    end
  end

  // A context number at or above NumContexts has no waiting entry. The
  // queued descriptors of a context have distinct tags, so at most one
  // matches, and every waiting entry of the context older than it is skipped.
  always_comb begin
    beat_cand = '0;
    for (int c = 0; c < NumContexts; c++) begin
      if (beat_ctx_i == context_t'(c)) begin
        beat_cand = in_ctx[c];
      end
    end
    match_hit = beat_cand & tag_hit;
    match_idx = '0;
    for (int e = 0; e < QueueDepth; e++) begin
      skip[e] = beat_cand[e] && ((entry_older_i[e] & match_hit) != '0);
      if (match_hit[e]) begin
        match_idx = match_idx | entry_t'(e);
      end
    end
  end

  assign match_o     = match_hit != '0;
  assign match_idx_o = match_idx;
  assign skip_o      = skip;

  // A waiting entry whose previous occasion still has a result inside the
  // ingress was freed by a context reset and pushed again. It is not decided
  // until that result has left, because the owed state, the result order and
  // the lock release of the pool all name the entry. A first beat waits only
  // when its decision touches such an entry, as its match or as an older
  // entry that it skips. held_upto[m] is set when entry m or an older waiting
  // entry of its context is held. It does not depend on the beat, so the tag
  // compare meets it only in the last AND-OR.
  always_comb begin
    for (int m = 0; m < QueueDepth; m++) begin
      logic [QueueDepth-1:0] reach;
      for (int h = 0; h < QueueDepth; h++) begin
        reach[h] = (older_than[m][h] || (h == m)) && (entry_cfg_i[h].ctx == entry_cfg_i[m].ctx);
      end
      held_upto[m] = (waiting & held_i & reach) != '0;
    end
  end

  assign beat_held_o   = (match_hit & held_upto) != '0;

  // An aborted waiting entry is the head of its own context, because the
  // abort takes the oldest entry whose report has not started
  assign abort_wait    = waiting & ~held_i & aborted_i;
  assign abort_valid_o = abort_wait != '0;
  assign abort_o       = abort_wait;

  // --------------------------------------------------------------------------
  // Buffer halves
  // --------------------------------------------------------------------------

  // A half claimed in the previous cycle still shows as free
  always_comb begin
    half_open = half_free_i;
    if (claim_q) begin
      half_open[claim_half_q] = 1'b0;
    end
  end

  assign half_pick    = !half_open[0];
  assign half_avail_o = |half_open;
  assign half_pick_o  = half_pick;

  // --------------------------------------------------------------------------
  // Strobes to the queue and the buffer
  // --------------------------------------------------------------------------

  // Every strobe leaves from a flop together with the entry it refers to,
  // so no port of this unit depends on another port in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_adv_q       <= 1'b0;
      data_adv_entry_q <= '0;
      claim_q          <= 1'b0;
      claim_half_q     <= 1'b0;
      claim_idx_q      <= '0;
      handover_q       <= 1'b0;
      release_q        <= 1'b0;
      own_half_q       <= 1'b0;
      own_idx_q        <= '0;
    end else begin
      data_adv_q <= data_adv_i;
      claim_q    <= claim_i;
      handover_q <= handover_i;
      release_q  <= release_i;
      if (data_adv_i) begin
        data_adv_entry_q <= data_adv_entry_i;
      end
      if (claim_i) begin
        claim_half_q <= half_pick;
        claim_idx_q  <= match_idx;
      end
      if (handover_i || release_i) begin
        own_half_q <= pkt_half_i;
        own_idx_q  <= pkt_idx_i;
      end
    end
  end

  assign data_adv_o       = data_adv_q;
  assign data_adv_entry_o = data_adv_entry_q;
  assign claim_o          = claim_q;
  assign claim_half_o     = claim_half_q;
  assign claim_index_o    = claim_idx_q;
  assign handover_o       = handover_q;
  assign release_o        = release_q;
  assign own_half_o       = own_half_q;
  assign own_index_o      = own_idx_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(AdvanceOnlyWaiting_A,
              data_adv_i |-> waiting[data_adv_entry_i] || pending_i[data_adv_entry_i])
  `LNT_ASSERT(ClaimNeedsHalf_A, claim_i |-> half_open[half_pick])
  `LNT_ASSERT(ClaimNotRepeated_A, claim_q |-> !claim_i)
  `LNT_ASSERT(HandoverOrRelease_A, !(handover_i && release_i))
  `LNT_ASSERT(OneMatch_A, $onehot0(match_hit))
  `LNT_ASSERT(HeldByDecision_A, beat_held_o == (((skip | match_hit) & held_i) != '0))
  `LNT_COVER(AbortWaitingTwo_C, $countones(abort_wait) > 1)
  `LNT_COVER(WaitingEntryHeld_C, (waiting & held_i) != '0)
  `LNT_COVER(HeldYoungerPassed_C,
             match_o && !beat_held_o && (beat_cand & held_i & entry_older_i[match_idx]) != '0)

  for (genvar c = 0; c < NumContexts; c++) begin : gen_head_check
    `LNT_ASSERT(OneHeadPerContext_A, $onehot0(head_onehot[c]))
  end

endmodule
