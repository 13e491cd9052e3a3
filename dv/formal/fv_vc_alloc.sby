# ============================================================================
# fv_vc_alloc.sby : VC allocator exclusive ownership proof
# ============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I. sw_pkg.sv sw_age_arbiter.sv sw_vc_alloc.sv fv_vc_alloc.sv --top fv_vc_alloc
prep -top fv_vc_alloc
select -assert-min 1 t:$assert t:$check

[files]
../../rtl/sw_assert.svh
../../rtl/sw_pkg.sv
../../rtl/sw_age_arbiter.sv
../../rtl/sw_vc_alloc.sv
fv_vc_alloc.sv
