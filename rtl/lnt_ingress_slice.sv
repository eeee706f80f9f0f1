// ============================================================================
// lnt_ingress_slice.sv : ingress input slice and TREADY pacing
// ============================================================================

`include "lnt_assert.svh"

module lnt_ingress_slice
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumContexts = MaxContexts
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    // sample stream
    input  logic                         s_axis_tvalid_i,
    output logic                         s_axis_tready_o,
    input  logic       [  AxisDataW-1:0] s_axis_tdata_i,
    input  logic       [  AxisUserW-1:0] s_axis_tuser_i,
    input  logic                         s_axis_tlast_i,
    output logic                         accept_o,
    // pacing from the packet control
    input  logic                         active_i,
    input  logic                         first_ready_i,
    input  logic                         pace_open_i,
    input  logic                         pace_beam_i,
    input  logic       [NumContexts-1:0] head_beam_i,
    output logic                         port_first_o,
    // beat at the slice output
    output logic                         beat_valid_o,
    output logic       [  AxisDataW-1:0] beat_data_o,
    output axis_user_t                   beat_user_o,
    output logic                         beat_last_o,
    input  logic                         pop_i,
    output logic                         skid_valid_o
);

  logic accept;
  logic beat_valid_d, beat_valid_q;
  logic skid_valid_d, skid_valid_q;
  logic       [AxisDataW-1:0] beat_data_q;
  axis_user_t                 beat_user_q;
  logic                       beat_last_q;
  logic       [AxisDataW-1:0] skid_data_q;
  axis_user_t                 skid_user_q;
  logic                       skid_last_q;
  logic                       beat_load;
  logic                       beat_from_skid;
  logic ready_d, ready_q;
  logic port_first_d, port_first_q;
  context_t port_ctx;
  logic     pace;

  // --------------------------------------------------------------------------
  // Beat and skid registers
  // --------------------------------------------------------------------------

  // Every beat is registered before its tag is looked at, and TREADY comes
  // from a flop. The skid register takes the beat that arrives while the beat
  // register waits, so a packet streams at full rate and TREADY only falls
  // when both registers are full.
  assign accept = s_axis_tvalid_i && ready_q;

  always_comb begin
    beat_valid_d   = beat_valid_q;
    skid_valid_d   = skid_valid_q;
    beat_load      = 1'b0;
    beat_from_skid = 1'b0;
    if (!beat_valid_q || pop_i) begin
      if (skid_valid_q) begin
        beat_load      = 1'b1;
        beat_from_skid = 1'b1;
        beat_valid_d   = 1'b1;
        skid_valid_d   = 1'b0;
      end else begin
        beat_load    = accept;
        beat_valid_d = accept;
      end
    end else if (accept) begin
      skid_valid_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_valid_q <= 1'b0;
      skid_valid_q <= 1'b0;
      beat_user_q  <= '0;
      beat_last_q  <= 1'b0;
    end else begin
      beat_valid_q <= beat_valid_d;
      skid_valid_q <= skid_valid_d;
      if (beat_load) begin
        beat_user_q <= beat_from_skid ? skid_user_q : axis_user_t'(s_axis_tuser_i);
        beat_last_q <= beat_from_skid ? skid_last_q : s_axis_tlast_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_load) begin
      beat_data_q <= beat_from_skid ? skid_data_q : s_axis_tdata_i;
    end
    if (accept && beat_valid_q && !pop_i) begin
      skid_data_q <= s_axis_tdata_i;
      skid_user_q <= axis_user_t'(s_axis_tuser_i);
      skid_last_q <= s_axis_tlast_i;
    end
  end

  assign accept_o     = accept;
  assign beat_valid_o = beat_valid_q;
  assign beat_data_o  = beat_data_q;
  assign beat_user_o  = beat_user_q;
  assign beat_last_o  = beat_last_q;
  assign skid_valid_o = skid_valid_q;

  // --------------------------------------------------------------------------
  // TREADY
  // --------------------------------------------------------------------------

  // The port sees the first beat of a packet coming after a beat with TLAST.
  // That beat is refused while no half is free or the previous packet is
  // still being closed, so that the packet streams without a gap once its
  // first beat is in. The first beat after a tag change cannot be told apart
  // before it is registered and waits in the slice instead.
  //
  // The beat with TLAST of a one-beat packet is judged in the input register
  // while the packet control still looks idle, so the next first beat is
  // also refused until that beat has left. A first beat after TLAST is then
  // always judged in the cycle after it is accepted.
  always_comb begin
    port_first_d = port_first_q;
    if (accept) begin
      port_first_d = s_axis_tlast_i;
    end
  end

  // TREADY is computed a cycle ahead. It is low in the wake cycle because
  // the last clock edge before gating saw neither activity nor TVALID, and
  // it is high only in cycles that the power controller was asked to clock.
  // Inside a packet the pace is its own mode. Otherwise the beat taken now
  // is paced by the oldest waiting descriptor of the context it names.
  assign port_ctx = s_axis_tuser_i[AxisUserW-1-:ContextW];

  always_comb begin
    pace = pace_beam_i;
    if (!pace_open_i) begin
      pace = 1'b0;
      for (int c = 0; c < NumContexts; c++) begin
        if (port_ctx == context_t'(c)) begin
          pace = head_beam_i[c];
        end
      end
    end
  end

  assign ready_d = (active_i || s_axis_tvalid_i) && !skid_valid_d
                   && !(port_first_d && (beat_valid_d || !first_ready_i)) && !(pace && accept);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q      <= 1'b0;
      port_first_q <= 1'b1;
    end else begin
      ready_q      <= ready_d;
      port_first_q <= port_first_d;
    end
  end

  assign s_axis_tready_o = ready_q;
  assign port_first_o    = port_first_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(StreamStable_A, s_axis_tvalid_i && !s_axis_tready_o |=> $stable
                              ({s_axis_tdata_i, s_axis_tuser_i, s_axis_tlast_i}))
  `LNT_ASSERT(SkidBehindHead_A, skid_valid_q |-> beat_valid_q)
  `LNT_ASSERT(NoAcceptWhenFull_A, skid_valid_q |-> !s_axis_tready_o)
  `LNT_ASSERT(PopOnlyValid_A, pop_i |-> beat_valid_q)
  `LNT_ASSERT(FirstBeatIntoEmpty_A, accept && port_first_q |-> !beat_valid_q)
  `LNT_ASSERT(BeamPaced_A, pace && accept |=> !s_axis_tready_o)
  `LNT_COVER(SkidUsed_C, skid_valid_q && pop_i)

endmodule
