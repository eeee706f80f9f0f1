// ============================================================================
// tb_fv_lnt_desc_q.sv : random stimulus for the lnt_desc_q formal harness
// ============================================================================

module tb_fv_lnt_desc_q
  import lnt_prach_pkg::*;
#(
    parameter int unsigned NumStreams = 16,
    parameter int unsigned Depth      = QueueDepth,
    parameter int unsigned Cycles     = 40_000
);

  localparam time ClockPeriod = 10ns;

  logic                         clk = 1'b0;
  logic                         rst_n = 1'b0;
  logic                         enable;
  logic                         push;
  occ_cfg_t                     push_cfg;
  logic                         root_we;
  logic        [           5:0] root_windex;
  logic        [     RootW-1:0] root_wvalue;
  logic                         data_adv;
  logic                         free;
  logic        [WeightSets-1:0] weight_ready;
  occ_status_e                  ingress_status;
  logic        [     Depth-1:0] aborted;
  logic                         root_re;
  logic        [ RootSlotW-1:0] root_slot;
  logic        [           5:0] root_rindex;

  always #(ClockPeriod / 2) clk = ~clk;

  fv_lnt_desc_q #(
      .NumStreams(NumStreams),
      .Depth     (Depth)
  ) u_harness (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .enable_i        (enable),
      .push_i          (push),
      .push_cfg_i      (push_cfg),
      .root_we_i       (root_we),
      .root_windex_i   (root_windex),
      .root_wvalue_i   (root_wvalue),
      .data_adv_i      (data_adv),
      .free_i          (free),
      .weight_ready_i  (weight_ready),
      .ingress_status_i(ingress_status),
      .aborted_i       (aborted),
      .root_re_i       (root_re),
      .root_slot_i     (root_slot),
      .root_rindex_i   (root_rindex)
  );

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------

  // One short-root occasion that passes every field check. A push is held
  // off while the last one is decided or a root write is in flight, and the
  // staging fields change only away from a push.
  function automatic occ_cfg_t legal_cfg();
    occ_cfg_t cfg;
    cfg = '0;
    cfg.tag = TagW'($urandom);
    cfg.lra = LRA_139;
    cfg.symbols = SymbolW'(1);
    cfg.ncoh = SymbolW'(1);
    cfg.groups = SymbolW'(1);
    cfg.roots = RootCountW'(1);
    cfg.shifts = RootCountW'(1);
    cfg.preambles = PreambleW'(1);
    return cfg;
  endfunction

  task automatic drive();
    logic busy;
    busy = push || u_harness.push_done || root_we;
    enable = ($urandom_range(49) != 0);

    push = 1'b0;
    root_we = 1'b0;
    if (!busy) begin
      case ($urandom_range(
          3
      ))
        0: begin
          root_we     = 1'b1;
          root_windex = '0;
          root_wvalue = RootW'($urandom_range(LraShort - 1, 1));
        end
        1: begin
          push = 1'b1;
        end
        2: begin
          push_cfg = ($urandom_range(7) == 0) ?
              occ_cfg_t'({$urandom, $urandom, $urandom, $urandom, $urandom}) : legal_cfg();
        end
        default: ;
      endcase
    end

    data_adv = (u_harness.data_ptr != u_harness.wr_ptr) && ($urandom_range(2) == 0);
    free = (u_harness.rd_ptr != u_harness.data_ptr) && ($urandom_range(2) == 0);
    root_re = ($urandom_range(1) == 0);
    root_slot = RootSlotW'($urandom_range(Depth));
    root_rindex = 6'($urandom_range(MaxRoots - 1));
  endtask

  initial begin
    int unsigned accepted;
    enable         = 1'b0;
    push           = 1'b0;
    push_cfg       = legal_cfg();
    root_we        = 1'b0;
    root_windex    = '0;
    root_wvalue    = '0;
    data_adv       = 1'b0;
    free           = 1'b0;
    weight_ready   = '1;
    ingress_status = ST_OK;
    aborted        = '0;
    root_re        = 1'b0;
    root_slot      = '0;
    root_rindex    = '0;
    accepted       = 0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1;
      if (u_harness.push_done && u_harness.push_reason == '0) begin
        accepted++;
      end
      drive();
    end

    if (accepted < 100) begin
      $fatal(1, "only %0d pushes accepted", accepted);
    end
    $display("PASS tb_fv_lnt_desc_q (%0d pushes accepted)", accepted);
    $finish;
  end

endmodule
