// ============================================================================
// lnt_corr.sv : root correlator feeding the inverse FFT
// ============================================================================

`include "lnt_assert.svh"

module lnt_corr #(
    parameter int unsigned NumStreams = 16,
    parameter int unsigned Lanes = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the configuration fields are needed
    input lnt_prach_pkg::occ_ctx_t ctx_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic flush_i,
    output logic busy_o,
    output logic done_o,
    output logic read_done_o,
    output lnt_prach_pkg::buf_req_t buf_req_o[NumStreams],
    input lnt_prach_pkg::buf_word_t buf_rdata_i[NumStreams],
    output logic [lnt_prach_pkg::RowW-1:0] rexp_row_o[Lanes],
    input lnt_prach_pkg::wexp_t rexp_i[Lanes],
    output logic root_re_o,
    output logic [lnt_prach_pkg::RootSlotW-1:0] root_slot_o,
    output logic [5:0] root_index_o,
    input logic [lnt_prach_pkg::RootW-1:0] root_i,
    output logic xf_valid_o,
    input logic xf_ready_i,
    output lnt_prach_pkg::cplx18_t xf_data_o[Lanes][lnt_prach_pkg::SamplesPerBeat],
    output lnt_prach_pkg::xf_meta_t xf_meta_o,
    output logic xf_long_o,
    output logic xf_first_o,
    output logic xf_last_o,
    output logic plan_valid_o,
    input logic plan_ready_i,
    output lnt_prach_pkg::plan_item_t plan_item_o
);

  import lnt_prach_pkg::*;
  import lnt_zc_pkg::slot_t;
  import lnt_zc_pkg::slot_info_t;
  import lnt_zc_pkg::corr_state_e;
  import lnt_zc_pkg::CORR_IDLE;
  import lnt_zc_pkg::CORR_WAIT;
  import lnt_zc_pkg::CORR_PRIME;
  import lnt_zc_pkg::CORR_RUN;
  import lnt_zc_pkg::CORR_DRAIN;

  localparam int unsigned Samples = SamplesPerBeat;
  localparam int unsigned BankW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned AlignW = 16;
  localparam int unsigned ProductW = 31;
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned CorrFracW = 13;
  localparam int unsigned TailSamples = LraShort % Samples;
  localparam logic [WordExpW-1:0] MaxShift = WordExpW'(MantW);
  localparam logic [BeatW-1:0] LastBeatShort = BeatW'(NfftShort / Samples - 1);
  localparam logic [BeatW-1:0] LastBeatLong = BeatW'(NfftLong / Samples - 1);

  typedef iq15_t [Lanes-1:0][Samples-1:0] mant_beat_t;
  typedef wexp_t [Lanes-1:0][Samples-1:0] exp_beat_t;
  typedef cplx18_t [Lanes-1:0][Samples-1:0] xf_beat_t;

  typedef struct packed {
    logic signed [ProductW-1:0] rr;
    logic signed [ProductW-1:0] ii;
    logic signed [ProductW-1:0] ir;
    logic signed [ProductW-1:0] ri;
  } products_t;

  // Per-beat control carried beside the data
  typedef struct packed {
    logic     valid;
    logic     first;
    logic     last;
    xf_meta_t meta;
  } beat_ctl_t;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------

  // Occasion configuration
  logic                         long_q;
  logic        [     KbarW-1:0] kbar_q;
  logic        [           2:0] streams_log2_q;
  logic        [   SymbolW-1:0] ncoh_q;
  logic        [   SymbolW-1:0] groups_q;
  logic        [RootCountW-1:0] roots_q;
  logic                         restricted_q;
  logic        [ RootSlotW-1:0] root_slot_q;
  entry_t                       entry_q;
  logic        [      SeqW-1:0] order_q;
  logic        [     BeatW-1:0] last_beat;
  logic        [     BeatW-1:0] last_read;
  logic        [     BeatW-1:0] full_beats;
  logic        [           1:0] offset;

  // Sequencer
  corr_state_e                  state_d;
  corr_state_e                  state_q;
  logic                         busy_q;
  logic                         done_q;
  logic                         read_done_q;
  logic                         last_access;
  logic                         rexp_next;
  logic                         en;
  logic        [     BeatW-1:0] beat_q;
  slot_t                        cur_slot_q;
  slot_info_t                   cur_info_q;
  slot_t                        next_slot_q;
  slot_info_t                   next_info_q;
  slot_t                        successor;
  logic                         beat_valid;
  logic                         slot_end;
  logic                         advance;
  logic                         read_cur;
  logic                         read_next;
  logic                         slot_next;
  logic                         read_issue;
  logic        [ BankAddrW-1:0] read_addr;
  logic        [   StreamW-1:0] read_bank;
  logic                         read_lane1;
  logic        [   StreamW-1:0] read_bank_upper;
  logic                         more_words;
  logic                         tail_beat;
  logic        [     BankW-1:0] data_bank_q      [Lanes];
  logic                         final_accept;
  logic                         slot_final;
  logic                         next_root_go;
  logic                         pipe_empty;

  // Root walk of the restricted sets
  logic                         plan_held;
  logic                         plan_zones;
  logic                         cur_last;
  logic                         drain_quiet;
  logic                         wait_ready;
  logic                         take_plan;
  logic                         skip_root;
  logic                         walk_stop;
  logic                         plan_busy;

  // Root fetch and generator
  logic                         fetch_wait;
  logic                         gen_root_ready;
  logic                         gen_prepared;
  logic                         gen_restart;
  logic                         gen_du_valid;
  logic                         gen_du_ready;
  root_du_t                     gen_du;
  cplx16_t     [   Samples-1:0] gen_sample;

  // Datapath
  buf_word_t                    word_cur         [Lanes];
  buf_word_t                    word_prev_q      [Lanes];
  beat_ctl_t                    s0_ctl;
  logic        [   Samples-1:0] s0_in_sequence;
  logic        [   Samples-1:0] s1_in_sequence_q;
  beat_ctl_t                    s1_ctl_q;
  beat_ctl_t                    s2_ctl_q;
  beat_ctl_t                    s3_ctl_q;
  beat_ctl_t                    s4_ctl_q;
  logic                         out_ready;
  mant_beat_t                   pick_mant;
  exp_beat_t                    pick_exp;
  mant_beat_t                   s2_mant_q;
  exp_beat_t                    s2_exp_q;
  mant_beat_t                   aligned;
  mant_beat_t                   s3_aligned_q;
  cplx16_t     [   Samples-1:0] reference;
  logic                         product_issue;
  logic                         operand_issue;
  products_t                    s4_prod_q        [Lanes] [Samples];
  xf_beat_t                     result;
  xf_beat_t                     out_data;

  // --------------------------------------------------------------------------
  // Occasion configuration
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      long_q         <= 1'b0;
      kbar_q         <= '0;
      streams_log2_q <= '0;
      ncoh_q         <= '0;
      groups_q       <= '0;
      roots_q        <= '0;
      restricted_q   <= 1'b0;
      root_slot_q    <= '0;
      entry_q        <= '0;
      order_q        <= '0;
    end else if (start_i) begin
      long_q         <= (ctx_i.cfg.lra == LRA_839);
      kbar_q         <= ctx_i.cfg.kbar;
      streams_log2_q <= ctx_i.cfg.streams_log2;
      ncoh_q         <= ctx_i.cfg.ncoh;
      groups_q       <= ctx_i.cfg.groups;
      roots_q        <= ctx_i.cfg.roots;
      restricted_q   <= (ctx_i.cfg.cs_set != CS_UNRESTRICTED);
      root_slot_q    <= ctx_i.cfg.root_slot;
      entry_q        <= ctx_i.cfg.entry;
      order_q        <= ctx_i.cfg.order;
    end
  end

  // Sequence subcarrier k sits in word (kbar + k) / 4 of the row
  assign offset     = kbar_q[1:0];
  assign last_beat  = long_q ? LastBeatLong : LastBeatShort;
  assign full_beats = long_q ? BeatW'(LraLong >> 2) : BeatW'(LraShort >> 2);
  assign last_read  = BeatW'((32'(offset) + 32'(lra_length(long_q ? LRA_839 : LRA_139)) - 1) >> 2);

  // --------------------------------------------------------------------------
  // Transform slots
  // --------------------------------------------------------------------------

  // Order is root, then group, then stream pair
  always_comb begin
    successor = cur_slot_q;
    if ((32'(cur_slot_q.stream) + Lanes) < (32'(1) << streams_log2_q)) begin
      successor.stream = cur_slot_q.stream + StreamW'(Lanes);
    end else begin
      successor.stream = '0;
      if (cur_slot_q.group + SymbolW'(1) < groups_q) begin
        successor.group  = cur_slot_q.group + SymbolW'(1);
        successor.symbol = cur_slot_q.symbol + ncoh_q;
      end else begin
        successor.group  = '0;
        successor.symbol = '0;
        successor.root   = cur_slot_q.root + RootCountW'(1);
      end
    end
  end

  function automatic slot_info_t slot_info(slot_t slot);
    slot_info_t info;
    logic [RowW-1:0] row;
    logic [RowW-1:0] word;
    logic last_pair;
    row  = RowW'((32'(slot.symbol) << streams_log2_q) + 32'(slot.stream));
    word = RowW'(row >> BankW);
    // Row length 36 or 216 as shifts and adds
    if (long_q) begin
      info.base = BankAddrW'((32'(word) << 7) + (32'(word) << 6) + (32'(word) << 4) +
                             (32'(word) << 3) + 32'(kbar_q >> 2));
    end else begin
      info.base = BankAddrW'((32'(word) << 5) + (32'(word) << 2) + 32'(kbar_q >> 2));
    end
    info.bank             = StreamW'(row) & StreamW'(NumStreams - 1);
    info.exp_row          = RowW'((32'(slot.group) << streams_log2_q) + 32'(slot.stream));
    info.lane1_valid      = (Lanes > 1) && (streams_log2_q != '0);
    last_pair             = (32'(slot.stream) + Lanes) >= (32'(1) << streams_log2_q);
    info.new_root         = (slot.stream == '0) && (slot.group == '0);
    info.last_of_root     = last_pair && (slot.group + SymbolW'(1) == groups_q);
    info.last_of_occasion = info.last_of_root && (slot.root + RootCountW'(1) == roots_q);
    return info;
  endfunction

  // The next slot and its addresses settle a few cycles after a slot starts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_slot_q  <= '0;
      cur_info_q  <= '0;
      next_slot_q <= '0;
      next_info_q <= '0;
    end else begin
      if (start_i) begin
        cur_slot_q <= '0;
      end else if (advance) begin
        cur_slot_q <= next_slot_q;
      end else if (skip_root) begin
        cur_slot_q.root <= cur_slot_q.root + RootCountW'(1);
      end
      cur_info_q  <= advance ? next_info_q : slot_info(cur_slot_q);
      next_slot_q <= successor;
      next_info_q <= slot_info(next_slot_q);
    end
  end

  // --------------------------------------------------------------------------
  // Sequencer
  // --------------------------------------------------------------------------

  assign en           = busy_q && out_ready;
  assign slot_end     = (state_q == CORR_RUN) && (beat_q == last_beat);
  assign beat_valid   = (state_q == CORR_RUN);

  // In a restricted set a root is taken once its plan is known and has a
  // zone, and the last root of the walk closes the occasion
  assign slot_final   = cur_info_q.last_of_occasion || (cur_info_q.last_of_root && cur_last);
  assign next_root_go = gen_prepared && (!restricted_q || (plan_held && plan_zones));
  assign wait_ready   = en && gen_prepared && (!restricted_q || plan_held);

  // At the end of a slot the next one follows directly unless it needs a
  // root that is not prepared yet
  always_comb begin
    state_d = state_q;
    advance = 1'b0;
    unique case (state_q)
      CORR_IDLE: begin
        if (start_i) state_d = CORR_WAIT;
      end
      CORR_WAIT: begin
        if (wait_ready) begin
          if (!restricted_q || plan_zones) begin
            state_d = CORR_PRIME;
          end else if (walk_stop) begin
            state_d = CORR_DRAIN;
          end
        end
      end
      CORR_PRIME: begin
        if (en) state_d = CORR_RUN;
      end
      CORR_RUN: begin
        if (en && slot_end) begin
          if (slot_final) begin
            state_d = CORR_DRAIN;
          end else begin
            advance = 1'b1;
            if (next_info_q.new_root && !next_root_go) begin
              state_d = CORR_WAIT;
            end
          end
        end
      end
      CORR_DRAIN: begin
        if (final_accept) state_d = CORR_IDLE;
      end
      default: state_d = CORR_IDLE;
    endcase
    if (flush_i) begin
      state_d = CORR_IDLE;
      advance = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= CORR_IDLE;
      beat_q  <= '0;
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= final_accept && !flush_i;
      if (start_i) begin
        busy_q <= 1'b1;
      end else if (flush_i || done_q) begin
        busy_q <= 1'b0;
      end
      if (flush_i || state_q != CORR_RUN) begin
        beat_q <= '0;
      end else if (en) begin
        beat_q <= slot_end ? '0 : beat_q + BeatW'(1);
      end
    end
  end

  // A walk that ends on a skipped root has no transform that closes the
  // occasion, so its drain ends when the pipeline and the output are empty
  assign pipe_empty = !s1_ctl_q.valid && !s2_ctl_q.valid && !s3_ctl_q.valid && !s4_ctl_q.valid &&
      !xf_valid_o;
  assign final_accept = (xf_valid_o && xf_ready_i && xf_last_o && xf_meta_o.last_of_occasion) ||
      ((state_q == CORR_DRAIN) && drain_quiet && pipe_empty);
  assign busy_o = busy_q || plan_busy;
  assign done_o = done_q;

  // The row exponents are read with every beat of a slot, so the last access
  // to the half is the last beat of the last slot, after the last word read
  assign last_access = en && slot_end && slot_final && !flush_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_done_q <= 1'b0;
    end else begin
      read_done_q <= last_access || (skip_root && walk_stop && !flush_i);
    end
  end

  // --------------------------------------------------------------------------
  // Root walk of the restricted sets
  // --------------------------------------------------------------------------

  lnt_corr_walk u_walk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start_i),
      .flush_i     (flush_i),
      .cs_set_i    (ctx_i.cfg.cs_set),
      .ncs_i       (ctx_i.cfg.ncs),
      .preambles_i (ctx_i.cfg.preambles),
      .roots_i     (ctx_i.cfg.roots),
      .entry_i     (ctx_i.cfg.entry),
      .restricted_i(restricted_q),
      .du_valid_i  (gen_du_valid),
      .du_ready_o  (gen_du_ready),
      .du_i        (gen_du),
      .idle_i      (state_q == CORR_IDLE),
      .wait_i      ((state_q == CORR_WAIT) && wait_ready),
      .change_i    (advance && next_info_q.new_root && next_root_go),
      .root_i      (cur_slot_q.root),
      .root_count_i(roots_q),
      .fetch_i     (busy_q && gen_root_ready && (state_q != CORR_IDLE)),
      .root_re_o   (root_re_o),
      .root_index_o(root_index_o),
      .root_valid_o(fetch_wait),
      .held_o      (plan_held),
      .zones_o     (plan_zones),
      .last_o      (cur_last),
      .stop_o      (walk_stop),
      .take_o      (take_plan),
      .skip_o      (skip_root),
      .quiet_o     (drain_quiet),
      .item_valid_o(plan_valid_o),
      .item_ready_i(plan_ready_i),
      .item_o      (plan_item_o),
      .busy_o      (plan_busy)
  );

  assign read_done_o = read_done_q;

  // --------------------------------------------------------------------------
  // Buffer reads
  // --------------------------------------------------------------------------

  // Word q + 1 is read while beat q is formed, and the first word of the next
  // slot in the last beat of the current one
  assign more_words = (beat_q + BeatW'(1) <= last_read);
  assign read_cur = en &&
      (((state_q == CORR_RUN) && !slot_end && more_words) || (state_q == CORR_PRIME));
  // Reads do not look at the flush, because the half is not written before
  // the cycle after a flush. This keeps the flush input off the read port.
  assign slot_next = slot_end && !slot_final;
  assign read_next = en && slot_next && !(next_info_q.new_root && !next_root_go);
  assign read_issue = read_cur || read_next;
  assign read_addr  = read_next ? next_info_q.base :
      (state_q == CORR_PRIME) ? cur_info_q.base : cur_info_q.base + BankAddrW'(beat_q + BeatW'(1));
  assign read_bank = read_next ? next_info_q.bank : cur_info_q.bank;
  assign read_lane1 = read_next ? next_info_q.lane1_valid : cur_info_q.lane1_valid;
  assign read_bank_upper = read_bank + StreamW'(1);

  always_comb begin
    for (int bank = 0; bank < NumStreams; bank++) begin
      buf_req_o[bank].en = read_issue &&
          ((StreamW'(bank) == read_bank) || (read_lane1 && (StreamW'(bank) == read_bank_upper)));
      buf_req_o[bank].we = 1'b0;
      buf_req_o[bank].addr = read_addr;
      buf_req_o[bank].wdata = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        data_bank_q[lane] <= '0;
      end
    end else if (read_issue) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        data_bank_q[lane] <= BankW'(read_bank + StreamW'(lane));
      end
    end
  end

  // The row exponent read is registered in the buffer, so the row of the
  // next slot is asked for in the last beat of the current one
  assign rexp_next = en && slot_end;

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_rexp
    assign rexp_row_o[lane] = (rexp_next ? next_info_q.exp_row : cur_info_q.exp_row) + RowW'(lane);
  end

  // --------------------------------------------------------------------------
  // Generator
  // --------------------------------------------------------------------------
  assign root_slot_o = root_slot_q;
  assign gen_restart = beat_valid && (beat_q == '0);

  lnt_zc u_zc (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .clear_i     (flush_i || start_i),
      .root_valid_i(fetch_wait),
      .root_ready_o(gen_root_ready),
      .root_i      (root_i),
      .long_i      (long_q),
      .prepared_o  (gen_prepared),
      .step_i      (en),
      .restart_i   (gen_restart),
      .take_i      (cur_info_q.new_root),
      .drop_i      (skip_root),
      .du_valid_o  (gen_du_valid),
      .du_ready_i  (gen_du_ready),
      .du_o        (gen_du),
      .sample_en_i (s2_ctl_q.valid),
      .sample_o    (gen_sample)
  );

  // --------------------------------------------------------------------------
  // Stage 0: beat control
  // --------------------------------------------------------------------------

  assign tail_beat = (beat_q == full_beats);

  always_comb begin
    s0_ctl       = '0;
    s0_ctl.valid = beat_valid;
    s0_ctl.first = (beat_q == '0);
    s0_ctl.last  = slot_end;
    for (int pos = 0; pos < Samples; pos++) begin
      s0_in_sequence[pos] = (beat_q < full_beats) || (tail_beat && (pos < TailSamples));
    end
    s0_ctl.meta.entry            = entry_q;
    s0_ctl.meta.order            = order_q;
    s0_ctl.meta.root             = cur_slot_q.root;
    s0_ctl.meta.group            = cur_slot_q.group;
    s0_ctl.meta.stream           = cur_slot_q.stream;
    s0_ctl.meta.lane1_valid      = cur_info_q.lane1_valid;
    s0_ctl.meta.exp_lane0        = rexp_i[0];
    s0_ctl.meta.exp_lane1        = (Lanes > 1 && cur_info_q.lane1_valid) ? rexp_i[Lanes-1] : '0;
    s0_ctl.meta.last_of_root     = cur_info_q.last_of_root;
    s0_ctl.meta.last_of_occasion = slot_final;
  end

  // --------------------------------------------------------------------------
  // Stage 1: subcarrier selection
  // --------------------------------------------------------------------------

  for (genvar lane = 0; lane < Lanes; lane++) begin : gen_word
    assign word_cur[lane] = buf_rdata_i[data_bank_q[lane]];
  end

  always_ff @(posedge clk_i) begin
    if (en) begin
      word_prev_q      <= word_cur;
      s1_in_sequence_q <= s0_in_sequence;
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int pos = 0; pos < Samples; pos++) begin
        logic [2:0] source;
        logic lane_on;
        source = 3'(offset) + 3'(pos);
        lane_on = s1_ctl_q.valid && s1_in_sequence_q[pos] &&
            ((lane == 0) || s1_ctl_q.meta.lane1_valid);
        pick_mant[lane][pos] = '0;
        pick_exp[lane][pos] = '0;
        if (lane_on) begin
          if (source[2]) begin
            pick_mant[lane][pos] = word_cur[lane].sample[source[1:0]];
            pick_exp[lane][pos]  = word_cur[lane].exponent;
          end else begin
            pick_mant[lane][pos] = word_prev_q[lane].sample[source[1:0]];
            pick_exp[lane][pos]  = word_prev_q[lane].exponent;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: alignment to the row exponent
  // --------------------------------------------------------------------------

  function automatic logic signed [MantW-1:0] align(logic signed [MantW-1:0] value,
                                                    logic [WordExpW-1:0] shift);
    logic signed [AlignW-1:0] total;
    if (shift == '0) begin
      return value;
    end
    total = AlignW'(value) + (AlignW'(1) <<< (shift - WordExpW'(1)));
    total = total >>> shift;
    return total[MantW-1:0];
  endfunction

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int pos = 0; pos < Samples; pos++) begin
        wexp_t row_exp;
        logic [WordExpW-1:0] shift;
        row_exp = (lane == 0) ? s2_ctl_q.meta.exp_lane0 : s2_ctl_q.meta.exp_lane1;
        // Shifts of 15 and more give zero
        if (s2_exp_q[lane][pos] >= row_exp) begin
          shift = '0;
        end else if (row_exp - s2_exp_q[lane][pos] > MaxShift) begin
          shift = MaxShift;
        end else begin
          shift = row_exp - s2_exp_q[lane][pos];
        end
        aligned[lane][pos].i = align(s2_mant_q[lane][pos].i, shift);
        aligned[lane][pos].q = align(s2_mant_q[lane][pos].q, shift);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 3 and 4: product with the conjugate reference
  // --------------------------------------------------------------------------

  // Operand isolation. Both operand registers load only for a beat that
  // enters stage 3, and the product register only for a beat in stage 3.
  assign operand_issue = en && s2_ctl_q.valid;
  assign product_issue = en && s3_ctl_q.valid;
  assign reference = gen_sample;

  function automatic logic signed [XfW-1:0] round_sat(logic signed [SumW-1:0] value);
    logic signed [SumW-1:0] rounded;
    rounded = (value + (SumW'(1) <<< (CorrFracW - 1))) >>> CorrFracW;
    if (rounded > SumW'((1 << (XfW - 1)) - 1)) begin
      return XfW'((1 << (XfW - 1)) - 1);
    end
    if (rounded < -SumW'(1 << (XfW - 1))) begin
      return XfW'(-(1 << (XfW - 1)));
    end
    return rounded[XfW-1:0];
  endfunction

  always_ff @(posedge clk_i) begin
    if (en) begin
      s2_mant_q <= pick_mant;
      s2_exp_q  <= pick_exp;
    end
  end

  always_ff @(posedge clk_i) begin
    if (operand_issue) begin
      s3_aligned_q <= aligned;
    end
  end

  always_ff @(posedge clk_i) begin
    if (product_issue) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        for (int pos = 0; pos < Samples; pos++) begin
          s4_prod_q[lane][pos].rr <= s3_aligned_q[lane][pos].i * reference[pos].re;
          s4_prod_q[lane][pos].ii <= s3_aligned_q[lane][pos].q * reference[pos].im;
          s4_prod_q[lane][pos].ir <= s3_aligned_q[lane][pos].q * reference[pos].re;
          s4_prod_q[lane][pos].ri <= s3_aligned_q[lane][pos].i * reference[pos].im;
        end
      end
    end
  end

  `LNT_ASSERT(OperandsHeld_A, !operand_issue |=> $stable(s3_aligned_q) && $stable(reference))

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int pos = 0; pos < Samples; pos++) begin
        result[lane][pos].re =
            round_sat(SumW'(s4_prod_q[lane][pos].rr) + SumW'(s4_prod_q[lane][pos].ii));
        result[lane][pos].im =
            round_sat(SumW'(s4_prod_q[lane][pos].ir) - SumW'(s4_prod_q[lane][pos].ri));
      end
    end
  end

  // --------------------------------------------------------------------------
  // Control pipeline
  // --------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_ctl_q <= '0;
      s2_ctl_q <= '0;
      s3_ctl_q <= '0;
      s4_ctl_q <= '0;
    end else if (flush_i) begin
      s1_ctl_q.valid <= 1'b0;
      s2_ctl_q.valid <= 1'b0;
      s3_ctl_q.valid <= 1'b0;
      s4_ctl_q.valid <= 1'b0;
    end else if (en) begin
      s1_ctl_q <= s0_ctl;
      s2_ctl_q <= s1_ctl_q;
      s3_ctl_q <= s2_ctl_q;
      s4_ctl_q <= s3_ctl_q;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------

  // The output buffer takes the last pipeline register, so that the pipeline
  // enable comes from a flop and not from the ready of the inverse FFT
  lnt_fifo #(
      .Width($bits(xf_beat_t) + $bits(xf_meta_t) + 2),
      .Depth(2)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (en && s4_ctl_q.valid),
      .in_ready_o (out_ready),
      .in_data_i  ({result, s4_ctl_q.meta, s4_ctl_q.first, s4_ctl_q.last}),
      .out_valid_o(xf_valid_o),
      .out_ready_i(xf_ready_i),
      .out_data_o ({out_data, xf_meta_o, xf_first_o, xf_last_o}),
      .count_o    ()
  );

  assign xf_long_o = long_q;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int pos = 0; pos < Samples; pos++) begin
        xf_data_o[lane][pos] = out_data[lane][pos];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_INIT(LanesMatchBuild_A, Lanes == ((NumStreams == 16) ? 2 : 1))
  `LNT_ASSERT(StartWhenIdle_A, start_i |-> !busy_o)
  `LNT_ASSERT(OutputStable_A, xf_valid_o && !xf_ready_i && !flush_i |=> xf_valid_o && $stable
                              (out_data) && $stable(xf_meta_o) && $stable(xf_first_o) && $stable
                              (xf_last_o))
  `LNT_ASSERT(FlushStopsOutput_A, flush_i |=> !xf_valid_o)
  `LNT_ASSERT_INIT(SameTail_A, LraLong % Samples == TailSamples)
  `LNT_ASSERT(RowExponentCovers_A, s2_ctl_q.valid |-> s2_exp_q[0][0] <= s2_ctl_q.meta.exp_lane0)
  `LNT_ASSERT(TakePrepared_A, en && gen_restart && cur_info_q.new_root |-> gen_prepared)
  `LNT_ASSERT(ReadInRange_A, read_issue |-> 32'(read_addr) < BankDepth)
  `LNT_ASSERT(ReadDoneOnce_A, read_done_q |-> state_q == CORR_DRAIN || state_q == CORR_IDLE)
  `LNT_ASSERT(NoReadWhileWaiting_A, read_issue |-> state_q != CORR_WAIT)
  `LNT_ASSERT(SkipPrepared_A, skip_root |-> gen_prepared && plan_held)
  `LNT_COVER(RootWait_C, state_q == CORR_WAIT && cur_slot_q.root != '0)
  `LNT_COVER(SkipThenCorrelate_C, take_plan && state_q == CORR_WAIT && cur_slot_q.root != '0)
  `LNT_COVER(DirectRootChange_C, take_plan && advance)
  `LNT_COVER(LongOneStream_C, start_i && ctx_i.cfg.lra == LRA_839 && ctx_i.cfg.streams_log2 == '0)

endmodule
