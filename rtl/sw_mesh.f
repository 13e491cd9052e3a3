+incdir+rtl
rtl/sw_pkg.sv
rtl/sw_reg_pkg.sv
rtl/sw_ram_2p.sv
rtl/sw_class_buf.sv
rtl/sw_send_rule.sv
rtl/sw_sync.sv
rtl/sw_age_arbiter.sv
rtl/sw_route_fn.sv
rtl/sw_input_unit.sv
rtl/sw_route_unit.sv
rtl/sw_vc_alloc.sv
rtl/sw_sw_alloc.sv
rtl/sw_output_unit.sv
rtl/sw_xbar.sv
rtl/sw_router.sv
rtl/sw_ni_throttle.sv
rtl/sw_ni_ingress.sv
rtl/sw_ni_egress.sv
rtl/sw_ni.sv
rtl/sw_temp_filter.sv
rtl/sw_sideband.sv
rtl/sw_ctrl.sv
rtl/sw_regs.sv
rtl/sw_regulation.sv
rtl/sw_node.sv
rtl/sw_reset_sync.sv
rtl/sw_mesh.sv
