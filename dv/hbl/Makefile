# =============================================================================
# Makefile : link controller model, bond model and pair tests
# =============================================================================

SHELL     := /bin/bash
ROOT      := $(abspath ../..)
HBL_DIR   := $(ROOT)/dv/hbl
BUILD     ?= $(ROOT)/build
BUILD_DIR ?= $(BUILD)/hbl
PYTHON    ?= python3

# -----------------------------------------------------------------------------
# Run selection
# -----------------------------------------------------------------------------
TEST ?=
SEED ?=
SIM  ?=
LINE_COVERAGE ?= 0

include $(ROOT)/tools/sim.mk

ifeq ($(strip $(SIM)),)
SIM := $(SIM_DEFAULT)
endif

# -----------------------------------------------------------------------------
# Runs: name:top:seed, one cocotb test each (test_NAME)
# -----------------------------------------------------------------------------
BOND_RUNS := \
  bond_pass_through:sw_hbl_bond:1 \
  bond_stuck_and_bridges:sw_hbl_bond:2 \
  bond_open_lane:sw_hbl_bond:3 \
  bond_random_flips:sw_hbl_bond:4 \
  bond_directed_drops:sw_hbl_bond:5

PAIR_RUNS := \
  reset_values:sw_hbl_pair_tb:1 \
  first_cycle:sw_hbl_pair_tb:2 \
  registers:sw_hbl_pair_tb:3 \
  traffic:sw_hbl_pair_tb:4 \
  zero_load:sw_hbl_pair_tb:5 \
  throughput_one_vc:sw_hbl_pair_tb:6 \
  throughput_two_vcs:sw_hbl_pair_tb:7 \
  flips_1000:sw_hbl_pair_tb:8 \
  flips_100:sw_hbl_pair_tb:9 \
  repair_at_reset:sw_hbl_pair_tb:10 \
  repair_bridges_at_reset:sw_hbl_pair_tb:11 \
  repair_mid_traffic:sw_hbl_pair_tb:12 \
  third_lane_down:sw_hbl_pair_tb:13 \
  management_lanes:sw_hbl_pair_tb:14 \
  lane_disable:sw_hbl_pair_tb:15 \
  retrain_software:sw_hbl_pair_tb:16 \
  retrain_during_replay:sw_hbl_pair_tb:17 \
  sequence_wrap:sw_hbl_pair_tb:18 \
  sideband:sw_hbl_pair_tb:19 \
  sideband_stuck:sw_hbl_pair_tb:20 \
  train_cycles:sw_hbl_pair_tb:21 \
  reset_traffic:sw_hbl_pair_tb:22 \
  cex_ack_and_nak:sw_hbl_pair_tb:23 \
  cex_ack_passes_send:sw_hbl_pair_tb:24 \
  cex_flit_during_rewind:sw_hbl_pair_tb:25 \
  cex_replay_lost_again:sw_hbl_pair_tb:26 \
  cex_lost_credit_frame:sw_hbl_pair_tb:27 \
  cex_credit_at_retrain:sw_hbl_pair_tb:28 \
  cex_bad_management_copy:sw_hbl_pair_tb:29 \
  cex_ready_lost:sw_hbl_pair_tb:30 \
  cex_down_one_side:sw_hbl_pair_tb:31 \
  train_under_flips:sw_hbl_pair_tb:32 \
  cex_forged_management_copy:sw_hbl_pair_tb:33 \
  lane_disable_both:sw_hbl_pair_tb:34 \
  cex_frames_never_good:sw_hbl_pair_tb:35 \
  counter_sat:sw_hbl_pair_tb:36 \
  reset_ports:sw_hbl_pair_tb:37 \
  reset_registers:sw_hbl_pair_tb:38 \
  error_window:sw_hbl_pair_tb:39 \
  error_run:sw_hbl_pair_tb:40 \
  irq_counters:sw_hbl_pair_tb:41 \
  false_train_retries_0:sw_hbl_pair_tb:42 \
  false_train_retries_3:sw_hbl_pair_tb:43 \
  rejoin_a_first_100:sw_hbl_pair_tb:44 \
  rejoin_a_first_1000:sw_hbl_pair_tb:45 \
  rejoin_b_first_100:sw_hbl_pair_tb:46 \
  rejoin_b_first_1000:sw_hbl_pair_tb:47 \
  lane_limit_lowered:sw_hbl_pair_tb:48 \
  lost_train_a_first_340:sw_hbl_pair_tb:49 \
  lost_train_a_first_2360:sw_hbl_pair_tb:50 \
  lost_train_b_first_340:sw_hbl_pair_tb:51 \
  lost_train_b_first_2360:sw_hbl_pair_tb:52

