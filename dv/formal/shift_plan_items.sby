# ============================================================================
# shift_plan_items.sby : plan item protocol of lnt_shift_plan
# ============================================================================

[options]
mode bmc
depth 27
timeout 900

[engines]
abc bmc3

[script]
read_slang -DSYNTHESIS lnt_prach_pkg.sv lnt_zc_pkg.sv lnt_shift_plan.sv fv_lnt_shift_plan.sv --top fv_lnt_shift_plan
prep -top fv_lnt_shift_plan
setundef -undriven -anyseq

[files]
rtl/lnt_assert.svh
rtl/lnt_prach_pkg.sv
rtl/lnt_zc_pkg.sv
rtl/lnt_shift_plan.sv
dv/formal/fv_lnt_shift_plan.sv
