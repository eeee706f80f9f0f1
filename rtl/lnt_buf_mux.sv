// ============================================================================
// lnt_buf_mux.sv : occasion buffer half switch
// ============================================================================

`include "lnt_assert.svh"

module lnt_buf_mux
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams = 16
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    // sequencer selects
    input  logic      cov_sel_i,
    input  logic      cov_half_i,
    input  logic      comb_sel_i,
    input  logic      comb_half_i,
    input  logic      corr_sel_i,
    input  logic      corr_half_i,
    // reading units
    input  buf_req_t  cov_req_i   [NumStreams],
    output buf_word_t cov_rdata_o [NumStreams],
    input  buf_req_t  comb_req_i  [NumStreams],
    output buf_word_t comb_rdata_o[NumStreams],
    input  buf_req_t  corr_req_i  [NumStreams],
    output buf_word_t corr_rdata_o[NumStreams],
    // buffer halves
    output buf_req_t  half_req_o  [         2][NumStreams],
    input  buf_word_t half_rdata_i[         2][NumStreams]
);

  // --------------------------------------------------------------------------
  // Requests
  // --------------------------------------------------------------------------

  // The selects are flops of the sequencer, so the switch adds no path
  // through it
  for (genvar h = 0; h < 2; h++) begin : gen_half
    for (genvar b = 0; b < NumStreams; b++) begin : gen_bank
      always_comb begin
        if (cov_sel_i && (cov_half_i == 1'(h))) begin
          half_req_o[h][b] = cov_req_i[b];
        end else if (comb_sel_i && (comb_half_i == 1'(h))) begin
          half_req_o[h][b] = comb_req_i[b];
        end else if (corr_sel_i && (corr_half_i == 1'(h))) begin
          half_req_o[h][b] = corr_req_i[b];
        end else begin
          half_req_o[h][b] = '0;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read data
  // --------------------------------------------------------------------------

  for (genvar b = 0; b < NumStreams; b++) begin : gen_rdata
    assign cov_rdata_o[b]  = half_rdata_i[cov_half_i][b];
    assign comb_rdata_o[b] = half_rdata_i[comb_half_i][b];
    assign corr_rdata_o[b] = half_rdata_i[corr_half_i][b];
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------

  `LNT_ASSERT_KNOWN(SelectKnown_A, {cov_sel_i, comb_sel_i, corr_sel_i})

  // Only one unit may read a half at a time, because the priority order above
  // would drop the reads of the lower one without notice
`ifndef SYNTHESIS
  for (genvar h = 0; h < 2; h++) begin : gen_check
    logic [2:0] readers;

    assign readers = {
      cov_sel_i && (cov_half_i == 1'(h)),
      comb_sel_i && (comb_half_i == 1'(h)),
      corr_sel_i && (corr_half_i == 1'(h))
    };

    `LNT_ASSERT(OneReader_A, $onehot0(readers))
  end
`endif

  `LNT_COVER(BothHalvesRead_C, (cov_sel_i || corr_sel_i) && comb_sel_i)

endmodule
