# ============================================================================
# fv_sideband.sby : drain barrier proof over small sideband meshes
# ============================================================================

[tasks]
mesh211
mesh221
mesh222

[options]
mode prove

[engines]
abc pdr

[script]
mesh211: read_slang -DSYNTHESIS -I. -Gfv_sideband.MX=2 -Gfv_sideband.MY=1 -Gfv_sideband.MZ=1 sw_pkg.sv sw_sideband.sv sw_ctrl.sv fv_sideband.sv --top fv_sideband
mesh221: read_slang -DSYNTHESIS -I. -Gfv_sideband.MX=2 -Gfv_sideband.MY=2 -Gfv_sideband.MZ=1 sw_pkg.sv sw_sideband.sv sw_ctrl.sv fv_sideband.sv --top fv_sideband
mesh222: read_slang -DSYNTHESIS -I. -Gfv_sideband.MX=2 -Gfv_sideband.MY=2 -Gfv_sideband.MZ=2 sw_pkg.sv sw_sideband.sv sw_ctrl.sv fv_sideband.sv --top fv_sideband
prep -top fv_sideband
select -assert-min 1 t:$assert t:$check

[files]
../../rtl/sw_assert.svh
../../rtl/sw_pkg.sv
../../rtl/sw_sideband.sv
../../rtl/sw_ctrl.sv
fv_sideband.sv
