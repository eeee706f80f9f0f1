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

  // Working factor W is Q2.24 in 26 bits
  localparam int unsigned WorkW = 26;
  localparam int unsigned AccW = 56;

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
    logic signed [WorkW-1:0] re;
    logic signed [WorkW-1:0] im;
  } work_t;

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

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  state_e state_q;
  logic busy_q;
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
  logic [StreamCountW-1:0] gather_count;
  logic [StreamCountW-1:0] scale_count;
  logic [StreamCountW-1:0] column_rows;
  logic pivot_ready;
  logic pivot_failed;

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

  logic mac_busy;
  logic scale_valid;
  logic [StreamW-1:0] scale_row;
  logic signed [AccW-1:0] scale_re;
  logic signed [AccW-1:0] scale_im;
  logic root_valid;
  logic root_fail;
  logic [15:0] root_recip;
  logic [FactorExpW-1:0] root_exp;
  logic [15:0] root_diag;

  logic write_valid_q;
  logic [WAddrW-1:0] write_addr_q;
  work_t write_data_q;

  logic attempt_failed;
  logic attempt_passed;
  logic column_closed;
  logic column_clear;

  logic stream_read;
  logic [StreamW-1:0] stream_read_row;
  logic [StreamW-1:0] stream_read_column;
  logic stream_done;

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

  assign attempt_failed = (state_q == StWait) && pivot_ready && pivot_failed &&
      (gather_count == column_rows);
  assign column_closed = (state_q == StSettle) && (scale_count == column_rows) && !write_valid_q;
  assign attempt_passed = ((state_q == StWait) && pivot_ready && !pivot_failed &&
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
      if (stream_done) begin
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
          end else if (pivot_ready && !pivot_failed && (gather_count == column_rows)) begin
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
          if (stream_done) begin
            state_q <= StIdle;
          end
        end

        default: state_q <= StIdle;
      endcase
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
    end else if (stream_read) begin
      w_ram_re = 1'b1;
      w_ram_raddr = WAddrW'(triangle_base(StreamCountW'(stream_read_row)) + 8'(stream_read_column));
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
  // Column datapath
  // --------------------------------------------------------------------------
  assign column_clear = flush_i || (state_q == StIdle) || (state_q == StReceive) ||
      attempt_failed || column_closed;

  lnt_chol_column #(
      .NumStreams(NumStreams)
  ) u_column (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .clear_i       (column_clear),
      .column_i      (column_q),
      .issue_i       (column_issue),
      .row_i         (row_q),
      .index_i       (op_index_q),
      .last_i        (last_op),
      .scale_i       (state_q == StScale),
      .scale_index_i (scale_index_q),
      .retry_i       (retry_q),
      .retry_load_i  (retry_load_q),
      .rdd_i         (rdd_ram_rdata),
      .work_re_i     (w_ram_rdata.re),
      .work_im_i     (w_ram_rdata.im),
      .mac_busy_o    (mac_busy),
      .scale_valid_o (scale_valid),
      .scale_row_o   (scale_row),
      .scale_re_o    (scale_re),
      .scale_im_o    (scale_im),
      .pivot_ready_o (pivot_ready),
      .pivot_failed_o(pivot_failed),
      .gather_count_o(gather_count),
      .scale_count_o (scale_count),
      .root_valid_o  (root_valid),
      .root_fail_o   (root_fail),
      .root_recip_o  (root_recip),
      .root_exp_o    (root_exp),
      .root_diag_o   (root_diag)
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
      write_valid_q <= scale_valid;
      if (scale_valid) begin
        write_addr_q <= WAddrW'(triangle_base(StreamCountW'(scale_row)) + 8'(column_q));
        write_data_q <= '{re: round_work(scale_re), im: round_work(scale_im)};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Factor stream
  // --------------------------------------------------------------------------
  lnt_chol_stream #(
      .NumStreams(NumStreams)
  ) u_stream (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .stream_i      (state_q == StStream),
      .identity_i    (identity_q),
      .last_stream_i (last_stream),
      .diag_valid_i  (root_valid && !root_fail),
      .diag_column_i (column_q),
      .diag_recip_i  (root_recip),
      .diag_exp_i    (root_exp),
      .diag_mant_i   (root_diag),
      .read_o        (stream_read),
      .read_row_o    (stream_read_row),
      .read_column_o (stream_read_column),
      .work_re_i     (w_ram_rdata.re),
      .work_im_i     (w_ram_rdata.im),
      .factor_valid_o(factor_valid_o),
      .factor_ready_i(factor_ready_i),
      .factor_o      (factor_o),
      .done_o        (stream_done)
  );

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  assign busy_o = busy_q;
  assign done_o = stream_done;
  assign pivot_fail_o = pivot_fail_q;
  assign status_o = '{retry: retry_q, fallback: fallback_q, rdd_exp: rdd_exp_q};

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(StartWhenIdle, start_i |-> !busy_q)
  `LNT_ASSERT(RddLowerTriangle, rdd_accept |-> rdd_i.col <= rdd_i.row)
  `LNT_ASSERT(RddLastAtEnd,
              rdd_accept |-> rdd_i.last == (receive_count_q == total_entries - EntryW'(1)))
  `LNT_ASSERT(ReadWriteApart, !(w_ram_we && w_ram_re && (w_ram_waddr == w_ram_raddr)))
  `LNT_ASSERT(MacIdleOnStream, (state_q == StStream) |-> !mac_busy)
  `LNT_ASSERT(StatusStable, factor_valid_o && !stream_done && !flush_i |=> $stable(status_o)
                            || !busy_q)
  `LNT_COVER(RetryTaken_C, attempt_failed && !retry_q)
  `LNT_COVER(Fallback_C, attempt_failed && retry_q)

  // Without loading, a first-attempt pivot below the limit comes from a
  // singular covariance
  `LNT_COVER(SingularCovariance_C, root_valid && root_fail && !retry_q && unloaded_q)

endmodule
