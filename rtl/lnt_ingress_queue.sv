// ============================================================================
// lnt_ingress_queue.sv : waiting descriptors, buffer halves and ingress strobes
// ============================================================================

`include "lnt_assert.svh"

module lnt_ingress_queue
  import lnt_prach_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    // descriptor queue
    input  occ_cfg_t                  entry_cfg_i  [QueueDepth],
    input  logic     [   QueueIdxW:0] wr_ptr_i,
    input  logic     [   QueueIdxW:0] data_ptr_i,
    input  logic     [QueueDepth-1:0] aborted_i,
    output logic                      data_adv_o,
    output logic                      discard_o,
    // waiting head against the beat at the slice output
    input  logic     [      TagW-1:0] beat_tag_i,
    output logic     [ QueueIdxW-1:0] head_idx_o,
    output logic                      head_valid_o,
    output logic     [      TagW-1:0] head_tag_o,
    output logic                      head_abort_o,
    output logic                      head_match_o,
    output logic                      later_match_o,
    // buffer halves
    input  logic     [           1:0] half_free_i,
    output logic                      half_avail_o,
    output logic                      half_pick_o,
    // strobes decided by the packet control
    input  logic                      data_adv_i,
    input  logic                      claim_i,
    input  logic                      discard_i,
    input  logic                      handover_i,
    input  logic                      release_i,
    input  logic                      pkt_half_i,
    input  logic     [      TagW-1:0] pkt_tag_i,
    input  logic     [ QueueIdxW-1:0] pkt_idx_i,
    // buffer ownership
    output logic                      claim_o,
    output logic                      claim_half_o,
    output logic     [      TagW-1:0] claim_tag_o,
    output logic     [ QueueIdxW-1:0] claim_index_o,
    output logic                      handover_o,
    output logic                      release_o,
    output logic                      own_half_o,
    output logic     [      TagW-1:0] own_tag_o,
    output logic     [ QueueIdxW-1:0] own_index_o
);

  logic [ QueueIdxW-1:0] head_idx;
  logic                  head_valid;
  logic [   QueueIdxW:0] waiting_count;
  logic [QueueDepth-1:0] waiting;
  logic [QueueDepth-1:0] tag_hit;
  logic [           1:0] half_open;
  logic                  half_pick;
  logic                  data_adv_q;
  logic                  claim_q;
  logic                  discard_q;
  logic                  handover_q;
  logic                  release_q;
  logic                  claim_half_q;
  logic [      TagW-1:0] claim_tag_q;
  logic [ QueueIdxW-1:0] claim_idx_q;
  logic                  own_half_q;
  logic [      TagW-1:0] own_tag_q;
  logic [ QueueIdxW-1:0] own_idx_q;

  // --------------------------------------------------------------------------
  // Waiting descriptors
  // --------------------------------------------------------------------------

  // The queue sees an advance one cycle after it is decided, so the advance
  // in flight is added here to keep one resolution per cycle
  assign head_idx = data_ptr_i[QueueIdxW-1:0] + QueueIdxW'(data_adv_q);
  assign waiting_count = wr_ptr_i - data_ptr_i - (QueueIdxW + 1)'(data_adv_q);
  assign head_valid = (waiting_count != '0);

  // A packet is matched on the tag of the beat at the slice output
  always_comb begin
    for (int i = 0; i < QueueDepth; i++) begin
      logic [QueueIdxW:0] offset;
      offset = {1'b0, QueueIdxW'(QueueIdxW'(i) - head_idx)};
      waiting[i] = (offset < waiting_count);
      tag_hit[i] = (entry_cfg_i[i].tag == beat_tag_i);
    end
  end

  assign head_idx_o    = head_idx;
  assign head_valid_o  = head_valid;
  assign head_tag_o    = entry_cfg_i[head_idx].tag;
  assign head_abort_o  = head_valid && aborted_i[head_idx];
  assign head_match_o  = head_valid && (entry_cfg_i[head_idx].tag == beat_tag_i);
  assign later_match_o = |(waiting & tag_hit & ~(QueueDepth'(1) << head_idx));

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

  // Every strobe leaves from a flop together with the identity it refers to,
  // so no port of this unit depends on another port in the same cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_adv_q   <= 1'b0;
      claim_q      <= 1'b0;
      claim_half_q <= 1'b0;
      claim_tag_q  <= '0;
      claim_idx_q  <= '0;
      discard_q    <= 1'b0;
      handover_q   <= 1'b0;
      release_q    <= 1'b0;
      own_half_q   <= 1'b0;
      own_tag_q    <= '0;
      own_idx_q    <= '0;
    end else begin
      data_adv_q <= data_adv_i;
      claim_q    <= claim_i;
      discard_q  <= discard_i;
      handover_q <= handover_i;
      release_q  <= release_i;
      if (claim_i) begin
        claim_half_q <= half_pick;
        claim_tag_q  <= beat_tag_i;
        claim_idx_q  <= head_idx;
      end
      if (handover_i || release_i) begin
        own_half_q <= pkt_half_i;
        own_tag_q  <= pkt_tag_i;
        own_idx_q  <= pkt_idx_i;
      end
    end
  end

  assign data_adv_o    = data_adv_q;
  assign claim_o       = claim_q;
  assign claim_half_o  = claim_half_q;
  assign claim_tag_o   = claim_tag_q;
  assign claim_index_o = claim_idx_q;
  assign discard_o     = discard_q;
  assign handover_o    = handover_q;
  assign release_o     = release_q;
  assign own_half_o    = own_half_q;
  assign own_tag_o     = own_tag_q;
  assign own_index_o   = own_idx_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(AdvanceOnlyWaiting_A, data_adv_i |-> head_valid)
  `LNT_ASSERT(ClaimNeedsHalf_A, claim_i |-> half_open[half_pick])
  `LNT_ASSERT(ClaimNotRepeated_A, claim_q |-> !claim_i)
  `LNT_ASSERT(HandoverOrRelease_A, !(handover_i && release_i))

endmodule
