# ============================================================================
# occ_buf.sby : lnt_occ_buf owner proof with two streams
# ============================================================================

[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS lnt_prach_pkg.sv lnt_ram_sp.sv lnt_occ_buf.sv fv_lnt_occ_buf.sv --top fv_lnt_occ_buf -G NumStreams=2
prep -top fv_lnt_occ_buf

[files]
rtl/lnt_assert.svh
rtl/lnt_prach_pkg.sv
rtl/lnt_ram_sp.sv
rtl/lnt_occ_buf.sv
dv/formal/fv_lnt_occ_buf.sv
