// ============================================================================
// lnt_det_zone.sv : zone table and threshold pass of a scan
// ============================================================================

`include "lnt_assert.svh"

module lnt_det_zone
  import lnt_prach_pkg::*;
#(
    parameter  bit          Restricted = 1'b0,
    parameter  int unsigned Depth      = MaxPreambles,
    localparam int unsigned PowerW     = Restricted ? PdpW + 3 : PdpW,
    localparam int unsigned IndexW     = $clog2(Depth)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  kill_i,
    input  logic                  we_i,
    input  logic [    IndexW-1:0] waddr_i,
    input  logic [    PowerW-1:0] wpower_i,
    input  logic [   TimingW-1:0] wtiming_i,
    input  logic [    GhostW-1:0] wghost_i,
    input  logic                  start_i,
    input  logic [RootCountW-1:0] limit_i,
    input  logic [   PreambleW:0] base_i,
    input  logic [ PdpW+BinW-1:0] noise_i,
    input  logic [    CountW-1:0] count_i,
    input  logic [ThresholdW-1:0] threshold_i,
    input  logic [           2:0] terms_i,
    input  logic [RootCountW-1:0] root_i,
    output logic                  done_o,
    output logic                  rec_valid_o,
    output logic [   RecordW-1:0] rec_o
);

  // --------------------------------------------------------------------------
  // Widths and states
  // --------------------------------------------------------------------------
  localparam int unsigned EntryW = Restricted ? PowerW + TimingW + GhostW : PowerW + TimingW;

  typedef enum logic [1:0] {
    ZoneIdle,
    ZoneRight,
    ZoneTest,
    ZoneTestEnd
  } zone_state_e;

  // Control
  zone_state_e state_q;
  zone_state_e state_d;

  // Zone table
  logic table_re;
  logic [IndexW-1:0] table_raddr;
  logic [EntryW-1:0] table_wdata;
  logic [EntryW-1:0] table_rdata;
  logic [PowerW-1:0] read_power;
  logic [TimingW-1:0] read_timing;
  logic [GhostW-1:0] read_ghost;

  // Threshold pass
  logic [RootCountW-1:0] test_zone_q;
  logic test_valid_q;
  logic [RootCountW-1:0] test_read_zone_q;
  logic right_ready;
  logic thresh_busy;
  logic [PreambleW:0] test_preamble;

  // --------------------------------------------------------------------------
  // Sequencing
  // --------------------------------------------------------------------------
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      ZoneIdle:    if (start_i) state_d = ZoneRight;
      ZoneRight:   if (right_ready) state_d = (limit_i == '0) ? ZoneTestEnd : ZoneTest;
      ZoneTest:    if (test_zone_q == limit_i - RootCountW'(1)) state_d = ZoneTestEnd;
      ZoneTestEnd: if (!test_valid_q && !thresh_busy) state_d = ZoneIdle;
    endcase
    if (kill_i) begin
      state_d = ZoneIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= ZoneIdle;
    end else begin
      state_q <= state_d;
    end
  end

  assign done_o = (state_q == ZoneTestEnd) && !test_valid_q && !thresh_busy && !kill_i;

  // --------------------------------------------------------------------------
  // Zone table
  // --------------------------------------------------------------------------

  // The plain scan reports no ghost position, so its entries leave it out
  if (Restricted) begin : gen_ghost
    assign table_wdata = {wpower_i, wtiming_i, wghost_i};
    assign {read_power, read_timing, read_ghost} = table_rdata;
  end else begin : gen_plain
    logic unused_ghost;

    assign unused_ghost = ^wghost_i;
    assign table_wdata = {wpower_i, wtiming_i};
    assign {read_power, read_timing} = table_rdata;
    assign read_ghost = '0;
  end

  lnt_ram_1r1w #(
      .Depth(Depth),
      .Width(EntryW)
  ) u_zone_table (
      .clk_i  (clk_i),
      .we_i   (we_i),
      .waddr_i(waddr_i),
      .wdata_i(table_wdata),
      .re_i   (table_re),
      .raddr_i(table_raddr),
      .rdata_o(table_rdata)
  );

  assign table_re    = (state_q == ZoneTest);
  assign table_raddr = IndexW'(test_zone_q);

  // --------------------------------------------------------------------------
  // Threshold pass
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i) begin
    if (state_q != ZoneTest) begin
      test_zone_q <= '0;
    end else begin
      test_zone_q <= test_zone_q + RootCountW'(1);
    end
    test_read_zone_q <= test_zone_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_valid_q <= 1'b0;
    end else begin
      test_valid_q <= table_re && !kill_i;
    end
  end

  assign test_preamble = base_i + (PreambleW + 1)'(test_read_zone_q);

  lnt_det_thresh #(
      .Restricted(Restricted)
  ) u_thresh (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .kill_i         (kill_i),
      .root_valid_i   (start_i),
      .noise_i        (noise_i),
      .count_i        (count_i),
      .threshold_i    (threshold_i),
      .terms_i        (terms_i),
      .root_i         (root_i),
      .ready_o        (right_ready),
      .zone_valid_i   (test_valid_q),
      .zone_shift_i   (test_read_zone_q),
      .zone_preamble_i(test_preamble),
      .zone_power_i   (read_power),
      .zone_timing_i  (read_timing),
      .zone_ghost_i   (read_ghost),
      .busy_o         (thresh_busy),
      .rec_valid_o    (rec_valid_o),
      .rec_o          (rec_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(StartWhenIdle_A, start_i |-> state_q == ZoneIdle)
  `LNT_ASSERT(CountInRange_A, state_q == ZoneRight |-> count_i <= CountW'(NfftLong))
  `LNT_ASSERT(WriteOutsideTest_A, we_i |-> state_q == ZoneIdle)

endmodule
