// ============================================================================
// lnt_desc_q.sv : descriptor queue, push checks and root lists
// ============================================================================

`include "lnt_assert.svh"

module lnt_desc_q #(
    parameter int unsigned NumStreams = 16,
    parameter int unsigned Depth      = lnt_prach_pkg::QueueDepth
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clk_store_i,
    input logic enable_i,
    input logic push_i,
    input lnt_prach_pkg::occ_cfg_t push_cfg_i,
    input logic root_we_i,
    input logic [5:0] root_windex_i,
    input logic [lnt_prach_pkg::RootW-1:0] root_wvalue_i,
    output logic push_done_o,
    output logic [3:0] push_reason_o,
    output logic [$clog2(Depth):0] count_o,
    // queue state for the ingress and sequencer
    output lnt_prach_pkg::occ_cfg_t entry_cfg_o[Depth],
    output logic [$clog2(Depth):0] wr_ptr_o,
    output logic [$clog2(Depth):0] data_ptr_o,
    output logic [$clog2(Depth):0] rd_ptr_o,
    input logic data_adv_i,
    input logic free_i,
    // weight sets and the events that release their locks
    input logic [lnt_prach_pkg::WeightSets-1:0] weight_ready_i,
    output logic [lnt_prach_pkg::WeightSets-1:0] weight_lock_o,
    input logic ingress_valid_i,
    input logic ingress_ready_i,
    input lnt_prach_pkg::occ_status_e ingress_status_i,
    input logic [Depth-1:0] aborted_i,
    // root list read port (correlator)
    input logic root_re_i,
    input logic [lnt_prach_pkg::RootSlotW-1:0] root_slot_i,
    input logic [5:0] root_rindex_i,
    output logic [lnt_prach_pkg::RootW-1:0] root_o
);

  import lnt_prach_pkg::*;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned PtrW = IdxW + 1;
  localparam int unsigned Slots = Depth + 1;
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

  localparam logic [PtrW-1:0] FullCount = PtrW'(Depth);
  localparam logic [IdxW-1:0] LastIndex = IdxW'(Depth - 1);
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

  // Pointers hold an index below Depth and a phase bit that flips at the wrap
  function automatic logic [PtrW-1:0] ptr_next(logic [PtrW-1:0] ptr);
    if (ptr[IdxW-1:0] == LastIndex) begin
      return {!ptr[IdxW], IdxW'(0)};
    end
    return ptr + PtrW'(1);
  endfunction

  function automatic logic [PtrW-1:0] ptr_distance(logic [PtrW-1:0] to, logic [PtrW-1:0] from);
    logic [PtrW-1:0] span;
    span = PtrW'(to[IdxW-1:0]) - PtrW'(from[IdxW-1:0]);
    if (to[IdxW] != from[IdxW]) begin
      span = span + PtrW'(Depth);
    end
    return span;
  endfunction

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  // Queue pointers and entries
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] data_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [PtrW-1:0] count;
  logic [Depth-1:0] live_q;
  logic [Depth-1:0] freeing;
  occ_cfg_t entry_q[Depth];
  logic [SeqW-1:0] seq_q;

  // Push decision
  logic beam_push;
  field_fail_t field_fail;
  field_fail_t field_fail_q;
  logic [FreeCountW-1:0] free_count;
  logic [FreeCountW-1:0] free_needed;
  logic [RootCountW-1:0] list_roots_q;
  lra_e list_lra_q;
  logic [MaxRoots-1:0] listed;
  logic roots_unwritten;
  logic roots_long;
  logic [Depth-1:0] tag_match;
  logic tag_taken;
  push_reason_e reason;
  logic done_q;
  push_reason_e reason_q;
  logic accept_q;

  // Weight set locks
  logic ingress_done;
  logic [PtrW-1:0] result_ptr_q;
  logic [Depth-1:0] dropping;
  logic [Depth-1:0] held_q;
  logic [Depth-1:0] held_d;
  logic [WeightSets-1:0][Depth-1:0] in_set;
  logic [WeightSets-1:0] held_lock;
  logic [WeightSets-1:0] push_lock;

  // Root slot ownership
  logic [Slots-1:0] free_mask_q;
  logic [Slots-1:0] free_mask_d;
  logic [Slots-1:0] freed_onehot;
  logic [Slots-1:0] available;
  logic [RootSlotW-1:0] staging_q;
  logic [RootSlotW-1:0] staging_d;

  // Root lists
  logic [MaxRoots-1:0] written_q;
  logic [MaxRoots-1:0] long_q;
  logic root_wr_q;
  logic [RootIndexW-1:0] root_windex_q;
  logic [RootW-1:0] root_wvalue_q;
  logic [RootW-1:0] shadow_q[MaxRoots];
  logic [RootWordW-1:0] root_wword;
  logic [RootWordW-1:0] root_rword;
  logic [LaneW-1:0] read_lane_q;

  // --------------------------------------------------------------------------
  // Field checks
  // --------------------------------------------------------------------------

  assign beam_push = push_cfg_i.ports_log2 != '0;

  // Free vector count and its limit
  assign free_count = (push_cfg_i.lra == LRA_839) ?
      FreeCountW'(push_cfg_i.symbols) * FreeCountW'(FreeLong) :
      FreeCountW'(push_cfg_i.symbols) * FreeCountW'(FreeShort);
  assign free_needed = FreeCountW'(2) << push_cfg_i.streams_log2;

  // The staging registers change only at the end of an APB write, so they
  // already hold the pushed values in the access phase of the CMD write. The
  // checks are registered every cycle, which takes the multipliers off the
  // decision path.
  always_comb begin
    logic [LraW-1:0] lra_len;
    logic [RowCountW-1:0] rows;
    logic [RowCountW-1:0] rows_per_bank;
    logic [2*SymbolW-1:0] symbol_product;
    logic [ShiftSpanW-1:0] shift_span;
    logic [SearchW-1:0] search_size;
    logic [LoadW:0] load_sum;
    logic unrestricted;

    lra_len = lra_length(push_cfg_i.lra);
    rows = RowCountW'(push_cfg_i.symbols) << push_cfg_i.streams_log2;
    rows_per_bank = (rows + RowCountW'(NumStreams - 1)) >> StreamsLog2;
    symbol_product = push_cfg_i.ncoh * push_cfg_i.groups;
    shift_span = push_cfg_i.shifts * push_cfg_i.ncs;
    search_size = push_cfg_i.roots * push_cfg_i.shifts;
    load_sum = {1'b0, push_cfg_i.load} + {1'b0, push_cfg_i.retry_load};
    unrestricted = push_cfg_i.cs_set == CS_UNRESTRICTED;

    field_fail.kbar = (push_cfg_i.lra == LRA_839) ? (push_cfg_i.kbar > KbarW'(KbarMaxLong)) :
        (push_cfg_i.kbar > KbarW'(KbarMaxShort));
    field_fail.streams = 32'(push_cfg_i.streams_log2) > StreamsLog2;
    field_fail.symbols = (push_cfg_i.symbols == '0) ||
        (push_cfg_i.symbols > SymbolW'(MaxSymbols)) || (push_cfg_i.ncoh == '0) ||
        (symbol_product != 8'(push_cfg_i.symbols));
    field_fail.fit = rows_per_bank > ((push_cfg_i.lra == LRA_839) ? RowsLongMax : RowsShortMax);
    field_fail.roots = (push_cfg_i.roots == '0) || (push_cfg_i.roots > RootCountW'(MaxRoots));
    // A restricted set plans its own shifts, so SHIFTS and the search size
    // bound apply to the unrestricted set only. With NCS of 0 the span is
    // SHIFTS x LRA, which fits only for one shift. Taking that case apart
    // keeps the multiplier operands straight from the staging registers.
    field_fail.shifts = unrestricted && ((push_cfg_i.shifts == '0) ||
        (push_cfg_i.ncs > lra_len) ||
        ((push_cfg_i.ncs == '0) ? (push_cfg_i.shifts > RootCountW'(1)) :
        (shift_span > ShiftSpanW'(lra_len))));
    field_fail.preambles = (push_cfg_i.preambles == '0) ||
        (unrestricted && (SearchW'(push_cfg_i.preambles) > search_size)) ||
        (push_cfg_i.preambles > PreambleW'(MaxPreambles));
    field_fail.load = ({1'b0, push_cfg_i.load} > LoadMax) || (load_sum > LoadMax);
    field_fail.free_count = push_cfg_i.cov_src == COV_FREE && free_count < free_needed;
    field_fail.cs_set = (2'(push_cfg_i.cs_set) == CsSetReserved) || (!unrestricted &&
        ((push_cfg_i.lra == LRA_139) || (push_cfg_i.ncs < RestrictedNcsMin) ||
        (push_cfg_i.ncs > RestrictedNcsMax) || (push_cfg_i.ncoh > SymbolW'(1))));
    // No weight write can land between this cycle and the decision, because
    // the push write itself holds the APB
    field_fail.beam = beam_push && ((push_cfg_i.ports_log2 > PortsLog2W'(MaxPortsLog2)) ||
        (push_cfg_i.ports_log2 < push_cfg_i.streams_log2) || !weight_ready_i[push_cfg_i.wset]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      field_fail_q <= '0;
      list_roots_q <= '0;
      list_lra_q   <= LRA_139;
    end else begin
      field_fail_q <= field_fail;
      list_roots_q <= push_cfg_i.roots;
      list_lra_q   <= push_cfg_i.lra;
    end
  end

  // The list marks are read in the decision cycle, because a root write just
  // before the push lands in them only then
  always_comb begin
    for (int i = 0; i < MaxRoots; i++) begin
      listed[i] = RootCountW'(i) < list_roots_q;
    end
  end

  assign roots_unwritten = (listed & ~written_q) != '0;
  assign roots_long = list_lra_q == LRA_139 && (listed & long_q) != '0;

  // --------------------------------------------------------------------------
  // Decision
  // --------------------------------------------------------------------------

  // The push is decided in the cycle of push_i. A report committed in that
  // cycle frees its entry first, for the count and for the tag check.
  assign count = ptr_distance(wr_ptr_q, rd_ptr_q);
  assign freeing = free_i ? (Depth'(1) << rd_ptr_q[IdxW-1:0]) : '0;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      tag_match[e] = entry_q[e].tag == push_cfg_i.tag;
    end
  end

  assign tag_taken = (tag_match & live_q & ~freeing) != '0;

  always_comb begin
    reason = PUSH_ACCEPTED;
    if (count == FullCount && !free_i) begin
      reason = PUSH_QUEUE_FULL;
    end else if (!enable_i) begin
      reason = PUSH_DISABLED;
    end else if (field_fail_q.kbar) begin
      reason = PUSH_KBAR;
    end else if (field_fail_q.streams) begin
      reason = PUSH_STREAMS;
    end else if (field_fail_q.symbols) begin
      reason = PUSH_SYMBOLS;
    end else if (field_fail_q.fit) begin
      reason = PUSH_FIT;
    end else if (field_fail_q.roots || roots_unwritten || roots_long) begin
      reason = PUSH_ROOTS;
    end else if (field_fail_q.shifts) begin
      reason = PUSH_SHIFTS;
    end else if (field_fail_q.preambles) begin
      reason = PUSH_PREAMBLES;
    end else if (field_fail_q.load) begin
      reason = PUSH_LOAD;
    end else if (tag_taken) begin
      reason = PUSH_TAG;
    end else if (field_fail_q.free_count) begin
      reason = PUSH_FREE_COUNT;
    end else if (field_fail_q.cs_set) begin
      reason = PUSH_CS_SET;
    end else if (field_fail_q.beam) begin
      reason = PUSH_BEAM;
    end
  end

  // The result and the entry write follow one cycle later
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q   <= 1'b0;
      reason_q <= PUSH_ACCEPTED;
      accept_q <= 1'b0;
    end else begin
      done_q   <= push_i;
      reason_q <= push_i ? reason : PUSH_ACCEPTED;
      accept_q <= push_i && reason == PUSH_ACCEPTED;
    end
  end

  assign push_done_o   = done_q;
  assign push_reason_o = reason_q;

  // --------------------------------------------------------------------------
  // Pointers
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q   <= '0;
      data_ptr_q <= '0;
      rd_ptr_q   <= '0;
      live_q     <= '0;
    end else begin
      if (accept_q) begin
        wr_ptr_q <= ptr_next(wr_ptr_q);
      end
      if (data_adv_i) begin
        data_ptr_q <= ptr_next(data_ptr_q);
      end
      if (free_i) begin
        rd_ptr_q <= ptr_next(rd_ptr_q);
      end
      live_q <= (live_q & ~freeing) | (accept_q ? (Depth'(1) << wr_ptr_q[IdxW-1:0]) : '0);
    end
  end

  assign wr_ptr_o   = wr_ptr_q;
  assign data_ptr_o = data_ptr_q;
  assign rd_ptr_o   = rd_ptr_q;
  assign count_o    = count;

  // --------------------------------------------------------------------------
  // Root slot ownership
  // --------------------------------------------------------------------------

  // Every slot is free, the staging slot, or held by exactly one live entry
  // (entry_q[e].root_slot) until its report is committed
  assign freed_onehot = free_i ? (Slots'(1) << entry_q[rd_ptr_q[IdxW-1:0]].root_slot) : '0;
  assign available = free_mask_q | freed_onehot;

  // Lowest free slot becomes the next staging slot
  always_comb begin
    staging_d = staging_q;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (available[s]) begin
        staging_d = RootSlotW'(s);
      end
    end
  end

  always_comb begin
    free_mask_d = available;
    if (accept_q) begin
      free_mask_d[staging_d] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_mask_q <= {{(Slots - 1) {1'b1}}, 1'b0};
      staging_q   <= '0;
    end else begin
      free_mask_q <= free_mask_d;
      if (accept_q) begin
        staging_q <= staging_d;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Weight set locks
  // --------------------------------------------------------------------------

  // A push naming a set locks it in its decision cycle and, once accepted, in
  // the cycle of its entry write. The entry then holds the lock until its
  // report is committed, the ingress returns an error result for it or an
  // abort marks it. A release is seen from the next cycle.
  // Ingress results come one per entry in queue order, so a pointer of their
  // own names the entry of each.
  assign ingress_done = ingress_valid_i && ingress_ready_i;
  assign dropping = (ingress_done && ingress_status_i != ST_OK) ?
      (Depth'(1) << result_ptr_q[IdxW-1:0]) : '0;

  always_comb begin
    held_d = held_q & ~(freeing | dropping | aborted_i);
    if (accept_q && beam_push) begin
      held_d[wr_ptr_q[IdxW-1:0]] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_ptr_q <= '0;
      held_q       <= '0;
    end else begin
      if (ingress_done) begin
        result_ptr_q <= ptr_next(result_ptr_q);
      end
      held_q <= held_d;
    end
  end

  always_comb begin
    for (int s = 0; s < WeightSets; s++) begin
      for (int e = 0; e < Depth; e++) begin
        in_set[s][e] = entry_q[e].wset == 1'(s);
      end
      held_lock[s] = (held_q & in_set[s]) != '0;
      push_lock[s] = (push_i || accept_q) && beam_push && push_cfg_i.wset == 1'(s);
    end
  end

  assign weight_lock_o = held_lock | push_lock;

  // --------------------------------------------------------------------------
  // Entry store
  // --------------------------------------------------------------------------

  // The store clock must be requested in the cycle of push_i and root_we_i,
  // which are flops in the register file: the entry is written in the cycle
  // after the push and root writes are delayed by one cycle.
  always_ff @(posedge clk_store_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int e = 0; e < Depth; e++) begin
        entry_q[e] <= '0;
      end
      seq_q <= '0;
    end else if (accept_q) begin
      entry_q[wr_ptr_q[IdxW-1:0]]           <= push_cfg_i;
      entry_q[wr_ptr_q[IdxW-1:0]].seq       <= seq_q;
      entry_q[wr_ptr_q[IdxW-1:0]].root_slot <= staging_q;
      seq_q                                 <= seq_q + SeqW'(1);
    end
  end

  assign entry_cfg_o = entry_q;

  // --------------------------------------------------------------------------
  // Root lists
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      root_wr_q     <= 1'b0;
      root_windex_q <= '0;
      root_wvalue_q <= '0;
    end else begin
      root_wr_q <= root_we_i;
      if (root_we_i) begin
        root_windex_q <= root_windex_i;
        root_wvalue_q <= root_wvalue_i;
      end
    end
  end

  // Written and long-root marks of the staging list
  always_ff @(posedge clk_store_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      long_q    <= '0;
    end else if (accept_q) begin
      written_q <= '0;
      long_q    <= '0;
    end else if (root_wr_q) begin
      written_q[root_windex_q] <= 1'b1;
      long_q[root_windex_q]    <= root_wvalue_q > RootShortMax;
    end
  end

  // Copy of the staging list, so that a root write can store its whole RAM
  // word without reading it back. Lanes not written since the last push hold
  // stale roots, which the written mask keeps out of every accepted list.
  always_ff @(posedge clk_store_i) begin
    if (root_wr_q) begin
      shadow_q[root_windex_q] <= root_wvalue_q;
    end
  end

  always_comb begin
    logic [RootWordIdxW-1:0] word;
    word = root_word(root_windex_q);
    for (int lane = 0; lane < RootsPerWord; lane++) begin
      int index;
      index = int'(word) * RootsPerWord + lane;
      root_wword[lane*RootW+:RootW] = '0;
      if (index < MaxRoots) begin
        root_wword[lane*RootW+:RootW] = (index == int'(root_windex_q)) ? root_wvalue_q :
            shadow_q[index];
      end
    end
  end

  lnt_ram_1r1w #(
      .Depth(RootDepth),
      .Width(RootWordW)
  ) u_roots (
      .clk_i  (clk_store_i),
      .we_i   (root_wr_q),
      .waddr_i(root_addr(staging_q, root_windex_q)),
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
  `LNT_ASSERT_INIT(DepthRange_A, Depth >= 2 && Depth <= QueueDepth)
  `LNT_ASSERT_INIT(SlotWidth_A, Slots <= 2 ** RootSlotW)
  `LNT_ASSERT_INIT(DefaultSlots_A, Depth != QueueDepth || Slots == RootSlots)
  `LNT_ASSERT_INIT(FreeCountWidth_A,
                   (2 ** SymbolW - 1) * FreeLong < 2 ** FreeCountW && (2 << 7) < 2 ** FreeCountW)
  `LNT_ASSERT(RootReadSlot_A, root_re_i |-> 32'(root_slot_i) < Slots)
  `LNT_ASSERT(PointerOrder_A, ptr_distance(data_ptr_q, rd_ptr_q) <= count && count <= FullCount)
  `LNT_ASSERT(FreeOnlyPastIngress_A, free_i |-> rd_ptr_q != data_ptr_q)
  `LNT_ASSERT(AdvanceOnlyWaiting_A, data_adv_i |-> data_ptr_q != wr_ptr_q)
  `LNT_ASSERT(SinglePush_A, push_i |-> !done_q)
  `LNT_ASSERT(StagingStable_A, push_i || accept_q |-> $stable(push_cfg_i))
  `LNT_ASSERT(RootWriteApart_A, !(root_wr_q && accept_q))
  `LNT_ASSERT(RootValueLegal_A,
              root_we_i |-> root_wvalue_i != '0 && root_wvalue_i < RootW'(LraLong))
  `LNT_ASSERT(SlotForStaging_A, accept_q |-> available != '0)
  `LNT_ASSERT(StagingNotFree_A, !free_mask_q[staging_q])
  `LNT_COVER(PushWithFree_C, push_i && reason == PUSH_ACCEPTED && free_i && count == FullCount)
  `LNT_COVER(PushRejectTag_C, push_i && reason == PUSH_TAG)
  `LNT_COVER(PushTagFreed_C,
             push_i && reason == PUSH_ACCEPTED && (tag_match & live_q & freeing) != '0)
  `LNT_COVER(PushRejectFreeCount_C, push_i && reason == PUSH_FREE_COUNT)
  `LNT_COVER(PushRejectCsSet_C, push_i && reason == PUSH_CS_SET)
  `LNT_COVER(PushRestricted_C,
             push_i && reason == PUSH_ACCEPTED && push_cfg_i.cs_set != CS_UNRESTRICTED)

  `LNT_COVER(PushRejectBeam_C, push_i && reason == PUSH_BEAM)
  `LNT_COVER(PushBeam_C, push_i && reason == PUSH_ACCEPTED && beam_push)

  // Weight set locks
  logic ports_legal;
  logic [IdxW-1:0] rd_index;
  logic shared_release;

  assign ports_legal = push_cfg_i.ports_log2 <= PortsLog2W'(MaxPortsLog2) &&
      push_cfg_i.ports_log2 >= push_cfg_i.streams_log2;
  assign rd_index = rd_ptr_q[IdxW-1:0];
  assign shared_release = free_i && held_q[rd_index] &&
      (held_q & ~freeing & in_set[entry_q[rd_index].wset]) != '0;

  `LNT_ASSERT(ResultPastIngress_A, ingress_done |-> result_ptr_q != data_ptr_q || data_adv_i)
  `LNT_ASSERT(FreeAfterResult_A, free_i |-> rd_ptr_q != result_ptr_q)
  `LNT_ASSERT(HeldOnlyLive_A, (held_q & ~live_q) == '0)
  `LNT_ASSERT(LockFromDecision_A, push_i && beam_push |-> weight_lock_o[push_cfg_i.wset])
  `LNT_ASSERT(LockAfterAccept_A, accept_q && beam_push |=> held_lock[$past(push_cfg_i.wset)])
  `LNT_ASSERT(ReleaseSeen_A, (held_q & $past(freeing | dropping | aborted_i)) == '0)
  `LNT_ASSERT(AcceptedBeam_A, accept_q && beam_push |-> ports_legal)
  `LNT_COVER(PushLock_C, push_i && beam_push && !held_lock[push_cfg_i.wset])
  `LNT_COVER(RefusedUnlock_C, done_q && !accept_q && beam_push && !weight_lock_o[push_cfg_i.wset])
  `LNT_COVER(CommitRelease_C, free_i && held_q[rd_index])
  `LNT_COVER(DropRelease_C, (dropping & held_q) != '0)
  `LNT_COVER(AbortRelease_C, (aborted_i & held_q) != '0)
  `LNT_COVER(SharedLock_C, shared_release)

  `LNT_ASSERT(AcceptedShifts_A,
              accept_q && push_cfg_i.cs_set == CS_UNRESTRICTED |-> push_cfg_i.shifts != '0)

`ifndef SYNTHESIS
  logic [Slots-1:0] owned_mask;
  logic owned_twice;
  logic [Depth-1:0] live_expected;
  logic [Depth-1:0] tags_twice;

  always_comb begin
    owned_mask    = '0;
    owned_twice   = 1'b0;
    live_expected = '0;
    tags_twice    = '0;
    for (int e = 0; e < Depth; e++) begin
      live_expected[e] = ptr_distance({rd_ptr_q[IdxW], IdxW'(e)}, rd_ptr_q) < count ||
          ptr_distance({!rd_ptr_q[IdxW], IdxW'(e)}, rd_ptr_q) < count;
    end
    for (int e = 0; e < Depth; e++) begin
      if (live_q[e]) begin
        if (owned_mask[entry_q[e].root_slot]) begin
          owned_twice = 1'b1;
        end
        owned_mask[entry_q[e].root_slot] = 1'b1;
        for (int other = e + 1; other < Depth; other++) begin
          if (live_q[other] && entry_q[other].tag == entry_q[e].tag) begin
            tags_twice[e] = 1'b1;
          end
        end
      end
    end
  end

  `LNT_ASSERT(LiveMatchesPointers_A, live_q == live_expected)
  `LNT_ASSERT(SlotOwnedOnce_A, !owned_twice)
  `LNT_ASSERT(StagingNotOwned_A, !owned_mask[staging_q])
  `LNT_ASSERT(SlotsDisjoint_A, (owned_mask & free_mask_q) == '0)
  `LNT_ASSERT(SlotsCovered_A, (owned_mask | free_mask_q | (Slots'(1) << staging_q)) == '1)
  `LNT_ASSERT(TagsDistinct_A, tags_twice == '0)

  // Every queued restricted-set entry is one the planner can walk
  logic set_legal;

  assign set_legal = push_cfg_i.cs_set == CS_UNRESTRICTED ||
      (push_cfg_i.cs_set inside {CS_TYPE_A, CS_TYPE_B} && push_cfg_i.lra == LRA_839 &&
       push_cfg_i.ncoh == SymbolW'(1) && push_cfg_i.ncs >= RestrictedNcsMin &&
       push_cfg_i.ncs <= RestrictedNcsMax);

  `LNT_ASSERT(AcceptedCsSet_A, accept_q |-> set_legal)

  // Every entry that holds a lock is a beam entry, and a beam entry still
  // waiting for its ingress result holds its lock unless it was aborted
  logic [Depth-1:0] beam_entry;
  logic [Depth-1:0] result_waiting;

  always_comb begin
    for (int e = 0; e < Depth; e++) begin
      logic [PtrW-1:0] pending;
      logic [PtrW-1:0] same_phase;
      logic [PtrW-1:0] other_phase;
      pending = ptr_distance(wr_ptr_q, result_ptr_q);
      same_phase = ptr_distance({result_ptr_q[IdxW], IdxW'(e)}, result_ptr_q);
      other_phase = ptr_distance({!result_ptr_q[IdxW], IdxW'(e)}, result_ptr_q);
      beam_entry[e] = entry_q[e].ports_log2 != '0;
      result_waiting[e] = live_q[e] && (same_phase < pending || other_phase < pending);
    end
  end

  `LNT_ASSERT(HeldOnlyBeam_A, (held_q & ~beam_entry) == '0)
  `LNT_ASSERT(WaitingHeld_A, (result_waiting & beam_entry & ~aborted_i & ~held_q) == '0)

  // No free count equals the limit, so the limit case is the smallest
  // accepted symbol count: one symbol fewer would be refused
  logic [FreeCountW-1:0] free_per_row;
  logic free_at_limit;

  assign free_per_row  = FreeCountW'((push_cfg_i.lra == LRA_839) ? FreeLong : FreeShort);
  assign free_at_limit = push_cfg_i.cov_src == COV_FREE && free_count - free_per_row < free_needed;

  `LNT_COVER(PushFreeAtLimit_C, push_i && reason == PUSH_ACCEPTED && free_at_limit)
`endif

endmodule
