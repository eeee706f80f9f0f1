// ============================================================================
// lnt_white_out.sv : whitened word packing and write-back
// ============================================================================

`include "lnt_assert.svh"

module lnt_white_out #(
    parameter int unsigned NumStreams = 16,
    parameter int unsigned XWidth     = 26
) (
    input logic clk_i,
    input logic rst_ni,
    input logic start_i,
    input logic flush_i,
    // Occasion
    input logic [2:0] streams_log2_i,
    input logic [$clog2(NumStreams)-1:0] last_row_i,
    input logic [lnt_prach_pkg::BeatW-1:0] last_beat_i,
    input logic [lnt_prach_pkg::SymbolW-1:0] ncoh_i,
    input lnt_prach_pkg::lra_e lra_i,
    input logic identity_i,
    input lnt_prach_pkg::stream_exp_t stream_exp_i,
    input logic [lnt_prach_pkg::FactorExpW-1:0] rexp_i[NumStreams],
    // Batches
    input logic batch_start_i,
    input logic batch_slot_i,
    input lnt_prach_pkg::comb_meta_t batch_meta_i[NumStreams/2],
    input logic [NumStreams/2-1:0] batch_valid_i,
    output logic [1:0] slot_used_o,
    // Solved rows
    input logic row_valid_i,
    input logic row_slot_i,
    input logic [$clog2(NumStreams)-1:0] row_i,
    input logic row_last_i,
    input logic signed [XWidth-1:0] x_re_i[NumStreams][2],
    input logic signed [XWidth-1:0] x_im_i[NumStreams][2],
    // Write-back and row exponents
    output logic wb_valid_o,
    input logic wb_ready_i,
    output lnt_prach_pkg::buf_req_t wb_req_o[NumStreams],
    output lnt_prach_pkg::rexp_wr_t rexp_wr_o,
    output lnt_prach_pkg::wexp_t exp_max_o,
    output logic done_o
);

  import lnt_prach_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned BatchBeats = NumStreams / 2;
  localparam int unsigned BatchBeatW = (BatchBeats > 1) ? $clog2(BatchBeats) : 1;
  localparam int unsigned IdxW = $clog2(NumStreams);
  localparam int unsigned XW = XWidth;
  localparam int unsigned HW = 4;
  localparam logic signed [XW:0] MantMax = (XW + 1)'((1 << (MantW - 1)) - 1);
  localparam logic signed [XW:0] MantMin = -(XW + 1)'(1 << (MantW - 1));

  typedef logic signed [XW-1:0] x_t;

  logic clear;

  assign clear = flush_i || start_i;

  // --------------------------------------------------------------------------
  // Row capture
  // --------------------------------------------------------------------------
  comb_meta_t ometa_q[2][BatchBeats];
  logic [BatchBeats-1:0] ovalid_q[2];
  logic fmt_valid_q;
  logic fmt_slot_q;
  logic [IdxW-1:0] fmt_row_q;
  logic fmt_last_q;
  x_t fmt_re_q[BatchBeats][SamplesPerBeat];
  x_t fmt_im_q[BatchBeats][SamplesPerBeat];
  logic [HW-1:0] fmt_shift[BatchBeats];

  always_ff @(posedge clk_i) begin
    if (batch_start_i) begin
      ometa_q[batch_slot_i]  <= batch_meta_i;
      ovalid_q[batch_slot_i] <= batch_valid_i;
    end
  end

  // Lane 2k+h holds subcarriers 2h and 2h+1 of beat k
  always_ff @(posedge clk_i) begin
    if (row_valid_i) begin
      fmt_slot_q <= row_slot_i;
      fmt_row_q  <= row_i;
      fmt_last_q <= row_last_i;
      for (int beat = 0; beat < BatchBeats; beat++) begin
        for (int sample = 0; sample < SamplesPerBeat; sample ++) begin
          if (ometa_q[row_slot_i][beat].in_sequence[sample]) begin
            fmt_re_q[beat][sample] <= x_re_i[2*beat+(sample>>1)][sample&1];
            fmt_im_q[beat][sample] <= x_im_i[2*beat+(sample>>1)][sample&1];
          end else begin
            fmt_re_q[beat][sample] <= '0;
            fmt_im_q[beat][sample] <= '0;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Word shift
  // --------------------------------------------------------------------------
  // h follows from the largest signed bit length of the eight parts
  always_comb begin
    for (int beat = 0; beat < BatchBeats; beat++) begin
      logic [XW-2:0] magnitude;
      magnitude = '0;
      for (int sample = 0; sample < SamplesPerBeat; sample ++) begin
        magnitude |= fmt_re_q[beat][sample][XW-1] ? ~fmt_re_q[beat][sample][XW-2:0] :
            fmt_re_q[beat][sample][XW-2:0];
        magnitude |= fmt_im_q[beat][sample][XW-1] ? ~fmt_im_q[beat][sample][XW-2:0] :
            fmt_im_q[beat][sample][XW-2:0];
      end
      fmt_shift[beat] = '0;
      for (int bit_index = MantW - 1; bit_index < XW - 1; bit_index++) begin
        if (magnitude[bit_index]) begin
          fmt_shift[beat] = HW'(bit_index - (MantW - 2));
        end
      end
    end
  end

  logic word_valid_q;
  logic word_slot_q;
  logic [IdxW-1:0] word_row_q;
  logic word_last_q;
  x_t word_re_q[BatchBeats][SamplesPerBeat];
  x_t word_im_q[BatchBeats][SamplesPerBeat];
  logic [HW-1:0] word_shift_q[BatchBeats];

  always_ff @(posedge clk_i) begin
    if (fmt_valid_q) begin
      word_slot_q  <= fmt_slot_q;
      word_row_q   <= fmt_row_q;
      word_last_q  <= fmt_last_q;
      word_shift_q <= fmt_shift;
      word_re_q    <= fmt_re_q;
      word_im_q    <= fmt_im_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fmt_valid_q  <= 1'b0;
      word_valid_q <= 1'b0;
    end else if (clear) begin
      fmt_valid_q  <= 1'b0;
      word_valid_q <= 1'b0;
    end else begin
      fmt_valid_q  <= row_valid_i;
      word_valid_q <= fmt_valid_q;
    end
  end

  // --------------------------------------------------------------------------
  // Rounding into the word store
  // --------------------------------------------------------------------------
  // One store per stream holds both batch slots. A row is rounded and
  // written one beat per cycle.
  localparam int unsigned StoreDepth = 2 * BatchBeats;
  localparam int unsigned StoreAddrW = $clog2(StoreDepth);
  localparam int unsigned StoreW = WordExpW + SamplesPerBeat * $bits(iq15_t);

  typedef struct packed {
    wexp_t                              exponent;
    iq15_t [SamplesPerBeat-1:0] sample;
  } stored_t;

  logic ser_busy_q;
  logic [BatchBeatW-1:0] ser_beat_q;
  logic ser_write;
  logic ser_done;
  wexp_t word_base;
  stored_t ser_word;

  function automatic logic signed [MantW-1:0] round_sat15(x_t value, logic [HW-1:0] shift);
    logic signed [XW:0] wide;
    logic signed [XW:0] half;
    half = (shift == '0) ? '0 : ((XW + 1)'(1) <<< (shift - 1'b1));
    wide = ((XW + 1)'(value) + half) >>> shift;
    if (wide > MantMax) begin
      return MantW'(MantMax);
    end
    if (wide < MantMin) begin
      return MantW'(MantMin);
    end
    return MantW'(wide);
  endfunction

  assign ser_write = word_valid_q || ser_busy_q;
  assign ser_done  = ser_write && (ser_beat_q == BatchBeatW'(BatchBeats - 1));
  assign word_base = identity_i ? stream_exp_i[word_row_q] : wexp_t'(rexp_i[word_row_q]);

  always_comb begin
    ser_word.exponent = word_base + wexp_t'(word_shift_q[ser_beat_q]);
    for (int sample = 0; sample < SamplesPerBeat; sample ++) begin
      ser_word.sample[sample].i =
          round_sat15(word_re_q[ser_beat_q][sample], word_shift_q[ser_beat_q]);
      ser_word.sample[sample].q =
          round_sat15(word_im_q[ser_beat_q][sample], word_shift_q[ser_beat_q]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ser_busy_q <= 1'b0;
      ser_beat_q <= '0;
    end else if (clear) begin
      ser_busy_q <= 1'b0;
      ser_beat_q <= '0;
    end else if (ser_write) begin
      ser_busy_q <= !ser_done;
      ser_beat_q <= ser_done ? '0 : ser_beat_q + 1'b1;
    end
  end

  logic read_issue;
  logic [StoreAddrW-1:0] read_addr;
  stored_t store_rdata[NumStreams];

  for (genvar stream = 0; stream < NumStreams; stream++) begin : gen_store
    lnt_ram_1r1w #(
        .Depth(StoreDepth),
        .Width(StoreW)
    ) u_store (
        .clk_i  (clk_i),
        .we_i   (ser_write && (word_row_q == IdxW'(stream))),
        .waddr_i({word_slot_q, ser_beat_q}),
        .wdata_i(ser_word),
        .re_i   (read_issue),
        .raddr_i(read_addr),
        .rdata_o(store_rdata[stream])
    );
  end

  // --------------------------------------------------------------------------
  // Slot tracking
  // --------------------------------------------------------------------------
  logic [1:0] oused_q;
  logic [1:0] odone_q;
  logic wb_slot_q;
  logic [BatchBeatW-1:0] wb_beat_q;
  logic rd_valid_q;
  logic rd_slot_q;
  comb_meta_t rd_meta_q;
  logic rd_close_q;
  logic wb_load;
  logic wb_slot_close;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      oused_q <= '0;
      odone_q <= '0;
    end else if (clear) begin
      oused_q <= '0;
      odone_q <= '0;
    end else begin
      if (batch_start_i) begin
        oused_q[batch_slot_i] <= 1'b1;
      end
      if (ser_done && word_last_q) begin
        odone_q[word_slot_q] <= 1'b1;
      end
      if (read_issue && wb_slot_close) begin
        odone_q[wb_slot_q] <= 1'b0;
      end
      if (wb_load && rd_close_q) begin
        oused_q[rd_slot_q] <= 1'b0;
      end
    end
  end

  assign slot_used_o = oused_q;

  // --------------------------------------------------------------------------
  // Write-back
  // --------------------------------------------------------------------------
  // The store output holds until the next read, so it serves as the stage in
  // front of the request register.
  logic [SymbolW-1:0] wb_meta_group;
  logic [BeatW-1:0] wb_meta_beat;
  logic wb_meta_last;
  logic wb_group_end;
  logic wb_valid_q;
  logic wb_group_end_q;
  logic wb_last_q;
  logic [SymbolW-1:0] wb_group_q;
  wexp_t wb_exp_q[NumStreams];
  buf_req_t wb_req_q[NumStreams];
  buf_req_t wb_req_d[NumStreams];
  logic wb_take;
  logic [RowW-1:0] wb_first_row;
  logic [BankAddrW-1:0] wb_addr;
  logic [IdxW-1:0] wb_bank_base;
  logic [RowW-1:0] wb_bank_row;
  logic rexp_busy;
  logic rd_take;

  assign wb_slot_close = (wb_beat_q == BatchBeatW'(BatchBeats - 1)) ||
      !ovalid_q[wb_slot_q][wb_beat_q+1'b1];
  assign wb_take = wb_valid_q && wb_ready_i;

  assign wb_meta_group = rd_meta_q.group;
  assign wb_meta_beat = rd_meta_q.beat;
  assign wb_meta_last = rd_meta_q.last;
  assign wb_group_end = (wb_meta_beat == last_beat_i);

  // One group end is kept in flight so that its row exponents are not overrun
  assign wb_load = rd_valid_q && (!wb_valid_q || wb_ready_i) &&
      !(wb_group_end && (rexp_busy || (wb_valid_q && wb_group_end_q)));
  assign rd_take = !rd_valid_q || wb_load;
  assign read_issue = rd_take && odone_q[wb_slot_q] && ovalid_q[wb_slot_q][wb_beat_q];
  assign read_addr = {wb_slot_q, wb_beat_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_slot_q  <= 1'b0;
      rd_close_q <= 1'b0;
      wb_slot_q  <= 1'b0;
      wb_beat_q  <= '0;
    end else if (clear) begin
      rd_valid_q <= 1'b0;
      wb_slot_q  <= 1'b0;
      wb_beat_q  <= '0;
    end else begin
      if (read_issue) begin
        rd_valid_q <= 1'b1;
        rd_slot_q  <= wb_slot_q;
        rd_close_q <= wb_slot_close;
        if (wb_slot_close) begin
          wb_slot_q <= !wb_slot_q;
          wb_beat_q <= '0;
        end else begin
          wb_beat_q <= wb_beat_q + 1'b1;
        end
      end else if (wb_load) begin
        rd_valid_q <= 1'b0;
      end
    end
  end

  // Beat metadata is registered on each read to hold the address products
  // still between reads
  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      rd_meta_q <= ometa_q[wb_slot_q][wb_beat_q];
    end
  end

  // Row of the group's first symbol and its bank placement
  assign wb_first_row = RowW'(RowW'(wb_meta_group) * RowW'(ncoh_i)) << streams_log2_i;
  assign wb_bank_base = wb_first_row[IdxW-1:0];
  assign wb_bank_row = wb_first_row >> IdxW;
  assign wb_addr = BankAddrW'(wb_bank_row) * BankAddrW'(row_beats(
      lra_i
  )) + BankAddrW'(wb_meta_beat);

  `LNT_ASSERT(AddressOperandsHeld_A, !read_issue |=> $stable(rd_meta_q))

  always_comb begin
    for (int bank = 0; bank < NumStreams; bank++) begin
      logic [IdxW-1:0] stream;
      stream                        = IdxW'(bank) & last_row_i;
      wb_req_d[bank].en             = ((IdxW'(bank) & ~last_row_i) == wb_bank_base);
      wb_req_d[bank].we             = wb_req_d[bank].en;
      wb_req_d[bank].addr           = wb_addr;
      wb_req_d[bank].wdata.pad      = '0;
      wb_req_d[bank].wdata.exponent = store_rdata[stream].exponent;
      wb_req_d[bank].wdata.sample   = store_rdata[stream].sample;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q     <= 1'b0;
      wb_group_end_q <= 1'b0;
      wb_last_q      <= 1'b0;
    end else if (clear) begin
      wb_valid_q <= 1'b0;
    end else if (wb_load) begin
      wb_valid_q     <= 1'b1;
      wb_group_end_q <= wb_group_end;
      wb_last_q      <= wb_meta_last;
    end else if (wb_take) begin
      wb_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_load) begin
      wb_req_q   <= wb_req_d;
      wb_group_q <= wb_meta_group;
      for (int stream = 0; stream < NumStreams; stream++) begin
        wb_exp_q[stream] <= store_rdata[stream].exponent;
      end
    end
  end

  assign wb_valid_o = wb_valid_q;

  always_comb begin
    for (int bank = 0; bank < NumStreams; bank++) begin
      wb_req_o[bank]    = wb_req_q[bank];
      wb_req_o[bank].en = wb_valid_q && wb_req_q[bank].en;
      wb_req_o[bank].we = wb_valid_q && wb_req_q[bank].we;
    end
  end

  // --------------------------------------------------------------------------
  // Row exponents
  // --------------------------------------------------------------------------
  wexp_t row_max_q[NumStreams];
  wexp_t row_max_d[NumStreams];
  wexp_t pend_q[NumStreams];
  logic [IdxW:0] rexp_left_q;
  logic [IdxW-1:0] rexp_index_q;
  logic [SymbolW-1:0] rexp_group_q;
  logic [IdxW:0] stream_count;
  logic finishing_q;
  wexp_t exp_max_q;

  assign rexp_busy    = (rexp_left_q != '0);
  assign stream_count = (IdxW + 1)'(1) << streams_log2_i;

  always_comb begin
    for (int stream = 0; stream < NumStreams; stream++) begin
      row_max_d[stream] = (wb_exp_q[stream] > row_max_q[stream]) ? wb_exp_q[stream] :
          row_max_q[stream];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rexp_left_q  <= '0;
      rexp_index_q <= '0;
      rexp_group_q <= '0;
      finishing_q  <= 1'b0;
      exp_max_q    <= '0;
      for (int stream = 0; stream < NumStreams; stream++) begin
        row_max_q[stream] <= '0;
        pend_q[stream]    <= '0;
      end
    end else if (clear) begin
      rexp_left_q <= '0;
      finishing_q <= 1'b0;
      if (start_i) begin
        exp_max_q <= '0;
      end
      for (int stream = 0; stream < NumStreams; stream++) begin
        row_max_q[stream] <= '0;
      end
    end else begin
      if (rexp_busy) begin
        rexp_left_q  <= rexp_left_q - 1'b1;
        rexp_index_q <= rexp_index_q + 1'b1;
        if (pend_q[rexp_index_q] > exp_max_q) begin
          exp_max_q <= pend_q[rexp_index_q];
        end
      end
      if (wb_take) begin
        if (wb_group_end_q) begin
          rexp_left_q  <= stream_count;
          rexp_index_q <= '0;
          rexp_group_q <= wb_group_q;
          for (int stream = 0; stream < NumStreams; stream++) begin
            pend_q[stream]    <= row_max_d[stream];
            row_max_q[stream] <= '0;
          end
        end else begin
          row_max_q <= row_max_d;
        end
        if (wb_last_q) begin
          finishing_q <= 1'b1;
        end
      end
      if (done_o) begin
        finishing_q <= 1'b0;
      end
    end
  end

  assign rexp_wr_o.we       = rexp_busy;
  assign rexp_wr_o.row      = (RowW'(rexp_group_q) << streams_log2_i) | RowW'(rexp_index_q);
  assign rexp_wr_o.exponent = pend_q[rexp_index_q];
  assign exp_max_o          = exp_max_q;
  assign done_o             = finishing_q && !rexp_busy;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  logic [NumStreams*$bits(buf_req_t)-1:0] wb_flat;

  always_comb begin
    for (int bank = 0; bank < NumStreams; bank++) begin
      wb_flat[bank*$bits(buf_req_t)+:$bits(buf_req_t)] = wb_req_o[bank];
    end
  end

  `LNT_ASSERT(WbStable_A, wb_valid_o && !wb_ready_i && !clear |=> wb_valid_o && $stable(wb_flat))
  `LNT_ASSERT(GroupEndFree_A, wb_take && wb_group_end_q |-> !rexp_busy)
  `LNT_ASSERT(SlotInUse_A, row_valid_i |-> oused_q[row_slot_i] && !odone_q[row_slot_i])
  `LNT_ASSERT(RowSpacing_A, fmt_valid_q |-> !ser_write || ser_done)
  `LNT_ASSERT(BatchSlotFree_A, batch_start_i |-> !oused_q[batch_slot_i])
  `LNT_COVER(WbStall_C, wb_valid_o && !wb_ready_i)

endmodule