# Runs that fail against the datasheet and stay in as known issues, each with
# a line in the known issues of the test plan
KNOWN_ISSUES ?=

MODULE_sw_hbl_bond    := hbl_bond_test
MODULE_sw_hbl_pair_tb := hbl_pair_test,hbl_control_test,hbl_training_test

FILES_sw_hbl_bond := \
  rtl/sw_pkg.sv \
  rtl/sw_hbl_pkg.sv \
  dv/hbl/tb/sw_hbl_bond.sv

# The pair takes the half's own file list, then the bond model and the top.
# The flit and credit bound checks look inside the halves, so a run on a
# netlist of the half leaves them out.
PAIR_FILELIST       ?= $(ROOT)/rtl/sw_hbl.f
PAIR_CHECKS         := $(if $(filter $(ROOT)/rtl/sw_hbl.f,$(PAIR_FILELIST)),dv/hbl/tb/sw_hbl_progress_check.sv)
FILES_sw_hbl_pair_tb := dv/hbl/tb/sw_hbl_bond.sv dv/hbl/tb/sw_hbl_pair_tb.sv $(PAIR_CHECKS)

fields    = $(subst :, ,$(1))
ALL_RUNS := $(BOND_RUNS) $(PAIR_RUNS)
RUNS     := $(if $(strip $(TEST)),$(foreach r,$(ALL_RUNS),$(if $(filter $(TEST),$(word 1,$(call fields,$(r)))),$(r))),$(ALL_RUNS))
RUN_ROOT := $(BUILD_DIR)/$(SIM)
run_dir   = $(RUN_ROOT)/$(word 1,$(call fields,$(1)))

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: test model bond pair clean sim-run FORCE

test: model $(foreach r,$(RUNS),$(call run_dir,$(r))/status)
	@test -n "$(strip $(RUNS))" || { echo "no run named $(TEST)"; exit 1; }
	@$(PYTHON) $(ROOT)/dv/results.py --summary --known "$(KNOWN_ISSUES)" \
	  $(if $(strip $(TEST)),,--pytest $(BUILD_DIR)/model) \
	  $(foreach r,$(RUNS),$(call run_dir,$(r)))

bond: $(foreach r,$(BOND_RUNS),$(call run_dir,$(r))/status)
	@$(PYTHON) $(ROOT)/dv/results.py --summary $(foreach r,$(BOND_RUNS),$(call run_dir,$(r)))

pair: $(foreach r,$(PAIR_RUNS),$(call run_dir,$(r))/status)
	@$(PYTHON) $(ROOT)/dv/results.py --summary --known "$(KNOWN_ISSUES)" \
	  $(foreach r,$(PAIR_RUNS),$(call run_dir,$(r)))

model:
	@mkdir -p $(BUILD_DIR)/model
	@cd $(HBL_DIR)/model && $(PYTHON) -m pytest -q -p no:cacheprovider . \
	  --junitxml=$(BUILD_DIR)/model/results.xml > $(BUILD_DIR)/model/pytest.log 2>&1; \
	  tail -n 1 $(BUILD_DIR)/model/pytest.log

clean:
	rm -rf $(BUILD_DIR)

# $(1): name top seed
define run_rule
$(RUN_ROOT)/$(word 1,$(1))/status: FORCE
	@$$(MAKE) --no-print-directory sim-run RUN=$(word 1,$(1)) R_TOP=$(word 2,$(1)) \
	  R_SEED=$(or $(SEED),$(word 3,$(1)))
endef
$(foreach r,$(ALL_RUNS),$(eval $(call run_rule,$(call fields,$(r)))))

