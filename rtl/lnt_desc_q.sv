// ============================================================================
// lnt_desc_q.sv : descriptor pool, push checks and root lists
// ============================================================================

`include "lnt_assert.svh"

module lnt_desc_q
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams  = 16,
    parameter int unsigned NumContexts = MaxContexts,
    parameter int unsigned Depth       = QueueDepth
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          clk_store_i,
    // register file
    input  logic                          enable_i,
    input  logic        [NumContexts-1:0] ctx_enable_i,
    input  logic        [     QuotaW-1:0] quota_i             [NumContexts],
    input  ctx_cmd_t                      ctx_cmd_i           [NumContexts],
    input  occ_cfg_t                      stage_cfg_i,
    input  logic                          root_we_i,
    input  context_t                      root_ctx_i,
    input  logic        [            5:0] root_index_i,
    input  logic        [      RootW-1:0] root_value_i,
    output ctx_state_t                    ctx_state_o         [NumContexts],
    output logic        [NumContexts-1:0] ctx_resetting_o,
    output logic        [NumContexts-1:0] ctx_drop_o,
    input  logic        [NumContexts-1:0] ctx_stale_i,
    output logic        [     QuotaW-1:0] count_o,
    // entry state for the ingress and the sequencer
    output occ_cfg_t                      entry_cfg_o         [      Depth],
    output logic        [      Depth-1:0] entry_live_o,
    output logic        [      Depth-1:0] entry_waiting_o,
    output logic        [      Depth-1:0] entry_started_o,
    output logic        [      Depth-1:0] entry_older_o       [      Depth],
    output logic                          waiting_aborted_o,
    output logic        [      Depth-1:0] reset_stale_o,
    // ingress
    input  logic                          data_adv_i,
    input  entry_t                        data_adv_entry_i,
    input  logic                          ingress_valid_i,
    input  logic                          ingress_ready_i,
    input  entry_t                        ingress_entry_i,
    input  occ_status_e                   ingress_status_i,
    input  logic        [NumContexts-1:0] ingress_discard_i,
    input  logic        [NumContexts-1:0] ingress_open_i,
    input  logic        [      Depth-1:0] ingress_held_i,
    // sequencer and report path
    input  logic        [      Depth-1:0] aborted_i,
    input  logic        [      Depth-1:0] settle_i,
    input  logic        [      Depth-1:0] det_next_i,
    input  logic        [NumContexts-1:0] abort_miss_i,
    input  logic        [NumContexts-1:0] proc_busy_i,
    input  logic                          report_start_i,
    input  entry_t                        report_start_entry_i,
    input  logic                          commit_i,
    input  entry_t                        commit_entry_i,
    input  logic        [NumContexts-1:0] ctx_quiet_i,
    // weight sets
    input  logic        [ WeightSets-1:0] weight_ready_i      [NumContexts],
    // root list read port (correlator)
    input  logic                          root_re_i,
    input  logic        [  RootSlotW-1:0] root_slot_i,
    input  logic        [            5:0] root_rindex_i,
    output logic        [      RootW-1:0] root_o
);

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned Slots = Depth + NumContexts;
  localparam int unsigned CtxSelW = (NumContexts > 1) ? $clog2(NumContexts) : 1;
  localparam int unsigned StreamsLog2 = $clog2(NumStreams);
  localparam int unsigned RootIndexW = 6;
  localparam int unsigned RootsPerWord = 6;
  localparam int unsigned WordsPerSlot = (MaxRoots + RootsPerWord - 1) / RootsPerWord;
  localparam int unsigned RootWordW = RootsPerWord * RootW;
  localparam int unsigned RootDepth = Slots * WordsPerSlot;
  localparam int unsigned RootAddrW = $clog2(RootDepth);
  localparam int unsigned RootWordIdxW = $clog2(WordsPerSlot);
  localparam int unsigned LaneW = $clog2(RootsPerWord);
  localparam int unsigned ReasonW = 4;
  localparam int unsigned RowCountW = SymbolW + 7;
  localparam int unsigned ShiftSpanW = RootCountW + LraW;
  localparam int unsigned SearchW = 2 * RootCountW;
  localparam int unsigned FreeCountW = 9;

  localparam logic [QuotaW-1:0] FullCount = QuotaW'(Depth);
  localparam logic [RowCountW-1:0] RowsShortMax = RowCountW'(BankDepth / RowBeatsShort);
  localparam logic [RowCountW-1:0] RowsLongMax = RowCountW'(BankDepth / RowBeatsLong);
  localparam logic [LoadW:0] LoadMax = 16'd16384;
  localparam logic [LraW-1:0] RestrictedNcsMin = LraW'(MinRestrictedNcs);
  localparam logic [LraW-1:0] RestrictedNcsMax = LraW'(LraLong);
  localparam logic [1:0] CsSetReserved = 2'd3;
  localparam logic [RootW-1:0] RootShortMax = RootW'(LraShort - 1);
  localparam int unsigned FreeShort = RowBeatsShort * SamplesPerBeat - LraShort;
  localparam int unsigned FreeLong = RowBeatsLong * SamplesPerBeat - LraLong;

  typedef enum logic [ReasonW-1:0] {
    PUSH_ACCEPTED   = 4'd0,
    PUSH_QUEUE_FULL = 4'd1,
    PUSH_DISABLED   = 4'd2,
    PUSH_KBAR       = 4'd3,
    PUSH_STREAMS    = 4'd4,
    PUSH_SYMBOLS    = 4'd5,
    PUSH_FIT        = 4'd6,
    PUSH_ROOTS      = 4'd7,
    PUSH_SHIFTS     = 4'd8,
    PUSH_PREAMBLES  = 4'd9,
    PUSH_LOAD       = 4'd10,
    PUSH_TAG        = 4'd11,
    PUSH_FREE_COUNT = 4'd12,
    PUSH_CS_SET     = 4'd13,
    PUSH_BEAM       = 4'd14
  } push_reason_e;

  // Field checks that depend on the staging registers and the weight ready
  // bits alone. The roots flag covers the count, the list marks are checked
  // at the decision.
  typedef struct packed {
    logic beam;
    logic cs_set;
    logic free_count;
    logic load;
    logic preambles;
    logic shifts;
    logic roots;
    logic fit;
    logic symbols;
    logic streams;
    logic kbar;
  } field_fail_t;

  // Six roots share one RAM word. The word index is the list index divided
  // by six, done as a multiply by 43 and a shift, exact for indices below 128.
  function automatic logic [RootWordIdxW-1:0] root_word(logic [RootIndexW-1:0] index);
    logic [RootIndexW+6-1:0] scaled;
    scaled = (RootIndexW + 6)'(index) * (RootIndexW + 6)'(43);
    return RootWordIdxW'(scaled >> 8);
  endfunction

  function automatic logic [LaneW-1:0] root_lane(logic [RootIndexW-1:0] index);
    return LaneW'(index - RootIndexW'(root_word(index)) * RootIndexW'(RootsPerWord));
  endfunction

  function automatic logic [RootAddrW-1:0] root_addr(logic [RootSlotW-1:0] slot,
                                                     logic [RootIndexW-1:0] index);
    return RootAddrW'(slot) * RootAddrW'(WordsPerSlot) + RootAddrW'(root_word(index));
  endfunction

  function automatic bit root_map_exact();
    for (int index = 0; index < MaxRoots; index++) begin
      if (int'(root_word(
              RootIndexW'(index)
          )) != index / RootsPerWord || int'(root_lane(
              RootIndexW'(index)
          )) != index % RootsPerWord) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [Depth-1:0] entry_bit(logic [IdxW-1:0] index);
    return Depth'(1) << index;
  endfunction

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  // Entry pool
  logic         [      Depth-1:0] live_q;
  logic         [      Depth-1:0] live_d;
  logic         [      Depth-1:0] waiting_q;
  logic         [      Depth-1:0] waiting_d;
  logic         [      Depth-1:0] started_q;
  logic         [      Depth-1:0] started_d;
  logic         [      Depth-1:0] stale;
  logic                           no_free;
  logic         [      Depth-1:0] older_q         [      Depth];
  logic         [      Depth-1:0] older_than      [      Depth];
  logic         [      Depth-1:0] in_ctx          [NumContexts];
  logic         [      Depth-1:0] freeing;
  logic         [      Depth-1:0] reset_free;
  logic         [      Depth-1:0] adv_bit;
  logic         [      Depth-1:0] start_bit;
  logic         [       IdxW-1:0] alloc;
  logic         [       IdxW-1:0] alloc_free;
  logic         [       IdxW-1:0] alloc_clear;
  logic                           clear_free;
  logic         [      Depth-1:0] ingress_held_q;
  occ_cfg_t                       entry_q         [      Depth];

  // Per-context counts and state
  logic         [     QuotaW-1:0] count_q         [NumContexts];
  logic         [     QuotaW-1:0] count_view      [NumContexts];
  logic         [      Depth-1:0] pool_view;
  logic         [     QuotaW-1:0] total;
  logic         [       SeqW-1:0] seq_q           [NumContexts];
  logic         [NumContexts-1:0] resetting_q;
  logic         [NumContexts-1:0] reset_ended_q;
  logic         [NumContexts-1:0] reset_settled_q;
  logic         [NumContexts-1:0] det_next_q;
  logic         [NumContexts-1:0] reset_cmd;
  logic         [NumContexts-1:0] reset_done;
  logic         [NumContexts-1:0] commit_ctx;
  logic         [NumContexts-1:0] accept_ctx;
  logic         [NumContexts-1:0] adv_ctx;

  // Push decision
  logic         [NumContexts-1:0] push_bits;
  logic                           push;
  context_t                       push_ctx;
  context_t                       push_ctx_q;
  logic                           beam_push;
  field_fail_t                    field_fail;
  logic         [ FreeCountW-1:0] free_count;
  logic         [ FreeCountW-1:0] free_needed;
  logic         [   MaxRoots-1:0] listed;
  logic                           roots_unwritten;
  logic                           roots_long;
  logic         [      Depth-1:0] tag_match;
  logic                           tag_taken;
  logic                           ctx_full;
  logic                           pool_full;
  logic                           ctx_off;
  push_reason_e                   reason;
  logic                           done_q;
  push_reason_e                   reason_q;
  logic                           accept_q;

  // Weight set locks
  logic         [      Depth-1:0] dropping;
  logic                           drop_result;
  logic         [      Depth-1:0] held_q;
  logic         [      Depth-1:0] held_d;
  logic         [      Depth-1:0] in_set          [ WeightSets];
  logic         [ WeightSets-1:0] weight_lock     [NumContexts];

  // Root slot ownership
  logic         [      Slots-1:0] free_mask_q;
  logic         [      Slots-1:0] free_mask_d;
  logic         [      Slots-1:0] freed_slots;
  logic         [      Slots-1:0] available;
  logic         [  RootSlotW-1:0] staging_q       [NumContexts];
  logic         [  RootSlotW-1:0] staging_next;

  // Root lists
  logic         [   MaxRoots-1:0] written_q       [NumContexts];
  logic         [   MaxRoots-1:0] long_q          [NumContexts];
  logic         [   MaxRoots-1:0] written         [NumContexts];
  logic         [   MaxRoots-1:0] long_root       [NumContexts];
  logic         [NumContexts-1:0] list_clear_q;
  logic                           root_wr_q;
  context_t                       root_ctx_q;
  logic         [ RootIndexW-1:0] root_index_q;
  logic         [      RootW-1:0] root_value_q;
  logic         [      RootW-1:0] shadow_q        [NumContexts] [MaxRoots];
  logic         [  RootWordW-1:0] root_wword;
  logic         [  RootWordW-1:0] root_rword;
  logic         [      LaneW-1:0] read_lane_q;

  // --------------------------------------------------------------------------
  // Entry masks
  // --------------------------------------------------------------------------

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      for (int e = 0; e < Depth; e++) begin
        in_ctx[c][e] = live_q[e] && (entry_q[e].ctx == context_t'(c));
      end
    end
  end

  assign freeing   = commit_i ? entry_bit(IdxW'(commit_entry_i)) : '0;
  assign adv_bit   = data_adv_i ? entry_bit(IdxW'(data_adv_entry_i)) : '0;
  assign start_bit = report_start_i ? entry_bit(IdxW'(report_start_entry_i)) : '0;

  // older_than[e] marks the entries pushed before entry e
  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      for (int i = 0; i < Depth; i++) begin
        older_than[e][i] = older_q[i][e];
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      commit_ctx[c] = commit_i && (entry_q[IdxW'(commit_entry_i)].ctx == context_t'(c));
      accept_ctx[c] = accept_q && (push_ctx_q == context_t'(c));
      adv_ctx[c]    = data_adv_i && (entry_q[IdxW'(data_adv_entry_i)].ctx == context_t'(c));
    end
  end

  // --------------------------------------------------------------------------
  // Field checks
  // --------------------------------------------------------------------------

  always_comb begin
    push_bits = '0;
    for (int c = 0; c < NumContexts; c++) begin
      push_bits[c] = ctx_cmd_i[c].push;
    end
  end

  assign push = |push_bits;
  assign push_ctx = stage_cfg_i.ctx;
  assign beam_push = stage_cfg_i.ports_log2 != '0;

  // Free vector count and its limit
  assign free_count = (stage_cfg_i.lra == LRA_839) ?
      FreeCountW'(stage_cfg_i.symbols) * FreeCountW'(FreeLong) :
      FreeCountW'(stage_cfg_i.symbols) * FreeCountW'(FreeShort);
  assign free_needed = FreeCountW'(2) << stage_cfg_i.streams_log2;

  // The staging registers of a page are given with its push only, so the
  // checks are taken in the decision cycle. The products are narrow (seven
  // by ten bits at most) and sit in front of a flop.
  always_comb begin
    logic [LraW-1:0] lra_len;
    logic [RowCountW-1:0] rows;
    logic [RowCountW-1:0] rows_per_bank;
    logic [2*SymbolW-1:0] symbol_product;
    logic [ShiftSpanW-1:0] shift_span;
    logic [SearchW-1:0] search_size;
    logic [LoadW:0] load_sum;
    logic unrestricted;

    lra_len = lra_length(stage_cfg_i.lra);
    rows = RowCountW'(stage_cfg_i.symbols) << stage_cfg_i.streams_log2;
    rows_per_bank = (rows + RowCountW'(NumStreams - 1)) >> StreamsLog2;
    symbol_product = stage_cfg_i.ncoh * stage_cfg_i.groups;
    shift_span = stage_cfg_i.shifts * stage_cfg_i.ncs;
    search_size = stage_cfg_i.roots * stage_cfg_i.shifts;
    load_sum = {1'b0, stage_cfg_i.load} + {1'b0, stage_cfg_i.retry_load};
    unrestricted = stage_cfg_i.cs_set == CS_UNRESTRICTED;

    field_fail.kbar = (stage_cfg_i.lra == LRA_839) ? (stage_cfg_i.kbar > KbarW'(KbarMaxLong)) :
        (stage_cfg_i.kbar > KbarW'(KbarMaxShort));
    field_fail.streams = 32'(stage_cfg_i.streams_log2) > StreamsLog2;
    field_fail.symbols = (stage_cfg_i.symbols == '0) ||
        (stage_cfg_i.symbols > SymbolW'(MaxSymbols)) || (stage_cfg_i.ncoh == '0) ||
        (symbol_product != 8'(stage_cfg_i.symbols));
    field_fail.fit = rows_per_bank > ((stage_cfg_i.lra == LRA_839) ? RowsLongMax : RowsShortMax);
    field_fail.roots = (stage_cfg_i.roots == '0) || (stage_cfg_i.roots > RootCountW'(MaxRoots));
    // A restricted set plans its own shifts, so SHIFTS and the search size
    // bound apply to the unrestricted set only. With NCS of 0 the span is
    // SHIFTS x LRA, which fits only for one shift.
    field_fail.shifts = unrestricted && ((stage_cfg_i.shifts == '0) ||
        (stage_cfg_i.ncs > lra_len) ||
        ((stage_cfg_i.ncs == '0) ? (stage_cfg_i.shifts > RootCountW'(1)) :
        (shift_span > ShiftSpanW'(lra_len))));
    field_fail.preambles = (stage_cfg_i.preambles == '0) ||
        (unrestricted && (SearchW'(stage_cfg_i.preambles) > search_size)) ||
        (stage_cfg_i.preambles > PreambleW'(MaxPreambles));
    field_fail.load = ({1'b0, stage_cfg_i.load} > LoadMax) || (load_sum > LoadMax);
    field_fail.free_count = stage_cfg_i.cov_src == COV_FREE && free_count < free_needed;
    field_fail.cs_set = (2'(stage_cfg_i.cs_set) == CsSetReserved) || (!unrestricted &&
        ((stage_cfg_i.lra == LRA_139) || (stage_cfg_i.ncs < RestrictedNcsMin) ||
        (stage_cfg_i.ncs > RestrictedNcsMax) || (stage_cfg_i.ncoh > SymbolW'(1))));
    field_fail.beam = beam_push && ((stage_cfg_i.ports_log2 > PortsLog2W'(MaxPortsLog2)) ||
        (stage_cfg_i.ports_log2 < stage_cfg_i.streams_log2) ||
        !weight_ready_i[CtxSelW'(push_ctx)][stage_cfg_i.wset]);
  end

  // The list marks are read in the decision cycle, because a root write just
  // before the push lands in them only then
  always_comb begin
    for (int i = 0; i < MaxRoots; i++) begin
      listed[i] = RootCountW'(i) < stage_cfg_i.roots;
    end
  end

  assign roots_unwritten = (listed & ~written[CtxSelW'(push_ctx)]) != '0;
  assign roots_long = stage_cfg_i.lra == LRA_139 && (listed & long_root[CtxSelW'(push_ctx)]) != '0;

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------

  // A report committed in the decision cycle frees its entry first, for the
  // counts and for the tag check
  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      tag_match[e] = entry_q[e].tag == stage_cfg_i.tag;
    end
  end

  assign tag_taken = (tag_match & in_ctx[CtxSelW'(push_ctx)] & ~freeing) != '0;
  assign no_free = live_q == '1;
  assign pool_full = no_free && !commit_i;
  assign ctx_full = (count_q[CtxSelW'(push_ctx)] - QuotaW'(commit_ctx[CtxSelW'(push_ctx)])) >=
      quota_i[CtxSelW'(push_ctx)];
  assign ctx_off = !enable_i || !ctx_enable_i[CtxSelW'(push_ctx)];

  // A resetting context refuses with DISABLED ahead of QUEUE_FULL, since its
  // count still holds the entries that the reset is about to free. A push is
  // decided in the cycle after its access phase, so the cycle in which the
  // reset ended still counts as resetting for it.
  always_comb begin
    reason = PUSH_ACCEPTED;
    if (resetting_q[CtxSelW'(push_ctx)] || reset_ended_q[CtxSelW'(push_ctx)] ||
        reset_cmd[CtxSelW'(push_ctx)]) begin
      reason = PUSH_DISABLED;
    end else if (pool_full || ctx_full) begin
      reason = PUSH_QUEUE_FULL;
    end else if (ctx_off) begin
      reason = PUSH_DISABLED;
    end else if (field_fail.kbar) begin
      reason = PUSH_KBAR;
    end else if (field_fail.streams) begin
      reason = PUSH_STREAMS;
    end else if (field_fail.symbols) begin
      reason = PUSH_SYMBOLS;
    end else if (field_fail.fit) begin
      reason = PUSH_FIT;
    end else if (field_fail.roots || roots_unwritten || roots_long) begin
      reason = PUSH_ROOTS;
    end else if (field_fail.shifts) begin
      reason = PUSH_SHIFTS;
    end else if (field_fail.preambles) begin
      reason = PUSH_PREAMBLES;
    end else if (field_fail.load) begin
      reason = PUSH_LOAD;
    end else if (tag_taken) begin
      reason = PUSH_TAG;
    end else if (field_fail.free_count) begin
      reason = PUSH_FREE_COUNT;
    end else if (field_fail.cs_set) begin
      reason = PUSH_CS_SET;
    end else if (field_fail.beam) begin
      reason = PUSH_BEAM;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= 1'b0;
      reason_q   <= PUSH_ACCEPTED;
      accept_q   <= 1'b0;
      push_ctx_q <= '0;
    end else begin
      done_q   <= push;
      reason_q <= push ? reason : PUSH_ACCEPTED;
      accept_q <= push && reason == PUSH_ACCEPTED;
      if (push) begin
        push_ctx_q <= push_ctx;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Entry pool
  // --------------------------------------------------------------------------

  // Entries with a result still inside the ingress, registered to keep the
  // ingress off the allocation path. The copy is a cycle late, which is
  // safe because an entry becomes held only while it is live.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ingress_held_q <= '0;
    end else begin
      ingress_held_q <= ingress_held_i;
    end
  end

  // Lowest free entry that is not held, else the lowest free entry. The
  // decision kept one free. A held entry delays the decisions of the new
  // occasion in it, so it is given out only when no other entry is free.
  always_comb begin
    alloc_free  = '0;
    alloc_clear = '0;
    for (int e = Depth - 1; e >= 0; e--) begin
      if (!live_q[e]) begin
        alloc_free = IdxW'(e);
      end
      if (!live_q[e] && !ingress_held_q[e]) begin
        alloc_clear = IdxW'(e);
      end
    end
    clear_free = (~live_q & ~ingress_held_q) != '0;
    alloc = clear_free ? alloc_clear : alloc_free;
  end

  // The end of a reset frees every entry of the context. An entry whose
  // result or job is still queued behind other contexts (on its way to the
  // sequencer, in its result FIFO or job register, or in the detector) is
  // named to the sequencer as stale, which keeps that item away from a new
  // occasion of the entry.
  always_comb begin
    reset_free = '0;
    for (int c = 0; c < NumContexts; c++) begin
      if (reset_done[c]) begin
        reset_free |= in_ctx[c];
      end
    end
    stale = reset_free & ~waiting_q & ~started_q & ~start_bit & ~settle_i;
  end

  assign reset_stale_o = stale;

  // A waiting entry removed by a context reset counts as started, because
  // it will never report. An entry decided by the ingress in the reset's
  // cycle or later keeps the mark clear, because its result still has to be
  // settled by the sequencer.
  always_comb begin
    live_d    = live_q & ~freeing & ~reset_free;
    waiting_d = waiting_q & ~adv_bit & ~reset_free;
    started_d = started_q | start_bit | settle_i;
    for (int c = 0; c < NumContexts; c++) begin
      if (reset_cmd[c]) begin
        started_d |= waiting_q & in_ctx[c];
        waiting_d &= ~in_ctx[c];
      end
    end
    started_d &= ~adv_bit;
    if (accept_q) begin
      live_d[alloc]    = 1'b1;
      waiting_d[alloc] = 1'b1;
      started_d[alloc] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q    <= '0;
      waiting_q <= '0;
      started_q <= '0;
    end else begin
      live_q    <= live_d;
      waiting_q <= waiting_d;
      started_q <= started_d;
    end
  end

  // --------------------------------------------------------------------------
  // Context counts, sequence numbers and reset
  // --------------------------------------------------------------------------

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      reset_cmd[c] = ctx_cmd_i[c].reset && !resetting_q[c];
    end
  end

  // The reset ends once the context has no open occasion at the ingress,
  // no slot, half or pending flush in the sequencer, no job next to leave
  // the detector, and nothing in the writer. The settle cycle lets the
  // strobes that the ingress decided before the reset arrive.
  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      reset_done[c] = resetting_q[c] && reset_settled_q[c] && !det_next_q[c] &&
          !adv_ctx[c] &&
          !ingress_open_i[c] && !proc_busy_i[c] && ctx_quiet_i[c];
    end
  end

  // The detector drops the killed jobs of a resetting context within a few
  // cycles each while they are next to leave, so the reset waits for them.
  // The wait is registered to keep the vector reduction off the reset path.
  // A job that becomes next in the last cycles of a reset is left stale,
  // which is always safe.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_next_q <= '0;
    end else begin
      for (int c = 0; c < NumContexts; c++) begin
        det_next_q[c] <= (det_next_i & in_ctx[c]) != '0;
      end
    end
  end

  always_comb begin
    total = '0;
    for (int c = 0; c < NumContexts; c++) begin
      total = total + count_q[c];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resetting_q     <= '0;
      reset_ended_q   <= '0;
      reset_settled_q <= '0;
      for (int c = 0; c < NumContexts; c++) begin
        count_q[c] <= '0;
        seq_q[c]   <= '0;
      end
    end else begin
      for (int c = 0; c < NumContexts; c++) begin
        count_q[c] <= count_q[c] + QuotaW'(accept_ctx[c]) - QuotaW'(commit_ctx[c]);
        if (accept_ctx[c]) begin
          seq_q[c] <= seq_q[c] + SeqW'(1);
        end
        reset_settled_q[c] <= resetting_q[c] && !reset_done[c];
        reset_ended_q[c]   <= reset_done[c];
        if (reset_cmd[c]) begin
          resetting_q[c] <= 1'b1;
          seq_q[c]       <= '0;
        end else if (reset_done[c]) begin
          resetting_q[c] <= 1'b0;
          count_q[c]     <= '0;
        end
      end
    end
  end

  assign ctx_resetting_o = resetting_q;

  // A stale job of the context in the sequencer's job register keeps the
  // drop up until it has entered the detector, which silences it there
  assign ctx_drop_o = resetting_q | ctx_stale_i;

  // Global count for the idle flag, with the events of the cycle applied
  assign count_o = total + QuotaW'(accept_q) - QuotaW'(commit_i);

  // --------------------------------------------------------------------------
  // Root slot ownership
  // --------------------------------------------------------------------------

  // Every slot is free, the staging slot of one context, or held by exactly
  // one live entry until its report is committed or its context reset ends
  always_comb begin
    freed_slots = '0;
    for (int e = 0; e < Depth; e++) begin
      if (freeing[e] || reset_free[e]) begin
        freed_slots[entry_q[e].root_slot] = 1'b1;
      end
    end
  end

  assign available = free_mask_q | freed_slots;

  always_comb begin
    staging_next = '0;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (available[s]) begin
        staging_next = RootSlotW'(s);
      end
    end
  end

  always_comb begin
    free_mask_d = available;
    if (accept_q) begin
      free_mask_d[staging_next] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_mask_q <= {{Depth{1'b1}}, {NumContexts{1'b0}}};
      for (int c = 0; c < NumContexts; c++) begin
        staging_q[c] <= RootSlotW'(c);
      end
    end else begin
      free_mask_q <= free_mask_d;
      if (accept_q) begin
        staging_q[CtxSelW'(push_ctx_q)] <= staging_next;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Weight set locks
  // --------------------------------------------------------------------------

  // An accepted beam entry holds its set until its report is committed, the
  // ingress drops it, an abort or a context reset ends it. The push cycle
  // and the entry write cycle lock the set on their own.
  // A commit releases the set in its own cycle, in which RING_PROD already
  // shows the new index. A result that leaves the ingress while its entry
  // waits, or whose entry is written in the same cycle, is of an occasion
  // ended by a context reset, because the ingress decides no occasion of an
  // entry while an older result of the entry is inside. It must not release
  // the lock of the new occasion.
  assign drop_result = ingress_valid_i && ingress_ready_i && (ingress_status_i != ST_OK)
                       && !waiting_q[IdxW'(ingress_entry_i)]
                       && !(accept_q && (alloc == IdxW'(ingress_entry_i)));
  assign dropping = drop_result ? entry_bit(IdxW'(ingress_entry_i)) : '0;

  always_comb begin
    held_d = held_q & ~(freeing | dropping | aborted_i | reset_free);
    if (accept_q && beam_push) begin
      held_d[alloc] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_d;
    end
  end

  always_comb begin
    for (int s = 0; s < WeightSets; s++) begin
      for (int e = 0; e < Depth; e++) begin
        in_set[s][e] = entry_q[e].wset == 1'(s);
      end
    end
    for (int c = 0; c < NumContexts; c++) begin
      for (int s = 0; s < WeightSets; s++) begin
        weight_lock[c][s] = ((held_q & ~freeing & in_set[s] & in_ctx[c]) != '0) ||
            ((push || accept_q) && beam_push && push_ctx == context_t'(c) &&
             stage_cfg_i.wset == 1'(s));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Context state
  // --------------------------------------------------------------------------

  // STATUS is read with the events of the cycle applied, as the push result
  // is. An accepted push counts from the cycle of its result and a commit
  // leaves the count in its own cycle. No push is decided in a result cycle,
  // so the view is also what a push of this cycle is checked against.
  assign pool_view = (live_q | (accept_q ? entry_bit(alloc) : '0)) & ~freeing;

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      count_view[c] = count_q[c] + QuotaW'(accept_ctx[c]) - QuotaW'(commit_ctx[c]);
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      ctx_state_o[c]             = '0;
      ctx_state_o[c].push_done   = done_q && push_ctx_q == context_t'(c);
      ctx_state_o[c].push_reason = reason_q;
      ctx_state_o[c].count       = count_view[c];
      ctx_state_o[c].queue_full  = (pool_view == '1) || (count_view[c] >= quota_i[c]);
      ctx_state_o[c].abort_miss  = abort_miss_i[c];
      ctx_state_o[c].discard     = ingress_discard_i[c];
      ctx_state_o[c].open        = ingress_open_i[c];
      ctx_state_o[c].resetting   = resetting_q[c];
      ctx_state_o[c].weight_lock = weight_lock[c];
    end
  end

  // --------------------------------------------------------------------------
  // Entry store
  // --------------------------------------------------------------------------

  // The store clock runs from the cycle after push, so the entry is written
  // in the cycle after the decision and root writes are delayed by one cycle
  always_ff @(posedge clk_store_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < Depth; e++) begin
        entry_q[e] <= '0;
        older_q[e] <= '0;
      end
    end else if (accept_q) begin
      entry_q[alloc]           <= stage_cfg_i;
      entry_q[alloc].entry     <= entry_t'(alloc);
      entry_q[alloc].ctx       <= push_ctx_q;
      entry_q[alloc].order     <= '0;
      entry_q[alloc].seq       <= seq_q[CtxSelW'(push_ctx_q)];
      entry_q[alloc].root_slot <= staging_q[CtxSelW'(push_ctx_q)];
      // The new entry is younger than every other
      older_q[alloc]           <= '0;
      for (int e = 0; e < Depth; e++) begin
        if (e != int'(alloc)) begin
          older_q[e][alloc] <= 1'b1;
        end
      end
    end
  end

  assign entry_cfg_o       = entry_q;
  assign entry_live_o      = live_q;
  assign entry_waiting_o   = waiting_q;
  assign entry_started_o   = started_q;
  assign entry_older_o     = older_q;

  // Wakes the ingress, which reports an aborted waiting entry in its place
  assign waiting_aborted_o = (waiting_q & aborted_i) != '0;

  // --------------------------------------------------------------------------
  // Root lists
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_wr_q    <= 1'b0;
      root_ctx_q   <= '0;
      root_index_q <= '0;
      root_value_q <= '0;
    end else begin
      root_wr_q <= root_we_i;
      if (root_we_i) begin
        root_ctx_q   <= root_ctx_i;
        root_index_q <= root_index_i;
        root_value_q <= root_value_i;
      end
    end
  end

  // Written and long-root marks of each staging list. The store clock may be
  // gated at a context reset, so the reset only raises a clear flag on the
  // ungated clock, and the marks read as clear until the next root write of
  // the context lands in them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_clear_q <= '0;
    end else begin
      for (int c = 0; c < NumContexts; c++) begin
        if (ctx_cmd_i[c].reset) begin
          list_clear_q[c] <= 1'b1;
        end else if ((root_wr_q && root_ctx_q == context_t'(c)) ||
                     (accept_q && push_ctx_q == context_t'(c))) begin
          list_clear_q[c] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_store_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumContexts; c++) begin
        written_q[c] <= '0;
        long_q[c]    <= '0;
      end
    end else begin
      for (int c = 0; c < NumContexts; c++) begin
        if (accept_q && push_ctx_q == context_t'(c)) begin
          written_q[c] <= '0;
          long_q[c]    <= '0;
        end else if (root_wr_q && root_ctx_q == context_t'(c)) begin
          if (list_clear_q[c]) begin
            written_q[c] <= '0;
            long_q[c]    <= '0;
          end
          written_q[c][root_index_q] <= 1'b1;
          long_q[c][root_index_q]    <= root_value_q > RootShortMax;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumContexts; c++) begin
      written[c]   = list_clear_q[c] ? '0 : written_q[c];
      long_root[c] = list_clear_q[c] ? '0 : long_q[c];
    end
  end

  // Copy of each staging list, so that a root write can store its whole RAM
  // word without reading it back. The RAM read port belongs to the
  // correlator, and contexts stage their lists at the same time, so every
  // context keeps its own copy.
  always_ff @(posedge clk_store_i) begin
    if (root_wr_q) begin
      shadow_q[CtxSelW'(root_ctx_q)][root_index_q] <= root_value_q;
    end
  end

  always_comb begin
    logic [RootWordIdxW-1:0] word;
    word = root_word(root_index_q);
    for (int lane = 0; lane < RootsPerWord; lane++) begin
      int index;
      index = int'(word) * RootsPerWord + lane;
      root_wword[lane*RootW+:RootW] = '0;
      if (index < MaxRoots) begin
        root_wword[lane*RootW+:RootW] = (index == int'(root_index_q)) ? root_value_q :
            shadow_q[CtxSelW'(root_ctx_q)][index];
      end
    end
  end

  lnt_ram_1r1w #(
      .Depth(RootDepth),
      .Width(RootWordW)
  ) u_roots (
      .clk_i  (clk_store_i),
      .we_i   (root_wr_q),
      .waddr_i(root_addr(staging_q[CtxSelW'(root_ctx_q)], root_index_q)),
      .wdata_i(root_wword),
      .re_i   (root_re_i),
      .raddr_i(root_addr(root_slot_i, root_rindex_i)),
      .rdata_o(root_rword)
  );

  // Lane select follows the RAM output, which holds until the next read
  always_ff @(posedge clk_store_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_lane_q <= '0;
    end else if (root_re_i) begin
      read_lane_q <= root_lane(root_rindex_i);
    end
  end

  assign root_o = root_rword[read_lane_q*RootW+:RootW];

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(RootWordMap_A, root_map_exact())
  `LNT_ASSERT_INIT(DepthRange_A, Depth >= 2 && Depth <= QueueDepth && 2 ** IdxW == Depth)
  `LNT_ASSERT_INIT(ContextRange_A, NumContexts inside {1, 2, 4})
  `LNT_ASSERT_INIT(SlotWidth_A, Slots <= 2 ** RootSlotW)
  `LNT_ASSERT_INIT(DefaultSlots_A, Depth != QueueDepth || Slots <= RootSlots)
  `LNT_ASSERT_INIT(FreeCountWidth_A,
                   (2 ** SymbolW - 1) * FreeLong < 2 ** FreeCountW && (2 << 7) < 2 ** FreeCountW)
  `LNT_ASSERT(RootReadSlot_A, root_re_i |-> 32'(root_slot_i) < Slots)
  `LNT_ASSERT(OnePush_A, $onehot0(push_bits))
  `LNT_ASSERT(PushContext_A, push |-> push_bits[CtxSelW'(push_ctx)] && 32'(push_ctx) < NumContexts)
  `LNT_ASSERT(SinglePush_A, push |-> !done_q)
  `LNT_ASSERT(StagingStable_A, push |=> $stable(stage_cfg_i))
  `LNT_ASSERT(RootWriteApart_A, !(root_wr_q && accept_q))
  `LNT_ASSERT(RootContext_A, root_we_i |-> 32'(root_ctx_i) < NumContexts)
  `LNT_ASSERT(RootValueLegal_A, root_we_i |-> root_value_i != '0 && root_value_i < RootW'(LraLong))
  `LNT_ASSERT(EntryForAccept_A, accept_q |-> !live_q[alloc])
  `LNT_ASSERT(IngressHeldLast_A, accept_q && ingress_held_q[alloc] |-> !clear_free)
  `LNT_ASSERT(IngressHeldWhileLive_A, (ingress_held_i & ~ingress_held_q & ~live_q) == '0)
  `LNT_ASSERT(SlotForStaging_A, accept_q |-> available != '0)
  `LNT_ASSERT(CommitLive_A, commit_i |-> live_q[IdxW'(commit_entry_i)])
  `LNT_ASSERT(CommitStarted_A, commit_i |-> started_q[IdxW'(commit_entry_i)])
  `LNT_ASSERT(
      AdvanceWaiting_A,
      data_adv_i |-> live_q[IdxW'(data_adv_entry_i)] && (waiting_q[IdxW'(data_adv_entry_i)] || resetting_q[CtxSelW'(entry_q[IdxW'(data_adv_entry_i)].ctx)]))
  `LNT_ASSERT(
      StartDecided_A,
      report_start_i |-> live_q[IdxW'(report_start_entry_i)] && !waiting_q[IdxW'(report_start_entry_i)])
  `LNT_ASSERT(StaleFreed_A, |stale |=> (live_q & $past(stale)) == '0)
  `LNT_ASSERT(SettleDecided_A, (settle_i & ~(live_q & ~waiting_q)) == '0)
  `LNT_ASSERT(NextNotFreed_A, (reset_free & $past(det_next_i)) == '0)
  `LNT_ASSERT(WaitingLive_A, (waiting_q & ~live_q) == '0)
  `LNT_ASSERT(HeldOnlyLive_A, (held_q & ~live_q) == '0)
  `LNT_ASSERT(CountsWithinPool_A, total <= FullCount)
  `LNT_ASSERT(LockFromDecision_A,
              push && beam_push |-> weight_lock[CtxSelW'(push_ctx)][stage_cfg_i.wset])
  `LNT_ASSERT(ReleaseSeen_A, (held_q & $past(freeing | dropping | aborted_i | reset_free)) == '0)
  `LNT_COVER(PushWithFree_C, push && reason == PUSH_ACCEPTED && commit_i && total == FullCount)
  `LNT_COVER(PushRejectTag_C, push && reason == PUSH_TAG)
  `LNT_COVER(PushRejectQuota_C, push && reason == PUSH_QUEUE_FULL && total != FullCount)
  `LNT_COVER(PushRejectFreeCount_C, push && reason == PUSH_FREE_COUNT)
  `LNT_COVER(PushRejectCsSet_C, push && reason == PUSH_CS_SET)
  `LNT_COVER(PushAtResetEnd_C, push && reset_ended_q[CtxSelW'(push_ctx)])
  `LNT_COVER(PushRejectBeam_C, push && reason == PUSH_BEAM)
  `LNT_COVER(PushBeam_C, push && reason == PUSH_ACCEPTED && beam_push)
  `LNT_COVER(AllocPastIngressHeld_C, accept_q && alloc != alloc_free)
  `LNT_COVER(AllocIngressHeld_C, accept_q && ingress_held_q[alloc])
  `LNT_COVER(CommitOutOfOrder_C, commit_i && (live_q & older_than[IdxW'(commit_entry_i)]) != '0)
  `LNT_COVER(ResetWithWaiting_C, |reset_cmd && (waiting_q != '0))
  `LNT_COVER(ResetDone_C, |reset_done)
  `LNT_COVER(ResetLeavesStale_C, stale != '0)
  `LNT_COVER(
      ResetWaitsForDetector_C,
      |(resetting_q & reset_settled_q & det_next_q & ctx_quiet_i & ~proc_busy_i & ~ingress_open_i))

`ifndef SYNTHESIS
  // Every slot is free, a staging slot or owned by one live entry, and the
  // tags of live entries of one context differ
  logic [Slots-1:0] owned_mask;
  logic [Slots-1:0] staging_mask;
  logic owned_twice;
  logic [Depth-1:0] tags_twice;
  logic order_broken;
  logic [QuotaW-1:0] count_seen[NumContexts];

  always_comb begin
    owned_mask   = '0;
    staging_mask = '0;
    owned_twice  = 1'b0;
    tags_twice   = '0;
    order_broken = 1'b0;
    for (int c = 0; c < NumContexts; c++) begin
      if (staging_mask[staging_q[c]]) begin
        owned_twice = 1'b1;
      end
      staging_mask[staging_q[c]] = 1'b1;
      count_seen[c] = '0;
    end
    for (int e = 0; e < Depth; e++) begin
      if (live_q[e]) begin
        count_seen[CtxSelW'(entry_q[e].ctx)] += QuotaW'(1);
        if (owned_mask[entry_q[e].root_slot]) begin
          owned_twice = 1'b1;
        end
        owned_mask[entry_q[e].root_slot] = 1'b1;
        for (int other = 0; other < Depth; other++) begin
          if (other != e && live_q[other]) begin
            if (older_q[e][other] == older_q[other][e]) begin
              order_broken = 1'b1;
            end
            if (other > e && entry_q[other].tag == entry_q[e].tag &&
                entry_q[other].ctx == entry_q[e].ctx) begin
              tags_twice[e] = 1'b1;
            end
          end
        end
      end
    end
  end

  `LNT_ASSERT(SlotOwnedOnce_A, !owned_twice)
  `LNT_ASSERT(StagingNotOwned_A, (owned_mask & staging_mask) == '0)
  `LNT_ASSERT(SlotsDisjoint_A, ((owned_mask | staging_mask) & free_mask_q) == '0)
  `LNT_ASSERT(SlotsCovered_A, (owned_mask | free_mask_q | staging_mask) == '1)
  `LNT_ASSERT(TagsDistinct_A, tags_twice == '0)
  `LNT_ASSERT(AgeOrderTotal_A, !order_broken)

  for (genvar c = 0; c < NumContexts; c++) begin : gen_count_check
    `LNT_ASSERT(CountMatchesPool_A, count_q[c] == count_seen[c])
  end
`endif

endmodule
