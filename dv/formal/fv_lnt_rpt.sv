// ============================================================================
// fv_lnt_rpt.sv : formal harness for the lnt_rpt ring and producer index
// ============================================================================

`include "lnt_assert.svh"

module fv_lnt_rpt
  import lnt_prach_pkg::*;
#(
    parameter int unsigned AxiAddrW    = 28,
    parameter int unsigned Checks      = 31,
    parameter bit          Responsive  = 1'b0,
    parameter int unsigned ReportLimit = MaxReportRecords,
    parameter int unsigned Bound       = 127,
    parameter bit          IdleStart   = 1'b0,
    parameter int unsigned FixedSize   = 0,
    parameter int unsigned FixedBase   = 0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  rec_valid_i,
    input entry_t                rec_entry_i,
    input logic   [ RecordW-1:0] rec_data_i,
    input logic                  rec_last_i,
    input logic                  ring_enable_i,
    input logic   [AxiAddrW-1:0] ring_base_i,
    input logic   [RingIdxW-1:0] ring_size_i,
    input logic   [RingIdxW-1:0] consume_i,
    input logic                  resume_i,
    input logic                  awready_i,
    input logic                  wready_i,
    input logic                  bvalid_i,
    input logic   [         1:0] bresp_i,
    input logic                  pick_i
);

  localparam int unsigned LenW = $clog2(MaxReportRecords + 1);
  localparam int unsigned OpenW = 4;
  localparam int unsigned BeatCountW = 8;
  localparam int unsigned Entries = QueueDepth;
  localparam int unsigned CountW = QueueIdxW + 1;
  localparam logic [1:0] RespOkay = 2'b00;

  // A nonzero FixedSize fixes the ring at FixedBase with that size
  logic [AxiAddrW-1:0] ring_base;
  logic [RingIdxW-1:0] ring_size;

  assign ring_base = (FixedSize != 0) ? AxiAddrW'(FixedBase) : ring_base_i;
  assign ring_size = (FixedSize != 0) ? RingIdxW'(FixedSize) : ring_size_i;

  // A fixed ring outside the port contracts would leave the proof vacuous
  if (FixedSize != 0 && (FixedSize < MinRingRecords || FixedBase % 16 != 0
      || 64'(FixedBase) + 64'(16 * FixedSize) > 64'(1) << AxiAddrW)) begin : gen_bad_ring
    $error("fixed ring breaks the port contracts");
  end

  logic                       busy;
  logic                       rec_ready;
  store_rec_t                 rec;
  ring_cfg_t                  ring_cfg      [1];
  logic        [AxiAddrW-1:0] ring_base_port[1];
  ring_state_t                ring_state    [1];
  logic                       quiet;
  logic                       commit;
  entry_t                     commit_entry;
  logic        [  AxiIdW-1:0] awid;
  logic        [AxiAddrW-1:0] awaddr;
  logic        [         7:0] awlen;
  logic        [         2:0] awsize;
  logic        [         1:0] awburst;
  logic        [         3:0] awcache;
  logic        [         2:0] awprot;
  logic                       awvalid;
  logic        [AxiDataW-1:0] wdata;
  logic        [AxiStrbW-1:0] wstrb;
  logic                       wlast;
  logic                       wvalid;
  logic                       bready;
  logic                       bvalid;
  logic        [         1:0] bresp;
  logic        [RingIdxW-1:0] cons_q;
  logic        [RingIdxW-1:0] prod;
  logic                       halted;
  logic                       report_done;
  occ_status_e                report_status;

  // Detection records take the next index and the header index 0
  logic        [    LenW-1:0] rec_index_q;

  assign rec.entry = rec_entry_i;
  assign rec.ctx = '0;
  assign rec.index = rec_last_i ? '0 : PreambleW'(rec_index_q + LenW'(1));
  assign rec.data = rec_data_i;
  assign rec.last = rec_last_i;

  // Ring registers are not rewritten, so the reload input stays low
  assign ring_cfg[0] = '{
          enable: ring_enable_i,
          size: ring_size,
          cons: cons_q,
          reload: 1'b0,
          resume: resume_i
      };
  assign ring_base_port[0] = ring_base;

  lnt_rpt #(
      .AxiAddrW   (AxiAddrW),
      .NumContexts(1)
  ) u_rpt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .busy_o         (busy),
      .rec_valid_i    (rec_valid_i),
      .rec_ready_o    (rec_ready),
      .rec_i          (rec),
      .ring_cfg_i     (ring_cfg),
      .ring_base_i    (ring_base_port),
      .ring_state_o   (ring_state),
      .ctx_resetting_i(1'b0),
      .ctx_reset_i    (1'b0),
      .ctx_quiet_o    (quiet),
      .commit_o       (commit),
      .commit_entry_o (commit_entry),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready_i),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready_i),
      .m_axi_bid_i    ('0),
      .m_axi_bresp_i  (bresp),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready)
  );

  assign prod          = u_rpt.prod_q[0];
  assign halted        = ring_state[0].halted;
  assign report_done   = ring_state[0].report_done;
  assign report_status = ring_state[0].report_status;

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
    if (first_q && !IdleStart) begin
      assume (!rst_ni);
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  logic rec_accept;
  logic rec_header;

  assign rec_accept = rec_valid_i && rec_ready;
  assign rec_header = rec_accept && rec_last_i;

  // --------------------------------------------------------------------------
  // Record source
  // --------------------------------------------------------------------------

  // The detector writes one report at a time into a free entry: detection
  // records at index 1 upwards, then the header, whose count field gives the
  // number of detection records. An entry is free again after its commit.
  logic   [Entries-1:0] entry_busy_q;
  logic   [Entries-1:0] entry_complete_q;
  logic   [        3:0] entry_status_q   [Entries];
  entry_t               fill_entry_q;
  logic                 rec_legal;

  assign rec_legal = (rec_index_q == '0 ? !entry_busy_q[rec_entry_i] : rec_entry_i == fill_entry_q)
      && (rec_last_i ? (rec_data_i[3:0] == REC_HEADER && rec_data_i[38:32] == 7'(rec_index_q)
                        && rec_data_i[7:4] <= 4'(ST_ABORTED)) :
                       32'(rec_index_q) + 2 <= ReportLimit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_index_q  <= '0;
      fill_entry_q <= '0;
    end else if (rec_accept) begin
      rec_index_q  <= rec_last_i ? '0 : rec_index_q + LenW'(1);
      fill_entry_q <= rec_entry_i;
    end
  end

  for (genvar e = 0; e < Entries; e++) begin : gen_entry
    logic record_here;
    logic commit_here;

    assign record_here = rec_accept && rec_entry_i == entry_t'(e);
    assign commit_here = commit && commit_entry == entry_t'(e);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_busy_q[e]     <= 1'b0;
        entry_complete_q[e] <= 1'b0;
        entry_status_q[e]   <= '0;
      end else if (commit_here) begin
        entry_busy_q[e]     <= 1'b0;
        entry_complete_q[e] <= 1'b0;
      end else if (record_here) begin
        entry_busy_q[e] <= 1'b1;
        if (rec_last_i) begin
          entry_complete_q[e] <= 1'b1;
          entry_status_q[e]   <= rec_data_i[7:4];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Ring and consumer
  // --------------------------------------------------------------------------

  // The ring is fixed after reset and fits below the top of the address
  // space. The consumer reads any number of the records written so far.
  logic                past_valid_q;
  logic                settled_q;
  logic [AxiAddrW-1:0] base_q;
  logic [RingIdxW-1:0] size_q;
  logic [        63:0] ring_end;
  logic [RingIdxW-1:0] unread;
  logic [  RingIdxW:0] cons_sum;

  assign ring_end = 64'(ring_base) + (64'(ring_size) << 4);
  assign unread   = (prod >= cons_q) ? prod - cons_q : prod + ring_size - cons_q;
  assign cons_sum = {1'b0, cons_q} + {1'b0, consume_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      settled_q    <= 1'b0;
      base_q       <= '0;
      size_q       <= '0;
      cons_q       <= '0;
    end else begin
      past_valid_q <= 1'b1;
      settled_q <= past_valid_q;
      base_q <= ring_base;
      size_q <= ring_size;
      cons_q       <= (cons_sum >= {1'b0, ring_size}) ?
          RingIdxW'(cons_sum - {1'b0, ring_size}) : RingIdxW'(cons_sum);
    end
  end

  // --------------------------------------------------------------------------
  // Write slave
  // --------------------------------------------------------------------------

  logic             aw_accept;
  logic             w_accept;
  logic             b_accept;
  logic             b_error;
  logic [OpenW-1:0] aw_open;
  logic [OpenW-1:0] w_open;

  fv_lnt_wr_mem #(
      .OpenW (OpenW),
      .Shaped(1'b0)
  ) u_mem (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .awvalid_i     (awvalid),
      .awready_i     (awready_i),
      .wvalid_i      (wvalid),
      .wready_i      (wready_i),
      .wlast_i       (wlast),
      .bvalid_i      (bvalid_i),
      .bresp_i       (bresp_i),
      .bready_i      (bready),
      .bvalid_o      (bvalid),
      .bresp_o       (bresp),
      .aw_accept_o   (aw_accept),
      .w_accept_o    (w_accept),
      .wlast_accept_o(),
      .b_accept_o    (b_accept),
      .b_error_o     (b_error),
      .aw_open_o     (aw_open),
      .w_open_o      (w_open)
  );

  // --------------------------------------------------------------------------
  // Port contracts
  // --------------------------------------------------------------------------

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!rec_accept || rec_legal);
      assume (ring_size >= RingIdxW'(MinRingRecords));
      assume (ring_base[3:0] == '0);
      assume (ring_end <= 64'(1) << AxiAddrW);
      assume (!past_valid_q || (ring_base == base_q && ring_size == size_q));
      assume (consume_i <= unread);
    end
  end

  // For the progress bound the memory answers at once, the host reads every
  // record as soon as it is written and the ring stays enabled
  if (Responsive) begin : gen_responsive
    always @(posedge clk_i) begin
      if (rst_ni) begin
        assume (awready_i && wready_i && ring_enable_i && !resume_i);
        assume (bvalid_i == (aw_open != '0 && w_open != '0));
        assume (bresp_i == RespOkay);
        assume (consume_i == unread);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Attempt record
  // --------------------------------------------------------------------------

  // Data beats and error responses since the producer index last moved. A
  // halt ends the attempt, and the resume writes the report again.
  logic [  RingIdxW-1:0] prod_q;
  logic [BeatCountW-1:0] beats_q;
  logic [BeatCountW-1:0] aw_beats_q;
  logic                  error_q;
  logic                  moved;
  logic                  commit_q;
  logic [  RingIdxW-1:0] advance;

  assign moved   = past_valid_q && prod != prod_q;
  assign advance = (prod >= prod_q) ? prod - prod_q : prod + ring_size - prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_q     <= '0;
      commit_q   <= 1'b0;
      beats_q    <= '0;
      aw_beats_q <= '0;
      error_q    <= 1'b0;
    end else begin
      prod_q   <= prod;
      commit_q <= commit;
      if (halted) begin
        beats_q    <= '0;
        aw_beats_q <= '0;
        error_q    <= 1'b0;
      end else if (moved) begin
        beats_q    <= BeatCountW'(w_accept);
        aw_beats_q <= aw_accept ? BeatCountW'(awlen) + BeatCountW'(1) : '0;
        error_q    <= b_error;
      end else begin
        beats_q    <= beats_q + BeatCountW'(w_accept);
        aw_beats_q <= aw_beats_q + (aw_accept ? BeatCountW'(awlen) + BeatCountW'(1) : '0);
        error_q    <= error_q || b_error;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Report order
  // --------------------------------------------------------------------------

  // One report, picked by the solver at its header, is followed to its
  // commit. Ahead counts the reports completed before it and not yet
  // committed.
  logic   [CountW-1:0] complete_q;
  logic                tracked_q;
  entry_t              tracked_entry_q;
  logic   [       3:0] tracked_status_q;
  logic   [CountW-1:0] ahead_q;
  logic                tracked_done;

  assign tracked_done = tracked_q && commit && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      complete_q       <= '0;
      tracked_q        <= 1'b0;
      tracked_entry_q  <= '0;
      tracked_status_q <= '0;
      ahead_q          <= '0;
    end else begin
      complete_q <= complete_q + CountW'(rec_header) - CountW'(commit);
      if (tracked_q) begin
        if (tracked_done) begin
          tracked_q <= 1'b0;
        end else if (commit) begin
          ahead_q <= ahead_q - CountW'(1);
        end
      end else if (rec_header && pick_i) begin
        tracked_q        <= 1'b1;
        tracked_entry_q  <= rec_entry_i;
        tracked_status_q <= rec_data_i[7:4];
        ahead_q          <= complete_q - CountW'(commit);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Progress
  // --------------------------------------------------------------------------

  // Cycles since the last commit while a complete report is waiting
  logic [7:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (commit || complete_q == '0) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 8'd1;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  // A burst lies inside the ring, between the producer index and the slot
  // before the consumer index
  logic [AxiAddrW-1:0] offset;
  logic [  RingIdxW:0] beats;
  logic [  RingIdxW:0] relative;
  logic [  RingIdxW:0] room;
  logic                burst_in_ring;
  logic                burst_free;
  logic                commit_clean;
  logic                commit_length;
  logic                commit_data;

  assign offset = (awaddr - ring_base) >> 4;
  assign beats = (RingIdxW + 1)'(awlen) + (RingIdxW + 1)'(1);
  assign relative = (RingIdxW'(offset) >= prod) ? (RingIdxW + 1)'(RingIdxW'(offset) - prod) :
      (RingIdxW + 1)'(RingIdxW'(offset) + ring_size - prod);
  assign room = (cons_q > prod) ? (RingIdxW + 1)'(cons_q - prod - RingIdxW'(1)) :
      (RingIdxW + 1)'(cons_q + ring_size - prod - RingIdxW'(1));

  assign burst_in_ring = !awvalid || (awaddr[3:0] == '0 && offset < AxiAddrW'(ring_size)
      && offset + AxiAddrW'(beats) <= AxiAddrW'(ring_size));
  assign burst_free = !awvalid || relative + beats <= room;
  assign commit_clean = !moved || (aw_open == '0 && !error_q);
  assign commit_length = !moved || RingIdxW'(aw_beats_q) == advance;
  assign commit_data = !moved || RingIdxW'(beats_q) == advance;

  // A commit names a complete report, the tracked one once every report
  // completed before it has committed, and moves the producer index with it
  logic commit_pending;
  logic commit_in_order;
  logic commit_in_time;

  assign commit_pending = (!commit || (entry_complete_q[commit_entry] && complete_q != '0
      && report_done)) && moved == commit_q;
  assign commit_in_order = !(tracked_q && commit) || ((ahead_q == '0) == (commit_entry ==
      tracked_entry_q) && (!tracked_done || report_status == occ_status_e'(tracked_status_q)));
  assign commit_in_time = 32'(wait_q) < Bound;

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------

  // Relations between the writer state and the harness. They hold in
  // simulation and in the bounded proofs, and are meant as the strengthening
  // for an induction proof, which does not yet finish at the 20-bit ring
  // index width. State codes follow the order of state_e.
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StatePlan = 3'd1;
  localparam logic [2:0] StateIssue = 3'd2;
  localparam logic [2:0] StateDrain = 3'd3;
  localparam logic [2:0] StateCommit = 3'd4;
  localparam logic [1:0] SlotEmpty = 2'd0;
  localparam logic [1:0] SlotFilling = 2'd1;
  localparam logic [1:0] SlotComplete = 2'd2;
  localparam logic [1:0] SlotWriting = 2'd3;

  function automatic logic [RingIdxW-1:0] ring_distance(
      logic [RingIdxW-1:0] from, logic [RingIdxW-1:0] to, logic [RingIdxW-1:0] size);
    return (to >= from) ? to - from : to + size - from;
  endfunction

  function automatic logic [RingIdxW-1:0] ring_add(
      logic [RingIdxW-1:0] index, logic [RingIdxW-1:0] step, logic [RingIdxW-1:0] size);
    logic [RingIdxW:0] sum;
    sum = {1'b0, index} + {1'b0, step};
    return (sum >= {1'b0, size}) ? RingIdxW'(sum - {1'b0, size}) : RingIdxW'(sum);
  endfunction

  logic   [         2:0] state;
  logic                  active;
  logic                  first_plan;
  logic   [    LenW-1:0] sel_len;
  logic   [    LenW-1:0] plan_left;
  logic   [    LenW-1:0] plan_index;
  logic   [         4:0] plan_beats;
  logic   [RingIdxW-1:0] plan_offset;
  logic   [RingIdxW-1:0] aw_offset;
  logic   [         4:0] aw_count;
  logic   [RingIdxW-1:0] room_now;
  logic   [RingIdxW-1:0] room_copy;
  logic                  store_write;
  entry_t                store_write_entry;
  logic                  store_write_last;
  logic   [         1:0] slot_state        [Entries];
  logic                  slots_match;
  logic   [  CountW-1:0] slots_listed;
  logic   [        17:0] invariant;

  assign state = 3'(u_rpt.state_q);
  assign active = state inside {StatePlan, StateIssue, StateDrain, StateCommit};
  assign first_plan = state == StatePlan && plan_index == '0;
  assign sel_len = u_rpt.sel_len_q;
  assign plan_left = u_rpt.plan_left_q;
  assign plan_index = u_rpt.plan_index_q;
  assign plan_beats = u_rpt.plan_beats_q;
  assign plan_offset = RingIdxW'((u_rpt.plan_addr_q - ring_base) >> 4);
  assign aw_offset = RingIdxW'(offset);
  assign aw_count = u_rpt.aw_beats_q;
  assign room_now = ring_size - RingIdxW'(1) - unread;
  assign room_copy = ring_size - RingIdxW'(1) - ring_distance(u_rpt.cons_q[0], prod, ring_size);
  assign store_write = u_rpt.u_store.write_valid_q;
  assign store_write_entry = u_rpt.u_store.write_rec_q.entry;
  assign store_write_last = u_rpt.u_store.write_rec_q.last;

  // Every slot agrees with the record source, allowing for the record in the
  // write stage, and the order list holds every complete slot
  always_comb begin
    slots_match  = 1'b1;
    slots_listed = '0;
    for (int e = 0; e < Entries; e++) begin
      logic staged;
      slot_state[e] = 2'(u_rpt.u_store.state_q[e]);
      staged = store_write && store_write_entry == entry_t'(e);
      if (!entry_busy_q[e]) begin
        slots_match &= slot_state[e] == SlotEmpty && !staged;
      end else if (!entry_complete_q[e]) begin
        slots_match &= slot_state[e] inside {SlotEmpty, SlotFilling}
            && !(staged && store_write_last);
      end else if (staged && store_write_last) begin
        slots_match &= slot_state[e] inside {SlotEmpty, SlotFilling};
      end else begin
        slots_match &= slot_state[e] inside {SlotComplete, SlotWriting}
            && u_rpt.u_store.info_q[e].ctx == '0
            && 4'(u_rpt.u_store.info_q[e].status) == entry_status_q[e];
      end
      if (slot_state[e] inside {SlotComplete, SlotWriting}) begin
        slots_listed += CountW'(1);
      end
    end
  end

  always_comb begin
    invariant = '1;

    // Ring copies, indices and the consumer behind its copy
    invariant[0] = !past_valid_q || (u_rpt.size_q[0] == ring_size && u_rpt.base_q[0] == ring_base);
    invariant[1] = prod < ring_size && cons_q < ring_size && u_rpt.cons_q[0] < ring_size
        && ring_distance(u_rpt.cons_q[0], prod, ring_size) >= unread;
    invariant[2] = !u_rpt.fresh_q[0] || !settled_q || u_rpt.room_q[0] <= room_copy;

    // Report store
    invariant[3] = slots_match && u_rpt.u_store.live_q == past_valid_q
        && u_rpt.u_store.gen_order[0].u_order.count_q == slots_listed
        && 32'(slots_listed) <= 32'(complete_q) && 32'(complete_q) <= 32'(slots_listed) + 1
        && (!store_write || entry_busy_q[store_write_entry]);
    invariant[4] = rec_index_q == '0 || (entry_busy_q[fill_entry_q]
        && !entry_complete_q[fill_entry_q]
        && 32'(rec_index_q) < MaxReportRecords);
    invariant[5] = state <= StateCommit && (state == StateIdle
        || (slot_state[u_rpt.sel_entry_q] == SlotWriting
            && u_rpt.sel_entry_q == u_rpt.u_store.held_entry_q
            && entry_complete_q[u_rpt.sel_entry_q] && u_rpt.sel_ctx_q == '0 && !u_rpt.dropping_q));

    // Report in progress
    invariant[6] = !active || (RingIdxW'(sel_len) <= room_now && sel_len != '0
        && 32'(room_now) < 32'(ring_size)
        && 32'(plan_left) + 32'(plan_index) == 32'(sel_len)
        && (first_plan || u_rpt.prod_next_q == ring_add(prod, RingIdxW'(sel_len), ring_size)) &&
        u_rpt.plan_addr_q[3:0] == '0 && u_rpt.plan_addr_q - ring_base < AxiAddrW'(ring_size) << 4 &&
        plan_offset == ring_add(prod, RingIdxW'(plan_index), ring_size) &&
        u_rpt.plan_to_end_q == ring_size - plan_offset);
    invariant[7] = !(state inside {StatePlan, StateIssue}) || plan_left != '0;
    invariant[8] = state != StateIssue || (plan_beats != '0 && plan_beats <= 5'd16
        && LenW'(plan_beats) <= plan_left
        && RingIdxW'(plan_beats) <= u_rpt.plan_to_end_q);
    invariant[9] = !((state == StateDrain && !u_rpt.error_q) || state == StateCommit)
        || plan_left == '0;

    // Address channel and responses
    invariant[10] = !awvalid || (active && state != StateCommit && aw_count != '0
        && aw_count <= 5'd16 && awlen == 8'(aw_count - 5'd1) && LenW'(aw_count) <= plan_index
        && burst_in_ring
        && aw_offset == ring_add(prod, RingIdxW'(plan_index - LenW'(aw_count)), ring_size));
    invariant[11] = 32'(u_rpt.outstanding_q) == 32'(aw_open) + 32'(awvalid)
        && u_rpt.outstanding_q <= 3'd4
        && (active && state != StateCommit || u_rpt.outstanding_q == '0);
    invariant[12] = (!error_q || u_rpt.error_q || halted)
        && (state != StateCommit || !u_rpt.error_q);
    invariant[13] = active ? 32'(aw_beats_q) + (awvalid ? 32'(aw_count) : 0) == 32'(plan_index) :
        (aw_beats_q == '0 || moved || halted);

    // Tracked report
    invariant[14] = !tracked_q || (ahead_q < complete_q && entry_complete_q[tracked_entry_q]
        && entry_status_q[tracked_entry_q] == tracked_status_q);

    // Between reports and while halted
    invariant[15] = !u_rpt.reload_pending_q[0] && (!moved || state == StateIdle)
        && (state != StateIdle || ((!error_q || halted) && aw_open == '0 && !awvalid))
        && (!halted || (state == StateIdle && !u_rpt.ring_full_q[0]));

    // Start values, registered every cycle from an unchanged producer index
    invariant[16] = state != StateIdle || !u_rpt.fresh_q[0] || !settled_q
        || (u_rpt.start_addr_q[0] == ring_base + (AxiAddrW'(prod) << 4)
            && u_rpt.to_end_q[0] == ring_size - prod);

    // First two cycles after reset
    invariant[17] = (!settled_q || past_valid_q) && (settled_q || (state == StateIdle
        && prod == '0 && aw_open == '0 && !awvalid && u_rpt.outstanding_q == '0 && !error_q
        && (past_valid_q || (rec_index_q == '0 && complete_q == '0 && !tracked_q
            && entry_busy_q == '0))));
  end

  // --------------------------------------------------------------------------
  // Idle start
  // --------------------------------------------------------------------------

  // With IdleStart the run begins in a writer state between reports, with
  // the producer index within ReportLimit records of the ring end and the
  // consumer index anywhere behind it, so that a short run reaches the wrap.
  // Every such state is reachable: commits of one-record reports move the
  // producer index to any value, the host reads up to any consumer index,
  // and the writer then waits with its store empty. The room and start
  // values are those registered from the current indices, as invariant 16
  // states for a waiting writer. FIFO pointers, the age matrix and the
  // registered head fields are left free, because only pointer differences
  // matter, a row of the age matrix is cleared when its report completes, the
  // stand-in RAM returns free data and a head is used only once it is valid.
  logic start_quiet;
  logic start_ring;
  logic start_harness;

  always_comb begin
    start_quiet = state == StateIdle && u_rpt.u_store.live_q && !u_rpt.u_store.write_valid_q
        && u_rpt.sel_ctx_q == '0 && !u_rpt.dropping_q && !u_rpt.error_q
        && !u_rpt.reload_pending_q[0] && !u_rpt.halted_q[0] && !u_rpt.ring_full_q[0]
        && !u_rpt.bus_error_q[0] && !u_rpt.awvalid_q && !u_rpt.aw_new_q
        && u_rpt.outstanding_q == '0
        && u_rpt.u_store.head_valid_o == '0
        && u_rpt.u_store.gen_order[0].u_order.count_q == '0
        && u_rpt.u_store.gen_order[0].u_order.read_ptr_q
            == u_rpt.u_store.gen_order[0].u_order.write_ptr_q
        && u_rpt.u_store.gen_order[0].u_order.ready_q
        && u_rpt.u_wdata.u_cmd_fifo.count_q == '0
        && u_rpt.u_wdata.u_cmd_fifo.read_ptr_q == u_rpt.u_wdata.u_cmd_fifo.write_ptr_q
        && u_rpt.u_wdata.u_cmd_fifo.ready_q && u_rpt.u_wdata.u_beat_fifo.count_q == '0
        && u_rpt.u_wdata.u_beat_fifo.read_ptr_q == u_rpt.u_wdata.u_beat_fifo.write_ptr_q
        && u_rpt.u_wdata.u_beat_fifo.ready_q && u_rpt.u_wdata.beat_q == '0
        && !u_rpt.u_wdata.read_valid_q && !u_rpt.u_wdata.wvalid_q;
    for (int e = 0; e < Entries; e++) begin
      start_quiet &= slot_state[e] == SlotEmpty;
    end
    start_ring = u_rpt.base_q[0] == ring_base && u_rpt.size_q[0] == ring_size
        && prod < ring_size && cons_q < ring_size && u_rpt.cons_q[0] == cons_q
        && u_rpt.fresh_q[0] && u_rpt.room_q[0] == room_now
        && u_rpt.to_end_q[0] == ring_size - prod
        && u_rpt.start_addr_q[0] == ring_base + (AxiAddrW'(prod) << 4);
    start_harness = rec_index_q == '0 && past_valid_q && settled_q && base_q == ring_base
        && size_q == ring_size && aw_open == '0 && w_open == '0 && prod_q == prod && !commit_q
        && beats_q == '0 && aw_beats_q == '0 && !error_q && complete_q == '0 && !tracked_q
        && ahead_q == '0 && wait_q == '0 && entry_busy_q == '0 && entry_complete_q == '0;
  end

  if (IdleStart) begin : gen_idle_start
    always_comb begin
      if (first_q) begin
        assume (rst_ni);
        assume (start_quiet && start_ring && start_harness);
        assume (32'(prod) + ReportLimit >= 32'(ring_size));
      end
    end
  end

  // Checks selects the proof: 1 ring room, 2 producer index, 4 report
  // order, 8 progress bound, 16 the invariants. The checks are
  // combinational so that induction sees the values of the same step.
  always_comb begin
    if (rst_ni && (!first_q || IdleStart)) begin
      if (Checks[0]) begin
        assert (burst_in_ring);
        assert (burst_free);
      end
      if (Checks[1]) begin
        assert (commit_clean);
        assert (commit_length);
      end
      if (Checks[2]) begin
        assert (commit_pending);
        assert (commit_in_order);
      end
      if (Checks[3] && Responsive) begin
        assert (commit_in_time);
      end
      if (Checks[4]) begin
        assert (invariant == '1);
      end
    end
  end

  `LNT_ASSERT(BurstInRing_A, burst_in_ring)
  `LNT_ASSERT(BurstFree_A, burst_free)
  `LNT_ASSERT(CommitClean_A, commit_clean)
  `LNT_ASSERT(CommitLength_A, commit_length)
  `LNT_ASSERT(CommitData_A, commit_data)
  `LNT_ASSERT(CommitPending_A, commit_pending)
  `LNT_ASSERT(CommitInOrder_A, commit_in_order)
  `LNT_ASSERT(CommitInTime_A, !Responsive || commit_in_time)
  `LNT_ASSERT(Invariants_A, invariant == '1)

endmodule
