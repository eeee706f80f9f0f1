// ============================================================================
// fv_lnt_rpt_ctx.sv : formal harness for lnt_rpt with two contexts
// ============================================================================

`include "lnt_assert.svh"

module fv_lnt_rpt_ctx
  import lnt_prach_pkg::*;
#(
    parameter int unsigned AxiAddrW    = 13,
    parameter int unsigned Checks      = 7,
    parameter int unsigned EntryLimit  = 3,
    parameter int unsigned ReportLimit = MaxReportRecords,
    parameter int unsigned Latency     = 3,
    parameter int unsigned Bound       = 255,
    parameter int unsigned QuietBound  = 8,
    parameter bit          IdleStart   = 1'b0,
    parameter int unsigned FixedSize   = 0,
    parameter int unsigned FixedBase0  = 0,
    parameter int unsigned FixedBase1  = 0
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic                               rec_valid_i,
    input entry_t                             rec_entry_i,
    input logic                               rec_ctx_i,
    input logic   [RecordW-1:0]               rec_data_i,
    input logic                               rec_last_i,
    input logic                               fill_flush_i,
    input logic   [        1:0]               ring_enable_i,
    input logic   [        1:0]               ring_resume_i,
    input logic   [        1:0][AxiAddrW-1:0] ring_base_i,
    input logic   [        1:0][RingIdxW-1:0] ring_size_i,
    input logic   [        1:0][RingIdxW-1:0] consume_i,
    input logic   [        1:0]               resetting_i,
    input logic                               awready_i,
    input logic                               wready_i,
    input logic                               bvalid_i,
    input logic   [        1:0]               bresp_i
);

  localparam int unsigned Contexts = 2;
  localparam int unsigned LenW = $clog2(MaxReportRecords + 1);
  localparam int unsigned OpenW = 4;
  localparam int unsigned WaitW = 10;
  localparam logic [1:0] RespOkay = 2'b00;

  logic                                     busy;
  logic                                     rec_ready;
  store_rec_t                               rec;
  ring_cfg_t                                ring_cfg      [Contexts];
  logic        [AxiAddrW-1:0]               ring_base_port[Contexts];
  ring_state_t                              ring_state    [Contexts];
  logic        [Contexts-1:0]               resetting;
  logic        [Contexts-1:0]               resetting_q;
  logic        [Contexts-1:0]               reset_start;
  logic        [Contexts-1:0]               reset_end;
  logic        [Contexts-1:0]               reset_held;
  logic        [Contexts-1:0]               quiet;
  logic                                     commit;
  entry_t                                   commit_entry;
  logic        [  AxiIdW-1:0]               awid;
  logic        [AxiAddrW-1:0]               awaddr;
  logic        [         7:0]               awlen;
  logic        [         2:0]               awsize;
  logic        [         1:0]               awburst;
  logic        [         3:0]               awcache;
  logic        [         2:0]               awprot;
  logic                                     awvalid;
  logic        [AxiDataW-1:0]               wdata;
  logic        [AxiStrbW-1:0]               wstrb;
  logic                                     wlast;
  logic                                     wvalid;
  logic                                     bready;
  logic                                     bvalid;
  logic        [         1:0]               bresp;
  logic        [RingIdxW-1:0]               cons_q        [Contexts];
  logic        [    LenW-1:0]               rec_index_q;

  // A nonzero FixedSize fixes both rings at that size and the given bases
  logic        [         1:0][AxiAddrW-1:0] ring_base;
  logic        [         1:0][RingIdxW-1:0] ring_size;

  assign ring_base[0] = (FixedSize != 0) ? AxiAddrW'(FixedBase0) : ring_base_i[0];
  assign ring_base[1] = (FixedSize != 0) ? AxiAddrW'(FixedBase1) : ring_base_i[1];
  assign ring_size[0] = (FixedSize != 0) ? RingIdxW'(FixedSize) : ring_size_i[0];
  assign ring_size[1] = (FixedSize != 0) ? RingIdxW'(FixedSize) : ring_size_i[1];

  // Fixed rings outside the port contracts would leave the proof vacuous
  if (FixedSize != 0 && (FixedSize < MinRingRecords || FixedBase0 % 16 != 0
      || FixedBase1 % 16 != 0 || FixedBase0 + 16 * FixedSize > FixedBase1
      || 64'(FixedBase1) + 64'(16 * FixedSize) > 64'(1) << AxiAddrW)) begin : gen_bad_ring
    $error("fixed rings break the port contracts");
  end

  assign resetting = resetting_i;

  assign rec.entry = rec_entry_i;
  assign rec.ctx   = context_t'(rec_ctx_i);
  assign rec.index = rec_last_i ? '0 : PreambleW'(rec_index_q + LenW'(1));
  assign rec.data  = rec_data_i;
  assign rec.last  = rec_last_i;

  // Ring registers are not rewritten, so the reload input stays low
  for (genvar c = 0; c < Contexts; c++) begin : gen_cfg
    assign ring_cfg[c] = '{
            enable: ring_enable_i[c],
            size: ring_size[c],
            cons: cons_q[c],
            reload: 1'b0,
            resume: ring_resume_i[c]
        };
    assign ring_base_port[c] = ring_base[c];
  end

  lnt_rpt #(
      .AxiAddrW   (AxiAddrW),
      .NumContexts(Contexts)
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
      .ctx_resetting_i(reset_held),
      .ctx_reset_i    (reset_start),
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
  // Context resets
  // --------------------------------------------------------------------------

  // A context reset lasts until the writer shows the context quiet and the
  // detector has left its report, as on the queue side. The writer sees its
  // first cycle as the register file pulse and the rest as the held state.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resetting_q <= '0;
    end else begin
      resetting_q <= resetting;
    end
  end

  assign reset_start = resetting & ~resetting_q;
  assign reset_end   = resetting_q & ~resetting;
  assign reset_held  = resetting & resetting_q;

  // --------------------------------------------------------------------------
  // Record source
  // --------------------------------------------------------------------------

  // The detector writes one report at a time into a free entry below
  // EntryLimit: detection records at index 1 upwards, then the header. A
  // context reset may cut the report of its context short.
  logic                    fill_ctx_q;
  entry_t                  fill_entry_q;
  logic                    filling;
  logic                    fill_cut;
  logic                    rec_legal;
  logic   [EntryLimit-1:0] entry_busy_q;

  assign filling = rec_index_q != '0;
  assign fill_cut = filling && fill_flush_i && resetting[fill_ctx_q];

  assign rec_legal = 32'(rec_entry_i) < EntryLimit
      && (filling ? (rec_entry_i == fill_entry_q && rec_ctx_i == fill_ctx_q && !fill_cut) :
                    (!entry_busy_q[rec_entry_i] && !resetting[rec_ctx_i]))
      && (rec_last_i ? (rec_data_i[3:0] == REC_HEADER && rec_data_i[38:32] == 7'(rec_index_q)
                        && rec_data_i[7:4] <= 4'(ST_ABORTED)) :
                       32'(rec_index_q) + 2 <= ReportLimit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_index_q  <= '0;
      fill_entry_q <= '0;
      fill_ctx_q   <= 1'b0;
    end else if (fill_cut) begin
      rec_index_q <= '0;
    end else if (rec_accept) begin
      rec_index_q  <= rec_last_i ? '0 : rec_index_q + LenW'(1);
      fill_entry_q <= rec_entry_i;
      fill_ctx_q   <= rec_ctx_i;
    end
  end

  // --------------------------------------------------------------------------
  // Scoreboard
  // --------------------------------------------------------------------------

  // Every entry records its context, whether its report is complete and
  // kept, its status and length, and which complete reports of its context
  // were completed before it. A commit frees its entry, a context reset drops
  // the reports of its context at once and frees their entries at its end.
  logic [EntryLimit-1:0] entry_kept_q;
  logic [EntryLimit-1:0] entry_ctx_q;
  logic [           3:0] entry_status_q[EntryLimit];
  logic [      LenW-1:0] entry_len_q   [EntryLimit];
  logic [EntryLimit-1:0] older_q       [EntryLimit];
  logic                  commit_valid;

  assign commit_valid = 32'(commit_entry) < EntryLimit;

  for (genvar e = 0; e < EntryLimit; e++) begin : gen_entry
    logic record_here;
    logic commit_here;
    logic drop_here;
    logic [EntryLimit-1:0] older_d;

    assign record_here = rec_accept && rec_entry_i == entry_t'(e) && !resetting[rec_ctx_i];
    assign commit_here = commit && commit_entry == entry_t'(e);
    assign drop_here   = entry_busy_q[e] && reset_start[entry_ctx_q[e]];

    // Reports still kept after this cycle lose their claim on an earlier one
    always_comb begin
      older_d = older_q[e];
      for (int f = 0; f < EntryLimit; f++) begin
        if ((commit && commit_entry == entry_t'(f)) || reset_start[entry_ctx_q[f]]) begin
          older_d[f] = 1'b0;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_busy_q[e]   <= 1'b0;
        entry_kept_q[e]   <= 1'b0;
        entry_ctx_q[e]    <= 1'b0;
        entry_status_q[e] <= '0;
        entry_len_q[e]    <= '0;
        older_q[e]        <= '0;
      end else begin
        older_q[e] <= older_d;
        if (commit_here) begin
          entry_busy_q[e] <= 1'b0;
          entry_kept_q[e] <= 1'b0;
        end else if (entry_busy_q[e] && reset_end[entry_ctx_q[e]]) begin
          entry_busy_q[e] <= 1'b0;
        end else if (drop_here) begin
          entry_kept_q[e] <= 1'b0;
        end else if (rec_accept && rec_entry_i == entry_t'(e)) begin
          entry_busy_q[e] <= 1'b1;
          entry_ctx_q[e]  <= rec_ctx_i;
          if (record_here && rec_last_i) begin
            entry_kept_q[e]   <= 1'b1;
            entry_status_q[e] <= rec_data_i[7:4];
            entry_len_q[e]    <= LenW'(rec_index_q) + LenW'(1);
            for (int f = 0; f < EntryLimit; f++) begin
              older_q[e][f] <= (entry_kept_q[f] && entry_ctx_q[f] == rec_ctx_i
                  && !(commit && commit_entry == entry_t'(f)) && !reset_start[entry_ctx_q[f]]);
            end
          end
        end
      end
    end
  end

  // Oldest kept report of each context
  logic   [Contexts-1:0] head_kept;
  entry_t                head_entry[Contexts];
  logic   [    LenW-1:0] head_len  [Contexts];

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      head_kept[c]  = 1'b0;
      head_entry[c] = '0;
      head_len[c]   = '0;
      for (int e = 0; e < EntryLimit; e++) begin
        if (entry_kept_q[e] && entry_ctx_q[e] == 1'(c) && older_q[e] == '0) begin
          head_kept[c]  = 1'b1;
          head_entry[c] = entry_t'(e);
          head_len[c]   = entry_len_q[e];
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Rings and consumers
  // --------------------------------------------------------------------------

  // The rings are fixed after reset, ring 0 lies below ring 1 and both fit
  // below the top of the address space. A consumer reads any number of the
  // records written so far, and its index is cleared by a context reset as
  // the register file does.
  logic                past_valid_q;
  logic [AxiAddrW-1:0] base_q       [Contexts];
  logic [RingIdxW-1:0] size_q       [Contexts];
  logic [        63:0] ring_end     [Contexts];
  logic [RingIdxW-1:0] prod         [Contexts];
  logic [RingIdxW-1:0] unread       [Contexts];
  logic [RingIdxW-1:0] room         [Contexts];
  logic [  RingIdxW:0] cons_sum     [Contexts];

  for (genvar c = 0; c < Contexts; c++) begin : gen_ring
    assign prod[c] = u_rpt.prod_q[c];
    assign ring_end[c] = 64'(ring_base[c]) + (64'(ring_size[c]) << 4);
    assign unread[c]   = (prod[c] >= cons_q[c]) ? prod[c] - cons_q[c] :
        prod[c] + ring_size[c] - cons_q[c];
    assign room[c] = ring_size[c] - RingIdxW'(1) - unread[c];
    assign cons_sum[c] = {1'b0, cons_q[c]} + {1'b0, consume_i[c]};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        base_q[c] <= '0;
        size_q[c] <= '0;
        cons_q[c] <= '0;
      end else begin
        base_q[c] <= ring_base[c];
        size_q[c] <= ring_size[c];
        if (resetting[c]) begin
          cons_q[c] <= '0;
        end else begin
          cons_q[c] <= (cons_sum[c] >= {1'b0, ring_size[c]}) ?
              RingIdxW'(cons_sum[c] - {1'b0, ring_size[c]}) : RingIdxW'(cons_sum[c]);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
    end
  end

  // --------------------------------------------------------------------------
  // Write slave
  // --------------------------------------------------------------------------

  logic             aw_accept;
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
      .w_accept_o    (),
      .wlast_accept_o(),
      .b_accept_o    (),
      .b_error_o     (),
      .aw_open_o     (aw_open),
      .w_open_o      (w_open)
  );

  // The context of a burst is that of the ring holding its address, and the
  // open bursts belong to the context of the last address taken
  logic                aw_ctx;
  logic                open_ctx_q;
  logic [Contexts-1:0] ctx_open;
  logic [   WaitW-1:0] aw_wait_q;
  logic [   WaitW-1:0] w_wait_q;
  logic [   WaitW-1:0] b_wait_q;

  assign aw_ctx = AxiAddrW'(awaddr) >= ring_base[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_ctx_q <= 1'b0;
    end else if (aw_accept) begin
      open_ctx_q <= aw_ctx;
    end
  end

  for (genvar c = 0; c < Contexts; c++) begin : gen_open
    assign ctx_open[c] = (aw_open != '0 && open_ctx_q == 1'(c)) || (awvalid && aw_ctx == 1'(c));
  end

  // Cycles that each channel has waited, for the memory latency bound
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_wait_q <= '0;
      w_wait_q  <= '0;
      b_wait_q  <= '0;
    end else begin
      aw_wait_q <= (awvalid && !awready_i) ? aw_wait_q + WaitW'(1) : '0;
      w_wait_q  <= (wvalid && !wready_i) ? w_wait_q + WaitW'(1) : '0;
      b_wait_q  <= (aw_open != '0 && w_open != '0 && !bvalid_i) ? b_wait_q + WaitW'(1) : '0;
    end
  end

  // --------------------------------------------------------------------------
  // Port contracts
  // --------------------------------------------------------------------------

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!rec_accept || rec_legal);
      assume (!reset_end[0] || (quiet[0] && !(filling && fill_ctx_q == 1'b0)));
      assume (!reset_end[1] || (quiet[1] && !(filling && fill_ctx_q == 1'b1)));
      assume (ring_end[0] <= 64'(ring_base[1]));
      assume (ring_end[1] <= 64'(1) << AxiAddrW);
      for (int c = 0; c < Contexts; c++) begin
        assume (ring_size[c] >= RingIdxW'(MinRingRecords));
        assume (ring_base[c][3:0] == '0);
        assume (!past_valid_q || (ring_base[c] == base_q[c] && ring_size[c] == size_q[c]));
        assume (consume_i[c] <= unread[c]);
        assume (!resetting[c] || !ring_resume_i[c]);
      end
    end
  end

  // For the progress bound the memory keeps an address, a data beat or a due
  // response waiting for at most Latency cycles. Only bursts of context 1 may
  // meet an error, because an error halts the ring of its own report.
  if (Checks[1]) begin : gen_latency
    always @(posedge clk_i) begin
      if (rst_ni) begin
        assume (32'(aw_wait_q) < Latency || awready_i);
        assume (32'(w_wait_q) < Latency || wready_i);
        assume (32'(b_wait_q) < Latency || bvalid_i);
        assume (!bvalid_i || bresp_i == RespOkay || open_ctx_q == 1'b1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Context 0 waiting behind a blocked context 1
  // --------------------------------------------------------------------------

  // Context 0 is ready when its oldest report is complete and its ring is
  // enabled, not halted, not resetting and has room for it. Context 1 is
  // blocked when it has no complete report or its ring is disabled, halted,
  // resetting or without room for its oldest report. The wait counts the
  // cycles in which both hold since the last commit of context 0.
  logic             ready_0;
  logic             blocked_1;
  logic [WaitW-1:0] wait_q;

  assign ready_0 = head_kept[0] && ring_enable_i[0] && !ring_state[0].halted && !resetting[0]
      && room[0] >= RingIdxW'(head_len[0]);
  assign blocked_1 = !head_kept[1] || !ring_enable_i[1] || ring_state[1].halted || resetting[1]
      || room[1] < RingIdxW'(head_len[1]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (!(ready_0 && blocked_1) || ring_state[0].report_done) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + WaitW'(1);
    end
  end

  // --------------------------------------------------------------------------
  // Quiet after a context reset
  // --------------------------------------------------------------------------

  // Cycles of a context reset in which no burst of the context is open and
  // the context is not yet quiet
  logic [   WaitW-1:0] quiet_wait_q [Contexts];
  logic [Contexts-1:0] quiet_q;
  logic [Contexts-1:0] report_done_q;

  for (genvar c = 0; c < Contexts; c++) begin : gen_quiet
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quiet_wait_q[c]  <= '0;
        quiet_q[c]       <= 1'b0;
        report_done_q[c] <= 1'b0;
      end else begin
        quiet_q[c]       <= quiet[c] && reset_held[c];
        report_done_q[c] <= ring_state[c].report_done;
        if (!resetting[c] || quiet[c] || ctx_open[c]) begin
          quiet_wait_q[c] <= '0;
        end else if (quiet_wait_q[c] != '1) begin
          quiet_wait_q[c] <= quiet_wait_q[c] + WaitW'(1);
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  localparam logic [1:0] SlotComplete = 2'd2;
  localparam logic [1:0] SlotWriting = 2'd3;

  // Order: a commit names a kept report, the oldest of its context, on the
  // ring of that context with its status. A kept report whose header has
  // passed the write stage stays in the store. Bursts of two contexts are
  // never open together.
  logic commit_kept;
  logic commit_oldest;
  logic commit_ring;
  logic reports_held;
  logic one_context_open;

  assign commit_kept = !commit || (commit_valid && entry_kept_q[commit_entry]);
  assign commit_oldest = !commit || !commit_valid || older_q[commit_entry] == '0;
  assign commit_ring = !commit || !commit_valid
      || (ring_state[entry_ctx_q[commit_entry]].report_done
          && !ring_state[!entry_ctx_q[commit_entry]].report_done
          && 4'(ring_state[entry_ctx_q[commit_entry]].report_status)
             == entry_status_q[commit_entry]);
  assign one_context_open = !aw_accept || aw_open == '0 || aw_ctx == open_ctx_q;

  always_comb begin
    reports_held = 1'b1;
    for (int e = 0; e < EntryLimit; e++) begin
      if (entry_kept_q[e] && !(u_rpt.u_store.write_valid_q
          && u_rpt.u_store.write_rec_q.entry == entry_t'(e))) begin
        reports_held &= 2'(u_rpt.u_store.state_q[e]) inside {SlotComplete, SlotWriting};
      end
    end
  end

  // Progress: context 0 commits within Bound cycles while it is ready and
  // context 1 is blocked
  logic commit_in_time;

  assign commit_in_time = 32'(wait_q) < Bound;

  // Reset: from the second cycle of a context reset the context commits
  // nothing, shows no status and a cleared producer index, presents no new
  // address and stays quiet once quiet. It is quiet within QuietBound cycles
  // of its last response.
  logic [Contexts-1:0] reset_silent;
  logic [Contexts-1:0] burst_silent;
  logic [Contexts-1:0] quiet_in_time;

  for (genvar c = 0; c < Contexts; c++) begin : gen_reset_check
    assign reset_silent[c] = !reset_held[c] || (!ring_state[c].report_done
        && !ring_state[c].bus_error && !ring_state[c].halted && !ring_state[c].ring_full
        && (prod[c] == '0 || report_done_q[c])
        && !(commit && commit_valid && entry_ctx_q[commit_entry] == 1'(c))
        && (!quiet_q[c] || quiet[c]));
    assign burst_silent[c] = !(resetting_q[c] && awvalid && aw_wait_q == '0 && aw_ctx == 1'(c));
    assign quiet_in_time[c] = 32'(quiet_wait_q[c]) < QuietBound;
  end

  // Reach of the proofs, for a cover run: both contexts commit, context 0
  // commits past a waiting report of context 1, and a reset with a burst on
  // the bus ends quiet
  logic [Contexts-1:0] committed_q;
  logic [Contexts-1:0] reset_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      committed_q  <= '0;
      reset_open_q <= '0;
    end else begin
      for (int c = 0; c < Contexts; c++) begin
        committed_q[c]  <= committed_q[c] || ring_state[c].report_done;
        reset_open_q[c] <= resetting[c] && (reset_open_q[c] || ctx_open[c]);
      end
    end
  end

  always_comb begin
    if (rst_ni && !first_q) begin
      cover (ring_state[0].report_done && committed_q[1]);
      cover (ring_state[0].report_done && wait_q > WaitW'(2) && head_kept[1]);
      cover (reset_held[1] && quiet[1] && reset_open_q[1]);
    end
  end

  // --------------------------------------------------------------------------
  // Idle start
  // --------------------------------------------------------------------------

  // With IdleStart the run begins between reports with an empty store and
  // every ring at any producer and consumer index, which commits of
  // one-record reports and host reads reach. Ring 1 can then be full from
  // the first cycle.
  logic start_quiet;

  always_comb begin
    start_quiet = 3'(u_rpt.state_q) == 3'd0 && u_rpt.u_store.live_q
        && !u_rpt.u_store.write_valid_q && !u_rpt.dropping_q && !u_rpt.error_q
        && !u_rpt.awvalid_q && !u_rpt.aw_new_q && u_rpt.outstanding_q == '0
        && u_rpt.u_store.head_valid_o == '0 && u_rpt.u_store.ctx_quiet_o == '1
        && u_rpt.u_wdata.u_cmd_fifo.count_q == '0
        && u_rpt.u_wdata.u_cmd_fifo.read_ptr_q == u_rpt.u_wdata.u_cmd_fifo.write_ptr_q
        && u_rpt.u_wdata.u_cmd_fifo.ready_q && u_rpt.u_wdata.u_beat_fifo.count_q == '0
        && u_rpt.u_wdata.u_beat_fifo.read_ptr_q == u_rpt.u_wdata.u_beat_fifo.write_ptr_q
        && u_rpt.u_wdata.u_beat_fifo.ready_q && u_rpt.u_wdata.beat_q == '0
        && !u_rpt.u_wdata.read_valid_q && !u_rpt.u_wdata.wvalid_q
        && rec_index_q == '0 && past_valid_q && resetting_q == '0 && resetting == '0
        && aw_open == '0 && w_open == '0 && aw_wait_q == '0 && w_wait_q == '0
        && b_wait_q == '0 && wait_q == '0 && entry_busy_q == '0 && entry_kept_q == '0;
    for (int e = 0; e < QueueDepth; e++) begin
      start_quiet &= 2'(u_rpt.u_store.state_q[e]) == 2'd0;
    end
    for (int e = 0; e < EntryLimit; e++) begin
      start_quiet &= older_q[e] == '0;
    end
    start_quiet &= u_rpt.u_store.gen_order[0].u_order.count_q == '0
        && u_rpt.u_store.gen_order[0].u_order.read_ptr_q
            == u_rpt.u_store.gen_order[0].u_order.write_ptr_q
        && u_rpt.u_store.gen_order[0].u_order.ready_q
        && u_rpt.u_store.gen_order[1].u_order.count_q == '0
        && u_rpt.u_store.gen_order[1].u_order.read_ptr_q
            == u_rpt.u_store.gen_order[1].u_order.write_ptr_q
        && u_rpt.u_store.gen_order[1].u_order.ready_q;
    for (int c = 0; c < Contexts; c++) begin
      start_quiet &= u_rpt.base_q[c] == ring_base[c] && u_rpt.size_q[c] == ring_size[c]
          && base_q[c] == ring_base[c] && size_q[c] == ring_size[c]
          && prod[c] < ring_size[c] && cons_q[c] < ring_size[c]
          && u_rpt.cons_q[c] == cons_q[c] && u_rpt.fresh_q[c]
          && u_rpt.room_q[c] == room[c] && u_rpt.to_end_q[c] == ring_size[c] - prod[c]
          && u_rpt.start_addr_q[c] == ring_base[c] + (AxiAddrW'(prod[c]) << 4)
          && !u_rpt.reload_pending_q[c] && !u_rpt.halted_q[c] && !u_rpt.ring_full_q[c]
          && !u_rpt.bus_error_q[c] && quiet_wait_q[c] == '0 && !quiet_q[c] && !report_done_q[c]
          && !reset_open_q[c];
    end
  end

  if (IdleStart) begin : gen_idle_start
    always_comb begin
      if (first_q) begin
        assume (rst_ni);
        assume (start_quiet);
      end
    end
  end

  // Checks selects the proof: 1 order, 2 progress of context 0, 4 context
  // reset
  always_comb begin
    if (rst_ni && (!first_q || IdleStart)) begin
      if (Checks[0]) begin
        assert (commit_kept);
        assert (commit_oldest);
        assert (commit_ring);
        assert (reports_held);
        assert (one_context_open);
      end
      if (Checks[1]) begin
        assert (commit_in_time);
      end
      if (Checks[2]) begin
        assert (reset_silent == '1);
        assert (burst_silent == '1);
        assert (quiet_in_time == '1);
      end
    end
  end

  `LNT_ASSERT(CommitKept_A, commit_kept)
  `LNT_ASSERT(CommitOldest_A, commit_oldest)
  `LNT_ASSERT(CommitRing_A, commit_ring)
  `LNT_ASSERT(ReportsHeld_A, reports_held)
  `LNT_ASSERT(OneContextOpen_A, one_context_open)
  `LNT_ASSERT(CommitInTime_A, !Checks[1] || commit_in_time)
  `LNT_ASSERT(ResetSilent_A, reset_silent == '1)
  `LNT_ASSERT(BurstSilent_A, burst_silent == '1)
  `LNT_ASSERT(QuietInTime_A, quiet_in_time == '1)

endmodule
