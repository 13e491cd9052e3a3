-f rtl/sw_mesh.f
rtl/sw_axi_pkg.sv
rtl/sw_axi_reg_pkg.sv
rtl/sw_axi_rd_pkg.sv
rtl/sw_axi_rf.sv
rtl/sw_axi_order_chain.sv
rtl/sw_axi_rd_table.sv
rtl/sw_axi_rd_req.sv
rtl/sw_axi_rd_ret.sv
rtl/sw_axi_rd_path.sv
rtl/sw_axi_wr_skid.sv
rtl/sw_axi_wr_req.sv
rtl/sw_axi_wr_stage.sv
rtl/sw_axi_wr_ret.sv
rtl/sw_axi_wr_path.sv
rtl/sw_axi_cpl_queue.sv
rtl/sw_axi_cpl_issue.sv
rtl/sw_axi_cpl_resp.sv
rtl/sw_axi_cpl.sv
rtl/sw_axi_port_select.sv
rtl/sw_axi_port.sv
rtl/sw_axi_regs.sv
rtl/sw_axi_ni.sv
dv/models/fakeregfile_128x64.sv
dv/tb/sw_axi_mesh_tb.sv
