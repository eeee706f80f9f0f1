# ============================================================================
# rpt_order+rpt_commit+rpt_ring.sby : report order, producer index and ring room, depth 16
# ============================================================================

[options]
mode bmc
depth 16
timeout 2700

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS lnt_prach_pkg.sv lnt_fifo.sv fv_ram_free.sv lnt_rpt_wdata.sv lnt_rpt_store.sv lnt_rpt.sv fv_lnt_wr_mem.sv fv_lnt_rpt.sv --top fv_lnt_rpt -G Checks=23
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
