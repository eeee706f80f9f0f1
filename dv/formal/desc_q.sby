# ============================================================================
# desc_q.sby : lnt_desc_q pointer and root slot proof at depth 2
# ============================================================================

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS lnt_prach_pkg.sv lnt_ram_1r1w.sv lnt_desc_q.sv fv_lnt_desc_q.sv --top fv_lnt_desc_q -G NumStreams=4 -G Depth=2
prep -top fv_lnt_desc_q

[files]
rtl/lnt_assert.svh
rtl/lnt_prach_pkg.sv
rtl/lnt_ram_1r1w.sv
rtl/lnt_desc_q.sv
dv/formal/fv_lnt_desc_q.sv
