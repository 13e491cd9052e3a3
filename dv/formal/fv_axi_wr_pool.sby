# ============================================================================
# fv_axi_wr_pool.sby : write record and tag pool proof
# ============================================================================

[tasks]
rec2_tag3
rec3_tag2
rec4_tag4

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
rec2_tag3: read_slang -DSYNTHESIS -I. -G WR_RECORDS=2 -G WR_TAGS=3 sw_pkg.sv sw_axi_pkg.sv sw_axi_order_chain.sv sw_axi_wr_ret.sv fv_axi_wr_pool.sv --top fv_axi_wr_pool
rec3_tag2: read_slang -DSYNTHESIS -I. -G WR_RECORDS=3 -G WR_TAGS=2 sw_pkg.sv sw_axi_pkg.sv sw_axi_order_chain.sv sw_axi_wr_ret.sv fv_axi_wr_pool.sv --top fv_axi_wr_pool
rec4_tag4: read_slang -DSYNTHESIS -I. -G WR_RECORDS=4 -G WR_TAGS=4 sw_pkg.sv sw_axi_pkg.sv sw_axi_order_chain.sv sw_axi_wr_ret.sv fv_axi_wr_pool.sv --top fv_axi_wr_pool
prep -top fv_axi_wr_pool
select -assert-min 1 t:$assert t:$check

[files]
../../rtl/sw_assert.svh
../../rtl/sw_pkg.sv
../../rtl/sw_axi_pkg.sv
../../rtl/sw_axi_order_chain.sv
../../rtl/sw_axi_wr_ret.sv
fv_axi_wr_pool.sv
