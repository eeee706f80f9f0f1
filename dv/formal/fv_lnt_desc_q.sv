// ============================================================================
// fv_lnt_desc_q.sv : formal harness for lnt_desc_q pointer order
// ============================================================================

`include "lnt_assert.svh"

module fv_lnt_desc_q
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams = 4
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     enable_i,
    input logic                     push_i,
    input occ_cfg_t                 push_cfg_i,
    input logic                     root_we_i,
    input logic     [          5:0] root_windex_i,
    input logic     [    RootW-1:0] root_wvalue_i,
    input logic                     data_adv_i,
    input logic                     free_i,
    input logic                     root_re_i,
    input logic     [RootSlotW-1:0] root_slot_i,
    input logic     [          5:0] root_rindex_i
);

  localparam int unsigned PtrW = QueueIdxW + 1;
  localparam logic [PtrW-1:0] FullCount = PtrW'(QueueDepth);

  logic                 store_wake;
  logic                 push_done;
  logic     [      3:0] push_reason;
  logic     [      4:0] count;
  occ_cfg_t             entry_cfg   [QueueDepth];
  logic     [ PtrW-1:0] wr_ptr;
  logic     [ PtrW-1:0] data_ptr;
  logic     [ PtrW-1:0] rd_ptr;
  logic     [RootW-1:0] root;

  // The store clock is modelled as always running
  lnt_desc_q #(
      .NumStreams(NumStreams)
  ) u_queue (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clk_store_i  (clk_i),
      .store_wake_o (store_wake),
      .enable_i     (enable_i),
      .push_i       (push_i),
      .push_cfg_i   (push_cfg_i),
      .root_we_i    (root_we_i),
      .root_windex_i(root_windex_i),
      .root_wvalue_i(root_wvalue_i),
      .push_done_o  (push_done),
      .push_reason_o(push_reason),
      .count_o      (count),
      .entry_cfg_o  (entry_cfg),
      .wr_ptr_o     (wr_ptr),
      .data_ptr_o   (data_ptr),
      .rd_ptr_o     (rd_ptr),
      .data_adv_i   (data_adv_i),
      .free_i       (free_i),
      .root_re_i    (root_re_i),
      .root_slot_i  (root_slot_i),
      .root_rindex_i(root_rindex_i),
      .root_o       (root)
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

  // Same rules as the FreeOnlyPastIngress_A, AdvanceOnlyWaiting_A and
  // SinglePush_A assertions of the queue
  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!free_i || rd_ptr != data_ptr);
      assume (!data_adv_i || data_ptr != wr_ptr);
      assume (!push_i || !push_done);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  logic pointer_order;

  assign pointer_order = (data_ptr - rd_ptr) <= (wr_ptr - rd_ptr) && (wr_ptr - rd_ptr) <= FullCount;

  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      assert (pointer_order);
    end
  end

  `LNT_ASSERT(PointerOrder_A, pointer_order)

endmodule
