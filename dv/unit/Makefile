# =============================================================================
# Makefile : unit testbenches of the router, AXI5 NI and link controller units
# =============================================================================

ROOT      := $(abspath ../..)
UNIT_DIR  := $(ROOT)/dv/unit
BUILD_DIR ?= $(ROOT)/build/unit
PYTHON    ?= python3

# -----------------------------------------------------------------------------
# Run selection
# -----------------------------------------------------------------------------
UNIT ?=
ONLY ?=
SEED ?= 1
SIM  ?=
LINE_COVERAGE ?= 0

include $(ROOT)/tools/sim.mk

ifeq ($(strip $(SIM)),)
SIM := $(SIM_DEFAULT)
endif

RTL_FILES := \
  rtl/sw_pkg.sv \
  rtl/sw_age_arbiter.sv \
  rtl/sw_route_fn.sv \
  rtl/sw_route_unit.sv \
  rtl/sw_vc_alloc.sv \
  rtl/sw_sw_alloc.sv

SIDEBAND_FILES := \
  rtl/sw_pkg.sv \
  rtl/sw_sideband.sv

# -----------------------------------------------------------------------------
# Runs: name:unit:top:tests:parameters (parameters joined by +)
# -----------------------------------------------------------------------------
RUNS_route := \
  route_fn_nonmin1:route:sw_route_fn_tb:test_route_fn:NONMINIMAL_EN=1 \
  route_fn_nonmin0:route:sw_route_fn_tb:test_route_fn:NONMINIMAL_EN=0 \
  route_unit_vc4:route:sw_route_unit_tb:test_route_unit:NUM_VCS=4+NONMINIMAL_EN=1 \
  route_unit_vc2:route:sw_route_unit_tb:test_route_unit:NUM_VCS=2+NONMINIMAL_EN=0

RUNS_alloc := \
  vc_alloc_vc4:alloc:sw_vc_alloc_tb:test_vc_alloc:NUM_VCS=4 \
  vc_alloc_vc2:alloc:sw_vc_alloc_tb:test_vc_alloc:NUM_VCS=2 \
  sw_alloc_vc4:alloc:sw_sw_alloc_tb:test_sw_alloc:NUM_VCS=4 \
  sw_alloc_vc2:alloc:sw_sw_alloc_tb:test_sw_alloc:NUM_VCS=2

RUNS_sideband := \
  sideband_2x2x2:sideband:sw_sideband_tb:test_sideband:MX=2+MY=2+MZ=2 \
  sideband_3x2x2:sideband:sw_sideband_tb:test_sideband:MX=3+MY=2+MZ=2 \
  sideband_4x4x4:sideband:sw_sideband_tb:test_sideband:MX=4+MY=4+MZ=4 \
  sideband_1x1x1:sideband:sw_sideband_tb:test_sideband:MX=1+MY=1+MZ=1 \
  sideband_8x8x4:sideband:sw_sideband_tb:test_sideband:MX=8+MY=8+MZ=4 \
  sideband_2x2x2_vert2:sideband:sw_sideband_tb:test_sideband:MX=2+MY=2+MZ=2+SB_VERT_LEVELS=2 \
  sideband_4x4x4_vert2:sideband:sw_sideband_tb:test_sideband:MX=4+MY=4+MZ=4+SB_VERT_LEVELS=2

# Link controller: lane map, lane test and sideband of one half
HBL_LANE_FILES := \
  rtl/sw_pkg.sv \
  rtl/sw_hbl_pkg.sv \
  rtl/sw_hbl_lane_map.sv \
  rtl/sw_hbl_lane_test.sv \
  rtl/sw_hbl_sideband.sv

RUNS_hbllane := \
  hbllane:hbllane:sw_hbl_lanes_tb:test_hbllane: \
  hbllane_s2:hbllane:sw_hbl_lanes_tb:test_hbllane:

