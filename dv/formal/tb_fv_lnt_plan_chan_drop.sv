// ============================================================================
// tb_fv_lnt_plan_chan_drop.sv : plan channel stimulus for the dropped items check
// ============================================================================

module tb_fv_lnt_plan_chan_drop;

  tb_fv_lnt_plan_chan #(
      .Checks        (4),
      .SmallEntryBits(2),
      .Name          ("tb_fv_lnt_plan_chan_drop")
  ) u_tb ();

endmodule
