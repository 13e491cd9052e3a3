# ============================================================================
# fv_credit_link.sby : credit conservation across one router link
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -I. sw_pkg.sv sw_ram_2p.sv sw_class_buf.sv sw_input_unit.sv sw_send_rule.sv sw_output_unit.sv fv_credit_link.sv --top fv_credit_link
prep -top fv_credit_link
select -assert-min 1 t:$assert t:$check

[files]
../../rtl/sw_assert.svh
../../rtl/sw_pkg.sv
../../rtl/sw_ram_2p.sv
../../rtl/sw_class_buf.sv
../../rtl/sw_input_unit.sv
../../rtl/sw_send_rule.sv
../../rtl/sw_output_unit.sv
fv_credit_link.sv