# AXI5 network interface: read path, write path and completer
AXI_FILES := \
  rtl/sw_pkg.sv \
  rtl/sw_axi_pkg.sv \
  rtl/sw_ram_2p.sv \
  dv/models/fakeregfile_128x64.sv \
  rtl/sw_axi_rf.sv \
  rtl/sw_axi_order_chain.sv

AXI_RD_FILES := $(AXI_FILES) \
  rtl/sw_axi_rd_pkg.sv \
  rtl/sw_axi_rd_table.sv \
  rtl/sw_axi_rd_req.sv \
  rtl/sw_axi_rd_ret.sv \
  rtl/sw_axi_rd_path.sv

AXI_WR_FILES := $(AXI_FILES) \
  rtl/sw_axi_wr_skid.sv \
  rtl/sw_axi_wr_req.sv \
  rtl/sw_axi_wr_stage.sv \
  rtl/sw_axi_wr_ret.sv \
  rtl/sw_axi_wr_path.sv

AXI_CPL_FILES := $(AXI_FILES) \
  rtl/sw_axi_cpl_queue.sv \
  rtl/sw_axi_cpl_issue.sv \
  rtl/sw_axi_cpl_resp.sv \
  rtl/sw_axi_cpl.sv

RUNS_axird := \
  axi_rd_default:axird:sw_axi_rd_path_tb:test_rd:MX=4+MY=4+MZ=4+RD_RECORDS=16+RD_TAGS=32 \
  axi_rd_small:axird:sw_axi_rd_path_tb:test_rd:MX=4+MY=4+MZ=4+RD_RECORDS=2+RD_TAGS=2 \
  axi_rd_unmatched:axird:sw_axi_rd_path_tb:test_rd:MX=4+MY=4+MZ=4+RD_RECORDS=16+RD_TAGS=32

# The throughput case needs the full tag pool, and the unmatched case runs
# alone with the unmatched-response assertion off
FILTER_axi_rd_default   := test_rd_(latency|cut|out_of_order|long_bursts|errors|hazard|throughput|reset|chain_reuse|tag_order|hazard_back_to_back|alloc_at_rlast)$$
FILTER_axi_rd_small     := test_rd_(latency|cut|out_of_order|long_bursts|errors|hazard|reset|chain_reuse|tag_order|hazard_back_to_back|alloc_at_rlast)$$
FILTER_axi_rd_unmatched := test_rd_unmatched$$
DEFINES_axi_rd_unmatched := SW_AXI_ALLOW_UNMATCHED

# Second read path testbench, written from the datasheet. Its dropped-response
# case runs alone with the unmatched-response assertion off.
RUNS_axirdind := \
  axirdind_default:axirdind:sw_axi_rd_ind_tb:test_rdind:MX=4+MY=3+MZ=2+NODE_LSB=40+RD_RECORDS=16+RD_TAGS=32 \
  axirdind_small:axirdind:sw_axi_rd_ind_tb:test_rdind:MX=3+MY=4+MZ=3+NODE_LSB=16+RD_RECORDS=2+RD_TAGS=2 \
  axirdind_unmatched:axirdind:sw_axi_rd_ind_tb:test_rdunm:MX=4+MY=3+MZ=2+NODE_LSB=40+RD_RECORDS=16+RD_TAGS=32 \
  axirdind_default_s2:axirdind:sw_axi_rd_ind_tb:test_rdind:MX=4+MY=3+MZ=2+NODE_LSB=40+RD_RECORDS=16+RD_TAGS=32 \
  axirdind_default_s3:axirdind:sw_axi_rd_ind_tb:test_rdind:MX=4+MY=3+MZ=2+NODE_LSB=40+RD_RECORDS=16+RD_TAGS=32 \
  axirdind_small_s2:axirdind:sw_axi_rd_ind_tb:test_rdind:MX=3+MY=4+MZ=3+NODE_LSB=16+RD_RECORDS=2+RD_TAGS=2 \
  axirdind_small_s3:axirdind:sw_axi_rd_ind_tb:test_rdind:MX=3+MY=4+MZ=3+NODE_LSB=16+RD_RECORDS=2+RD_TAGS=2 \
  axirdind_unmatched_s2:axirdind:sw_axi_rd_ind_tb:test_rdunm:MX=4+MY=3+MZ=2+NODE_LSB=40+RD_RECORDS=16+RD_TAGS=32 \
  axirdind_unmatched_s3:axirdind:sw_axi_rd_ind_tb:test_rdunm:MX=4+MY=3+MZ=2+NODE_LSB=40+RD_RECORDS=16+RD_TAGS=32

