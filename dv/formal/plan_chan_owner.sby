# ============================================================================
# plan_chan_owner.sby : owner of every plan item taken by the plan store
# ============================================================================

[options]
mode bmc
depth 17
timeout 600

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS lnt_prach_pkg.sv lnt_det_plan.sv fv_lnt_plan_chan.sv --top fv_lnt_plan_chan -G Checks=2 -G JobSlots=2
prep -top fv_lnt_plan_chan
setundef -undriven -anyseq

[files]
rtl/lnt_assert.svh
rtl/lnt_prach_pkg.sv
rtl/lnt_det_plan.sv
dv/formal/fv_lnt_plan_chan.sv
