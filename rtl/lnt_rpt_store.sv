// ============================================================================
// lnt_rpt_store.sv : report store with one slot per queue entry
// ============================================================================

`include "lnt_assert.svh"

module lnt_rpt_store
  import lnt_prach_pkg::*;
#(
    parameter  int unsigned NumContexts = 4,
    localparam int unsigned Slots       = QueueDepth,
    localparam int unsigned StoreDepth  = Slots * MaxReportRecords,
    localparam int unsigned StoreAddrW  = $clog2(StoreDepth),
    localparam int unsigned LenW        = $clog2(MaxReportRecords + 1)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          rec_valid_i,
    output logic                          rec_ready_o,
    input  store_rec_t                    rec_i,
    input  logic        [NumContexts-1:0] ctx_resetting_i,
    output logic        [NumContexts-1:0] head_valid_o,
    output entry_t                        head_entry_o   [NumContexts],
    output logic        [       LenW-1:0] head_len_o     [NumContexts],
    output logic        [NumContexts-1:0] head_before_o  [NumContexts],
    output occ_status_e                   head_status_o  [NumContexts],
    input  logic                          take_i,
    input  entry_t                        take_entry_i,
    input  logic                          commit_i,
    input  logic                          release_i,
    input  logic                          discard_i,
    input  logic                          read_i,
    input  logic        [ StoreAddrW-1:0] read_addr_i,
    output logic        [    RecordW-1:0] read_data_o,
    output logic        [NumContexts-1:0] ctx_quiet_o,
    output logic                          busy_o
);

  // --------------------------------------------------------------------------
  // Types
  // --------------------------------------------------------------------------

  typedef enum logic [1:0] {
    SlotEmpty,
    SlotFilling,
    SlotComplete,
    SlotWriting
  } slot_state_e;

  typedef struct packed {
    context_t        ctx;
    logic [LenW-1:0] len;
    occ_status_e     status;
  } slot_info_t;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  logic                          live_q;
  logic        [MaxContexts-1:0] resetting;
  logic                          rec_accept;
  logic                          rec_keep;

  // Write stage
  logic                          write_valid_q;
  store_rec_t                    write_rec_q;
  logic        [ StoreAddrW-1:0] write_addr;
  logic                          write_keep;
  logic                          write_header;

  // Slot table
  slot_state_e                   state_q       [      Slots];
  slot_info_t                    info_q        [      Slots];
  logic        [      Slots-1:0] before_q      [      Slots];
  logic        [      Slots-1:0] done_slot;
  entry_t                        held_entry_q;

  // Order of complete reports per context
  logic        [NumContexts-1:0] order_push;
  logic        [NumContexts-1:0] order_ready;
  logic        [NumContexts-1:0] order_valid;
  logic        [NumContexts-1:0] order_pop;
  entry_t                        order_head    [NumContexts];
  logic        [NumContexts-1:0] quiet;

  // --------------------------------------------------------------------------
  // Record intake
  // --------------------------------------------------------------------------

  // Ready comes from a flop so that nothing is taken in reset. The store has
  // a slot for every entry, so it never holds a record back.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // Contexts above the build count never reset
  assign resetting = MaxContexts'(ctx_resetting_i);

  assign rec_ready_o = live_q;
  assign rec_accept = rec_valid_i && rec_ready_o;
  assign rec_keep = rec_accept && !resetting[rec_i.ctx];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_rec_q   <= '0;
    end else begin
      write_valid_q <= rec_keep;
      if (rec_keep) begin
        write_rec_q <= rec_i;
      end
    end
  end

  assign write_addr = StoreAddrW'(report_slot_base(
      write_rec_q.entry
  )) + StoreAddrW'(write_rec_q.index);

  // A record of a context that started its reset while the record sat in the
  // write stage is still written to the RAM but never counted
  assign write_keep = write_valid_q && !resetting[write_rec_q.ctx];
  assign write_header = write_keep && write_rec_q.last;

  lnt_ram_1r1w #(
      .Depth(StoreDepth),
      .Width(RecordW)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (write_valid_q),
      .waddr_i(write_addr),
      .wdata_i(write_rec_q.data),
      .re_i   (read_i),
      .raddr_i(read_addr_i),
      .rdata_o(read_data_o)
  );

  // --------------------------------------------------------------------------
  // Slot table
  // --------------------------------------------------------------------------

  // Completion order, which is the processing order, as an age matrix:
  // before_q[s][t] is set when the report in slot s completed before the one
  // in slot t. A counter compared modulo its range would wrap while one ring
  // stays full and other contexts keep completing reports.
  for (genvar s = 0; s < Slots; s++) begin : gen_done
    assign done_slot[s] = (state_q[s] == SlotComplete) || (state_q[s] == SlotWriting);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Slots; s++) begin
        before_q[s] <= '0;
      end
    end else if (write_header) begin
      for (int s = 0; s < Slots; s++) begin
        before_q[s][write_rec_q.entry] <= done_slot[s];
      end
      before_q[write_rec_q.entry] <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_entry_q <= '0;
    end else if (take_i) begin
      held_entry_q <= take_entry_i;
    end
  end

  for (genvar s = 0; s < Slots; s++) begin : gen_slot
    logic record_here;
    logic held_here;

    assign record_here = write_keep && (write_rec_q.entry == entry_t'(s));
    assign held_here   = (held_entry_q == entry_t'(s));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[s] <= SlotEmpty;
        info_q[s]  <= '0;
      end else begin
        if (record_here && write_rec_q.last) begin
          state_q[s] <= SlotComplete;
          info_q[s] <= '{
              ctx: write_rec_q.ctx,
              len: LenW'(write_rec_q.data[38:32]) + LenW'(1),
              status: occ_status_e'(write_rec_q.data[7:4])
          };
        end else if (record_here && state_q[s] == SlotEmpty) begin
          state_q[s]    <= SlotFilling;
          info_q[s].ctx <= write_rec_q.ctx;
        end else if (take_i && take_entry_i == entry_t'(s)) begin
          state_q[s] <= SlotWriting;
        end else if (held_here && state_q[s] == SlotWriting && (commit_i || discard_i)) begin
          state_q[s] <= SlotEmpty;
        end else if (held_here && state_q[s] == SlotWriting && release_i) begin
          state_q[s] <= SlotComplete;
        end else if (state_q[s] != SlotWriting && resetting[info_q[s].ctx]) begin
          // A report of a resetting context is dropped unless a burst of it
          // is on the bus, in which case the writer discards it when done
          state_q[s] <= SlotEmpty;
        end
      end
    end

    `LNT_ASSERT(RecordIntoFreeSlot_A,
                record_here |-> state_q[s] == SlotEmpty || state_q[s] == SlotFilling)
    `LNT_ASSERT(FillingOneContext_A,
                record_here && state_q[s] == SlotFilling |-> info_q[s].ctx == write_rec_q.ctx)
  end

  // --------------------------------------------------------------------------
  // Report order per context
  // --------------------------------------------------------------------------

  // Reports of one context complete in its push order, so the head of its
  // list is its oldest uncommitted report. A resetting context flushes its
  // list; the report in writing, if any, is no longer on it.
  for (genvar c = 0; c < NumContexts; c++) begin : gen_order

    assign order_push[c] = write_header && (write_rec_q.ctx == context_t'(c));
    assign order_pop[c]  = commit_i && (info_q[held_entry_q].ctx == context_t'(c));

    lnt_fifo #(
        .Width(QueueIdxW),
        .Depth(QueueDepth)
    ) u_order (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (ctx_resetting_i[c]),
        .in_valid_i (order_push[c]),
        .in_ready_o (order_ready[c]),
        .in_data_i  (write_rec_q.entry),
        .out_valid_o(order_valid[c]),
        .out_ready_i(order_pop[c]),
        .out_data_o (order_head[c]),
        .count_o    ()
    );

    // The head of each context is registered towards the writer, so its
    // choice starts from flops. A change reaches the writer one cycle late,
    // which is safe because a report becomes eligible late, and one that
    // leaves the head is in writing, committed or reset by then.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        head_valid_o[c]  <= 1'b0;
        head_entry_o[c]  <= '0;
        head_len_o[c]    <= '0;
        head_before_o[c] <= '0;
        head_status_o[c] <= ST_OK;
      end else begin
        head_valid_o[c] <= order_valid[c] && !ctx_resetting_i[c] &&
            (state_q[order_head[c]] == SlotComplete);
        head_entry_o[c] <= order_head[c];
        head_len_o[c] <= info_q[order_head[c]].len;
        for (int d = 0; d < NumContexts; d++) begin
          head_before_o[c][d] <= before_q[order_head[c]][order_head[d]];
        end
        head_status_o[c] <= info_q[order_head[c]].status;
      end
    end

    // Quiet: no slot of the context holds a record or a report
    always_comb begin
      quiet[c] = !(write_valid_q && write_rec_q.ctx == context_t'(c));
      for (int s = 0; s < Slots; s++) begin
        if (state_q[s] != SlotEmpty && info_q[s].ctx == context_t'(c)) begin
          quiet[c] = 1'b0;
        end
      end
    end

    `LNT_ASSERT(OrderRoom_A, order_push[c] |-> order_ready[c])
    `LNT_ASSERT(CommitIsHead_A, order_pop[c] |-> order_valid[c] && order_head[c] == held_entry_q)
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_quiet_o <= '1;
    end else begin
      ctx_quiet_o <= quiet;
    end
  end

  always_comb begin
    busy_o = write_valid_q;
    for (int s = 0; s < Slots; s++) begin
      if (state_q[s] != SlotEmpty) begin
        busy_o = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(StoreSize_A, StoreDepth * RecordW == 133_120)
  `LNT_ASSERT(RecordIndex_A, rec_accept |-> 32'(rec_i.index) < MaxReportRecords)
  `LNT_ASSERT(HeaderAtZero_A, rec_accept |-> rec_i.last == (rec_i.index == '0))
  `LNT_ASSERT(TakeComplete_A, take_i |-> state_q[take_entry_i] == SlotComplete)
  `LNT_ASSERT(EndHeld_A,
              commit_i || release_i || discard_i |-> state_q[held_entry_q] == SlotWriting)
  `LNT_ASSERT(OneEnd_A, $onehot0({take_i, commit_i, release_i, discard_i}))
  `LNT_COVER(ResetDropsComplete_C, ctx_resetting_i != '0 && !quiet[0])

endmodule