DEFINES_axirdind_unmatched    := SW_AXI_ALLOW_UNMATCHED
DEFINES_axirdind_unmatched_s2 := SW_AXI_ALLOW_UNMATCHED
DEFINES_axirdind_unmatched_s3 := SW_AXI_ALLOW_UNMATCHED

RUNS_axiwr := \
  axi_wr_default:axiwr:sw_axi_wr_tb:test_wr: \
  axi_wr_small:axiwr:sw_axi_wr_tb:test_wr:WR_RECORDS=2+WR_TAGS=2 \
  axi_wr_mid:axiwr:sw_axi_wr_tb:test_wr:WR_RECORDS=4+WR_TAGS=8+MX=3+MY=2+MZ=1+NODE_LSB=24 \
  axi_wr_drop:axiwr:sw_axi_wr_tb:test_wrdrop:UNMATCHED_TEST=1 \
  axi_wr_perf:axiwr:sw_axi_wr_tb:test_wrperf:

# Second write path testbench, written from the datasheet. Its dropped-response
# case runs alone with the unit's assertions off.
RUNS_axiwrind := \
  axiwrind_default:axiwrind:sw_axi_wr_ind_tb:test_wrind:MX=5+MY=3+MZ=2+WR_RECORDS=16+WR_TAGS=32 \
  axiwrind_min:axiwrind:sw_axi_wr_ind_tb:test_wrind:MX=3+MY=2+MZ=1+NODE_LSB=12+WR_RECORDS=2+WR_TAGS=2 \
  axiwrind_drop:axiwrind:sw_axi_wr_ind_tb:test_wrindrop:MX=4+MY=4+MZ=2+WR_RECORDS=4+WR_TAGS=4+ALLOW_UNMATCHED=1 \
  axiwrind_default_s2:axiwrind:sw_axi_wr_ind_tb:test_wrind:MX=5+MY=3+MZ=2+WR_RECORDS=16+WR_TAGS=32 \
  axiwrind_default_s3:axiwrind:sw_axi_wr_ind_tb:test_wrind:MX=5+MY=3+MZ=2+WR_RECORDS=16+WR_TAGS=32 \
  axiwrind_min_s2:axiwrind:sw_axi_wr_ind_tb:test_wrind:MX=3+MY=2+MZ=1+NODE_LSB=12+WR_RECORDS=2+WR_TAGS=2 \
  axiwrind_min_s3:axiwrind:sw_axi_wr_ind_tb:test_wrind:MX=3+MY=2+MZ=1+NODE_LSB=12+WR_RECORDS=2+WR_TAGS=2 \
  axiwrind_drop_s2:axiwrind:sw_axi_wr_ind_tb:test_wrindrop:MX=4+MY=4+MZ=2+WR_RECORDS=4+WR_TAGS=4+ALLOW_UNMATCHED=1 \
  axiwrind_drop_s3:axiwrind:sw_axi_wr_ind_tb:test_wrindrop:MX=4+MY=4+MZ=2+WR_RECORDS=4+WR_TAGS=4+ALLOW_UNMATCHED=1

RUNS_cpl := \
  cpl_e16:cpl:sw_axi_cpl_tb:test_cpl:CPL_ENTRIES=16 \
  cpl_e4:cpl:sw_axi_cpl_tb:test_cpl:CPL_ENTRIES=4

