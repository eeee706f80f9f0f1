// ============================================================================
// fv_lnt_fifo.sv : formal harness for lnt_fifo
// ============================================================================

`include "lnt_assert.svh"

module fv_lnt_fifo #(
    parameter int unsigned Width = 2,
    parameter int unsigned Depth = 2
) (
    input logic             clk_i,
    input logic             rst_ni,
    input logic             flush_i,
    input logic             in_valid_i,
    input logic [Width-1:0] in_data_i,
    input logic             out_ready_i,
    input logic             pick_i
);

  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  logic                  in_ready;
  logic                  out_valid;
  logic [     Width-1:0] out_data;
  logic [CountWidth-1:0] count;
  logic                  push;
  logic                  pop;

  lnt_fifo #(
      .Width(Width),
      .Depth(Depth)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data),
      .count_o    (count)
  );

  assign push = in_valid_i && in_ready;
  assign pop  = out_valid && out_ready_i;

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
  // Reference count
  // --------------------------------------------------------------------------

  logic [CountWidth:0] expected_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expected_q <= '0;
    end else if (flush_i) begin
      expected_q <= '0;
    end else begin
      expected_q <= expected_q + (CountWidth + 1)'(push) - (CountWidth + 1)'(pop);
    end
  end

  // --------------------------------------------------------------------------
  // Tracked word
  // --------------------------------------------------------------------------

  // One pushed word, chosen by the solver through pick_i, is followed to the
  // output. Ahead counts the words still in front of it.
  logic                  tracked_q;
  logic [     Width-1:0] tracked_data_q;
  logic [CountWidth-1:0] ahead_q;
  logic                  tracked_out;

  assign tracked_out = tracked_q && pop && (ahead_q == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracked_q      <= 1'b0;
      tracked_data_q <= '0;
      ahead_q        <= '0;
    end else if (flush_i) begin
      tracked_q <= 1'b0;
    end else if (tracked_q) begin
      if (tracked_out) begin
        tracked_q <= 1'b0;
      end else if (pop) begin
        ahead_q <= ahead_q - CountWidth'(1);
      end
    end else if (push && pick_i) begin
      tracked_q      <= 1'b1;
      tracked_data_q <= in_data_i;
      ahead_q        <= count - CountWidth'(pop);
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------

  always @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      assert (count <= FullCount);
      assert (CountWidth'(expected_q) == count && expected_q[CountWidth] == 1'b0);
      assert (!(in_ready && count == FullCount));
      assert (out_valid == (count != '0));
      assert (!tracked_q || ahead_q < count);
      assert (!tracked_out || out_data == tracked_data_q);
    end
  end

  `LNT_ASSERT(CountBound_A, count <= FullCount)
  `LNT_ASSERT(CountMatches_A, {1'b0, count} == expected_q)
  `LNT_ASSERT(NotReadyWhenFull_A, !(in_ready && count == FullCount))
  `LNT_ASSERT(ValidMatchesCount_A, out_valid == (count != '0))
  `LNT_ASSERT(TrackedInside_A, tracked_q |-> ahead_q < count)
  `LNT_ASSERT(TrackedInOrder_A, tracked_out |-> out_data == tracked_data_q)

endmodule
