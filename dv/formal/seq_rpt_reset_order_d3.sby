# ============================================================================
# seq_rpt_reset_order_d3.sby : with resets and drops, report order, lnt_seq to lnt_rpt, queue 3, depth 29
# ============================================================================

[options]
mode bmc
depth 29
timeout 10800

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFV_RAM_TRACKED lnt_prach_pkg.sv lnt_fifo.sv lnt_seq_xf_pad.sv lnt_seq_pair.sv lnt_seq_job.sv lnt_seq.sv fv_ram_tracked.sv lnt_rpt_wdata.sv lnt_rpt_store.sv lnt_rpt.sv fv_lnt_wr_mem.sv fv_lnt_seq_rpt.sv --top fv_lnt_seq_rpt -G QueueLimit=3 -G Checks=1
prep -top fv_lnt_seq_rpt
setundef -undriven -anyseq

[files]
rtl/lnt_assert.svh
rtl/lnt_prach_pkg.sv
rtl/lnt_fifo.sv
rtl/lnt_seq_xf_pad.sv
rtl/lnt_seq_pair.sv
rtl/lnt_seq_job.sv
rtl/lnt_seq.sv
rtl/lnt_rpt_wdata.sv
rtl/lnt_rpt_store.sv
rtl/lnt_rpt.sv
dv/formal/fv_ram_tracked.sv
dv/formal/fv_lnt_wr_mem.sv
dv/formal/fv_lnt_seq_rpt.sv
