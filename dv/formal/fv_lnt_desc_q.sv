// ============================================================================
// fv_lnt_desc_q.sv : formal harness for lnt_desc_q pool and root slots
// ============================================================================

`include "lnt_assert.svh"

module fv_lnt_desc_q
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams  = 4,
    parameter int unsigned NumContexts = 2,
    parameter int unsigned Depth       = 2
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic                          enable_i,
    input logic        [NumContexts-1:0] ctx_enable_i,
    input logic        [     QuotaW-1:0] quota_i             [NumContexts],
    input ctx_cmd_t                      ctx_cmd_i           [NumContexts],
    input occ_cfg_t                      stage_cfg_i,
    input logic                          root_we_i,
    input context_t                      root_ctx_i,
    input logic        [            5:0] root_index_i,
    input logic        [      RootW-1:0] root_value_i,
    input logic                          data_adv_i,
    input entry_t                        data_adv_entry_i,
    input logic                          ingress_valid_i,
    input entry_t                        ingress_entry_i,
    input occ_status_e                   ingress_status_i,
    input logic        [      Depth-1:0] aborted_i,
    input logic        [      Depth-1:0] settle_i,
    input logic        [      Depth-1:0] det_next_i,
    input logic        [NumContexts-1:0] ctx_stale_i,
    input logic        [NumContexts-1:0] proc_busy_i,
    input logic        [NumContexts-1:0] ingress_open_i,
    input logic        [NumContexts-1:0] ctx_quiet_i,
    input logic                          report_start_i,
    input entry_t                        report_start_entry_i,
    input logic                          commit_i,
    input entry_t                        commit_entry_i,
    input logic        [ WeightSets-1:0] weight_ready_i      [NumContexts],
    input logic                          root_re_i,
    input logic        [  RootSlotW-1:0] root_slot_i,
    input logic        [            5:0] root_rindex_i
);

  localparam int unsigned Slots = Depth + NumContexts;
  localparam int unsigned CtxSelW = (NumContexts > 1) ? $clog2(NumContexts) : 1;

  ctx_state_t                   ctx_state       [NumContexts];
  logic       [NumContexts-1:0] ctx_resetting;
  logic       [NumContexts-1:0] ctx_drop;
  logic       [     QuotaW-1:0] count;
  occ_cfg_t                     entry_cfg       [      Depth];
  logic       [      Depth-1:0] live;
  logic       [      Depth-1:0] waiting;
  logic       [      Depth-1:0] started;
  logic       [      Depth-1:0] older           [      Depth];
  logic                         waiting_aborted;
  logic       [      Depth-1:0] stale;
  logic       [      RootW-1:0] root;

  // The store clock is modelled as always running
  lnt_desc_q #(
      .NumStreams (NumStreams),
      .NumContexts(NumContexts),
      .Depth      (Depth)
  ) u_queue (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clk_store_i         (clk_i),
      .enable_i            (enable_i),
      .ctx_enable_i        (ctx_enable_i),
      .quota_i             (quota_i),
      .ctx_cmd_i           (ctx_cmd_i),
      .stage_cfg_i         (stage_cfg_i),
      .root_we_i           (root_we_i),
      .root_ctx_i          (root_ctx_i),
      .root_index_i        (root_index_i),
      .root_value_i        (root_value_i),
      .ctx_state_o         (ctx_state),
      .ctx_resetting_o     (ctx_resetting),
      .ctx_drop_o          (ctx_drop),
      .ctx_stale_i         (ctx_stale_i),
      .count_o             (count),
      .entry_cfg_o         (entry_cfg),
      .entry_live_o        (live),
      .entry_waiting_o     (waiting),
      .entry_started_o     (started),
      .entry_older_o       (older),
      .waiting_aborted_o   (waiting_aborted),
      .reset_stale_o       (stale),
      .data_adv_i          (data_adv_i),
      .data_adv_entry_i    (data_adv_entry_i),
      .ingress_valid_i     (ingress_valid_i),
      .ingress_ready_i     (1'b1),
      .ingress_entry_i     (ingress_entry_i),
      .ingress_status_i    (ingress_status_i),
      .ingress_discard_i   ('0),
      .ingress_open_i      (ingress_open_i),
      .ingress_held_i      ('0),
      .aborted_i           (aborted_i),
      .settle_i            (settle_i),
      .det_next_i          (det_next_i),
      .abort_miss_i        ('0),
      .proc_busy_i         (proc_busy_i),
      .report_start_i      (report_start_i),
      .report_start_entry_i(report_start_entry_i),
      .commit_i            (commit_i),
      .commit_entry_i      (commit_entry_i),
      .ctx_quiet_i         (ctx_quiet_i),
      .weight_ready_i      (weight_ready_i),
      .root_re_i           (root_re_i),
      .root_slot_i         (root_slot_i),
      .root_rindex_i       (root_rindex_i),
      .root_o              (root)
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
  // Port contracts
  // --------------------------------------------------------------------------

  logic     [NumContexts-1:0] push_bits;
  logic                       push_q;
  occ_cfg_t                   stage_q;
  logic     [      Depth-1:0] resetting_entry;
  logic     [      Depth-1:0] referred_q;
  logic     [      Depth-1:0] referred_d;
  logic     [      Depth-1:0] next_q;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      push_bits[c] = ctx_cmd_i[c].push;
    end
    for (int e = 0; e < Depth; e++) begin
      resetting_entry[e] = ctx_resetting[CtxSelW'(entry_cfg[e].ctx)];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_q  <= 1'b0;
      stage_q <= '0;
    end else begin
      push_q  <= |push_bits;
      stage_q <= stage_cfg_i;
    end
  end

  // Units refer to an occasion from its ingress decision until its report
  // starts, the sequencer settles it or its report is committed. An entry
  // freed by a reset end while still referred to is named stale, and the
  // sequencer keeps that item away from the entry from then on.
  always_comb begin
    referred_d = referred_q & ~settle_i & ~stale;
    if (report_start_i) begin
      referred_d[report_start_entry_i] = 1'b0;
    end
    if (data_adv_i) begin
      referred_d[data_adv_entry_i] = 1'b1;
    end
    if (commit_i) begin
      referred_d[commit_entry_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      referred_q <= '0;
      next_q     <= '0;
    end else begin
      referred_q <= referred_d;
      next_q     <= det_next_i;
    end
  end

  // Same rules as the OnePush_A, PushContext_A, SinglePush_A,
  // StagingStable_A, RootWriteApart_A, RootContext_A, RootValueLegal_A,
  // RootReadSlot_A, AdvanceWaiting_A, StartDecided_A and CommitStarted_A
  // assertions of the pool
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume ((push_bits & (push_bits - 1'b1)) == '0);
      assume (!(|push_bits) || (32'(stage_cfg_i.ctx) < NumContexts &&
                                push_bits[CtxSelW'(stage_cfg_i.ctx)] && !u_queue.done_q));
      assume (!push_q || stage_cfg_i == stage_q);
      assume (!((|push_bits) && root_we_i));
      assume (!root_we_i || (32'(root_ctx_i) < NumContexts && root_value_i != '0 &&
                             root_value_i < RootW'(LraLong)));
      assume (!root_re_i || 32'(root_slot_i) < Slots);
      assume (!data_adv_i || (32'(data_adv_entry_i) < Depth && live[data_adv_entry_i] &&
                              (waiting[data_adv_entry_i] || resetting_entry[data_adv_entry_i])));
      assume (!ingress_valid_i || (32'(ingress_entry_i) < Depth && live[ingress_entry_i]));
      assume (!report_start_i || (32'(report_start_entry_i) < Depth &&
                                  live[report_start_entry_i] && !waiting[report_start_entry_i]));
      assume (!commit_i || (32'(commit_entry_i) < Depth && live[commit_entry_i] &&
                            started[commit_entry_i]));
      assume ((settle_i & ~(live & ~waiting & ~started)) == '0);
    end
  end

  // --------------------------------------------------------------------------
  // Owned slots and pool view
  // --------------------------------------------------------------------------

  logic [Slots-1:0] owned;
  logic [Slots-1:0] staging_mask;
  logic             owned_twice;
  logic             slot_range;
  logic             tags_twice;
  logic             order_broken;
  logic             counts_match;
  logic [Slots-1:0] free_mask;

  assign free_mask = u_queue.free_mask_q;

  always_comb begin
    owned        = '0;
    staging_mask = '0;
    owned_twice  = 1'b0;
    slot_range   = 1'b1;
    tags_twice   = 1'b0;
    order_broken = 1'b0;
    counts_match = 1'b1;
    for (int c = 0; c < NumContexts; c++) begin
      int n;
      slot_range &= 32'(u_queue.staging_q[c]) < Slots;
      if (staging_mask[u_queue.staging_q[c]]) begin
        owned_twice = 1'b1;
      end
      staging_mask[u_queue.staging_q[c]] = 1'b1;
      n = 0;
      for (int e = 0; e < Depth; e++) begin
        if (live[e] && entry_cfg[e].ctx == context_t'(c)) begin
          n++;
        end
      end
      counts_match &= int'(u_queue.count_q[c]) == n;
    end
    for (int e = 0; e < Depth; e++) begin
      if (live[e]) begin
        slot_range &= 32'(entry_cfg[e].root_slot) < Slots;
        slot_range &= 32'(entry_cfg[e].ctx) < NumContexts;
        if (owned[entry_cfg[e].root_slot]) begin
          owned_twice = 1'b1;
        end
        owned[entry_cfg[e].root_slot] = 1'b1;
        for (int other = 0; other < Depth; other++) begin
          if (other != e && live[other]) begin
            if (older[e][other] == older[other][e]) begin
              order_broken = 1'b1;
            end
            if (entry_cfg[other].ctx == entry_cfg[e].ctx &&
                entry_cfg[other].tag == entry_cfg[e].tag) begin
              tags_twice = 1'b1;
            end
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic slots_partition;
  logic pool_apart;
  logic count_bound;
  logic free_unreferred;
  logic next_kept;

  assign slots_partition = (owned & free_mask) == '0 && (staging_mask & (owned | free_mask)) == '0
      && (owned | free_mask | staging_mask) == '1;
  assign pool_apart = (waiting & ~live) == '0;
  assign count_bound = count <= QuotaW'(Depth);
  assign free_unreferred = (referred_q & ~live) == '0;
  // The pool sees the job next to leave the detector one cycle late
  assign next_kept = (stale & next_q) == '0;

  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      assert (slot_range);
      assert (!owned_twice);
      assert (slots_partition);
      assert (pool_apart);
      assert (counts_match);
      assert (count_bound);
      assert (!tags_twice);
      assert (!order_broken);
      assert (free_unreferred);
      assert (next_kept);
    end
  end

  `LNT_ASSERT(SlotRange_A, slot_range)
  `LNT_ASSERT(SlotOwnedOnce_A, !owned_twice)
  `LNT_ASSERT(SlotsPartition_A, slots_partition)
  `LNT_ASSERT(PoolApart_A, pool_apart)
  `LNT_ASSERT(CountsMatch_A, counts_match)
  `LNT_ASSERT(CountBound_A, count_bound)
  `LNT_ASSERT(TagsDistinct_A, !tags_twice)
  `LNT_ASSERT(AgeOrder_A, !order_broken)
  `LNT_ASSERT(FreeUnreferred_A, free_unreferred)
  `LNT_ASSERT(NextNotStale_A, next_kept)

endmodule
