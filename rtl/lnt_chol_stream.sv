// ============================================================================
// lnt_chol_stream.sv : Cholesky factor stream
// ============================================================================

`include "lnt_assert.svh"

module lnt_chol_stream
  import lnt_prach_pkg::*;
#(
    parameter  int unsigned NumStreams = 16,
    localparam int unsigned WorkW      = 26
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    input  logic                           flush_i,
    input  logic                           stream_i,
    input  logic                           identity_i,
    input  logic          [   StreamW-1:0] last_stream_i,
    input  logic                           diag_valid_i,
    input  logic          [   StreamW-1:0] diag_column_i,
    input  logic          [          15:0] diag_recip_i,
    input  logic          [FactorExpW-1:0] diag_exp_i,
    input  logic          [          15:0] diag_mant_i,
    output logic                           read_o,
    output logic          [   StreamW-1:0] read_row_o,
    output logic          [   StreamW-1:0] read_column_o,
    input  logic signed   [     WorkW-1:0] work_re_i,
    input  logic signed   [     WorkW-1:0] work_im_i,
    output logic                           factor_valid_o,
    input  logic                           factor_ready_i,
    output factor_entry_t                  factor_o,
    output logic                           done_o
);

  // --------------------------------------------------------------------------
  // Parameters
  // --------------------------------------------------------------------------
  localparam int unsigned IndexW = (NumStreams > 1) ? $clog2(NumStreams) : 1;
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);

  localparam logic [15:0] IdentityRecip = 16'h8000;
  localparam logic [15:0] IdentityDiag = 16'h7fff;

  typedef struct packed {
    logic [15:0]           recip;
    logic [FactorExpW-1:0] exponent;
    logic [15:0]           diag;
  } diag_t;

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
  diag_t diag_q[NumStreams];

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
  logic done_q;
  logic unused_column;

  // --------------------------------------------------------------------------
  // Diagonal table
  // --------------------------------------------------------------------------
  // The small build indexes the table with the low column bits only
  assign unused_column = ^diag_column_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumStreams; s++) begin
        diag_q[s] <= '0;
      end
    end else if (diag_valid_i) begin
      diag_q[IndexW'(diag_column_i)] <= '{
          recip: diag_recip_i,
          exponent: diag_exp_i,
          diag: diag_mant_i
      };
    end
  end

  // --------------------------------------------------------------------------
  // Entry order
  // --------------------------------------------------------------------------
  assign out_issue = stream_i && out_pending_q &&
      ((OutCountW + 1)'(out_count) + (OutCountW + 1)'(out_stage_valid_q) < (OutCountW + 1)'(OutDepth));
  assign out_final = (out_column_q == last_stream_i) && (out_row_q == last_stream_i);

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
      if (!stream_i) begin
        out_column_q  <= '0;
        out_row_q     <= '0;
        out_pending_q <= 1'b1;
      end else if (out_issue) begin
        if (out_final) begin
          out_pending_q <= 1'b0;
        end else if (out_row_q == last_stream_i) begin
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

  assign read_o = out_issue && (out_row_q != out_column_q) && !identity_i;
  assign read_row_o = out_row_q;
  assign read_column_o = out_column_q;

  // --------------------------------------------------------------------------
  // Entry values
  // --------------------------------------------------------------------------
  always_comb begin
    out_entry = out_stage_q;
    if (out_stage_q.diag) begin
      if (identity_i) begin
        out_entry.value.re = IdentityRecip;
        out_entry.value.im = IdentityDiag;
      end else begin
        out_entry.exponent = diag_q[IndexW'(out_stage_q.col)].exponent;
        out_entry.value.re = diag_q[IndexW'(out_stage_q.col)].recip;
        out_entry.value.im = diag_q[IndexW'(out_stage_q.col)].diag;
      end
    end else if (!identity_i) begin
      out_entry.value.re = round_factor(work_re_i);
      out_entry.value.im = round_factor(work_im_i);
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

  assign done_o = done_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `LNT_ASSERT(FactorStable,
              factor_valid_o && !factor_ready_i && !flush_i |=> factor_valid_o && $stable(factor_o))
  `LNT_ASSERT(FifoNoOverflow, out_stage_valid_q |-> out_fifo_ready)

endmodule
