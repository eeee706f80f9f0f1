// ============================================================================
// lnt_chol.sv : Cholesky engine
// ============================================================================

`include "lnt_assert.svh"

module lnt_chol #(
    parameter int unsigned NumStreams = 16
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          start_i,
    input  lnt_prach_pkg::occ_ctx_t       ctx_i,
    input  logic                          flush_i,
    output logic                          busy_o,
    output logic                          done_o,
    input  logic                          rdd_valid_i,
    output logic                          rdd_ready_o,
    input  lnt_prach_pkg::rdd_entry_t     rdd_i,
    output logic                          factor_valid_o,
    input  logic                          factor_ready_i,
    output lnt_prach_pkg::factor_entry_t  factor_o,
    output lnt_prach_pkg::factor_status_t status_o,
    output logic                          pivot_fail_o
);

  import lnt_prach_pkg::*;

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  localparam int unsigned StreamCountW = StreamW + 1;
  localparam int unsigned Entries = NumStreams * (NumStreams + 1) / 2;
  localparam int unsigned OffEntries = (NumStreams > 1) ? NumStreams * (NumStreams - 1) / 2 : 1;
  localparam int unsigned EntryW = $clog2(Entries + 1);
  localparam int unsigned RddAddrW = $clog2(Entries);
  localparam int unsigned WAddrW = (OffEntries > 1) ? $clog2(OffEntries) : 1;
  localparam int unsigned IndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned Gathers = (NumStreams > 1) ? NumStreams - 1 : 1;

  // Working factor W is Q2.24 in 26 bits, the scaled residual h is clamped to 28 bits
  localparam int unsigned WorkW = 26;
  localparam int unsigned ScaledW = 28;
  localparam int unsigned AccW = 56;
  localparam int unsigned MacTagW = 2 + StreamW;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  localparam logic [1:0] KindPivot = 2'd0;
  localparam logic [1:0] KindGather = 2'd1;
  localparam logic [1:0] KindScale = 2'd2;

  localparam logic [15:0] IdentityRecip = 16'h8000;
  localparam logic [15:0] IdentityDiag = 16'h7fff;

  typedef enum logic [2:0] {
    StIdle,
    StReceive,
    StColumn,
    StWait,
    StScale,
    StSettle,
    StStream
  } state_e;

  typedef struct packed {
    logic               valid;
    logic [1:0]         kind;
    logic               first;
    logic               last;
    logic               zero;
    logic [StreamW-1:0] row;
    logic [StreamW-1:0] index;
  } issue_t;

  typedef struct packed {
    logic [15:0]           recip;
    logic [FactorExpW-1:0] exponent;
    logic [15:0]           diag;
  } diag_t;

  typedef struct packed {
    logic signed [WorkW-1:0] re;
    logic signed [WorkW-1:0] im;
  } work_t;

  typedef struct packed {
    logic signed [AccW-1:0] re;
    logic signed [AccW-1:0] im;
  } gather_t;

  function automatic logic [7:0] triangle_base(logic [StreamCountW-1:0] row);
    logic [8:0] product;
    product = 9'(row) * 9'(row - StreamCountW'(1));
    return 8'(product >> 1);
  endfunction

  function automatic logic signed [WorkW-1:0] round_work(logic signed [AccW-1:0] value);
    logic signed [AccW-24:0] rounded;
    rounded = (AccW - 23)'(value >>> 24) + (AccW - 23)'($unsigned(value[23]));
    if (rounded > (AccW - 23)'((1 << (WorkW - 1)) - 1)) begin
      return {1'b0, {(WorkW - 1) {1'b1}}};
    end else if (rounded < -(AccW - 23)'(1 << (WorkW - 1))) begin
      return {1'b1, {(WorkW - 1) {1'b0}}};
    end
    return rounded[WorkW-1:0];
  endfunction

  function automatic logic signed [ScaledW-1:0] scale_gather(logic signed [AccW-1:0] value,
                                                             logic [4:0] shift);
    logic signed [AccW-1:0] shifted;
    shifted = value >>> (shift - 5'd2);
    if (shifted > AccW'((1 << (ScaledW - 1)) - 1)) begin
      return {1'b0, {(ScaledW - 1) {1'b1}}};
    end else if (shifted < -AccW'(1 << (ScaledW - 1))) begin
      return {1'b1, {(ScaledW - 1) {1'b0}}};
    end
    return shifted[ScaledW-1:0];
  endfunction

  function automatic logic signed [RddW-1:0] round_factor(logic signed [WorkW-1:0] value);
    logic signed [WorkW-9:0] rounded;
    rounded = (WorkW - 8)'(value >>> 9) + (WorkW - 8)'($unsigned(value[8]));
    if (rounded > (WorkW - 8)'(32767)) begin
      return 16'sh7fff;
    end else if (rounded < -(WorkW - 8)'(32768)) begin
      return 16'sh8000;
    end
    return rounded[RddW-1:0];
  endfunction

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  state_e state_q;
  logic busy_q;
  logic done_q;
  logic pivot_fail_q;
  logic [2:0] streams_log2_q;
  logic [LoadW-1:0] retry_load_q;
  logic identity_q;
  logic unloaded_q;
  logic retry_q;
  logic fallback_q;
  logic signed [RddExpW-1:0] rdd_exp_q;

  logic [StreamCountW-1:0] streams;
  logic [StreamW-1:0] last_stream;
  logic [EntryW-1:0] total_entries;

  logic [EntryW-1:0] receive_count_q;
  logic rdd_accept;

  logic [StreamW-1:0] column_q;
  logic [7:0] column_base_q;
  logic [StreamW-1:0] row_q;
  logic [7:0] row_base_q;
  logic [StreamW-1:0] op_index_q;
  logic [RddAddrW-1:0] rdd_addr_q;
  logic last_op;
  logic column_issue;

  logic [StreamW-1:0] scale_index_q;
  logic [StreamCountW-1:0] gather_count_q;
  logic [StreamCountW-1:0] scale_count_q;
  logic [StreamCountW-1:0] column_rows;
  logic pivot_ready_q;
  logic pivot_failed_q;
  logic [4:0] shift_q;
  logic [23:0] recip_q;
  logic signed [AccW-1:0] pivot_q;

  issue_t issue_q;
  logic signed [ScaledW-1:0] scaled_re_q;
  logic signed [ScaledW-1:0] scaled_im_q;
  work_t row_cache_q[Gathers];
  gather_t gather_q[Gathers];
  diag_t diag_q[NumStreams];

  logic rdd_ram_we;
  logic [RddAddrW-1:0] rdd_ram_waddr;
  logic rdd_ram_re;
  logic [RddAddrW-1:0] rdd_ram_raddr;
  cplx16_t rdd_ram_rdata;

  logic w_ram_we;
  logic [WAddrW-1:0] w_ram_waddr;
  work_t w_ram_wdata;
  logic w_ram_re;
  logic [WAddrW-1:0] w_ram_raddr;
  work_t w_ram_rdata;

  logic mac_valid;
  logic mac_add;
  logic signed [ScaledW-1:0] mac_a_re;
  logic signed [ScaledW-1:0] mac_a_im;
  logic signed [WorkW-1:0] mac_b_re;
  logic signed [WorkW-1:0] mac_b_im;
  logic signed [RddW-1:0] mac_init_re;
  logic signed [RddW-1:0] mac_init_im;
  logic mac_busy;
  logic res_valid;
  logic [MacTagW-1:0] res_tag;
  logic [1:0] res_kind;
  logic [StreamW-1:0] res_row;
  logic signed [AccW-1:0] res_re;
  logic signed [AccW-1:0] res_im;

  logic rsqrt_start;
  logic rsqrt_busy;
  logic rsqrt_done;
  logic rsqrt_fail;
  logic [4:0] rsqrt_shift;
  logic [23:0] rsqrt_recip;
  logic [15:0] rsqrt_recip_mant;
  logic [FactorExpW-1:0] rsqrt_recip_exp;
  logic [15:0] rsqrt_diag_mant;

  logic write_valid_q;
  logic [WAddrW-1:0] write_addr_q;
  work_t write_data_q;

  logic attempt_failed;
  logic attempt_passed;
  logic column_closed;

  logic [StreamW-1:0] out_column_q;
  logic [StreamW-1:0] out_row_q;
  logic out_pending_q;
  logic out_issue;
  logic out_final;
  logic out_stage_valid_q;
  factor_entry_t out_stage_q;
  factor_entry_t out_entry;
  logic out_fifo_ready;
  logic [OutCountW-1:0] out_count;
  logic out_pop;

  // --------------------------------------------------------------------------
  // Occasion size
  // --------------------------------------------------------------------------
  // Only the stream count, retry loading and bypass are taken from the context
  logic unused_ctx;
  assign unused_ctx = ^ctx_i;

  assign streams = StreamCountW'(1) << streams_log2_q;
  assign last_stream = StreamW'(streams - StreamCountW'(1));

  always_comb begin
    unique case (streams_log2_q)
      3'd0: total_entries = EntryW'(1);
      3'd1: total_entries = EntryW'(3);
      3'd2: total_entries = EntryW'(10);
      3'd3: total_entries = EntryW'(36);
      default: total_entries = EntryW'(136);
    endcase
  end

  // --------------------------------------------------------------------------
  // Control state
  // --------------------------------------------------------------------------
  assign rdd_ready_o = (state_q == StReceive);
  assign rdd_accept = rdd_valid_i && rdd_ready_o;

  assign last_op = (column_q == '0) || (op_index_q == column_q - StreamW'(1));
  assign column_issue = (state_q == StColumn);
  assign column_rows = StreamCountW'(last_stream) - StreamCountW'(column_q);

  assign attempt_failed = (state_q == StWait) && pivot_ready_q && pivot_failed_q &&
      (gather_count_q == column_rows);
  assign column_closed = (state_q == StSettle) && (scale_count_q == column_rows) && !write_valid_q;
  assign attempt_passed = ((state_q == StWait) && pivot_ready_q && !pivot_failed_q &&
                           (column_q == last_stream)) ||
      (column_closed && (column_q == last_stream));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= StIdle;
      busy_q          <= 1'b0;
      pivot_fail_q    <= 1'b0;
      streams_log2_q  <= '0;
      retry_load_q    <= '0;
      identity_q      <= 1'b0;
      unloaded_q      <= 1'b0;
      retry_q         <= 1'b0;
      fallback_q      <= 1'b0;
      rdd_exp_q       <= '0;
      receive_count_q <= '0;
      column_q        <= '0;
      column_base_q   <= '0;
      row_q           <= '0;
      row_base_q      <= '0;
      op_index_q      <= '0;
      rdd_addr_q      <= '0;
      scale_index_q   <= '0;
    end else if (flush_i) begin
      state_q      <= StIdle;
      busy_q       <= 1'b0;
      pivot_fail_q <= 1'b0;
    end else begin
      pivot_fail_q <= 1'b0;
      if (done_q) begin
        busy_q <= 1'b0;
      end
      unique case (state_q)
        StIdle: begin
          if (start_i) begin
            busy_q          <= 1'b1;
            streams_log2_q  <= ctx_i.cfg.streams_log2;
            retry_load_q    <= ctx_i.cfg.retry_load;
            identity_q      <= ctx_i.cfg.irc_bypass;
            unloaded_q      <= (ctx_i.cfg.load == '0);
            retry_q         <= 1'b0;
            fallback_q      <= 1'b0;
            rdd_exp_q       <= '0;
            receive_count_q <= '0;
            state_q         <= StReceive;
          end
        end

        StReceive: begin
          if (rdd_accept) begin
            rdd_exp_q       <= rdd_i.exponent;
            receive_count_q <= receive_count_q + EntryW'(1);
            if (receive_count_q == total_entries - EntryW'(1)) begin
              state_q       <= identity_q ? StStream : StColumn;
              column_q      <= '0;
              column_base_q <= '0;
              row_q         <= '0;
              row_base_q    <= '0;
              op_index_q    <= '0;
              rdd_addr_q    <= '0;
            end
          end
        end

        StColumn: begin
          if (last_op) begin
            op_index_q <= '0;
            rdd_addr_q <= rdd_addr_q + RddAddrW'(1);
            if (row_q == last_stream) begin
              state_q <= StWait;
            end else begin
              row_q      <= row_q + StreamW'(1);
              row_base_q <= row_base_q + 8'(row_q);
            end
          end else begin
            op_index_q <= op_index_q + StreamW'(1);
          end
        end

        StWait: begin
          if (attempt_failed) begin
            pivot_fail_q <= 1'b1;
            if (retry_q) begin
              fallback_q <= 1'b1;
              identity_q <= 1'b1;
              state_q    <= StStream;
            end else begin
              retry_q       <= 1'b1;
              state_q       <= StColumn;
              column_q      <= '0;
              column_base_q <= '0;
              row_q         <= '0;
              row_base_q    <= '0;
              op_index_q    <= '0;
              rdd_addr_q    <= '0;
            end
          end else if (attempt_passed) begin
            state_q <= StStream;
          end else if (pivot_ready_q && !pivot_failed_q && (gather_count_q == column_rows)) begin
            state_q       <= StScale;
            scale_index_q <= '0;
          end
        end

        StScale: begin
          scale_index_q <= scale_index_q + StreamW'(1);
          if (StreamCountW'(scale_index_q) == column_rows - StreamCountW'(1)) begin
            state_q <= StSettle;
          end
        end

        StSettle: begin
          if (attempt_passed) begin
            state_q <= StStream;
          end else if (column_closed) begin
            state_q       <= StColumn;
            column_q      <= column_q + StreamW'(1);
            column_base_q <= column_base_q + 8'(column_q);
            row_q         <= column_q + StreamW'(1);
            row_base_q    <= column_base_q + 8'(column_q);
            op_index_q    <= '0;
          end
        end

        StStream: begin
          if (done_q) begin
            state_q <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Column bookkeeping
  // --------------------------------------------------------------------------
  assign res_kind = res_tag[MacTagW-1-:2];
  assign res_row = res_tag[StreamW-1:0];

  assign rsqrt_start = res_valid && (res_kind == KindPivot);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_count_q <= '0;
      scale_count_q  <= '0;
      pivot_ready_q  <= 1'b0;
      pivot_failed_q <= 1'b0;
      shift_q        <= '0;
      recip_q        <= '0;
      pivot_q        <= '0;
    end else if (flush_i || (state_q == StIdle) || (state_q == StReceive) || attempt_failed ||
                 column_closed) begin
      gather_count_q <= '0;
      scale_count_q  <= '0;
      pivot_ready_q  <= 1'b0;
      pivot_failed_q <= 1'b0;
    end else begin
      if (rsqrt_start) begin
        pivot_q <= res_re;
      end
      if (res_valid && (res_kind == KindGather)) begin
        gather_count_q <= gather_count_q + StreamCountW'(1);
      end
      if (res_valid && (res_kind == KindScale)) begin
        scale_count_q <= scale_count_q + StreamCountW'(1);
      end
      if (rsqrt_done) begin
        pivot_ready_q  <= 1'b1;
        pivot_failed_q <= rsqrt_fail;
        shift_q        <= rsqrt_shift;
        recip_q        <= rsqrt_recip;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStreams; s++) begin
        diag_q[s] <= '0;
      end
    end else if (rsqrt_done && !rsqrt_fail) begin
      diag_q[IndexW'(column_q)] <= '{
          recip: rsqrt_recip_mant,
          exponent: rsqrt_recip_exp,
          diag: rsqrt_diag_mant
      };
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Gathers; s++) begin
        gather_q[s] <= '0;
      end
    end else if (res_valid && (res_kind == KindGather)) begin
      gather_q[IndexW'(res_row-column_q-StreamW'(1))] <= '{re: res_re, im: res_im};
    end
  end

  // --------------------------------------------------------------------------
  // Storage
  // --------------------------------------------------------------------------
  assign rdd_ram_we    = rdd_accept;
  assign rdd_ram_waddr = RddAddrW'(receive_count_q);
  assign rdd_ram_re    = column_issue && (op_index_q == '0);
  assign rdd_ram_raddr = rdd_addr_q;

  lnt_ram_1r1w #(
      .Depth(Entries),
      .Width($bits(cplx16_t))
  ) u_rdd_ram (
      .clk_i  (clk_i),
      .we_i   (rdd_ram_we),
      .waddr_i(rdd_ram_waddr),
      .wdata_i(rdd_i.value),
      .re_i   (rdd_ram_re),
      .raddr_i(rdd_ram_raddr),
      .rdata_o(rdd_ram_rdata)
  );

  always_comb begin
    w_ram_re    = 1'b0;
    w_ram_raddr = '0;
    if (column_issue && (column_q != '0)) begin
      w_ram_re    = 1'b1;
      w_ram_raddr = WAddrW'(row_base_q + 8'(op_index_q));
    end else if (out_issue && (out_row_q != out_column_q) && !identity_q) begin
      w_ram_re    = 1'b1;
      w_ram_raddr = WAddrW'(triangle_base(StreamCountW'(out_row_q)) + 8'(out_column_q));
    end
  end

  assign w_ram_we    = write_valid_q;
  assign w_ram_waddr = write_addr_q;
  assign w_ram_wdata = write_data_q;

  lnt_ram_1r1w #(
      .Depth(OffEntries),
      .Width($bits(work_t))
  ) u_work_ram (
      .clk_i  (clk_i),
      .we_i   (w_ram_we),
      .waddr_i(w_ram_waddr),
      .wdata_i(w_ram_wdata),
      .re_i   (w_ram_re),
      .raddr_i(w_ram_raddr),
      .rdata_o(w_ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Operand issue
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q     <= '0;
      scaled_re_q <= '0;
      scaled_im_q <= '0;
    end else if (flush_i) begin
      issue_q     <= '0;
      scaled_re_q <= '0;
      scaled_im_q <= '0;
    end else if (column_issue) begin
      issue_q <= '{
          valid: 1'b1,
          kind: (row_q == column_q) ? KindPivot : KindGather,
          first: (op_index_q == '0),
          last: last_op,
          zero: (column_q == '0),
          row: row_q,
          index: op_index_q
      };
      scaled_re_q <= '0;
      scaled_im_q <= '0;
    end else if (state_q == StScale) begin
      issue_q <= '{
          valid: 1'b1,
          kind: KindScale,
          first: 1'b1,
          last: 1'b1,
          zero: 1'b0,
          row: column_q + scale_index_q + StreamW'(1),
          index: '0
      };
      scaled_re_q <= scale_gather(gather_q[IndexW'(scale_index_q)].re, shift_q);
      scaled_im_q <= scale_gather(gather_q[IndexW'(scale_index_q)].im, shift_q);
    end else begin
      issue_q     <= '0;
      scaled_re_q <= '0;
      scaled_im_q <= '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < Gathers; s++) begin
        row_cache_q[s] <= '0;
      end
    end else if (issue_q.valid && (issue_q.kind == KindPivot) && !issue_q.zero) begin
      row_cache_q[IndexW'(issue_q.index)] <= w_ram_rdata;
    end
  end

  always_comb begin
    mac_valid   = issue_q.valid;
    mac_add     = 1'b0;
    mac_a_re    = '0;
    mac_a_im    = '0;
    mac_b_re    = '0;
    mac_b_im    = '0;
    mac_init_re = '0;
    mac_init_im = '0;
    if (issue_q.valid && issue_q.first && (issue_q.kind != KindScale)) begin
      mac_init_re = rdd_ram_rdata.re;
      mac_init_im = rdd_ram_rdata.im;
      if ((issue_q.kind == KindPivot) && retry_q) begin
        mac_init_re = rdd_ram_rdata.re + RddW'(retry_load_q);
      end
    end
    if (issue_q.valid && !issue_q.zero) begin
      unique case (issue_q.kind)
        KindPivot: begin
          mac_a_re = ScaledW'(w_ram_rdata.re);
          mac_a_im = ScaledW'(w_ram_rdata.im);
          mac_b_re = w_ram_rdata.re;
          mac_b_im = w_ram_rdata.im;
        end
        KindGather: begin
          mac_a_re = ScaledW'(w_ram_rdata.re);
          mac_a_im = ScaledW'(w_ram_rdata.im);
          mac_b_re = row_cache_q[IndexW'(issue_q.index)].re;
          mac_b_im = row_cache_q[IndexW'(issue_q.index)].im;
        end
        default: begin
          mac_add  = 1'b1;
          mac_a_re = scaled_re_q;
          mac_a_im = scaled_im_q;
          mac_b_re = WorkW'(recip_q);
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Complex MAC and reciprocal square root
  // --------------------------------------------------------------------------
  lnt_chol_mac #(
      .AW  (ScaledW),
      .BW  (WorkW),
      .AccW(AccW),
      .TagW(MacTagW)
  ) u_mac (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .op_valid_i  (mac_valid),
      .op_first_i  (issue_q.first),
      .op_last_i   (issue_q.last),
      .op_add_i    (mac_add),
      .op_tag_i    ({issue_q.kind, issue_q.row}),
      .op_a_re_i   (mac_a_re),
      .op_a_im_i   (mac_a_im),
      .op_b_re_i   (mac_b_re),
      .op_b_im_i   (mac_b_im),
      .op_init_re_i(mac_init_re),
      .op_init_im_i(mac_init_im),
      .busy_o      (mac_busy),
      .res_valid_o (res_valid),
      .res_tag_o   (res_tag),
      .res_re_o    (res_re),
      .res_im_o    (res_im)
  );

  lnt_chol_rsqrt #(
      .PivotW(AccW)
  ) u_rsqrt (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .start_i     (rsqrt_start),
      .pivot_i     (res_re),
      .busy_o      (rsqrt_busy),
      .done_o      (rsqrt_done),
      .fail_o      (rsqrt_fail),
      .shift_o     (rsqrt_shift),
      .recip_o     (rsqrt_recip),
      .recip_mant_o(rsqrt_recip_mant),
      .recip_exp_o (rsqrt_recip_exp),
      .diag_mant_o (rsqrt_diag_mant)
  );

  // --------------------------------------------------------------------------
  // Working factor write-back
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_addr_q  <= '0;
      write_data_q  <= '0;
    end else if (flush_i) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= res_valid && (res_kind == KindScale);
      if (res_valid && (res_kind == KindScale)) begin
        write_addr_q <= WAddrW'(triangle_base(StreamCountW'(res_row)) + 8'(column_q));
        write_data_q <= '{re: round_work(res_re), im: round_work(res_im)};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Factor stream
  // --------------------------------------------------------------------------
  assign out_issue = (state_q == StStream) && out_pending_q &&
      ((OutCountW + 1)'(out_count) + (OutCountW + 1)'(out_stage_valid_q) < (OutCountW + 1)'(OutDepth));
  assign out_final = (out_column_q == last_stream) && (out_row_q == last_stream);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_column_q      <= '0;
      out_row_q         <= '0;
      out_pending_q     <= 1'b0;
      out_stage_valid_q <= 1'b0;
      out_stage_q       <= '0;
    end else if (flush_i) begin
      out_pending_q     <= 1'b0;
      out_stage_valid_q <= 1'b0;
    end else begin
      if (state_q != StStream) begin
        out_column_q  <= '0;
        out_row_q     <= '0;
        out_pending_q <= 1'b1;
      end else if (out_issue) begin
        if (out_final) begin
          out_pending_q <= 1'b0;
        end else if (out_row_q == last_stream) begin
          out_column_q <= out_column_q + StreamW'(1);
          out_row_q    <= out_column_q + StreamW'(1);
        end else begin
          out_row_q <= out_row_q + StreamW'(1);
        end
      end
      out_stage_valid_q <= out_issue;
      if (out_issue) begin
        out_stage_q <= '{
            diag: (out_row_q == out_column_q),
            row: out_row_q,
            col: out_column_q,
            last: out_final,
            exponent: '0,
            value: '0
        };
      end
    end
  end

  always_comb begin
    out_entry = out_stage_q;
    if (out_stage_q.diag) begin
      if (identity_q) begin
        out_entry.value.re = IdentityRecip;
        out_entry.value.im = IdentityDiag;
      end else begin
        out_entry.exponent = diag_q[IndexW'(out_stage_q.col)].exponent;
        out_entry.value.re = diag_q[IndexW'(out_stage_q.col)].recip;
        out_entry.value.im = diag_q[IndexW'(out_stage_q.col)].diag;
      end
    end else if (!identity_q) begin
      out_entry.value.re = round_factor(w_ram_rdata.re);
      out_entry.value.im = round_factor(w_ram_rdata.im);
    end
  end

  lnt_fifo #(
      .Width($bits(factor_entry_t)),
      .Depth(OutDepth)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .in_valid_i (out_stage_valid_q),
      .in_ready_o (out_fifo_ready),
      .in_data_i  (out_entry),
      .out_valid_o(factor_valid_o),
      .out_ready_i(factor_ready_i),
      .out_data_o (factor_o),
      .count_o    (out_count)
  );

  assign out_pop = factor_valid_o && factor_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
    end else begin
      done_q <= out_pop && factor_o.last && !flush_i;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign busy_o = busy_q;
  assign done_o = done_q;
  assign pivot_fail_o = pivot_fail_q;
  assign status_o = '{retry: retry_q, fallback: fallback_q, rdd_exp: rdd_exp_q};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(StartWhenIdle, start_i |-> !busy_q)
  `LNT_ASSERT(FactorStable,
              factor_valid_o && !factor_ready_i && !flush_i |=> factor_valid_o && $stable(factor_o))
  `LNT_ASSERT(RddLowerTriangle, rdd_accept |-> rdd_i.col <= rdd_i.row)
  `LNT_ASSERT(RddLastAtEnd,
              rdd_accept |-> rdd_i.last == (receive_count_q == total_entries - EntryW'(1)))
  `LNT_ASSERT(PivotPositive, rsqrt_done && !rsqrt_fail |-> pivot_q > 0)
  `LNT_ASSERT(FifoNoOverflow, out_stage_valid_q |-> out_fifo_ready)
  `LNT_ASSERT(ReadWriteApart, !(w_ram_we && w_ram_re && (w_ram_waddr == w_ram_raddr)))
  `LNT_ASSERT(OneResultSource, !(rsqrt_start && rsqrt_busy))
  `LNT_ASSERT(MacIdleOnStream, (state_q == StStream) |-> !mac_busy)
  `LNT_ASSERT(StatusStable, factor_valid_o && !done_q && !flush_i |=> $stable(status_o) || !busy_q)
  `LNT_COVER(RetryTaken_C, attempt_failed && !retry_q)
  `LNT_COVER(Fallback_C, attempt_failed && retry_q)

  // Without loading, a first-attempt pivot below the limit comes from a
  // singular covariance
  `LNT_COVER(SingularCovariance_C, rsqrt_done && rsqrt_fail && !retry_q && unloaded_q)

endmodule
