# ============================================================================
# rpt_progress.sby : commit bound for short reports, bounded at depth 48
# ============================================================================

[options]
mode bmc
depth 48
timeout 2700

[engines]
smtbmc yices

[script]
read_slang -DSYNTHESIS lnt_prach_pkg.sv lnt_fifo.sv fv_ram_free.sv lnt_rpt_wdata.sv lnt_rpt_store.sv lnt_rpt.sv fv_lnt_wr_mem.sv fv_lnt_rpt.sv --top fv_lnt_rpt -G Checks=8 -G Responsive=1 -G ReportLimit=4 -G Bound=40
prep -top fv_lnt_rpt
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
dv/formal/fv_lnt_rpt.sv
