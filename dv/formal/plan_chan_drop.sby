# ============================================================================
# plan_chan_drop.sby : plan items dropped only for aborted occasions
# ============================================================================

[options]
mode bmc
depth 17
timeout 600

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS lnt_prach_pkg.sv lnt_det_plan.sv fv_lnt_plan_chan.sv --top fv_lnt_plan_chan -G Checks=4 -G JobSlots=2
prep -top fv_lnt_plan_chan
setundef -undriven -anyseq

[files]
rtl/lnt_assert.svh
rtl/lnt_prach_pkg.sv
rtl/lnt_det_plan.sv
dv/formal/fv_lnt_plan_chan.sv
