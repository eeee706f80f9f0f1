// ============================================================================
// lnt_ingress_beam.sv : ingress beat output to the beam datapath
// ============================================================================

`include "lnt_assert.svh"

module lnt_ingress_beam
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams = 16
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    // beam packet
    input  logic                                start_i,
    input  beam_occ_t                           occ_i,
    input  logic                                close_i,
    output logic                                open_o,
    output logic                                hold_o,
    output logic                                drained_o,
    // checked beats from the first stage
    input  logic                                load_i,
    input  beam_beat_t                          beat_i,
    // beam datapath
    output logic                                occ_start_o,
    output beam_occ_t                           occ_o,
    output logic                                beat_valid_o,
    input  logic                                beat_ready_i,
    output beam_beat_t                          beat_o,
    input  logic                                busy_i,
    // buffer requests of the ingress half
    input  logic                                beam_sel_i,
    input  buf_req_t                            direct_req_i,
    input  logic                                direct_half_i,
    input  logic       [$clog2(NumStreams)-1:0] direct_bank_i,
    input  buf_req_t                            beam_req_i   [NumStreams],
    output buf_req_t                            buf_req_o    [NumStreams],
    output logic                                buf_half_o
);

  localparam int unsigned BankSelW = (NumStreams > 1) ? $clog2(NumStreams) : 1;

  logic arm_q;
  logic occ_start_q;
  logic open_q;
  logic out_valid_d, out_valid_q;
  logic fire;
  logic fire_q;
  beam_occ_t occ_q;
  beam_beat_t out_beat_q;

  // --------------------------------------------------------------------------
  // Occasion start
  // --------------------------------------------------------------------------

  // The start is a cycle after the packet start, so that the beam domain,
  // requested through open_o, is clocked when it arrives. The first stage
  // holds its beat for that cycle, which keeps the start ahead of the beat.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_q       <= 1'b0;
      occ_start_q <= 1'b0;
      open_q      <= 1'b0;
      occ_q       <= '0;
    end else begin
      arm_q       <= start_i;
      occ_start_q <= arm_q;
      if (start_i) begin
        open_q <= 1'b1;
        occ_q  <= occ_i;
      end else if (close_i) begin
        open_q <= 1'b0;
      end
    end
  end

  assign open_o      = open_q;
  assign occ_start_o = occ_start_q;
  assign occ_o       = occ_q;

  // --------------------------------------------------------------------------
  // Beat register
  // --------------------------------------------------------------------------

  // A beat is loaded only into an empty register, so the register passes at
  // most one beat every two cycles and the ready of the beam datapath reaches
  // no flop of the first stage.
  assign fire        = out_valid_q && beat_ready_i;
  assign out_valid_d = load_i || (out_valid_q && !beat_ready_i);
  assign hold_o      = out_valid_q || arm_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      fire_q      <= 1'b0;
      out_beat_q  <= '0;
    end else begin
      out_valid_q <= out_valid_d;
      fire_q      <= fire;
      if (load_i) begin
        out_beat_q <= beat_i;
      end
    end
  end

  assign beat_valid_o = out_valid_q;
  assign beat_o       = out_beat_q;

  // The busy flag of the beam datapath may rise a cycle after it takes a
  // beat, so that cycle counts as not drained
  assign drained_o    = !out_valid_q && !fire_q && !busy_i && !arm_q && !occ_start_q;

  // --------------------------------------------------------------------------
  // Buffer requests
  // --------------------------------------------------------------------------

  // Direct mode writes one bank per cycle. In beam mode every bank of the
  // half is driven by the beam datapath.
  for (genvar b = 0; b < NumStreams; b++) begin : gen_bank
    always_comb begin
      if (beam_sel_i) begin
        buf_req_o[b] = beam_req_i[b];
      end else begin
        buf_req_o[b] = direct_req_i;
        buf_req_o[b].en = direct_req_i.en && (direct_bank_i == BankSelW'(b));
        buf_req_o[b].we = direct_req_i.we && (direct_bank_i == BankSelW'(b));
      end
    end

    `LNT_ASSERT(BeamRequestSelected_A, beam_req_i[b].en |-> beam_sel_i)
  end

  assign buf_half_o = beam_sel_i ? occ_q.half : direct_half_i;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT(LoadIntoEmpty_A, load_i |-> !out_valid_q && !arm_q)
  `LNT_ASSERT(LoadWhileOpen_A, load_i |-> open_q)
  `LNT_ASSERT(BeatHeld_A, beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(beat_o))
  `LNT_ASSERT(OneBeatPerTwoCycles_A, fire |=> !fire)
  `LNT_ASSERT(StartAfterClose_A, start_i |-> !open_q && drained_o)
  `LNT_ASSERT(CloseDrained_A, close_i |-> drained_o && open_q)
  `LNT_ASSERT(OccStable_A, open_q && !start_i |=> $stable(occ_q))
  `LNT_ASSERT(BusyOnlyOpen_A, busy_i |-> open_q)
  `LNT_COVER(BeatStalled_C, beat_valid_o && !beat_ready_i)

endmodule
