# ============================================================================
# fv_ni_ingress.sby : NI ingress stamping and epoch proof
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I. sw_pkg.sv sw_send_rule.sv sw_route_fn.sv sw_ni_ingress.sv fv_ni_ingress.sv --top fv_ni_ingress
prep -top fv_ni_ingress
select -assert-min 1 t:$assert t:$check

[files]
../../rtl/sw_assert.svh
../../rtl/sw_pkg.sv
../../rtl/sw_send_rule.sv
../../rtl/sw_route_fn.sv
../../rtl/sw_ni_ingress.sv
fv_ni_ingress.sv