RUNS_cplind := \
  cplind_e16:cplind:sw_axi_cpl_ind_tb:test_cplind:CPL_ENTRIES=16 \
  cplind_e4:cplind:sw_axi_cpl_ind_tb:test_cplind:CPL_ENTRIES=4 \
  cplind_e16_s2:cplind:sw_axi_cpl_ind_tb:test_cplind:CPL_ENTRIES=16 \
  cplind_e16_s3:cplind:sw_axi_cpl_ind_tb:test_cplind:CPL_ENTRIES=16 \
  cplind_e4_s2:cplind:sw_axi_cpl_ind_tb:test_cplind:CPL_ENTRIES=4 \
  cplind_e4_s3:cplind:sw_axi_cpl_ind_tb:test_cplind:CPL_ENTRIES=4

AXI_REGS_FILES := \
  rtl/sw_pkg.sv \
  rtl/sw_axi_pkg.sv \
  rtl/sw_axi_reg_pkg.sv \
  rtl/sw_axi_regs.sv

RUNS_axiregs := \
  axi_regs:axiregs:sw_axi_regs_tb:test_regs: \
  axi_regs_lone:axiregs:sw_axi_regs_tb:test_lone: \
  axi_regs_s2:axiregs:sw_axi_regs_tb:test_regs: \
  axi_regs_s3:axiregs:sw_axi_regs_tb:test_regs: \
  axi_regs_lone_s2:axiregs:sw_axi_regs_tb:test_lone: \
  axi_regs_lone_s3:axiregs:sw_axi_regs_tb:test_lone:

# Link controller training: two halves joined by their management lanes
HBL_TRAIN_FILES := \
  rtl/sw_pkg.sv \
  rtl/sw_hbl_pkg.sv \
  rtl/sw_hbl_mgmt.sv \
  rtl/sw_hbl_link_ctrl.sv

RUNS_hbltrain := \
  hbltrain:hbltrain:sw_hbl_train_tb:test_train:

# Link controller management channel, framing at its ports
HBL_MGMT_FILES := \
  rtl/sw_pkg.sv \
  rtl/sw_hbl_pkg.sv \
  rtl/sw_hbl_mgmt.sv

RUNS_hblmgmt := \
  hbl_mgmt:hblmgmt:sw_hbl_mgmt_tb:test_mgmt:

# Link controller register block, against its datasheet
HBL_REGS_FILES := \
  rtl/sw_pkg.sv \
  rtl/sw_hbl_pkg.sv \
  rtl/sw_hbl_regs.sv

RUNS_hblregs := \
  hbl_regs:hblregs:sw_hbl_regs_tb:test_hblregs: \
  hbl_regs_s2:hblregs:sw_hbl_regs_tb:test_hblregs_random: \
  hbl_regs_s3:hblregs:sw_hbl_regs_tb:test_hblregs_random:
FILTER_hbl_regs_s2 := test_hblregs_random$$
FILTER_hbl_regs_s3 := test_hblregs_random$$

# Extra seeds of the second testbenches: a run named *_s2 or *_s3 takes seed
# 2 or 3 whatever SEED is
run_seed = $(or $(patsubst s%,%,$(filter s2 s3,$(lastword $(subst _, ,$(1))))),$(SEED))

# AXI5 NI node port, injection choice against the block datasheet
AXI_PORT_FILES := \
  rtl/sw_pkg.sv \
  rtl/sw_axi_pkg.sv \
  rtl/sw_axi_port_select.sv \
  rtl/sw_axi_port.sv

RUNS_axiport := \
  axi_port:axiport:sw_axi_port_tb:test_port:

# Hybrid-bond link controller: two transmitters and receivers in a loop
HBL_FILES := \
  rtl/sw_pkg.sv \
  rtl/sw_hbl_pkg.sv \
  rtl/sw_hbl_crc32.sv \
  rtl/sw_hbl_tx.sv \
  rtl/sw_hbl_rx.sv

