# ============================================================================
# head_waits.sby : proof that a port head never waits
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS --top sw_axi_head_check sw_pkg.sv sw_axi_pkg.sv sw_send_rule.sv sw_route_fn.sv sw_ni_ingress.sv sw_axi_port_select.sv sw_axi_port.sv head_check.sv
prep -top sw_axi_head_check
async2sync
select -assert-min 1 t:$assert t:$check

[files]
../../rtl/sw_pkg.sv
../../rtl/sw_axi_pkg.sv
../../rtl/sw_send_rule.sv
../../rtl/sw_route_fn.sv
../../rtl/sw_ni_ingress.sv
../../rtl/sw_axi_port_select.sv
../../rtl/sw_axi_port.sv
../../rtl/sw_assert.svh
head_check.sv
