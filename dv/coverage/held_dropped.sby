# ============================================================================
# held_dropped.sby : proof that a due held change is applied
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --top sw_ctrl -G MX=8 -G MY=8 -G MZ=4 sw_pkg.sv sw_ctrl.sv held_check.sv
prep -top sw_ctrl
async2sync

[files]
../../rtl/sw_pkg.sv
../../rtl/sw_ctrl.sv
../../rtl/sw_assert.svh
held_check.sv
