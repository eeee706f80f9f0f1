// ============================================================================
// tb_fv_lnt_occ_buf.sv : random stimulus for the lnt_occ_buf formal harness
// ============================================================================

module tb_fv_lnt_occ_buf
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams = 2,
    parameter int unsigned Cycles     = 20_000
);

  localparam time ClockPeriod = 10ns;

  logic           clk = 1'b0;
  logic           rst_n = 1'b0;
  buf_req_t       in_req            [NumStreams];
  logic           in_half;
  buf_req_t       proc_req          [         2] [NumStreams];
  rexp_wr_t       rexp_wr;
  logic           claim;
  logic           claim_half;
  entry_t         claim_index;
  logic           in_handover;
  logic           in_release;
  logic           in_half_sel;
  entry_t         in_index;
  logic     [1:0] proc_release;
  entry_t         proc_release_index[         2];

  always #(ClockPeriod / 2) clk = ~clk;

  fv_lnt_occ_buf #(
      .NumStreams(NumStreams)
  ) u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .in_req_i      (in_req),
      .in_half_i     (in_half),
      .proc_req_i    (proc_req),
      .rexp_wr_i     (rexp_wr),
      .rexp_wr_half_i(1'b0),
      .claim_i       (claim),
      .claim_half_i  (claim_half),

      .claim_index_i(claim_index),
      .in_handover_i(in_handover),
      .in_release_i (in_release),
      .in_half_sel_i(in_half_sel),

      .in_index_i    (in_index),
      .proc_release_i(proc_release),

      .proc_release_index_i(proc_release_index)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  // Inputs change just after the clock edge, from the owner records of that
  // cycle, so that the port contracts hold. Processing releases sometimes
  // name a stale entry, which the buffer must ignore.
  task automatic drive();
    logic [1:0] owner        [2];
    logic       ingress_half;
    logic       half;
    owner[0] = u_harness.owner[0];
    owner[1] = u_harness.owner[1];

    in_half  = 1'($urandom);
    for (int b = 0; b < NumStreams; b++) begin
      in_req[b] = buf_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
      in_req[b].en = (owner[in_half] == 2'd1) && ($urandom_range(1) == 0);
      in_req[b].we = in_req[b].en;
      in_req[b].addr = BankAddrW'($urandom_range(BankDepth - 1));
    end
    ingress_half = in_half;

    for (int h = 0; h < 2; h++) begin
      for (int b = 0; b < NumStreams; b++) begin
        proc_req[h][b] = buf_req_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
        proc_req[h][b].en = ($urandom_range(1) == 0) && !(in_req[b].en && ingress_half == 1'(h));
        proc_req[h][b].addr = BankAddrW'($urandom_range(BankDepth - 1));
        if (owner[h] != 2'd2) begin
          proc_req[h][b].we = 1'b0;
        end
      end
    end
    rexp_wr     = '0;

    half        = 1'($urandom);
    claim       = (owner[half] == 2'd0) && ($urandom_range(3) == 0);
    claim_half  = half;
    claim_index = entry_t'($urandom_range(3));

    in_half_sel = 1'($urandom);

    in_index    = u_harness.owner_index[in_half_sel];
    in_handover = (owner[in_half_sel] == 2'd1) && ($urandom_range(3) == 0);
    in_release  = (owner[in_half_sel] == 2'd1) && !in_handover && ($urandom_range(7) == 0);

    for (int h = 0; h < 2; h++) begin
      proc_release[h] = ($urandom_range(3) == 0);
      proc_release_index[h] = ($urandom_range(3) == 0) ? entry_t'($urandom_range(3)) :
          u_harness.owner_index[h];
    end
  endtask

  initial begin
    int unsigned releases;
    in_half      = 1'b0;
    rexp_wr      = '0;
    claim        = 1'b0;
    claim_half   = 1'b0;

    claim_index  = '0;
    in_handover  = 1'b0;
    in_release   = 1'b0;
    in_half_sel  = 1'b0;

    in_index     = '0;
    proc_release = '0;
    releases     = 0;
    for (int h = 0; h < 2; h++) begin

      proc_release_index[h] = '0;
      for (int b = 0; b < NumStreams; b++) begin
        in_req[b]      = '0;
        proc_req[h][b] = '0;
      end
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1;
      for (int h = 0; h < 2; h++) begin
        if (u_harness.owner_q[h] == 2'd2 && u_harness.owner[h] == 2'd0) begin
          releases++;
        end
      end
      drive();
    end

    if (releases == 0) begin
      $fatal(1, "no half was released by processing");
    end
    $display("PASS tb_fv_lnt_occ_buf (%0d releases)", releases);
    $finish;
  end

endmodule
