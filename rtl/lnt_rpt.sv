// ============================================================================
// lnt_rpt.sv : report ring writer
// ============================================================================

`include "lnt_assert.svh"

module lnt_rpt #(
    parameter int unsigned AxiAddrW    = 40,
    parameter int unsigned NumContexts = 4
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    output logic                                                     busy_o,
    input  logic                                                     rec_valid_i,
    output logic                                                     rec_ready_o,
    input  lnt_prach_pkg::store_rec_t                                rec_i,
    input  lnt_prach_pkg::ring_cfg_t                                 ring_cfg_i     [NumContexts],
    input  logic                       [               AxiAddrW-1:0] ring_base_i    [NumContexts],
    output lnt_prach_pkg::ring_state_t                               ring_state_o   [NumContexts],
    input  logic                       [            NumContexts-1:0] ctx_resetting_i,
    input  logic                       [            NumContexts-1:0] ctx_reset_i,
    output logic                       [            NumContexts-1:0] ctx_quiet_o,
    output logic                                                     commit_o,
    output lnt_prach_pkg::entry_t                                    commit_entry_o,
    output logic                       [  lnt_prach_pkg::AxiIdW-1:0] m_axi_awid_o,
    output logic                       [               AxiAddrW-1:0] m_axi_awaddr_o,
    output logic                       [                        7:0] m_axi_awlen_o,
    output logic                       [                        2:0] m_axi_awsize_o,
    output logic                       [                        1:0] m_axi_awburst_o,
    output logic                       [                        3:0] m_axi_awcache_o,
    output logic                       [                        2:0] m_axi_awprot_o,
    output logic                                                     m_axi_awvalid_o,
    input  logic                                                     m_axi_awready_i,
    output logic                       [lnt_prach_pkg::AxiDataW-1:0] m_axi_wdata_o,
    output logic                       [lnt_prach_pkg::AxiStrbW-1:0] m_axi_wstrb_o,
    output logic                                                     m_axi_wlast_o,
    output logic                                                     m_axi_wvalid_o,
    input  logic                                                     m_axi_wready_i,
    input  logic                       [  lnt_prach_pkg::AxiIdW-1:0] m_axi_bid_i,
    input  logic                       [                        1:0] m_axi_bresp_i,
    input  logic                                                     m_axi_bvalid_i,
    output logic                                                     m_axi_bready_o
);

  import lnt_prach_pkg::*;

  // --------------------------------------------------------------------------
  // Constants
  // --------------------------------------------------------------------------

  localparam int unsigned StoreDepth = QueueDepth * MaxReportRecords;
  localparam int unsigned StoreAddrW = $clog2(StoreDepth);
  localparam int unsigned LenW = $clog2(MaxReportRecords + 1);
  localparam int unsigned CtxIdxW = (NumContexts > 1) ? $clog2(NumContexts) : 1;
  localparam int unsigned BeatsW = 5;
  localparam int unsigned MaxBeats = 16;
  localparam int unsigned MaxBursts = 4;
  localparam int unsigned OutstandingW = $clog2(MaxBursts + 1);
  localparam int unsigned PageBeatsW = 9;
  localparam int unsigned RecordBytesLog2 = 4;

  localparam logic [2:0] AxSize16 = 3'd4;
  localparam logic [1:0] AxBurstIncr = 2'b01;
  localparam logic [3:0] AxCacheModifiable = 4'b0011;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;

  typedef enum logic [2:0] {
    S_IDLE,
    S_PLAN,
    S_ISSUE,
    S_DRAIN,
    S_COMMIT
  } state_e;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  state_e                         state_q;
  state_e                         state_d;

  // Report store
  logic                           store_busy;
  logic        [ NumContexts-1:0] head_valid;
  entry_t                         head_entry       [NumContexts];
  logic        [        LenW-1:0] head_len         [NumContexts];
  logic        [ NumContexts-1:0] head_before      [NumContexts];
  occ_status_e                    head_status      [NumContexts];
  logic                           store_release;
  logic                           store_discard;
  logic                           store_re;
  logic        [  StoreAddrW-1:0] store_raddr;
  logic        [     RecordW-1:0] store_rdata;

  // Rings
  logic        [    AxiAddrW-1:0] base_q           [NumContexts];
  logic        [    RingIdxW-1:0] size_q           [NumContexts];
  logic        [    RingIdxW-1:0] cons_q           [NumContexts];
  logic        [    RingIdxW-1:0] prod_q           [NumContexts];
  logic        [    RingIdxW-1:0] room_q           [NumContexts];
  logic        [    RingIdxW-1:0] to_end_q         [NumContexts];
  logic        [    AxiAddrW-1:0] start_addr_q     [NumContexts];
  logic        [ NumContexts-1:0] reload_pending_q;
  logic        [ NumContexts-1:0] halted_q;
  logic        [ NumContexts-1:0] fresh_q;
  logic        [ NumContexts-1:0] settled;
  logic        [ NumContexts-1:0] prod_write;
  logic        [ NumContexts-1:0] room_ok;
  logic        [ NumContexts-1:0] waiting;
  logic        [ NumContexts-1:0] queued;
  logic        [ NumContexts-1:0] committed_q;
  logic        [ NumContexts-1:0] eligible;
  logic        [ NumContexts-1:0] pick;
  logic        [ NumContexts-1:0] ring_full_q;
  logic        [ NumContexts-1:0] bus_error_q;
  logic        [ NumContexts-1:0] commit_ring;
  logic        [ NumContexts-1:0] resetting;
  logic                           start;

  // Report in hand
  logic        [     CtxIdxW-1:0] sel_ctx_q;
  entry_t                         sel_entry_q;
  logic        [        LenW-1:0] sel_len_q;
  logic        [  StoreAddrW-1:0] sel_base_q;
  occ_status_e                    sel_status_q;
  logic        [    RingIdxW-1:0] prod_next_q;
  logic                           dropping_q;
  logic                           drop_now;
  logic        [     CtxIdxW-1:0] pick_ctx;

  // Burst planner
  logic        [    AxiAddrW-1:0] plan_addr_q;
  logic        [    RingIdxW-1:0] plan_to_end_q;
  logic        [        LenW-1:0] plan_left_q;
  logic        [        LenW-1:0] plan_index_q;
  logic        [      BeatsW-1:0] plan_beats_q;
  logic        [      BeatsW-1:0] plan_beats;
  logic        [  PageBeatsW-1:0] page_left;
  logic                           aw_free;
  logic                           issue;

  // Address channel
  logic                           awvalid_q;
  logic        [    AxiAddrW-1:0] awaddr_q;
  logic        [             7:0] awlen_q;
  logic        [      BeatsW-1:0] aw_beats_q;
  logic        [  StoreAddrW-1:0] aw_store_addr_q;
  logic                           aw_new_q;
  logic                           aw_accept;

  // Responses
  logic        [OutstandingW-1:0] outstanding_q;
  logic                           b_accept;
  logic                           b_error;
  logic                           error_q;
  logic                           wdata_idle;

  function automatic logic [BeatsW-1:0] clamp_beats(logic [RingIdxW-1:0] value);
    return (value >= RingIdxW'(MaxBeats)) ? BeatsW'(MaxBeats) : BeatsW'(value);
  endfunction

  // --------------------------------------------------------------------------
  // Report store
  // --------------------------------------------------------------------------

  // The register file pulse marks the first cycle of a context reset, one
  // cycle before the queue side holds it
  assign resetting = ctx_resetting_i | ctx_reset_i;

  lnt_rpt_store #(
      .NumContexts(NumContexts)
  ) u_store (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rec_valid_i    (rec_valid_i),
      .rec_ready_o    (rec_ready_o),
      .rec_i          (rec_i),
      .ctx_resetting_i(resetting),
      .head_valid_o   (head_valid),
      .head_entry_o   (head_entry),
      .head_len_o     (head_len),
      .head_before_o  (head_before),
      .head_status_o  (head_status),
      .take_i         (start),
      .take_entry_i   (head_entry[pick_ctx]),
      .commit_i       (commit_o),
      .release_i      (store_release),
      .discard_i      (store_discard),
      .read_i         (store_re),
      .read_addr_i    (store_raddr),
      .read_data_o    (store_rdata),
      .ctx_quiet_o    (ctx_quiet_o),
      .busy_o         (store_busy)
  );

  // --------------------------------------------------------------------------
  // Rings
  // --------------------------------------------------------------------------

  for (genvar c = 0; c < NumContexts; c++) begin : gen_ring
    logic [  RingIdxW:0] room_raw;
    logic [RingIdxW-1:0] room_wrap;
    logic                held;
    logic                resume;

    // The ring registers are copied into local flops, which keeps the room
    // arithmetic off the input ports. They change only by a register write,
    // whose reload or resume pulse holds off a start until the copies have
    // caught up.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        base_q[c] <= '0;
        size_q[c] <= '0;
        cons_q[c] <= '0;
      end else begin
        base_q[c] <= ring_base_i[c];
        size_q[c] <= ring_cfg_i[c].size;
        cons_q[c] <= ring_cfg_i[c].cons;
      end
    end

    // Room and the start of a report are registered every cycle, and a
    // start waits one cycle after any producer update so that they are
    // never used stale. Both sides of the wrap are computed and picked by
    // sign.
    assign room_raw  = {1'b0, cons_q[c]} - {1'b0, prod_q[c]} - (RingIdxW + 1)'(1);
    assign room_wrap = cons_q[c] + size_q[c] - prod_q[c] - RingIdxW'(1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        room_q[c]       <= '0;
        to_end_q[c]     <= '0;
        start_addr_q[c] <= '0;
        fresh_q[c]      <= 1'b0;
      end else begin
        room_q[c]       <= room_raw[RingIdxW] ? room_wrap : room_raw[RingIdxW-1:0];
        to_end_q[c]     <= size_q[c] - prod_q[c];
        start_addr_q[c] <= base_q[c] + (AxiAddrW'(prod_q[c]) << RecordBytesLog2);
        fresh_q[c]      <= !prod_write[c];
      end
    end

    // Service rule
    // The register file clears the ring enable with the reset pulse, so the
    // pick and the busy flag below use the held state alone. This keeps the
    // pulse off the pick path and off the input-to-output path of the flag.
    assign room_ok[c] = room_q[c] >= RingIdxW'(head_len[c]);
    assign waiting[c] = head_valid[c] && ring_cfg_i[c].enable && !halted_q[c] &&
        !ctx_resetting_i[c] && fresh_q[c] && !ring_cfg_i[c].reload;
    assign eligible[c] = waiting[c] && room_ok[c];
    assign settled[c] = fresh_q[c] || ctx_resetting_i[c];

    // A complete report that waits for the writer keeps the context busy,
    // also in the cycle after a producer update or a reload, in which it is
    // not yet eligible. The store shows the next head of the context one
    // cycle after a commit, so the context stays busy in that cycle as well.
    assign queued[c] = (head_valid[c] && ring_cfg_i[c].enable && !ctx_resetting_i[c]) ||
        committed_q[c];

    always_comb begin
      pick[c] = eligible[c];
      for (int other = 0; other < NumContexts; other++) begin
        if (other != c && eligible[other] && !head_before[c][other]) begin
          pick[c] = 1'b0;
        end
      end
    end

    // Producer index
    // A reload while halted takes effect at the resume, otherwise at once. A
    // context reset clears the index after any commit in its first cycle.
    assign held = (state_q != S_IDLE) && (sel_ctx_q == CtxIdxW'(c));
    assign commit_ring[c] = commit_o && (sel_ctx_q == CtxIdxW'(c));
    assign resume = ring_cfg_i[c].resume && halted_q[c];
    assign prod_write[c] = commit_ring[c] || (ring_cfg_i[c].reload && !halted_q[c]) ||
        (resume && reload_pending_q[c]) || resetting[c];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prod_q[c]           <= '0;
        reload_pending_q[c] <= 1'b0;
        halted_q[c]         <= 1'b0;
      end else begin
        if (commit_ring[c]) begin
          prod_q[c] <= prod_next_q;
        end else if (ring_cfg_i[c].reload && !halted_q[c]) begin
          prod_q[c] <= '0;
        end else if (resume && reload_pending_q[c]) begin
          prod_q[c] <= '0;
        end else if (resetting[c]) begin
          prod_q[c] <= '0;
        end

        if (resetting[c]) begin
          reload_pending_q[c] <= 1'b0;
        end else if (ring_cfg_i[c].reload && halted_q[c]) begin
          reload_pending_q[c] <= 1'b1;
        end else if (resume) begin
          reload_pending_q[c] <= 1'b0;
        end

        if (resetting[c]) begin
          halted_q[c] <= 1'b0;
        end else if (store_release && sel_ctx_q == CtxIdxW'(c)) begin
          halted_q[c] <= 1'b1;
        end else if (resume) begin
          halted_q[c] <= 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ring_full_q[c] <= 1'b0;
        bus_error_q[c] <= 1'b0;
        committed_q[c] <= 1'b0;
      end else begin
        committed_q[c] <= commit_ring[c];
        ring_full_q[c] <= waiting[c] && !room_ok[c] && !ctx_reset_i[c];
        bus_error_q[c] <= b_error && !error_q && !dropping_q && !drop_now &&
            (sel_ctx_q == CtxIdxW'(c));
      end
    end

    // The index is read with a commit of the cycle applied, because
    // IRQ_STATUS.REPORT reads as set in the commit cycle. Whether a reload or
    // a resume in this cycle clears the index is given alongside, and the
    // register bank reads zero in that cycle, so a read right after the ring
    // enable or the resume never returns the old index.
    assign ring_state_o[c].prod          = commit_ring[c] ? prod_next_q : prod_q[c];
    assign ring_state_o[c].reload_clears = !halted_q[c] && !commit_ring[c];
    assign ring_state_o[c].resume_clears = halted_q[c] && reload_pending_q[c];
    assign ring_state_o[c].ring_full     = ring_full_q[c];
    assign ring_state_o[c].halted        = halted_q[c];
    assign ring_state_o[c].busy          = held || halted_q[c] || queued[c];
    assign ring_state_o[c].bus_error     = bus_error_q[c];
    assign ring_state_o[c].report_done   = commit_ring[c];
    assign ring_state_o[c].report_status = sel_status_q;

    `LNT_ASSERT(RingSized_A,
                start && pick_ctx == CtxIdxW'(c) |-> size_q[c] >= RingIdxW'(MinRingRecords))
    `LNT_ASSERT(RingCopyCurrent_A,
                start && pick_ctx == CtxIdxW'(c) |->
                                   size_q[c] == ring_cfg_i[c].size && base_q[c] == ring_base_i[c])
    `LNT_COVER(RingFullWait_C, ring_full_q[c] && state_q != S_IDLE && sel_ctx_q != CtxIdxW'(c))
    `LNT_COVER(HaltedWhileOtherWrites_C,
               halted_q[c] && state_q != S_IDLE && sel_ctx_q != CtxIdxW'(c))
  end

  always_comb begin
    pick_ctx = '0;
    for (int c = 0; c < NumContexts; c++) begin
      if (pick[c]) begin
        pick_ctx = CtxIdxW'(c);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Report sequence
  // --------------------------------------------------------------------------

  // Whenever the writer holds no report it takes the eligible head that
  // entered the processing order first. The pick waits one cycle after a
  // producer update of any ring, because the next head of that ring is seen
  // only then and may be older than every head seen so far.
  assign start = (state_q == S_IDLE) && (pick != '0) && (settled == '1);

  // A context reset of the report in hand stops further bursts. The bursts
  // already issued finish silently, and the report is discarded.
  assign drop_now = (state_q != S_IDLE) && resetting[sel_ctx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_ctx_q    <= '0;
      sel_entry_q  <= '0;
      sel_len_q    <= '0;
      sel_base_q   <= '0;
      sel_status_q <= ST_OK;
      dropping_q   <= 1'b0;
    end else begin
      if (start) begin
        sel_ctx_q <= pick_ctx;
        sel_entry_q <= head_entry[pick_ctx];
        sel_len_q <= head_len[pick_ctx];
        sel_base_q <= StoreAddrW'(report_slot_base(head_entry[pick_ctx]));
        sel_status_q <= head_status[pick_ctx];
      end
      if (start) begin
        dropping_q <= 1'b0;
      end else if (drop_now) begin
        dropping_q <= 1'b1;
      end
    end
  end

  assign aw_free = !awvalid_q || m_axi_awready_i;
  // No new address in the cycle that takes an error response
  assign issue = state_q == S_ISSUE && !error_q && !b_error && !dropping_q && !drop_now &&
      aw_free && outstanding_q < OutstandingW'(MaxBursts);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      S_IDLE: begin
        if (start) begin
          state_d = S_PLAN;
        end
      end
      S_PLAN: begin
        state_d = (error_q || dropping_q || drop_now) ? S_DRAIN : S_ISSUE;
      end
      S_ISSUE: begin
        if (error_q || dropping_q || drop_now) begin
          state_d = S_DRAIN;
        end else if (issue) begin
          state_d = (plan_left_q == LenW'(plan_beats_q)) ? S_DRAIN : S_PLAN;
        end
      end
      S_DRAIN: begin
        if (outstanding_q == '0 && wdata_idle) begin
          state_d = (error_q || dropping_q || drop_now) ? S_IDLE : S_COMMIT;
        end
      end
      S_COMMIT: begin
        state_d = S_IDLE;
      end
      default: state_d = S_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
    end else begin
      state_q <= state_d;
    end
  end

  // A report that met an error goes back to its slot and its ring halts. A
  // dropped report leaves its slot empty and touches no ring state.
  assign store_discard  = state_q == S_DRAIN && state_d == S_IDLE && (dropping_q || drop_now);
  assign store_release  = state_q == S_DRAIN && state_d == S_IDLE && !(dropping_q || drop_now);

  assign commit_o       = state_q == S_COMMIT;
  assign commit_entry_o = sel_entry_q;

  // The next producer index is formed while the report is written
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_next_q <= '0;
    end else begin
      prod_next_q <= next_prod(prod_q[sel_ctx_q], size_q[sel_ctx_q], sel_len_q);
    end
  end

  function automatic logic [RingIdxW-1:0] next_prod(
      logic [RingIdxW-1:0] prod, logic [RingIdxW-1:0] size, logic [LenW-1:0] len);
    logic [RingIdxW-1:0] sum;
    logic [  RingIdxW:0] wrap;
    sum  = prod + RingIdxW'(len);
    wrap = {1'b0, prod} + (RingIdxW + 1)'(len) - {1'b0, size};
    return wrap[RingIdxW] ? sum : wrap[RingIdxW-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Burst planner
  // --------------------------------------------------------------------------

  // A burst stops at the report end, the ring end and the 4 KB page end
  assign page_left = PageBeatsW'(256) - PageBeatsW'(plan_addr_q[11:RecordBytesLog2]);

  always_comb begin
    plan_beats = clamp_beats(RingIdxW'(plan_left_q));
    if (clamp_beats(plan_to_end_q) < plan_beats) begin
      plan_beats = clamp_beats(plan_to_end_q);
    end
    if (clamp_beats(RingIdxW'(page_left)) < plan_beats) begin
      plan_beats = clamp_beats(RingIdxW'(page_left));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_addr_q   <= '0;
      plan_to_end_q <= '0;
      plan_left_q   <= '0;
      plan_index_q  <= '0;
      plan_beats_q  <= '0;
    end else begin
      if (start) begin
        plan_addr_q   <= start_addr_q[pick_ctx];
        plan_to_end_q <= to_end_q[pick_ctx];
        plan_left_q   <= head_len[pick_ctx];
        plan_index_q  <= '0;
      end else if (issue) begin
        if (RingIdxW'(plan_beats_q) == plan_to_end_q) begin
          plan_addr_q   <= base_q[sel_ctx_q];
          plan_to_end_q <= size_q[sel_ctx_q];
        end else begin
          plan_addr_q   <= plan_addr_q + (AxiAddrW'(plan_beats_q) << RecordBytesLog2);
          plan_to_end_q <= plan_to_end_q - RingIdxW'(plan_beats_q);
        end
        plan_left_q  <= plan_left_q - LenW'(plan_beats_q);
        plan_index_q <= plan_index_q + LenW'(plan_beats_q);
      end
      if (state_q == S_PLAN) begin
        plan_beats_q <= plan_beats;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Address channel
  // --------------------------------------------------------------------------

  assign aw_accept = m_axi_awvalid_o && m_axi_awready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      awvalid_q       <= 1'b0;
      awaddr_q        <= '0;
      awlen_q         <= '0;
      aw_beats_q      <= '0;
      aw_store_addr_q <= '0;
      aw_new_q        <= 1'b0;
    end else begin
      aw_new_q <= issue;
      if (issue) begin
        awvalid_q       <= 1'b1;
        awaddr_q        <= plan_addr_q;
        awlen_q         <= 8'(plan_beats_q - BeatsW'(1));
        aw_beats_q      <= plan_beats_q;
        aw_store_addr_q <= sel_base_q + StoreAddrW'(plan_index_q);
      end else if (aw_accept) begin
        awvalid_q <= 1'b0;
      end
    end
  end

  assign m_axi_awid_o    = '0;
  assign m_axi_awaddr_o  = awaddr_q;
  assign m_axi_awlen_o   = awlen_q;
  assign m_axi_awsize_o  = AxSize16;
  assign m_axi_awburst_o = AxBurstIncr;
  assign m_axi_awcache_o = AxCacheModifiable;
  assign m_axi_awprot_o  = '0;
  assign m_axi_awvalid_o = awvalid_q;

  // --------------------------------------------------------------------------
  // Data channel
  // --------------------------------------------------------------------------

  // A burst is queued for its data beats in the cycle its address is
  // presented, so WVALID never waits for AWREADY
  lnt_rpt_wdata #(
      .BufAddrW(StoreAddrW),
      .BeatsW  (BeatsW),
      .Bursts  (MaxBursts)
  ) u_wdata (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (aw_new_q),
      .cmd_addr_i    (aw_store_addr_q),
      .cmd_beats_i   (aw_beats_q),
      .idle_o        (wdata_idle),
      .buf_re_o      (store_re),
      .buf_raddr_o   (store_raddr),
      .buf_rdata_i   (store_rdata),
      .m_axi_wdata_o (m_axi_wdata_o),
      .m_axi_wlast_o (m_axi_wlast_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i)
  );

  assign m_axi_wstrb_o = '1;

  // --------------------------------------------------------------------------
  // Responses
  // --------------------------------------------------------------------------

  // Any address handed to the channel counts until its response returns
  assign m_axi_bready_o = rec_ready_o;
  assign b_accept = m_axi_bvalid_i && m_axi_bready_o;
  assign b_error = b_accept && (m_axi_bresp_i == RespSlvErr || m_axi_bresp_i == RespDecErr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      error_q       <= 1'b0;
    end else begin
      if (issue && !b_accept) begin
        outstanding_q <= outstanding_q + OutstandingW'(1);
      end else if (!issue && b_accept) begin
        outstanding_q <= outstanding_q - OutstandingW'(1);
      end
      if (start) begin
        error_q <= 1'b0;
      end else if (b_error) begin
        error_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  assign busy_o = state_q != S_IDLE || store_busy || halted_q != '0;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(ContextsFit_A, NumContexts >= 1 && NumContexts <= MaxContexts)
  `LNT_ASSERT(AwStable_A, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                          ({m_axi_awaddr_o, m_axi_awlen_o}))
  `LNT_ASSERT(OutstandingBound_A, 32'(outstanding_q) <= MaxBursts)
  `LNT_ASSERT(NoStrayResponse_A, b_accept |-> outstanding_q != '0)
  `LNT_ASSERT(ResponseId_A, b_accept |-> m_axi_bid_i == '0)
  `LNT_ASSERT(
      BurstInPage_A,
      m_axi_awvalid_o |-> 32'(m_axi_awaddr_o[11:0]) + ((32'(m_axi_awlen_o) + 1) << 4) <= 4096)
  `LNT_ASSERT(BurstLength_A, m_axi_awvalid_o |-> 32'(m_axi_awlen_o) < MaxBeats)
  `LNT_ASSERT(OnePick_A, $onehot0(pick))
  `LNT_ASSERT(PickWhenEligible_A, state_q == S_IDLE && eligible != '0 && settled == '1 |-> start)
  `LNT_ASSERT(NoIssueWhileDropping_A, dropping_q |-> !issue)
  `LNT_ASSERT(DataWithAddress_A, aw_new_q |-> m_axi_awvalid_o)
  `LNT_ASSERT(CommitNotDropped_A, commit_o |-> !dropping_q && !error_q)
  `LNT_ASSERT(HaltedNotPicked_A, start |-> !halted_q[pick_ctx])
  `LNT_ASSERT(ContextInRange_A, 32'(sel_ctx_q) < NumContexts)

  // No pick or burst of a resetting context
  // They read the two reset inputs, not their OR, because the pick leaves
  // out the pulse and relies on the ring enable falling with it.
  `LNT_ASSERT(NoPickInReset_A, start |-> !ctx_reset_i[pick_ctx] && !ctx_resetting_i[pick_ctx])
  `LNT_ASSERT(NoIssueInReset_A, issue |-> !ctx_reset_i[sel_ctx_q] && !ctx_resetting_i[sel_ctx_q])

  `LNT_COVER(ErrorWhileIssuing_C, b_error && state_q == S_ISSUE)
  `LNT_COVER(DropWithBurstIssued_C, drop_now && outstanding_q != '0)
  `LNT_COVER(DropBeforeBurst_C, drop_now && state_q == S_PLAN && plan_index_q == '0)
  `LNT_COVER(TwoEligible_C, start && !$onehot(eligible))

endmodule
