// ============================================================================
// fv_lnt_rpt.sv : formal harness for the lnt_rpt ring and producer index
// ============================================================================

`include "lnt_assert.svh"

module fv_lnt_rpt
  import lnt_prach_pkg::*;
#(
    parameter int unsigned AxiAddrW    = 28,
    parameter int unsigned Checks      = 15,
    parameter bit          Responsive  = 1'b0,
    parameter int unsigned ReportLimit = MaxReportRecords,
    parameter int unsigned Bound       = 127
) (
    input logic                clk_i,
    input logic                rst_ni,
    input logic                rec_valid_i,
    input logic [ RecordW-1:0] rec_data_i,
    input logic                rec_last_i,
    input logic                ring_enable_i,
    input logic [AxiAddrW-1:0] ring_base_i,
    input logic [RingIdxW-1:0] ring_size_i,
    input logic [RingIdxW-1:0] consume_i,
    input logic                resume_i,
    input logic                awready_i,
    input logic                wready_i,
    input logic                bvalid_i,
    input logic [         1:0] bresp_i,
    input logic                pick_i
);

  localparam int unsigned LenW = $clog2(MaxReportRecords + 1);
  localparam int unsigned OpenW = 4;
  localparam int unsigned BeatCountW = 8;
  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespExOkay = 2'b01;

  logic                    busy;
  logic                    rec_ready;
  record_t                 rec;
  logic     [RingIdxW-1:0] prod;
  logic                    ring_full;
  logic                    halted;
  logic                    bus_error;
  logic                    report_done;
  occ_status_e             report_status;
  logic     [  AxiIdW-1:0] awid;
  logic     [AxiAddrW-1:0] awaddr;
  logic     [         7:0] awlen;
  logic     [         2:0] awsize;
  logic     [         1:0] awburst;
  logic     [         3:0] awcache;
  logic     [         2:0] awprot;
  logic                    awvalid;
  logic     [AxiDataW-1:0] wdata;
  logic     [AxiStrbW-1:0] wstrb;
  logic                    wlast;
  logic                    wvalid;
  logic                    bready;
  logic     [RingIdxW-1:0] cons_q;

  assign rec.data = rec_data_i;
  assign rec.last = rec_last_i;

  // Ring registers are not rewritten, so the reload input stays low
  lnt_rpt #(
      .AxiAddrW(AxiAddrW)
  ) u_rpt (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .busy_o         (busy),
      .rec_valid_i    (rec_valid_i),
      .rec_ready_o    (rec_ready),
      .rec_i          (rec),
      .ring_enable_i  (ring_enable_i),
      .ring_base_i    (ring_base_i),
      .ring_size_i    (ring_size_i),
      .ring_cons_i    (cons_q),
      .ring_reload_i  (1'b0),
      .resume_i       (resume_i),
      .ring_prod_o    (prod),
      .ring_full_o    (ring_full),
      .halted_o       (halted),
      .bus_error_o    (bus_error),
      .report_done_o  (report_done),
      .report_status_o(report_status),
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
      .m_axi_bresp_i  (bresp_i),
      .m_axi_bvalid_i (bvalid_i),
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
    if (first_q) begin
      assume (!rst_ni);
    end
  end

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------

  logic rec_accept;
  logic aw_accept;
  logic w_accept;
  logic wlast_accept;
  logic b_accept;
  logic b_error;

  assign rec_accept   = rec_valid_i && rec_ready;
  assign aw_accept    = awvalid && awready_i;
  assign w_accept     = wvalid && wready_i;
  assign wlast_accept = w_accept && wlast;
  assign b_accept     = bvalid_i && bready;
  assign b_error      = b_accept && bresp_i != RespOkay;

  // --------------------------------------------------------------------------
  // Record source
  // --------------------------------------------------------------------------

  // A report is a header whose count field gives the records that follow
  logic [LenW-1:0] rec_index_q;
  logic [LenW-1:0] rec_len_q;
  logic            rec_legal;

  assign rec_legal = (rec_index_q == '0) ?
      (rec_data_i[3:0] == REC_HEADER && 32'(rec_data_i[38:32]) < MaxReportRecords
       && rec_last_i == (rec_data_i[38:32] == '0)) :
      (rec_last_i == (rec_index_q + LenW'(1) == rec_len_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_index_q <= '0;
      rec_len_q   <= '0;
    end else if (rec_accept) begin
      rec_index_q <= rec_last_i ? '0 : rec_index_q + LenW'(1);
      if (rec_index_q == '0) begin
        rec_len_q <= LenW'(rec_data_i[38:32]) + LenW'(1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Ring and consumer
  // --------------------------------------------------------------------------

  // The ring is fixed after reset and fits below the top of the address
  // space. The consumer reads any number of the records written so far.
  logic                    past_valid_q;
  logic [AxiAddrW-1:0]     base_q;
  logic [RingIdxW-1:0]     size_q;
  logic [  AxiAddrW:0]     ring_end;
  logic [RingIdxW-1:0]     unread;
  logic [  RingIdxW:0]     cons_sum;

  assign ring_end = {1'b0, ring_base_i} + ((AxiAddrW + 1)'(ring_size_i) << 4);
  assign unread = (prod >= cons_q) ? prod - cons_q : prod + ring_size_i - cons_q;
  assign cons_sum = {1'b0, cons_q} + {1'b0, consume_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      past_valid_q <= 1'b0;
      base_q       <= '0;
      size_q       <= '0;
      cons_q       <= '0;
    end else begin
      past_valid_q <= 1'b1;
      base_q       <= ring_base_i;
      size_q       <= ring_size_i;
      cons_q       <= (cons_sum >= {1'b0, ring_size_i}) ?
          RingIdxW'(cons_sum - {1'b0, ring_size_i}) : RingIdxW'(cons_sum);
    end
  end

  // --------------------------------------------------------------------------
  // Write slave
  // --------------------------------------------------------------------------

  // A response follows both the address and the last data beat of a burst
  logic [OpenW-1:0] aw_open_q;
  logic [OpenW-1:0] w_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= '0;
      w_open_q  <= '0;
    end else begin
      aw_open_q <= aw_open_q + OpenW'(aw_accept) - OpenW'(b_accept);
      w_open_q  <= w_open_q + OpenW'(wlast_accept) - OpenW'(b_accept);
    end
  end

  // --------------------------------------------------------------------------
  // Port contracts
  // --------------------------------------------------------------------------

  always @(posedge clk_i) begin
    if (rst_ni) begin
      assume (!rec_accept || rec_legal);
      assume (ring_size_i >= RingIdxW'(MinRingRecords));
      assume (ring_base_i[3:0] == '0);
      assume (ring_end <= (AxiAddrW + 1)'(1) << AxiAddrW);
      assume (!past_valid_q || (ring_base_i == base_q && ring_size_i == size_q));
      assume (consume_i <= unread);
      assume (!bvalid_i || (aw_open_q != '0 && w_open_q != '0));
      assume (bresp_i != RespExOkay);
      assume (!rec_accept || rec_index_q != '0 || 32'(rec_data_i[38:32]) < ReportLimit);
    end
  end

  // For the progress bound the memory answers at once, the host reads every
  // record as soon as it is written and the ring stays enabled
  if (Responsive) begin : gen_responsive
    always @(posedge clk_i) begin
      if (rst_ni) begin
        assume (awready_i && wready_i && ring_enable_i && !resume_i);
        assume (bvalid_i == (aw_open_q != '0 && w_open_q != '0));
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
  logic                  error_q;
  logic                  moved;
  logic [  RingIdxW-1:0] advance;

  assign moved   = past_valid_q && prod != prod_q;
  assign advance = (prod >= prod_q) ? prod - prod_q : prod + ring_size_i - prod_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_q  <= '0;
      beats_q <= '0;
      error_q <= 1'b0;
    end else begin
      prod_q <= prod;
      if (halted) begin
        beats_q <= '0;
        error_q <= 1'b0;
      end else if (moved) begin
        beats_q <= BeatCountW'(w_accept);
        error_q <= b_error;
      end else begin
        beats_q <= beats_q + BeatCountW'(w_accept);
        error_q <= error_q || b_error;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Report order
  // --------------------------------------------------------------------------

  // One report, picked by the solver at its header, is followed to its
  // commit. Ahead counts the reports pushed before it and not yet committed.
  localparam int unsigned PendingW = 4;

  logic [PendingW-1:0] pending_q;
  logic                tracked_q;
  logic [         3:0] tracked_status_q;
  logic [PendingW-1:0] ahead_q;
  logic                rec_header;
  logic                tracked_done;

  assign rec_header   = rec_accept && rec_index_q == '0;
  assign tracked_done = tracked_q && report_done && ahead_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q        <= '0;
      tracked_q        <= 1'b0;
      tracked_status_q <= '0;
      ahead_q          <= '0;
    end else begin
      pending_q <= pending_q + PendingW'(rec_header) - PendingW'(report_done);
      if (tracked_q) begin
        if (tracked_done) begin
          tracked_q <= 1'b0;
        end else if (report_done) begin
          ahead_q <= ahead_q - PendingW'(1);
        end
      end else if (rec_header && pick_i) begin
        tracked_q        <= 1'b1;
        tracked_status_q <= rec_data_i[7:4];
        ahead_q          <= pending_q - PendingW'(report_done);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Progress
  // --------------------------------------------------------------------------

  // Cycles since the last commit while a whole report is waiting
  logic [PendingW-1:0] queued_q;
  logic [         7:0] wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      queued_q <= queued_q + PendingW'(rec_accept && rec_last_i) - PendingW'(report_done);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (report_done || queued_q == '0) begin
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
  logic [  AxiAddrW-1:0] offset;
  logic [    RingIdxW:0] beats;
  logic [    RingIdxW:0] relative;
  logic [    RingIdxW:0] room;
  logic                  burst_in_ring;
  logic                  burst_free;
  logic                  commit_clean;
  logic                  commit_length;

  assign offset = (awaddr - ring_base_i) >> 4;
  assign beats = (RingIdxW + 1)'(awlen) + (RingIdxW + 1)'(1);
  assign relative = (RingIdxW'(offset) >= prod) ? (RingIdxW + 1)'(RingIdxW'(offset) - prod) :
      (RingIdxW + 1)'(RingIdxW'(offset) + ring_size_i - prod);
  assign room = (cons_q > prod) ? (RingIdxW + 1)'(cons_q - prod - RingIdxW'(1)) :
      (RingIdxW + 1)'(cons_q + ring_size_i - prod - RingIdxW'(1));

  assign burst_in_ring = !awvalid || (awaddr[3:0] == '0 && offset < AxiAddrW'(ring_size_i)
      && offset + AxiAddrW'(beats) <= AxiAddrW'(ring_size_i));
  assign burst_free = !awvalid || relative + beats <= room;
  assign commit_clean = !moved || (aw_open_q == '0 && !error_q);
  assign commit_length = !moved || RingIdxW'(beats_q) == advance;

  logic commit_pending;
  logic commit_in_order;
  logic commit_in_time;

  assign commit_pending  = !report_done || pending_q != '0;
  assign commit_in_order = !tracked_done || report_status == occ_status_e'(tracked_status_q);
  assign commit_in_time  = 32'(wait_q) < Bound;

  // Checks selects the proof: 1 ring room, 2 producer index, 4 report
  // order, 8 progress bound
  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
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
    end
  end

  `LNT_ASSERT(BurstInRing_A, burst_in_ring)
  `LNT_ASSERT(BurstFree_A, burst_free)
  `LNT_ASSERT(CommitClean_A, commit_clean)
  `LNT_ASSERT(CommitLength_A, commit_length)
  `LNT_ASSERT(CommitPending_A, commit_pending)
  `LNT_ASSERT(CommitInOrder_A, commit_in_order)
  `LNT_ASSERT(CommitInTime_A, !Responsive || commit_in_time)

endmodule
