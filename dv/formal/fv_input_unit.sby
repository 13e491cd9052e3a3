# ============================================================================
# fv_input_unit.sby : input unit order and occupancy proof
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I. sw_pkg.sv sw_ram_2p.sv sw_class_buf.sv sw_input_unit.sv fv_input_unit.sv --top fv_input_unit
prep -top fv_input_unit
select -assert-min 1 t:$assert t:$check

[files]
../../rtl/sw_assert.svh
../../rtl/sw_pkg.sv
../../rtl/sw_ram_2p.sv
../../rtl/sw_class_buf.sv
../../rtl/sw_input_unit.sv
fv_input_unit.sv
