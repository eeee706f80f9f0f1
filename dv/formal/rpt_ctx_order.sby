# ============================================================================
# rpt_ctx_order.sby : two-context commit order, bounded at depth 20
# ============================================================================

[options]
mode bmc
depth 20
timeout 2700

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS lnt_prach_pkg.sv lnt_fifo.sv fv_ram_free.sv lnt_rpt_wdata.sv lnt_rpt_store.sv lnt_rpt.sv fv_lnt_wr_mem.sv fv_lnt_rpt_ctx.sv --top fv_lnt_rpt_ctx -G Checks=1 -G EntryLimit=3 -G ReportLimit=2 -G FixedSize=66 -G FixedBase0=0 -G FixedBase1=3584
prep -top fv_lnt_rpt_ctx
setundef -undriven -anyseq

[files]
rtl/lnt_assert.svh
rtl/lnt_prach_pkg.sv
rtl/lnt_fifo.sv
rtl/lnt_rpt_wdata.sv
rtl/lnt_rpt_store.sv
rtl/lnt_rpt.sv
dv/formal/fv_ram_free.sv
dv/formal/fv_lnt_wr_mem.sv
dv/formal/fv_lnt_rpt_ctx.sv
