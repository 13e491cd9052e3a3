# ============================================================================
# fv_axi_rd_pool.sby : read record and tag pool proof
# ============================================================================

# The table tasks prove the table alone, its events held to the read
# return's guarantees. The ret tasks run the table with the read return and
# the order chain behind a fabric that answers every sub-read.
[tasks]
rec2_tag3     table
rec3_tag2     table
rec4_tag4     table
ret           with_ret
ret_rec3      with_ret
ret_tag3      with_ret

[options]
table: mode prove
table: depth 4
with_ret: mode prove
with_ret: depth 2

[engines]
smtbmc bitwuzla

# The read data buffer reaches no assertion, so its memory is dropped
[script]
rec2_tag3: read_slang -DSYNTHESIS -I. -G RD_RECORDS=2 -G RD_TAGS=3 sw_pkg.sv sw_axi_pkg.sv sw_axi_rd_pkg.sv fakeregfile_128x64.sv sw_axi_rf.sv sw_axi_order_chain.sv sw_axi_rd_table.sv sw_axi_rd_ret.sv fv_axi_rd_pool.sv --top fv_axi_rd_pool
rec3_tag2: read_slang -DSYNTHESIS -I. -G RD_RECORDS=3 -G RD_TAGS=2 sw_pkg.sv sw_axi_pkg.sv sw_axi_rd_pkg.sv fakeregfile_128x64.sv sw_axi_rf.sv sw_axi_order_chain.sv sw_axi_rd_table.sv sw_axi_rd_ret.sv fv_axi_rd_pool.sv --top fv_axi_rd_pool
rec4_tag4: read_slang -DSYNTHESIS -I. -G RD_RECORDS=4 -G RD_TAGS=4 sw_pkg.sv sw_axi_pkg.sv sw_axi_rd_pkg.sv fakeregfile_128x64.sv sw_axi_rf.sv sw_axi_order_chain.sv sw_axi_rd_table.sv sw_axi_rd_ret.sv fv_axi_rd_pool.sv --top fv_axi_rd_pool
ret: read_slang -DSYNTHESIS -I. -G RD_RECORDS=2 -G RD_TAGS=2 -G WITH_RET=1 sw_pkg.sv sw_axi_pkg.sv sw_axi_rd_pkg.sv fakeregfile_128x64.sv sw_axi_rf.sv sw_axi_order_chain.sv sw_axi_rd_table.sv sw_axi_rd_ret.sv fv_axi_rd_pool.sv --top fv_axi_rd_pool
ret_rec3: read_slang -DSYNTHESIS -I. -G RD_RECORDS=3 -G RD_TAGS=2 -G WITH_RET=1 sw_pkg.sv sw_axi_pkg.sv sw_axi_rd_pkg.sv fakeregfile_128x64.sv sw_axi_rf.sv sw_axi_order_chain.sv sw_axi_rd_table.sv sw_axi_rd_ret.sv fv_axi_rd_pool.sv --top fv_axi_rd_pool
ret_tag3: read_slang -DSYNTHESIS -I. -G RD_RECORDS=2 -G RD_TAGS=3 -G WITH_RET=1 sw_pkg.sv sw_axi_pkg.sv sw_axi_rd_pkg.sv fakeregfile_128x64.sv sw_axi_rf.sv sw_axi_order_chain.sv sw_axi_rd_table.sv sw_axi_rd_ret.sv fv_axi_rd_pool.sv --top fv_axi_rd_pool
hierarchy -top fv_axi_rd_pool
prep -top fv_axi_rd_pool
select -assert-min 1 t:$assert t:$check

[files]
../../rtl/sw_assert.svh
../../rtl/sw_pkg.sv
../../rtl/sw_axi_pkg.sv
../../rtl/sw_axi_rd_pkg.sv
../../dv/models/fakeregfile_128x64.sv
../../rtl/sw_axi_rf.sv
../../rtl/sw_axi_order_chain.sv
../../rtl/sw_axi_rd_table.sv
../../rtl/sw_axi_rd_ret.sv
fv_axi_rd_pool.sv
