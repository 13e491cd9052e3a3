# =============================================================================
# sw_axi_cpl.mk : unit testbench of the AXI5 NI completer
# =============================================================================

# The runs go through the unit makefile's own rules, so the simulator and
# result handling are the same as for every other unit.
CPL_FILES := \
  rtl/sw_pkg.sv \
  rtl/sw_axi_pkg.sv \
  rtl/sw_ram_2p.sv \
  dv/models/fakeregfile_128x64.sv \
  rtl/sw_axi_rf.sv \
  rtl/sw_axi_cpl_queue.sv \
  rtl/sw_axi_cpl_issue.sv \
  rtl/sw_axi_cpl_resp.sv \
  rtl/sw_axi_cpl.sv

CPL_RUNS := \
  cpl_e16:cpl:sw_axi_cpl_tb:test_cpl:CPL_ENTRIES=16 \
  cpl_e4:cpl:sw_axi_cpl_tb:test_cpl:CPL_ENTRIES=4

.PHONY: test

test:
	@$(MAKE) --no-print-directory -f Makefile test UNIT=cpl MODULE_cpl=sw_axi_cpl_test \
	  RUNS_cpl="$(CPL_RUNS)" FILES_cpl="$(CPL_FILES)"
