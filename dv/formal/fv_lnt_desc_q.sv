// ============================================================================
// fv_lnt_desc_q.sv : formal harness for lnt_desc_q pointers and root slots
// ============================================================================

`include "lnt_assert.svh"

module fv_lnt_desc_q
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams = 4,
    parameter int unsigned Depth      = 2
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic                         enable_i,
    input logic                         push_i,
    input occ_cfg_t                     push_cfg_i,
    input logic                         root_we_i,
    input logic        [           5:0] root_windex_i,
    input logic        [     RootW-1:0] root_wvalue_i,
    input logic                         data_adv_i,
    input logic                         free_i,
    input logic        [WeightSets-1:0] weight_ready_i,
    input occ_status_e                  ingress_status_i,
    input logic        [     Depth-1:0] aborted_i,
    input logic                         root_re_i,
    input logic        [ RootSlotW-1:0] root_slot_i,
    input logic        [           5:0] root_rindex_i
);

  localparam int unsigned IdxW = $clog2(Depth);
  localparam int unsigned PtrW = IdxW + 1;
  localparam int unsigned Slots = Depth + 1;
  localparam logic [PtrW-1:0] FullCount = PtrW'(Depth);

  logic                      push_done;
  logic     [           3:0] push_reason;
  logic     [      PtrW-1:0] count;
  occ_cfg_t                  entry_cfg   [Depth];
  logic     [      PtrW-1:0] wr_ptr;
  logic     [      PtrW-1:0] data_ptr;
  logic     [      PtrW-1:0] rd_ptr;
  logic     [     RootW-1:0] root;
  logic     [WeightSets-1:0] weight_lock;

  // The store clock is modelled as always running. Every entry receives its
  // ingress result as the ingress moves past it.
  lnt_desc_q #(
      .NumStreams(NumStreams),
      .Depth     (Depth)
  ) u_queue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clk_store_i     (clk_i),
      .enable_i        (enable_i),
      .push_i          (push_i),
      .push_cfg_i      (push_cfg_i),
      .root_we_i       (root_we_i),
      .root_windex_i   (root_windex_i),
      .root_wvalue_i   (root_wvalue_i),
      .push_done_o     (push_done),
      .push_reason_o   (push_reason),
      .count_o         (count),
      .entry_cfg_o     (entry_cfg),
      .wr_ptr_o        (wr_ptr),
      .data_ptr_o      (data_ptr),
      .rd_ptr_o        (rd_ptr),
      .data_adv_i      (data_adv_i),
      .free_i          (free_i),
      .weight_ready_i  (weight_ready_i),
      .weight_lock_o   (weight_lock),
      .ingress_valid_i (data_adv_i),
      .ingress_ready_i (1'b1),
      .ingress_status_i(ingress_status_i),
      .aborted_i       (aborted_i),
      .root_re_i       (root_re_i),
      .root_slot_i     (root_slot_i),
      .root_rindex_i   (root_rindex_i),
      .root_o          (root)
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

  // Same rules as the FreeOnlyPastIngress_A, AdvanceOnlyWaiting_A,
  // SinglePush_A, RootWriteApart_A and RootReadSlot_A assertions of the queue
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!free_i || rd_ptr != data_ptr);
      assume (!data_adv_i || data_ptr != wr_ptr);
      assume (!push_i || !push_done);
      assume (!(push_i && root_we_i));
      assume (!root_re_i || 32'(root_slot_i) < Slots);
    end
  end

  // --------------------------------------------------------------------------
  // Owned slots
  // --------------------------------------------------------------------------

  // An entry is live from its push to its free, counted from the read pointer
  logic [    Depth-1:0] live;
  logic [    Slots-1:0] owned;
  logic                 owned_twice;
  logic                 slot_range;
  logic [RootSlotW-1:0] staging;
  logic [    Slots-1:0] free_mask;

  assign staging   = u_queue.staging_q;
  assign free_mask = u_queue.free_mask_q;

  always_comb begin
    owned       = '0;
    owned_twice = 1'b0;
    slot_range  = 32'(staging) < Slots;
    for (int e = 0; e < Depth; e++) begin
      int offset;
      offset  = (e + Depth - int'(rd_ptr[IdxW-1:0])) % Depth;
      live[e] = offset < int'(count);
      if (live[e]) begin
        slot_range &= 32'(entry_cfg[e].root_slot) < Slots;
        if (owned[entry_cfg[e].root_slot]) begin
          owned_twice = 1'b1;
        end
        owned[entry_cfg[e].root_slot] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic pointer_order;
  logic staging_unowned;
  logic slots_partition;

  assign pointer_order = (data_ptr - rd_ptr) <= count && count <= FullCount;
  assign staging_unowned = !owned[staging];
  assign slots_partition = (owned & free_mask) == '0 && !free_mask[staging]
      && (owned | free_mask | (Slots'(1) << staging)) == '1;

  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      assert (pointer_order);
      assert (slot_range);
      assert (!owned_twice);
      assert (staging_unowned);
      assert (slots_partition);
    end
  end

  `LNT_ASSERT(PointerOrder_A, pointer_order)
  `LNT_ASSERT(SlotRange_A, slot_range)
  `LNT_ASSERT(SlotOwnedOnce_A, !owned_twice)
  `LNT_ASSERT(StagingUnowned_A, staging_unowned)
  `LNT_ASSERT(SlotsPartition_A, slots_partition)

endmodule
