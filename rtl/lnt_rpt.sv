// ============================================================================
// lnt_rpt.sv : report ring writer
// ============================================================================

`include "lnt_assert.svh"

module lnt_rpt #(
    parameter int unsigned AxiAddrW = 40
) (
    input  logic                                                     clk_i,
    input  logic                                                     rst_ni,
    output logic                                                     busy_o,
    input  logic                                                     rec_valid_i,
    output logic                                                     rec_ready_o,
    input  lnt_prach_pkg::record_t                                   rec_i,
    input  logic                                                     ring_enable_i,
    input  logic                       [               AxiAddrW-1:0] ring_base_i,
    input  logic                       [lnt_prach_pkg::RingIdxW-1:0] ring_size_i,
    input  logic                       [lnt_prach_pkg::RingIdxW-1:0] ring_cons_i,
    input  logic                                                     ring_reload_i,
    input  logic                                                     resume_i,
    output logic                       [lnt_prach_pkg::RingIdxW-1:0] ring_prod_o,
    output logic                                                     reload_clears_o,
    output logic                                                     resume_clears_o,
    output logic                                                     ring_full_o,
    output logic                                                     halted_o,
    output logic                                                     bus_error_o,
    output logic                                                     report_done_o,
    output lnt_prach_pkg::occ_status_e                               report_status_o,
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

  localparam int unsigned BufDepth = 128;
  localparam int unsigned BufAddrW = $clog2(BufDepth);
  localparam int unsigned UsedW = BufAddrW + 1;
  localparam int unsigned Reports = 4;
  localparam int unsigned LenW = $clog2(MaxReportRecords + 1);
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

  typedef struct packed {
    logic [BufAddrW-1:0] base;
    logic [LenW-1:0]     len;
    occ_status_e         status;
  } report_t;

  typedef enum logic [2:0] {
    S_IDLE,
    S_WAIT,
    S_PLAN,
    S_ISSUE,
    S_DRAIN,
    S_COMMIT,
    S_HALT
  } state_e;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  logic                       live_q;
  state_e                     state_q;
  state_e                     state_d;

  // Report buffer
  logic    [    BufAddrW-1:0] fill_ptr_q;
  logic    [        LenW-1:0] fill_index_q;
  report_t                    fill_report_q;
  report_t                    fill_report;
  logic    [       UsedW-1:0] used_q;
  logic                       rec_accept;
  logic                       rec_last;
  logic                       report_space;
  logic                       report_valid;
  report_t                    drain_report;
  logic    [        LenW-1:0] drain_len;
  logic    [    BufAddrW-1:0] drain_base;

  // Ring indices
  logic    [    AxiAddrW-1:0] base_q;
  logic    [    RingIdxW-1:0] size_q;
  logic    [    RingIdxW-1:0] cons_q;
  logic    [    RingIdxW-1:0] prod_q;
  logic                       reload_pending_q;
  logic                       prod_write;
  logic                       fresh_q;
  logic    [      RingIdxW:0] room_raw;
  logic    [    RingIdxW-1:0] room_wrap;
  logic    [    RingIdxW-1:0] room_q;
  logic    [    RingIdxW-1:0] prod_sum;
  logic    [      RingIdxW:0] prod_wrap;
  logic    [    RingIdxW-1:0] prod_next_q;
  logic    [    RingIdxW-1:0] start_to_end_q;
  logic    [    AxiAddrW-1:0] start_addr_q;
  logic                       room_ok;
  logic                       start;
  logic                       ring_full_q;

  // Burst planner
  logic    [    AxiAddrW-1:0] plan_addr_q;
  logic    [    RingIdxW-1:0] plan_to_end_q;
  logic    [        LenW-1:0] plan_left_q;
  logic    [        LenW-1:0] plan_index_q;
  logic    [      BeatsW-1:0] plan_beats_q;
  logic    [      BeatsW-1:0] plan_beats;
  logic    [  PageBeatsW-1:0] page_left;
  logic                       aw_free;
  logic                       issue;

  // Address channel
  logic                       awvalid_q;
  logic    [    AxiAddrW-1:0] awaddr_q;
  logic    [             7:0] awlen_q;
  logic    [      BeatsW-1:0] aw_beats_q;
  logic    [    BufAddrW-1:0] aw_buf_addr_q;
  logic                       aw_accept;

  // Responses
  logic    [OutstandingW-1:0] outstanding_q;
  logic                       b_accept;
  logic                       b_error;
  logic                       error_q;
  logic                       bus_error_q;
  logic                       wdata_idle;

  // Buffer read port
  logic                       buf_re;
  logic    [    BufAddrW-1:0] buf_raddr;
  logic    [     RecordW-1:0] buf_rdata;

  function automatic logic [BeatsW-1:0] clamp_beats(logic [RingIdxW-1:0] value);
    return (value >= RingIdxW'(MaxBeats)) ? BeatsW'(MaxBeats) : BeatsW'(value);
  endfunction

  // --------------------------------------------------------------------------
  // Report intake
  // --------------------------------------------------------------------------

  // Ready comes from a flop so that nothing is accepted in reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  // The buffer is a ring of records. A report is queued once its last record
  // is in, so the writer always starts with a whole report.
  assign rec_ready_o = live_q && used_q != UsedW'(BufDepth) && report_space;
  assign rec_accept  = rec_valid_i && rec_ready_o;
  assign rec_last    = rec_accept && rec_i.last;

  always_comb begin
    fill_report = fill_report_q;
    if (fill_index_q == '0) begin
      fill_report.base   = fill_ptr_q;
      fill_report.len    = LenW'(rec_i.data[38:32]) + LenW'(1);
      fill_report.status = occ_status_e'(rec_i.data[7:4]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_ptr_q    <= '0;
      fill_index_q  <= '0;
      fill_report_q <= '0;
    end else if (rec_accept) begin
      fill_ptr_q    <= fill_ptr_q + BufAddrW'(1);
      fill_index_q  <= rec_i.last ? '0 : fill_index_q + LenW'(1);
      fill_report_q <= fill_report;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
    end else begin
      used_q <= used_q + UsedW'(rec_accept) - ((state_q == S_COMMIT) ? UsedW'(drain_len) : '0);
    end
  end

  lnt_fifo #(
      .Width($bits(report_t)),
      .Depth(Reports)
  ) u_reports (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (rec_last),
      .in_ready_o (report_space),
      .in_data_i  (fill_report),
      .out_valid_o(report_valid),
      .out_ready_i(state_q == S_COMMIT),
      .out_data_o (drain_report),
      .count_o    ()
  );

  lnt_ram_1r1w #(
      .Depth(BufDepth),
      .Width(RecordW)
  ) u_buffer (
      .clk_i  (clk_i),
      .we_i   (rec_accept),
      .waddr_i(fill_ptr_q),
      .wdata_i(rec_i.data),
      .re_i   (buf_re),
      .raddr_i(buf_raddr),
      .rdata_o(buf_rdata)
  );

  assign drain_len  = drain_report.len;
  assign drain_base = drain_report.base;

  // --------------------------------------------------------------------------
  // Ring room
  // --------------------------------------------------------------------------

  // The ring registers are copied into local flops, which keeps the room
  // arithmetic off the input ports. They change only by a register write,
  // whose reload pulse holds off a start until the copies have caught up.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q <= '0;
      size_q <= '0;
    end else begin
      base_q <= ring_base_i;
      size_q <= ring_size_i;
    end
  end

  // Room, the next producer index and the start address are registered every
  // cycle. A start waits one cycle after any producer update so that they
  // are never used stale.
  // Both sides of each wrap are computed in parallel and picked by sign
  assign room_raw  = {1'b0, cons_q} - {1'b0, prod_q} - (RingIdxW + 1)'(1);
  assign room_wrap = cons_q + size_q - prod_q - RingIdxW'(1);
  assign prod_sum  = prod_q + RingIdxW'(drain_len);
  assign prod_wrap = {1'b0, prod_q} + (RingIdxW + 1)'(drain_len) - {1'b0, size_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cons_q         <= '0;
      room_q         <= '0;
      prod_next_q    <= '0;
      start_to_end_q <= '0;
      start_addr_q   <= '0;
      fresh_q        <= 1'b0;
    end else begin
      cons_q <= ring_cons_i;
      room_q <= room_raw[RingIdxW] ? room_wrap : room_raw[RingIdxW-1:0];
      prod_next_q <= prod_wrap[RingIdxW] ? prod_sum : prod_wrap[RingIdxW-1:0];
      start_to_end_q <= size_q - prod_q;
      start_addr_q <= base_q + (AxiAddrW'(prod_q) << RecordBytesLog2);
      fresh_q <= !prod_write;
    end
  end

  assign room_ok = room_q >= RingIdxW'(drain_len);
  assign start   = state_q == S_WAIT && ring_enable_i && fresh_q && !ring_reload_i && room_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_full_q <= 1'b0;
    end else begin
      ring_full_q <= state_q == S_WAIT && ring_enable_i && fresh_q && !ring_reload_i && !room_ok;
    end
  end

  // --------------------------------------------------------------------------
  // Producer index
  // --------------------------------------------------------------------------

  // A reload while halted takes effect at the resume, otherwise at once
  assign prod_write = (state_q == S_COMMIT) || (ring_reload_i && state_q != S_HALT) ||
      (state_q == S_HALT && resume_i && reload_pending_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_q           <= '0;
      reload_pending_q <= 1'b0;
    end else begin
      if (state_q == S_COMMIT) begin
        prod_q <= prod_next_q;
      end else if (ring_reload_i && state_q != S_HALT) begin
        prod_q <= '0;
      end else if (state_q == S_HALT && resume_i && reload_pending_q) begin
        prod_q <= '0;
      end

      if (ring_reload_i && state_q == S_HALT) begin
        reload_pending_q <= 1'b1;
      end else if (resume_i && state_q == S_HALT) begin
        reload_pending_q <= 1'b0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Report sequence
  // --------------------------------------------------------------------------

  assign aw_free = !awvalid_q || m_axi_awready_i;
  // No new address in the cycle that takes an error response
  assign issue = state_q == S_ISSUE && !error_q && !b_error && aw_free &&
      outstanding_q < OutstandingW'(MaxBursts);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      S_IDLE: begin
        if (report_valid) begin
          state_d = S_WAIT;
        end
      end
      S_WAIT: begin
        if (start) begin
          state_d = S_PLAN;
        end
      end
      S_PLAN: begin
        state_d = error_q ? S_DRAIN : S_ISSUE;
      end
      S_ISSUE: begin
        if (error_q) begin
          state_d = S_DRAIN;
        end else if (issue) begin
          state_d = (plan_left_q == LenW'(plan_beats_q)) ? S_DRAIN : S_PLAN;
        end
      end
      S_DRAIN: begin
        if (outstanding_q == '0 && wdata_idle) begin
          state_d = error_q ? S_HALT : S_COMMIT;
        end
      end
      S_COMMIT: begin
        state_d = S_IDLE;
      end
      S_HALT: begin
        if (resume_i) begin
          state_d = S_WAIT;
        end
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
        plan_addr_q   <= start_addr_q;
        plan_to_end_q <= start_to_end_q;
        plan_left_q   <= drain_len;
        plan_index_q  <= '0;
      end else if (issue) begin
        if (RingIdxW'(plan_beats_q) == plan_to_end_q) begin
          plan_addr_q   <= base_q;
          plan_to_end_q <= size_q;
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
      awvalid_q     <= 1'b0;
      awaddr_q      <= '0;
      awlen_q       <= '0;
      aw_beats_q    <= '0;
      aw_buf_addr_q <= '0;
    end else begin
      if (issue) begin
        awvalid_q     <= 1'b1;
        awaddr_q      <= plan_addr_q;
        awlen_q       <= 8'(plan_beats_q - BeatsW'(1));
        aw_beats_q    <= plan_beats_q;
        aw_buf_addr_q <= drain_base + BufAddrW'(plan_index_q);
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

  lnt_rpt_wdata #(
      .BufAddrW(BufAddrW),
      .BeatsW  (BeatsW),
      .Bursts  (MaxBursts)
  ) u_wdata (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cmd_valid_i   (aw_accept),
      .cmd_addr_i    (aw_buf_addr_q),
      .cmd_beats_i   (aw_beats_q),
      .idle_o        (wdata_idle),
      .buf_re_o      (buf_re),
      .buf_raddr_o   (buf_raddr),
      .buf_rdata_i   (buf_rdata),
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
  assign m_axi_bready_o = live_q;
  assign b_accept = m_axi_bvalid_i && m_axi_bready_o;
  assign b_error = b_accept && (m_axi_bresp_i == RespSlvErr || m_axi_bresp_i == RespDecErr);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      error_q       <= 1'b0;
      bus_error_q   <= 1'b0;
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
      bus_error_q <= b_error && !error_q;
    end
  end

  // --------------------------------------------------------------------------
  // Status
  // --------------------------------------------------------------------------

  assign busy_o = state_q != S_IDLE || used_q != '0;
  assign ring_prod_o = prod_q;

  // Whether a reload or a resume in this cycle clears the producer index. The
  // register bank reads the index as zero in that cycle, so a read right after
  // the ring enable or the resume never returns the old index.
  assign reload_clears_o = state_q != S_HALT && state_q != S_COMMIT;
  assign resume_clears_o = state_q == S_HALT && reload_pending_q;
  assign ring_full_o = ring_full_q;
  assign halted_o = state_q == S_HALT;
  assign bus_error_o = bus_error_q;
  assign report_done_o = state_q == S_COMMIT;
  assign report_status_o = drain_report.status;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(BufferHoldsReport_A, BufDepth >= MaxReportRecords)
  `LNT_ASSERT(AwStable_A, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                          ({m_axi_awaddr_o, m_axi_awlen_o}))
  `LNT_ASSERT(OutstandingBound_A, 32'(outstanding_q) <= MaxBursts)
  `LNT_ASSERT(NoStrayResponse_A, b_accept |-> outstanding_q != '0)
  `LNT_ASSERT(ResponseId_A, b_accept |-> m_axi_bid_i == '0)
  `LNT_ASSERT(
      BurstInPage_A,
      m_axi_awvalid_o |-> 32'(m_axi_awaddr_o[11:0]) + ((32'(m_axi_awlen_o) + 1) << 4) <= 4096)
  `LNT_ASSERT(BurstLength_A, m_axi_awvalid_o |-> 32'(m_axi_awlen_o) < MaxBeats)
`ifndef SYNTHESIS
  logic header_valid;
  logic last_expected;

  assign header_valid = rec_i.data[3:0] == REC_HEADER && 32'(rec_i.data[38:32]) < MaxReportRecords;
  assign last_expected = (fill_index_q == '0) ? (rec_i.data[38:32] == '0) :
      (fill_index_q + LenW'(1) == fill_report_q.len);

  `LNT_ASSERT(HeaderFirst_A, rec_accept && fill_index_q == '0 |-> header_valid)
  `LNT_ASSERT(LastMatchesCount_A, rec_accept |-> rec_i.last == last_expected)
`endif
  `LNT_ASSERT(UsedBound_A, 32'(used_q) <= BufDepth)
  `LNT_ASSERT(ReportQueued_A, state_q != S_IDLE |-> report_valid)
  `LNT_ASSERT(RingSized_A, start |-> size_q >= RingIdxW'(MinRingRecords))
  `LNT_ASSERT(RingCopyCurrent_A, start |-> size_q == ring_size_i && base_q == ring_base_i)
  `LNT_COVER(ErrorWhileIssuing_C, b_error && state_q == S_ISSUE)
  `LNT_COVER(RingFullWait_C, ring_full_q && state_q == S_WAIT)

endmodule