RUNS_hbl := \
  hbl_replay:hbl:sw_hbl_replay_tb:test_hbl: \
  hbl_replay_s2:hbl:sw_hbl_replay_tb:test_hbl: \
  hbl_replay_s3:hbl:sw_hbl_replay_tb:test_hbl:

# Extra seeds change only the random case
FILTER_hbl_replay_s2 := test_hbl_random$$
FILTER_hbl_replay_s3 := test_hbl_random$$

MODULE_route    := test_route_unit
MODULE_alloc    := test_allocators
MODULE_sideband := test_sideband
FILES_route     := $(RTL_FILES)
FILES_alloc     := $(RTL_FILES)
FILES_sideband  := $(SIDEBAND_FILES)
MODULE_axird    := sw_axi_rd_test
MODULE_axiwr    := sw_axi_wr_test
MODULE_cpl      := sw_axi_cpl_test
FILES_axird     := $(AXI_RD_FILES)
FILES_axiwr     := $(AXI_WR_FILES)
FILES_cpl       := $(AXI_CPL_FILES)
MODULE_cplind   := sw_axi_cpl_ind_test
FILES_cplind    := $(AXI_CPL_FILES)
MODULE_axirdind := sw_axi_rd_ind_test
FILES_axirdind  := $(AXI_RD_FILES)
MODULE_axiwrind := sw_axi_wr_ind_test
FILES_axiwrind  := $(AXI_WR_FILES)
MODULE_axiregs  := sw_axi_regs_test
FILES_axiregs   := $(AXI_REGS_FILES)
MODULE_axiport  := sw_axi_port_test
FILES_axiport   := $(AXI_PORT_FILES)
MODULE_hbllane  := sw_hbl_lane_test
FILES_hbllane   := $(HBL_LANE_FILES)
MODULE_hbl      := sw_hbl_replay_test
FILES_hbl       := $(HBL_FILES)
MODULE_hbltrain := sw_hbl_train_test
FILES_hbltrain  := $(HBL_TRAIN_FILES)
MODULE_hblregs  := sw_hbl_regs_test
FILES_hblregs   := $(HBL_REGS_FILES)
MODULE_hblmgmt  := sw_hbl_mgmt_test
FILES_hblmgmt   := $(HBL_MGMT_FILES)

# Test cases that fail against the specification and stay in as known issues,
# each listed with its reason in the unit test section of the documentation.
# Entries are run/case.
KNOWN_ISSUES ?=

UNITS     := $(if $(strip $(UNIT)),$(UNIT),route alloc sideband axird axirdind axiwr axiwrind cpl cplind axiregs axiport hbl hbllane hbltrain hblmgmt hblregs)
fields     = $(subst :, ,$(1))
RUNS      := $(foreach u,$(UNITS),$(RUNS_$(u)))
RUNS      := $(if $(strip $(ONLY)),$(foreach r,$(RUNS),$(if $(filter $(ONLY),$(word 1,$(call fields,$(r)))),$(r))),$(RUNS))
run_dir    = $(BUILD_DIR)/$(SIM)/$(word 1,$(call fields,$(1)))

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: test clean sim-run FORCE

test: $(foreach r,$(RUNS),$(call run_dir,$(r))/status)
	@$(PYTHON) $(ROOT)/dv/results.py --summary --known "$(KNOWN_ISSUES)" \
	  $(foreach r,$(RUNS),$(call run_dir,$(r)))

clean:
	rm -rf $(BUILD_DIR)

# $(1): name unit top tests parameters
define run_rule
$(BUILD_DIR)/$(SIM)/$(word 1,$(1))/status: FORCE
	@$$(MAKE) --no-print-directory sim-run RUN=$(word 1,$(1)) R_UNIT=$(word 2,$(1)) \
	  R_TOP=$(word 3,$(1)) R_TESTS=$(word 4,$(1)) R_PARAMS="$(subst +, ,$(word 5,$(1)))"
