# ============================================================================
# fv_axi_order_chain.sby : order chain release order and progress
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS -I. sw_axi_order_chain.sv fv_axi_order_chain.sv --top fv_axi_order_chain
prep -top fv_axi_order_chain
select -assert-min 1 t:$assert t:$check

[files]
../../rtl/sw_assert.svh
../../rtl/sw_axi_order_chain.sv
fv_axi_order_chain.sv
