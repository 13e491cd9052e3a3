# ============================================================================
# fv_ctrl.sby : regulation controller state table proof
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I. sw_pkg.sv sw_ctrl.sv fv_ctrl.sv --top fv_ctrl
prep -top fv_ctrl
select -assert-min 1 t:$assert t:$check

[files]
../../rtl/sw_assert.svh
../../rtl/sw_pkg.sv
../../rtl/sw_ctrl.sv
fv_ctrl.sv
