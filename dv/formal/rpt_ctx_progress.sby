# ============================================================================
# rpt_ctx_progress.sby : context 0 commit bound, bounded at depth 44
# ============================================================================

[options]
mode bmc
depth 44
timeout 2700

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS lnt_prach_pkg.sv lnt_fifo.sv fv_ram_free.sv lnt_rpt_wdata.sv lnt_rpt_store.sv lnt_rpt.sv fv_lnt_wr_mem.sv fv_lnt_rpt_ctx.sv --top fv_lnt_rpt_ctx -G Checks=2 -G IdleStart=1 -G Bound=40 -G EntryLimit=3 -G ReportLimit=2 -G Latency=1 -G FixedSize=66 -G FixedBase0=0 -G FixedBase1=3584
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
