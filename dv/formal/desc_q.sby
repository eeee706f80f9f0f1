# ============================================================================
# desc_q.sby : lnt_desc_q pool and root slot proof, two entries and contexts
# ============================================================================

[options]
mode prove
timeout 300

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS lnt_prach_pkg.sv lnt_ram_1r1w.sv lnt_desc_q.sv fv_lnt_desc_q.sv --top fv_lnt_desc_q -G NumStreams=4 -G NumContexts=2 -G Depth=2
prep -top fv_lnt_desc_q

[files]
rtl/lnt_assert.svh
rtl/lnt_prach_pkg.sv
rtl/lnt_ram_1r1w.sv
rtl/lnt_desc_q.sv
dv/formal/fv_lnt_desc_q.sv
