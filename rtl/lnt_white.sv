// ============================================================================
// lnt_white.sv : whitening engine
// ============================================================================

`include "lnt_assert.svh"

module lnt_white #(
    parameter int unsigned NumStreams = 16
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only some context fields are needed
    input lnt_prach_pkg::occ_ctx_t ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic flush_i,
    output logic busy_o,
    output logic done_o,
    input logic factor_valid_i,
    output logic factor_ready_o,
    input lnt_prach_pkg::factor_entry_t factor_i,
    /* verilator lint_off UNUSEDSIGNAL */  // retry and covariance exponent are not needed
    input lnt_prach_pkg::factor_status_t factor_status_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic beat_valid_i,
    output logic beat_ready_o,
    input lnt_prach_pkg::comb_meta_t beat_meta_i,
    input lnt_prach_pkg::iq15_t beat_data_i[NumStreams][lnt_prach_pkg::SamplesPerBeat],
    output logic wb_valid_o,
    input logic wb_ready_i,
    output lnt_prach_pkg::buf_req_t wb_req_o[NumStreams],
    output lnt_prach_pkg::rexp_wr_t rexp_wr_o,
    output lnt_prach_pkg::wexp_t white_exp_max_o,
    output logic white_sat_o
);

  import lnt_prach_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned LaneCount = NumStreams;
  localparam int unsigned BatchBeats = NumStreams / 2;
  localparam int unsigned BatchBeatW = (BatchBeats > 1) ? $clog2(BatchBeats) : 1;
  localparam int unsigned IdxW = $clog2(NumStreams);
  localparam int unsigned FactorDepth = (NumStreams * (NumStreams - 1) / 2 > 2) ?
      NumStreams * (NumStreams - 1) / 2 : 2;
  localparam int unsigned FactorAddrW = $clog2(FactorDepth);
  localparam int unsigned XW = 30;
  localparam int unsigned HW = 4;
  localparam int unsigned RecipW = FactorW;
  localparam int unsigned ScW = LraW + 1;
  localparam logic [FactorExpW-1:0] MaxRecipExp = 15;
  // Slots between the diagonal op of row j and the first product with X(j):
  // X is written at the end of stage 6 and read in stage 1, two cycles per slot
  localparam int unsigned DepSlots = 3;
  // The word store takes one beat of a row per cycle, so rows of consecutive
  // batches are spaced by as many cycles as a batch has beats
  localparam int unsigned StartSlots = BatchBeats / 2 - 1;

  typedef logic signed [XW-1:0] x_t;

  typedef enum logic [1:0] {
    StIdle,
    StFactor,
    StRun
  } state_e;

  typedef struct packed {
    logic            valid;
    logic            diag;
    logic            first;
    logic            vector;
    logic            last;
    logic            slot;
    logic [IdxW-1:0] row;
    logic [IdxW-1:0] col;
    logic [HW-1:0]   shift;
  } op_t;

  // --------------------------------------------------------------------------
  // Occasion state
  // --------------------------------------------------------------------------
  state_e state_d;
  state_e state_q;
  logic [2:0] streams_log2_q;
  logic [IdxW-1:0] last_row_q;
  logic [BeatW-1:0] last_beat_q;
  logic [SymbolW-1:0] ncoh_q;
  lra_e lra_q;
  stream_exp_t stream_exp_q;
  logic bypass_q;
  logic identity_q;
  logic sat_q;
  logic out_done;
  logic [ScW-1:0] seq_last_sc;
  logic [BeatW-1:0] seq_last_beat;

  assign seq_last_sc   = ScW'(ctx_i.cfg.kbar) + ScW'(lra_length(ctx_i.cfg.lra)) - 1'b1;
  assign seq_last_beat = BeatW'(seq_last_sc >> 2);

  always_comb begin
    state_d = state_q;
    unique case (state_q)
      StIdle: begin
        if (start_i) begin
          state_d = StFactor;
        end
      end
      StFactor: begin
        if (factor_valid_i && factor_i.last) begin
          state_d = StRun;
        end
      end
      StRun: begin
        if (out_done) begin
          state_d = StIdle;
        end
      end
      default: state_d = StIdle;
    endcase
    if (flush_i) begin
      state_d = StIdle;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
    end else begin
      state_q <= state_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      streams_log2_q <= '0;
      last_row_q     <= '0;
      last_beat_q    <= '0;
      ncoh_q         <= '0;
      lra_q          <= LRA_139;
      stream_exp_q   <= '0;
      bypass_q       <= 1'b0;
    end else if (start_i && state_q == StIdle) begin
      streams_log2_q <= ctx_i.cfg.streams_log2;
      last_row_q     <= IdxW'((1 << ctx_i.cfg.streams_log2) - 1);
      last_beat_q    <= seq_last_beat;
      ncoh_q         <= ctx_i.cfg.ncoh;
      lra_q          <= ctx_i.cfg.lra;
      stream_exp_q   <= ctx_i.stream_exp;
      bypass_q       <= ctx_i.cfg.irc_bypass;
    end
  end

  assign busy_o = (state_q != StIdle);
  assign done_o = (state_q == StRun) && out_done;

  // --------------------------------------------------------------------------
  // Factor store
  // --------------------------------------------------------------------------
  logic [RecipW-1:0] recip_q[NumStreams];
  logic [FactorExpW-1:0] scale_q[NumStreams];
  logic [HW-1:0] down_q[NumStreams];
  logic [FactorExpW-1:0] scale_max_q;
  logic [FactorExpW-1:0] scale_new;
  logic factor_take;
  logic factor_we;
  logic [FactorAddrW-1:0] factor_waddr;
  logic factor_re;
  logic [FactorAddrW-1:0] factor_raddr;
  cplx16_t factor_rdata;

  function automatic logic [FactorAddrW-1:0] tri_base(logic [IdxW-1:0] row);
    logic [7:0] wide_row;
    wide_row = 8'(row);
    return FactorAddrW'((wide_row * (wide_row - 8'd1)) >> 1);
  endfunction

  assign factor_ready_o = (state_q == StFactor);
  assign factor_take    = factor_valid_i && factor_ready_o;

  // Entries are registered before they are stored
  logic factor_valid_q;
  logic factor_diag_q;
  logic [IdxW-1:0] factor_row_q;
  logic [IdxW-1:0] factor_col_q;
  logic [FactorExpW-1:0] factor_exp_q;
  cplx16_t factor_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      factor_valid_q <= 1'b0;
    end else begin
      factor_valid_q <= factor_take && !flush_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (factor_take) begin
      factor_diag_q  <= factor_i.diag;
      factor_row_q   <= factor_i.row[IdxW-1:0];
      factor_col_q   <= factor_i.col[IdxW-1:0];
      factor_exp_q   <= factor_i.exponent;
      factor_value_q <= factor_i.value;
    end
  end

  assign factor_we    = factor_valid_q && !factor_diag_q;
  assign factor_waddr = tri_base(factor_row_q) + FactorAddrW'(factor_col_q);

  `LNT_ASSERT(AddressOperandsHeld_A, !factor_take |=> $stable(factor_row_q))

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      identity_q <= 1'b0;
    end else if (start_i && state_q == StIdle) begin
      identity_q <= ctx_i.cfg.irc_bypass;
    end else if (factor_take) begin
      identity_q <= bypass_q || factor_status_i.fallback;
    end
  end

  // Row scale: the largest reciprocal exponent up to this row, since the
  // diagonal entries arrive in row order
  assign scale_new = (factor_exp_q > scale_max_q) ? factor_exp_q : scale_max_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_max_q <= '0;
    end else if (start_i && state_q == StIdle) begin
      scale_max_q <= '0;
    end else if (factor_valid_q && factor_diag_q) begin
      scale_max_q <= scale_new;
    end
  end

  always_ff @(posedge clk_i) begin
    if (factor_valid_q && factor_diag_q) begin
      recip_q[factor_row_q] <= factor_value_q.re;
      scale_q[factor_row_q] <= scale_new;
      down_q[factor_row_q]  <= HW'(scale_new - factor_exp_q);
    end
  end

  lnt_ram_1r1w #(
      .Depth(FactorDepth),
      .Width($bits(cplx16_t))
  ) u_factor_ram (
      .clk_i  (clk_i),
      .we_i   (factor_we),
      .waddr_i(factor_waddr),
      .wdata_i(factor_value_q),
      .re_i   (factor_re),
      .raddr_i(factor_raddr),
      .rdata_o(factor_rdata)
  );

  // --------------------------------------------------------------------------
  // Input batches
  // --------------------------------------------------------------------------
  logic [1:0] zfull_q;
  logic load_slot_q;
  logic [BatchBeatW-1:0] load_beat_q;
  logic load_end_q;
  logic beat_take;
  logic load_close;
  comb_meta_t zmeta_q[2][BatchBeats];
  logic [BatchBeats-1:0] zvalid_q[2];
  logic [LaneCount-1:0] lane_load;
  iq15_t lane_data[LaneCount][2][NumStreams];
  /* verilator lint_off UNUSEDSIGNAL */
  op_t op_acc;
  /* verilator lint_on UNUSEDSIGNAL */

  assign beat_ready_o = (state_q == StRun) && !zfull_q[load_slot_q] && !load_end_q;
  assign beat_take = beat_valid_i && beat_ready_o;
  assign load_close   = beat_take && ((load_beat_q == BatchBeatW'(BatchBeats - 1)) || beat_meta_i.last);

  // Lane 2k+h takes subcarriers 2h and 2h+1 of beat k
  always_comb begin
    for (int lane = 0; lane < LaneCount; lane++) begin
      lane_load[lane] = beat_take && (load_beat_q == BatchBeatW'(lane >> 1));
      for (int vector = 0; vector < 2; vector++) begin
        for (int stream = 0; stream < NumStreams; stream++) begin
          lane_data[lane][vector][stream] = beat_data_i[stream][2*(lane&1)+vector];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      zfull_q     <= '0;
      load_slot_q <= 1'b0;
      load_beat_q <= '0;
      load_end_q  <= 1'b0;
    end else if (flush_i || (start_i && state_q == StIdle)) begin
      zfull_q     <= '0;
      load_slot_q <= 1'b0;
      load_beat_q <= '0;
      load_end_q  <= 1'b0;
    end else begin
      if (op_acc.valid && op_acc.last) begin
        zfull_q[op_acc.slot] <= 1'b0;
      end
      if (load_close) begin
        zfull_q[load_slot_q] <= 1'b1;
        load_slot_q          <= !load_slot_q;
        load_beat_q          <= '0;
        load_end_q           <= beat_meta_i.last;
      end else if (beat_take) begin
        load_beat_q <= load_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      zmeta_q[load_slot_q][load_beat_q] <= beat_meta_i;
      if (load_beat_q == '0) begin
        zvalid_q[load_slot_q] <= BatchBeats'(1);
      end else begin
        zvalid_q[load_slot_q][load_beat_q] <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Substitution sequencer
  // --------------------------------------------------------------------------
  // Every slot issues one element of L to all lanes, first for vector A and
  // then for vector B. Rows run in order, each row's products in column order
  // and then its diagonal step.
  logic seq_run_q;
  logic seq_phase_q;
  logic seq_slot_q;
  logic [IdxW-1:0] seq_row_q;
  logic [IdxW-1:0] seq_col_q;
  logic [1:0] seq_bubble_q;
  logic [FactorAddrW-1:0] seq_tri_q;
  logic start_slot_q;
  logic [1:0] oused;
  logic batch_end;
  logic batch_start;
  logic [IdxW-1:0] next_row;
  op_t op_issue;

  assign batch_end = op_issue.valid && op_issue.last;
  assign batch_start = (state_q == StRun) && (!seq_run_q || batch_end) &&
      zfull_q[start_slot_q] && !oused[start_slot_q];
  assign next_row = seq_row_q + 1'b1;

  always_comb begin
    op_issue        = '0;
    op_issue.valid  = seq_run_q && (seq_bubble_q == '0);
    op_issue.diag   = (seq_col_q == seq_row_q);
    op_issue.first  = (seq_col_q == '0);
    op_issue.vector = seq_phase_q;
    op_issue.last   = seq_phase_q && (seq_col_q == seq_row_q) && (seq_row_q == last_row_q);
    op_issue.slot   = seq_slot_q;
    op_issue.row    = seq_row_q;
    op_issue.col    = seq_col_q;
    op_issue.shift  = HW'(MaxRecipExp - scale_q[seq_col_q]);
  end

  assign factor_re    = op_issue.valid && !op_issue.diag && !seq_phase_q;
  assign factor_raddr = seq_tri_q + FactorAddrW'(seq_col_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seq_run_q    <= 1'b0;
      seq_phase_q  <= 1'b0;
      seq_slot_q   <= 1'b0;
      seq_row_q    <= '0;
      seq_col_q    <= '0;
      seq_bubble_q <= '0;
      seq_tri_q    <= '0;
      start_slot_q <= 1'b0;
    end else if (flush_i || (start_i && state_q == StIdle)) begin
      seq_run_q    <= 1'b0;
      seq_phase_q  <= 1'b0;
      start_slot_q <= 1'b0;
    end else if (batch_start) begin
      seq_run_q    <= 1'b1;
      seq_phase_q  <= 1'b0;
      seq_slot_q   <= start_slot_q;
      seq_row_q    <= '0;
      seq_col_q    <= '0;
      seq_bubble_q <= 2'(StartSlots);
      seq_tri_q    <= '0;
      start_slot_q <= !start_slot_q;
    end else if (batch_end) begin
      seq_run_q <= 1'b0;
    end else if (seq_run_q) begin
      seq_phase_q <= !seq_phase_q;
      if (seq_phase_q) begin
        if (seq_bubble_q != '0) begin
          seq_bubble_q <= seq_bubble_q - 1'b1;
        end else if (seq_col_q != seq_row_q) begin
          seq_col_q <= seq_col_q + 1'b1;
        end else begin
          seq_row_q    <= next_row;
          seq_col_q    <= '0;
          seq_tri_q    <= seq_tri_q + FactorAddrW'(seq_row_q);
          seq_bubble_q <= (32'(next_row) < DepSlots) ? 2'(DepSlots - 32'(next_row)) : 2'd0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Operation pipeline
  // --------------------------------------------------------------------------
  localparam int unsigned Stages = 7;

  op_t op_q[1:Stages];

  // Each stage looks at only some fields of its operation
  /* verilator lint_off UNUSEDSIGNAL */
  op_t op_mul;
  op_t op_prod;
  op_t op_zread;
  op_t op_res;
  op_t op_fmt;
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int stage = 1; stage <= Stages; stage++) begin
        op_q[stage] <= '0;
      end
    end else if (flush_i) begin
      for (int stage = 1; stage <= Stages; stage++) begin
        op_q[stage] <= '0;
      end
    end else begin
      op_q[1] <= op_issue;
      for (int stage = 2; stage <= Stages; stage++) begin
        op_q[stage] <= op_q[stage-1];
      end
    end
  end

  assign op_mul   = op_q[1];
  assign op_prod  = op_q[2];
  assign op_zread = op_q[3];
  assign op_acc   = op_q[4];
  assign op_res   = op_q[6];
  assign op_fmt   = op_q[7];

  // --------------------------------------------------------------------------
  // LaneCount
  // --------------------------------------------------------------------------
  logic [LaneCount-1:0] lane_sat;
  x_t lane_x_re[LaneCount][2];
  x_t lane_x_im[LaneCount][2];

  for (genvar lane = 0; lane < LaneCount; lane++) begin : gen_lane
    logic mul_active;
    logic acc_active;

    assign mul_active = op_mul.valid && !op_mul.diag && zvalid_q[op_mul.slot][lane>>1];
    assign acc_active = op_acc.valid && zvalid_q[op_acc.slot][lane>>1];

    lnt_white_lane #(
        .NumStreams(NumStreams),
        .XWidth    (XW)
    ) u_lane (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .load_i      (lane_load[lane]),
        .load_slot_i (load_slot_q),
        .load_data_i (lane_data[lane]),
        .mac_i       (mul_active),
        .mac_vector_i(op_mul.vector),
        .mac_col_i   (op_mul.col),
        .factor_i    (factor_rdata),
        .term_shift_i(op_prod.shift),
        .z_read_i    (op_zread.valid && op_zread.first),
        .z_slot_i    (op_zread.slot),
        .z_vector_i  (op_zread.vector),
        .z_row_i     (op_zread.row),
        .acc_mac_i   (acc_active && !op_acc.diag),
        .acc_diag_i  (acc_active && op_acc.diag),
        .acc_recip_i (recip_q[op_acc.row]),
        .acc_down_i  (down_q[op_acc.row]),
        .res_diag_i  (op_res.valid && op_res.diag),
        .res_vector_i(op_res.vector),
        .res_row_i   (op_res.row),
        .x_re_o      (lane_x_re[lane]),
        .x_im_o      (lane_x_im[lane]),
        .sat_o       (lane_sat[lane])
    );
  end

  // --------------------------------------------------------------------------
  // Output words, write-back and row exponents
  // --------------------------------------------------------------------------
  lnt_white_out #(
      .NumStreams(NumStreams),
      .XWidth    (XW)
  ) u_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .start_i       (start_i && state_q == StIdle),
      .flush_i       (flush_i),
      .streams_log2_i(streams_log2_q),
      .last_row_i    (last_row_q),
      .last_beat_i   (last_beat_q),
      .ncoh_i        (ncoh_q),
      .lra_i         (lra_q),
      .identity_i    (identity_q),
      .stream_exp_i  (stream_exp_q),
      .rexp_i        (scale_q),
      .batch_start_i (batch_start),
      .batch_slot_i  (start_slot_q),
      .batch_meta_i  (zmeta_q[start_slot_q]),
      .batch_valid_i (zvalid_q[start_slot_q]),
      .slot_used_o   (oused),
      .row_valid_i   (op_fmt.valid && op_fmt.diag && op_fmt.vector),
      .row_slot_i    (op_fmt.slot),
      .row_i         (op_fmt.row),
      .row_last_i    (op_fmt.last),
      .x_re_i        (lane_x_re),
      .x_im_i        (lane_x_im),
      .wb_valid_o    (wb_valid_o),
      .wb_ready_i    (wb_ready_i),
      .wb_req_o      (wb_req_o),
      .rexp_wr_o     (rexp_wr_o),
      .exp_max_o     (white_exp_max_o),
      .done_o        (out_done)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_q <= 1'b0;
    end else if (start_i && state_q == StIdle) begin
      sat_q <= 1'b0;
    end else if (|lane_sat) begin
      sat_q <= 1'b1;
    end
  end

  assign white_sat_o = sat_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  logic [NumStreams*SamplesPerBeat*$bits(iq15_t)-1:0] beat_flat;

  always_comb begin
    for (int stream = 0; stream < NumStreams; stream++) begin
      for (int sample = 0; sample < SamplesPerBeat; sample ++) begin
        beat_flat[(stream*SamplesPerBeat+sample)*$bits(iq15_t)+:$bits(iq15_t)] =
            beat_data_i[stream][sample];
      end
    end
  end

  `LNT_ASSERT_INIT(StreamsPow2_A, NumStreams == 4 || NumStreams == 16)
  `LNT_ASSERT(StartIdle_A, start_i |-> !busy_o)
  `LNT_ASSERT(FactorInStable_A,
              factor_valid_i && !factor_ready_o && busy_o && !flush_i |=> factor_valid_i && $stable
              (factor_i))
  `LNT_ASSERT(BeatInStable_A,
              beat_valid_i && !beat_ready_o && busy_o && !flush_i |=> beat_valid_i && $stable
              (beat_meta_i) && $stable(beat_flat))
  `LNT_ASSERT(FactorRange_A,
              factor_take |-> factor_i.row <= StreamW'(last_row_q) && factor_i.col <= factor_i.row)
  `LNT_ASSERT(FactorExp_A, factor_take && factor_i.diag |-> factor_i.exponent <= MaxRecipExp)
  `LNT_ASSERT(LoadFree_A, beat_take |-> !zfull_q[load_slot_q])
  `LNT_ASSERT(DoneQuiet_A, done_o |-> !seq_run_q && !wb_valid_o && zfull_q == '0)
  `LNT_ASSERT(SatSettled_A, done_o |-> lane_sat == '0)
  `LNT_COVER(BatchBackToBack_C, batch_end && batch_start)
  `LNT_COVER(Saturation_C, |lane_sat)

endmodule