# -----------------------------------------------------------------------------
# One simulation per run folder
# -----------------------------------------------------------------------------
# The half's file list names files from the repository root, so it is turned
# into absolute paths. A missing file list fails the build, and so the run.
define write_filelist
echo "+incdir+$(ROOT)/rtl" > $(1); \
if [ "$(R_TOP)" = sw_hbl_pair_tb ]; then \
  grep -v '^+incdir' $(PAIR_FILELIST) | sed -e 's|^rtl/|$(ROOT)/rtl/|' >> $(1) || exit 1; \
fi; \
for f in $(FILES_$(R_TOP)); do echo "$(ROOT)/$$f" >> $(1); done
endef

sim-run: RUN_DIR = $(RUN_ROOT)/$(RUN)
sim-run: SIM_FILELIST = $(RUN_DIR)/files.f
sim-run: SIM_SOURCES =
sim-run: SIM_TOP = $(R_TOP)
sim-run: SIM_PARAMS =
sim-run: SIM_SEED = $(R_SEED)
sim-run: SIM_RANDOM_INIT = 0
sim-run:
	@rm -rf $(RUN_DIR) && mkdir -p $(RUN_DIR)
	@$(call write_filelist,$(SIM_FILELIST))
	@echo "run $(RUN) seed $(R_SEED) on $(SIM)"
	@start=$$(date +%s); \
	export COCOTB_TEST_MODULES=$(MODULE_$(R_TOP)) \
	  COCOTB_TEST_FILTER='(^|\.)test_$(RUN)$$' \
	  COCOTB_TOPLEVEL=$(SIM_TOP) \
	  COCOTB_RESULTS_FILE=$(RUN_DIR)/results.xml \
	  COCOTB_RANDOM_SEED=$(R_SEED) \
	  PYGPI_PYTHON_BIN=$$(cocotb-config --python-bin) \
	  GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	  PYTHONPATH=$(HBL_DIR)/tests:$(HBL_DIR)/model:$$PYTHONPATH \
	  HBL_SEED=$(R_SEED); \
	$(sim_run_$(SIM)); \
	echo $$(( $$(date +%s) - start )) > $(RUN_DIR)/seconds; times > $(RUN_DIR)/times
	@$(PYTHON) $(ROOT)/dv/results.py --status $(RUN_DIR)

# -----------------------------------------------------------------------------
# Verilator with cocotb over VPI, one build per top shared by its runs
# -----------------------------------------------------------------------------
COCOTB_LIB_DIR  = $(shell cocotb-config --lib-dir)
VERILATOR_MAIN  = $(shell cocotb-config --share)/lib/verilator/verilator.cpp
VL_THREADS      = $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),1,2)
VL_BUILD        = $(BUILD_DIR)/verilator/$(R_TOP)
# The generated C++ of a pair is large, so it is split and compiled without
# optimization, as the mesh builds are
VL_CXX_OPT      = -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --output-split 20000
VERILATOR_FLAGS = -cc --exe --build -j $(VL_THREADS) --vpi --public-flat-rw --assert $(VL_CXX_OPT) \
  --timescale 1ns/1ps --x-assign unique --x-initial unique -Wno-fatal -Wno-lint -Wno-style \
  --prefix Vtop -o Vtop -Mdir $(VL_BUILD)/obj \
  $(if $(filter 1,$(LINE_COVERAGE)),--coverage-line --coverage-user) \
  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator"

# A run rebuilds only when the shared build is missing, under a lock
sim_run_verilator = mkdir -p $(VL_BUILD) && cd $(RUN_DIR) && \
  { flock $(VL_BUILD).lock bash -c 'test -x $(VL_BUILD)/obj/Vtop || verilator $(VERILATOR_FLAGS) \
      --top-module $(SIM_TOP) -f $(SIM_FILELIST) $(VERILATOR_MAIN)' > build.log 2>&1 \
    || { tail -20 build.log; false; }; } \
  && $(VL_BUILD)/obj/Vtop +verilator+seed+$(SIM_SEED) > sim.log 2>&1; \
  echo $$? > sim.rc

FORCE:
