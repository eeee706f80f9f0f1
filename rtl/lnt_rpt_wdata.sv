// ============================================================================
// lnt_rpt_wdata.sv : report writer data channel
// ============================================================================

`include "lnt_assert.svh"

module lnt_rpt_wdata #(
    parameter int unsigned BufAddrW = 8,
    parameter int unsigned BeatsW   = 5,
    parameter int unsigned Bursts   = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // burst commands, one per issued burst
    input  logic                               cmd_valid_i,
    input  logic [               BufAddrW-1:0] cmd_addr_i,
    input  logic [                 BeatsW-1:0] cmd_beats_i,
    output logic                               idle_o,
    // report buffer read port
    output logic                               buf_re_o,
    output logic [               BufAddrW-1:0] buf_raddr_o,
    input  logic [ lnt_prach_pkg::RecordW-1:0] buf_rdata_i,
    // write data channel
    output logic [lnt_prach_pkg::AxiDataW-1:0] m_axi_wdata_o,
    output logic                               m_axi_wlast_o,
    output logic                               m_axi_wvalid_o,
    input  logic                               m_axi_wready_i
);

  import lnt_prach_pkg::*;

  localparam int unsigned CmdW = BufAddrW + BeatsW;
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned EntryW = AxiDataW + 1;
  localparam int unsigned BeatCountW = $clog2(BeatDepth + 1);
  localparam int unsigned CmdCountW = $clog2(Bursts + 1);

  logic                  cmd_ready;
  logic                  cmd_pending;
  logic [      CmdW-1:0] cmd_head;
  logic [  BufAddrW-1:0] head_addr;
  logic [    BeatsW-1:0] head_beats;
  logic                  cmd_pop;
  logic [ CmdCountW-1:0] cmd_count;
  logic [    BeatsW-1:0] beat_q;
  logic                  last_beat;
  logic                  read_issue;
  logic                  read_valid_q;
  logic                  read_last_q;
  logic [BeatCountW-1:0] beat_count;
  logic                  beat_ready;
  logic                  beat_valid;
  logic                  beat_pop;
  logic [    EntryW-1:0] beat_out;
  logic                  wvalid_q;
  logic                  wlast_q;
  logic [  AxiDataW-1:0] wdata_q;

  // --------------------------------------------------------------------------
  // Burst commands
  // --------------------------------------------------------------------------

  lnt_fifo #(
      .Width(CmdW),
      .Depth(Bursts)
  ) u_cmd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (cmd_valid_i),
      .in_ready_o (cmd_ready),
      .in_data_i  ({cmd_addr_i, cmd_beats_i}),
      .out_valid_o(cmd_pending),
      .out_ready_i(cmd_pop),
      .out_data_o (cmd_head),
      .count_o    (cmd_count)
  );

  assign {head_addr, head_beats} = cmd_head;

  // --------------------------------------------------------------------------
  // Buffer reads
  // --------------------------------------------------------------------------

  // A read is issued only when the beat FIFO has room for it and for the
  // read still in flight, so read data never needs to wait.
  assign last_beat  = beat_q == head_beats - BeatsW'(1);
  assign read_issue = cmd_pending && (32'(beat_count) + 32'(read_valid_q) < BeatDepth);
  assign cmd_pop    = read_issue && last_beat;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q       <= '0;
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
    end else begin
      read_valid_q <= read_issue;
      read_last_q  <= last_beat;
      if (read_issue) begin
        beat_q <= last_beat ? '0 : beat_q + BeatsW'(1);
      end
    end
  end

  assign buf_re_o    = read_issue;
  assign buf_raddr_o = head_addr + BufAddrW'(beat_q);

  // --------------------------------------------------------------------------
  // Beat FIFO
  // --------------------------------------------------------------------------

  lnt_fifo #(
      .Width(EntryW),
      .Depth(BeatDepth)
  ) u_beat_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (read_valid_q),
      .in_ready_o (beat_ready),
      .in_data_i  ({read_last_q, buf_rdata_i}),
      .out_valid_o(beat_valid),
      .out_ready_i(beat_pop),
      .out_data_o (beat_out),
      .count_o    (beat_count)
  );

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------

  // The channel is driven from flops. The head beat moves in whenever the
  // register is empty or its beat is taken, so a ready slave sees one beat
  // per cycle.
  assign beat_pop = beat_valid && (!wvalid_q || m_axi_wready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wvalid_q <= 1'b0;
      wlast_q  <= 1'b0;
      wdata_q  <= '0;
    end else if (beat_pop) begin
      wvalid_q <= 1'b1;
      {wlast_q, wdata_q} <= beat_out;
    end else if (m_axi_wready_i) begin
      wvalid_q <= 1'b0;
    end
  end

  assign m_axi_wvalid_o = wvalid_q;
  assign m_axi_wlast_o  = wlast_q;
  assign m_axi_wdata_o  = wdata_q;
  assign idle_o         = !cmd_pending && !read_valid_q && !beat_valid && !wvalid_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(CmdAccepted_A, cmd_valid_i |-> cmd_ready)
  `LNT_ASSERT(BeatAccepted_A, read_valid_q |-> beat_ready)
  `LNT_ASSERT(CmdBeatsNonZero_A, cmd_valid_i |-> cmd_beats_i != '0)
  `LNT_ASSERT(CmdCountBound_A, 32'(cmd_count) <= Bursts)
  `LNT_ASSERT(WriteDataStable_A, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                                 ({m_axi_wlast_o, m_axi_wdata_o}))

endmodule
