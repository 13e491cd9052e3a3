# ============================================================================
# fv_age_arbiter.sby : age arbiter waiting bound proofs
# ============================================================================

[tasks]
vc_bound
sa_bound
age_width

[options]
mode prove

[engines]
abc pdr

[script]
vc_bound:  read_slang -DSYNTHESIS -I. -Gfv_age_arbiter.NUM_REQS=7 -Gfv_age_arbiter.CLASSES=0 -Gfv_age_arbiter.WAIT_BOUND=8 -Gfv_age_arbiter.AGE_W=2 sw_pkg.sv sw_age_arbiter.sv fv_age_arbiter.sv --top fv_age_arbiter
sa_bound:  read_slang -DSYNTHESIS -I. -Gfv_age_arbiter.NUM_REQS=4 -Gfv_age_arbiter.CLASSES=1 -Gfv_age_arbiter.WAIT_BOUND=5 -Gfv_age_arbiter.AGE_W=2 sw_pkg.sv sw_age_arbiter.sv fv_age_arbiter.sv --top fv_age_arbiter
age_width: read_slang -DSYNTHESIS -I. -Gfv_age_arbiter.NUM_REQS=4 -Gfv_age_arbiter.CLASSES=0 -Gfv_age_arbiter.WAIT_BOUND=5 -Gfv_age_arbiter.AGE_W=3 sw_pkg.sv sw_age_arbiter.sv fv_age_arbiter.sv --top fv_age_arbiter
prep -top fv_age_arbiter
select -assert-min 1 t:$assert t:$check

[files]
../../rtl/sw_assert.svh
../../rtl/sw_pkg.sv
../../rtl/sw_age_arbiter.sv
fv_age_arbiter.sv