endef
$(foreach r,$(RUNS),$(eval $(call run_rule,$(call fields,$(r)))))

# -----------------------------------------------------------------------------
# One simulation per run folder
# -----------------------------------------------------------------------------
sim-run: RUN_DIR = $(BUILD_DIR)/$(SIM)/$(RUN)
sim-run: SIM_FILELIST = $(RUN_DIR)/files.f
sim-run: SIM_SOURCES = $(UNIT_DIR)/tb/$(R_TOP).sv
sim-run: SIM_TOP = $(R_TOP)
sim-run: SIM_PARAMS = $(R_PARAMS)
sim-run: SIM_SEED = $(call run_seed,$(RUN))
sim-run: SIM_RANDOM_INIT = 0
sim-run:
	@rm -rf $(RUN_DIR) && mkdir -p $(RUN_DIR)
	@echo "+incdir+$(ROOT)/rtl" > $(SIM_FILELIST)
	@for d in $(DEFINES_$(RUN)); do echo "+define+$$d" >> $(SIM_FILELIST); done
	@for f in $(FILES_$(R_UNIT)); do echo "$(ROOT)/$$f" >> $(SIM_FILELIST); done
	@echo "run $(RUN) on $(SIM)"
	@start=$$(date +%s); \
	export COCOTB_TEST_MODULES=$(MODULE_$(R_UNIT)) \
	  COCOTB_TEST_FILTER='$(or $(FILTER_$(RUN)),(^|\.)$(R_TESTS)_)' \
	  COCOTB_TOPLEVEL=$(SIM_TOP) \
	  COCOTB_RESULTS_FILE=$(RUN_DIR)/results.xml \
	  COCOTB_RANDOM_SEED=$(SIM_SEED) \
	  PYGPI_PYTHON_BIN=$$(cocotb-config --python-bin) \
	  GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	  PYTHONPATH=$(UNIT_DIR):$(ROOT)/dv/model:$$PYTHONPATH \
	  UNIT_PARAMS="$(SIM_PARAMS)" UNIT_SEED=$(SIM_SEED); \
	$(sim_run_$(SIM)); \
	echo $$(( $$(date +%s) - start )) > $(RUN_DIR)/seconds; times > $(RUN_DIR)/times
	@$(PYTHON) $(ROOT)/dv/results.py --status $(RUN_DIR)

# -----------------------------------------------------------------------------
# Verilator with cocotb over VPI, from a random initial state
# -----------------------------------------------------------------------------
COCOTB_LIB_DIR  = $(shell cocotb-config --lib-dir)
VERILATOR_MAIN  = $(shell cocotb-config --share)/lib/verilator/verilator.cpp
# Under make -j each build runs on one thread, because it holds one job slot
VL_THREADS      = $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),1,2)
VERILATOR_FLAGS = -cc --exe --build -j $(VL_THREADS) --vpi --public-flat-rw --assert \
  --timescale 1ns/1ps --x-assign unique --x-initial unique -Wno-fatal \
  --prefix Vtop -o Vtop -Mdir obj $(if $(filter 1,$(LINE_COVERAGE)),--coverage-line --coverage-user) \
  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator"

sim_run_verilator = cd $(RUN_DIR) && { verilator $(VERILATOR_FLAGS) --top-module $(SIM_TOP) \
  $(addprefix -G,$(SIM_PARAMS)) -f $(SIM_FILELIST) $(SIM_SOURCES) $(VERILATOR_MAIN) \
  > build.log 2>&1 || { tail -20 build.log; false; }; } \
  && ./obj/Vtop +verilator+seed+$(SIM_SEED) +verilator+rand+reset+2 > sim.log 2>&1; \
  echo $$? > sim.rc

FORCE:
