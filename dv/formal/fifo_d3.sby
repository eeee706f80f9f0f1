# ============================================================================
# fifo_d3.sby : lnt_fifo proof at Depth 3, Width 2
# ============================================================================

[options]
mode prove
timeout 240

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS lnt_fifo.sv fv_lnt_fifo.sv --top fv_lnt_fifo -G Depth=3 -G Width=2
prep -top fv_lnt_fifo

[files]
rtl/lnt_assert.svh
rtl/lnt_fifo.sv
dv/formal/fv_lnt_fifo.sv
