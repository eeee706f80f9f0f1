// ============================================================================
// lnt_cov.sv : covariance accumulator
// ============================================================================

`include "lnt_assert.svh"

module lnt_cov #(
    parameter int unsigned NumStreams = 16
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      start_i,
    input  lnt_prach_pkg::occ_ctx_t   ctx_i,
    input  logic                      flush_i,
    output logic                      busy_o,
    output logic                      done_o,
    output lnt_prach_pkg::buf_req_t   buf_req_o  [NumStreams],
    input  lnt_prach_pkg::buf_word_t  buf_rdata_i[NumStreams],
    output logic                      rdd_valid_o,
    input  logic                      rdd_ready_i,
    output lnt_prach_pkg::rdd_entry_t rdd_o
);

  import lnt_prach_pkg::*;

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  localparam int unsigned Lanes = (NumStreams > 1) ? NumStreams / 2 : 1;
  localparam int unsigned Slots = NumStreams + 1;
  localparam int unsigned SlotW = $clog2(Slots);
  localparam int unsigned BankW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned LaneW = (Lanes > 1) ? $clog2(Lanes) : 1;
  localparam int unsigned StreamCountW = StreamW + 1;

  // Worst case per part is 12 x 839 products of 2 x 2^28, below 2^43, so 44 bits never overflow
  localparam int unsigned AccW = 44;
  localparam int unsigned LengthW = $clog2(AccW + 1);
  localparam int unsigned OutW = 16;
  localparam int signed ExpBias = 14;
  localparam int signed Clamp = 16383;

  typedef enum logic [2:0] {
    StIdle,
    StAccumulate,
    StDrain,
    StScan,
    StExponent,
    StOutput,
    StFinish
  } state_e;

  typedef iq15_t vector_t[NumStreams];

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  state_e state_q;
  logic busy_q;
  logic done_q;

  logic [2:0] streams_log2_q;
  lra_e lra_q;
  cov_src_e cov_src_q;
  logic [KbarW-1:0] kbar_q;
  logic [SymbolW-1:0] symbols_q;
  stream_exp_t stream_exp_q;
  logic [LoadW-1:0] load_q;

  logic [StreamCountW-1:0] streams;
  logic [StreamW-1:0] last_stream;
  logic [SlotW-1:0] period_last;

  // Reader
  logic raw_valid;
  logic raw_ready;
  vector_t aligned;
  logic input_done;

  // Pairs
  vector_t next_a_q;
  vector_t next_b_q;
  logic [1:0] next_count_q;
  logic handoff;
  logic pair_end;
  vector_t cur_a_q;
  vector_t cur_b_q;
  logic cur_valid_q;
  logic cur_first_q;
  logic first_pair_q;
  logic [SlotW-1:0] cycle_q;

  // Lanes
  logic [Lanes-1:0] lane_busy;
  logic signed [AccW-1:0] lane_re[Lanes];
  logic signed [AccW-1:0] lane_im[Lanes];
  logic [SlotW-1:0] read_slot;
  logic [LaneW-1:0] read_lane;

  // Normalization
  logic [StreamW-1:0] scan_q;
  logic [AccW-1:0] largest_q;
  logic signed [RddExpW-1:0] exponent_q;
  logic [LengthW-1:0] length;
  logic [StreamW-1:0] out_row_q;
  logic [StreamW-1:0] out_col_q;
  logic out_pending_q;
  logic [StreamW-1:0] read_row;
  logic [StreamW-1:0] read_col;
  logic advance;

  typedef struct packed {
    logic               valid;
    logic               diag;
    logic               last;
    logic [StreamW-1:0] row;
    logic [StreamW-1:0] col;
  } meta_t;

  meta_t fetch_q;
  meta_t round_q;
  meta_t shift_q;
  logic signed [AccW-1:0] fetch_re_q;
  logic signed [AccW-1:0] fetch_im_q;
  logic signed [AccW:0] round_re_q;
  logic signed [AccW:0] round_im_q;
  logic signed [AccW:0] shift_re_q;
  logic signed [AccW:0] shift_im_q;
  logic out_valid_q;
  rdd_entry_t out_q;

  function automatic logic signed [AccW:0] round_half(logic signed [AccW-1:0] value,
                                                      logic signed [RddExpW-1:0] exponent);
    if (exponent > 0) begin
      return (AccW + 1)'(value) + ((AccW + 1)'(1) <<< (exponent - RddExpW'(1)));
    end
    return (AccW + 1)'(value);
  endfunction

  function automatic logic signed [AccW:0] apply_exponent(logic signed [AccW:0] value,
                                                          logic signed [RddExpW-1:0] exponent);
    if (exponent > 0) begin
      return value >>> exponent;
    end
    return value <<< (-exponent);
  endfunction

  function automatic logic signed [OutW-1:0] clamp(logic signed [AccW:0] value);
    if (value > (AccW + 1)'(Clamp)) begin
      return OutW'(Clamp);
    end else if (value < -(AccW + 1)'(Clamp)) begin
      return -OutW'(Clamp);
    end
    return value[OutW-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Occasion geometry
  // --------------------------------------------------------------------------
  // Symbols, kbar, LRA, source, stream count, stream exponents and loading come from the context
  logic unused_ctx;
  assign unused_ctx = ^ctx_i;

  assign streams = StreamCountW'(1) << streams_log2_q;
  assign last_stream = StreamW'(streams - StreamCountW'(1));
  assign period_last = (streams_log2_q == '0) ? '0 : SlotW'(streams);

  // --------------------------------------------------------------------------
  // Control state
  // --------------------------------------------------------------------------
  assign advance = !out_valid_q || rdd_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StIdle;
      busy_q         <= 1'b0;
      done_q         <= 1'b0;
      streams_log2_q <= '0;
      lra_q          <= LRA_139;
      cov_src_q      <= COV_SEQUENCE;
      kbar_q         <= '0;
      symbols_q      <= '0;
      stream_exp_q   <= '0;
      load_q         <= '0;
      scan_q         <= '0;
      largest_q      <= '0;
      exponent_q     <= '0;
    end else if (flush_i) begin
      state_q <= StIdle;
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (done_q) begin
        busy_q <= 1'b0;
      end
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            busy_q         <= 1'b1;
            streams_log2_q <= ctx_i.cfg.streams_log2;
            lra_q          <= ctx_i.cfg.lra;
            cov_src_q      <= ctx_i.cfg.cov_src;
            kbar_q         <= ctx_i.cfg.kbar;
            symbols_q      <= ctx_i.cfg.symbols;
            stream_exp_q   <= ctx_i.stream_exp;
            load_q         <= ctx_i.cfg.load;
            state_q        <= StAccumulate;
          end
        end

        StAccumulate: begin
          if (input_done && (next_count_q == '0) && !cur_valid_q) begin
            state_q <= StDrain;
          end
        end

        StDrain: begin
          if (lane_busy == '0) begin
            state_q   <= StScan;
            scan_q    <= '0;
            largest_q <= '0;
          end
        end

        StScan: begin
          if (lane_re[read_lane] > $signed(largest_q)) begin
            largest_q <= lane_re[read_lane];
          end
          scan_q <= scan_q + StreamW'(1);
          if (scan_q == last_stream) begin
            state_q <= StExponent;
          end
        end

        StExponent: begin
          exponent_q <= (largest_q == '0) ? '0 : RddExpW'(length) - RddExpW'(ExpBias);
          state_q    <= StOutput;
        end

        StOutput: begin
          if (!out_pending_q && !fetch_q.valid && !round_q.valid && !shift_q.valid &&
              !out_valid_q) begin
            state_q <= StFinish;
          end
        end

        StFinish: begin
          if (!done_q && busy_q) begin
            done_q <= 1'b1;
          end
          if (done_q) begin
            state_q <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  always_comb begin
    length = '0;
    for (int b = 0; b < AccW; b++) begin
      if (largest_q[b]) begin
        length = LengthW'(b + 1);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Row reader
  // --------------------------------------------------------------------------
  lnt_cov_read #(
      .NumStreams(NumStreams)
  ) u_read (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .start_i     ((state_q == StIdle) && start_i),
      .ctx_i       (ctx_i),
      .lra_i       (lra_q),
      .kbar_i      (kbar_q),
      .cov_src_i   (cov_src_q),
      .symbols_i   (symbols_q),
      .streams_i   (streams),
      .stream_exp_i(stream_exp_q),
      .accumulate_i(state_q == StAccumulate),
      .buf_req_o   (buf_req_o),
      .buf_rdata_i (buf_rdata_i),
      .ready_i     (raw_ready),
      .valid_o     (raw_valid),
      .sample_o    (aligned),
      .idle_o      (input_done)
  );

  // --------------------------------------------------------------------------
  // Vector pairs
  // --------------------------------------------------------------------------
  assign raw_ready = (next_count_q != 2'd2);
  assign pair_end  = !cur_valid_q || (cycle_q == period_last);
  assign handoff   = pair_end && ((next_count_q == 2'd2) || ((next_count_q == 2'd1) && input_done));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_count_q <= '0;
      for (int a = 0; a < NumStreams; a++) begin
        next_a_q[a] <= '0;
        next_b_q[a] <= '0;
      end
    end else if (flush_i || (state_q == StIdle)) begin
      next_count_q <= '0;
    end else if (handoff) begin
      next_count_q <= '0;
      for (int a = 0; a < NumStreams; a++) begin
        next_b_q[a] <= '0;
      end
    end else if (raw_valid && raw_ready) begin
      next_count_q <= next_count_q + 2'd1;
      for (int a = 0; a < NumStreams; a++) begin
        if (next_count_q == '0) begin
          next_a_q[a] <= aligned[a];
        end else begin
          next_b_q[a] <= aligned[a];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q  <= 1'b0;
      cur_first_q  <= 1'b0;
      first_pair_q <= 1'b0;
      cycle_q      <= '0;
      for (int a = 0; a < NumStreams; a++) begin
        cur_a_q[a] <= '0;
        cur_b_q[a] <= '0;
      end
    end else if (flush_i || (state_q == StIdle)) begin
      cur_valid_q  <= 1'b0;
      first_pair_q <= 1'b1;
      cycle_q      <= '0;
    end else if (handoff) begin
      cur_valid_q  <= 1'b1;
      cur_first_q  <= first_pair_q;
      first_pair_q <= 1'b0;
      cycle_q      <= '0;
      cur_a_q      <= next_a_q;
      cur_b_q      <= next_b_q;
    end else if (pair_end) begin
      cur_valid_q <= 1'b0;
      cycle_q     <= '0;
    end else begin
      cycle_q <= cycle_q + SlotW'(1);
    end
  end

  // --------------------------------------------------------------------------
  // MAC lanes
  // --------------------------------------------------------------------------
  // Lane p owns rows p and streams-1-p, so every lane has streams+1 entries.
  // Cycle c of a pair covers (p, c) for c <= p and (streams-1-p, c-p-1) after.
  for (genvar p = 0; p < Lanes; p++) begin : gen_lane
    logic active;
    logic upper;
    logic [BankW-1:0] row;
    logic [BankW-1:0] col;

    assign active = cur_valid_q && ((streams_log2_q == '0) ? (p == 0) :
                                    (StreamCountW'(2 * p) < streams));
    assign upper = (cycle_q <= SlotW'(p));
    assign row = upper ? BankW'(p) : BankW'(last_stream - StreamW'(p));
    assign col = upper ? BankW'(cycle_q) : BankW'(cycle_q - SlotW'(p) - SlotW'(1));


    lnt_cov_lane #(
        .Slots(Slots),
        .SlotW(SlotW),
        .AccW (AccW)
    ) u_lane (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .flush_i    (flush_i),
        .op_valid_i (active),
        .op_first_i (cur_first_q),
        .op_slot_i  (cycle_q),
        .op_row_a_i (cur_a_q[row]),
        .op_col_a_i (cur_a_q[col]),
        .op_row_b_i (cur_b_q[row]),
        .op_col_b_i (cur_b_q[col]),
        .read_slot_i(read_slot),
        .busy_o     (lane_busy[p]),
        .read_re_o  (lane_re[p]),
        .read_im_o  (lane_im[p])
    );
  end

  // --------------------------------------------------------------------------
  // Readout
  // --------------------------------------------------------------------------
  assign read_row = (state_q == StScan) ? scan_q : out_row_q;
  assign read_col = (state_q == StScan) ? scan_q : out_col_q;
  // Entry (i, j) sits in lane i at slot j, or in lane streams-1-i at slot j+streams-i
  assign read_slot = SlotW'((StreamCountW'({read_row, 1'b0}) < streams) ? StreamCountW'(read_col) :
      StreamCountW'(read_col) + StreamCountW'(last_stream - read_row) + StreamCountW'(1));
  assign read_lane = (StreamCountW'({read_row, 1'b0}) < streams) ? LaneW'(read_row) :
      LaneW'(last_stream - read_row);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_row_q     <= '0;
      out_col_q     <= '0;
      out_pending_q <= 1'b0;
      fetch_q       <= '0;
      fetch_re_q    <= '0;
      fetch_im_q    <= '0;
      round_q       <= '0;
      round_re_q    <= '0;
      round_im_q    <= '0;
      shift_q       <= '0;
      shift_re_q    <= '0;
      shift_im_q    <= '0;
      out_valid_q   <= 1'b0;
      out_q         <= '0;
    end else if (flush_i) begin
      out_pending_q <= 1'b0;
      fetch_q       <= '0;
      round_q       <= '0;
      shift_q       <= '0;
      out_valid_q   <= 1'b0;
    end else if (state_q == StExponent) begin
      out_row_q     <= '0;
      out_col_q     <= '0;
      out_pending_q <= 1'b1;
    end else if (advance) begin
      fetch_q <= '0;
      if (out_pending_q && (state_q == StOutput)) begin
        fetch_q <= '{
            valid: 1'b1,
            diag: (out_row_q == out_col_q),
            last: (out_row_q == last_stream) && (out_col_q == last_stream),
            row: out_row_q,
            col: out_col_q
        };
        fetch_re_q <= lane_re[read_lane];
        fetch_im_q <= lane_im[read_lane];
        if (out_row_q == last_stream) begin
          out_col_q <= out_col_q + StreamW'(1);
          out_row_q <= out_col_q + StreamW'(1);
          out_pending_q <= (out_col_q != last_stream);
        end else begin
          out_row_q <= out_row_q + StreamW'(1);
        end
      end

      round_q    <= fetch_q;
      round_re_q <= round_half(fetch_re_q, exponent_q);
      round_im_q <= round_half(fetch_im_q, exponent_q);

      shift_q    <= round_q;
      shift_re_q <= apply_exponent(round_re_q, exponent_q);
      shift_im_q <= apply_exponent(round_im_q, exponent_q);

      out_valid_q <= shift_q.valid;
      if (shift_q.valid) begin
        out_q.row      <= shift_q.row;
        out_q.col      <= shift_q.col;
        out_q.last     <= shift_q.last;
        out_q.exponent <= exponent_q;
        out_q.value.re <= clamp(shift_re_q) + (shift_q.diag ? OutW'(load_q) : '0);
        out_q.value.im <= clamp(shift_im_q);
      end
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign busy_o = busy_q;
  assign done_o = done_q;
  assign rdd_valid_o = out_valid_q;
  assign rdd_o = out_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(StartWhenIdle, start_i |-> !busy_q)
  `LNT_ASSERT(RddStable, rdd_valid_o && !rdd_ready_i && !flush_i |=> rdd_valid_o && $stable(rdd_o))
  `LNT_ASSERT(DiagonalNotNegative, (state_q == StScan) |-> !lane_re[read_lane][AccW-1])
  `LNT_ASSERT(FlushQuiet, flush_i |=> !rdd_valid_o)
  `LNT_COVER(PairOdd, handoff && (next_count_q == 2'd1))
  `LNT_COVER(FreeOccasion, done_q && (cov_src_q == COV_FREE))
  `LNT_COVER(FreeKbarZero, done_q && (cov_src_q == COV_FREE) && (kbar_q == '0))
  `LNT_COVER(
      FreeKbarTopShort,
      done_q && (cov_src_q == COV_FREE) && (lra_q == LRA_139) && (kbar_q == KbarW'(KbarMaxShort)))
  `LNT_COVER(
      FreeKbarTopLong,
      done_q && (cov_src_q == COV_FREE) && (lra_q == LRA_839) && (kbar_q == KbarW'(KbarMaxLong)))

endmodule
