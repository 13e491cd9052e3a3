# =============================================================================
# Makefile : model tests and top-level cocotb regression
# =============================================================================

ROOT      := $(abspath ..)
DV_DIR    := $(ROOT)/dv
BUILD_DIR ?= $(ROOT)/build/dv
PYTHON    ?= python3

# -----------------------------------------------------------------------------
# Run selection
# -----------------------------------------------------------------------------
TEST          ?=
MESH          ?= 2x2x2
SEED          ?= 1
SIM           ?=
THERMAL_EN    ?= 1
NONMINIMAL_EN ?= 1
RANDOM_INIT   ?= 0
LINE_COVERAGE ?= 0

include $(ROOT)/tools/sim.mk

# The team's simulator is named in the tool folder; SIM=verilator selects the
# open simulator, which also measures coverage
ifeq ($(strip $(SIM)),)
SIM := $(SIM_DEFAULT)
endif

COCOTB_MODULES := top_traffic,top_ni,top_reset,top_thermal,top_regs,top_perf,top_faults,top_cover,top_class
COCOTB_MAKEFILES = $(shell cocotb-config --makefiles)
SIM_TOP        := sw_mesh_tb
RTL_FILELIST   ?= $(ROOT)/rtl/sw_mesh.f
TB_SOURCES     ?= $(DV_DIR)/tb/sw_mesh_tb.sv

# Runs of the node testbench, named in NODE_REGRESSION below
NODE_MODULES   := top_node,top_regs
NODE_TOP       := sw_node_tb
NODE_FILELIST  ?= $(ROOT)/rtl/sw_node.f
NODE_SOURCES   ?= $(DV_DIR)/tb/sw_node_tb.sv

# -----------------------------------------------------------------------------
# Verilator through cocotb's own makefiles
# -----------------------------------------------------------------------------
# One build per mesh and option set, shared by its runs under a lock. The build
# always allows a random start state; the plusarg of the run selects it.
# Under make -j the C++ compile takes its slots from make, and Verilator's own
# step runs on one thread, so that no job uses more cores than it holds.
# Alone, both use three.
VL_THREADS     := $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),1,3)
VL_CXX_JOBS    := $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j 3)
VERILATOR_ARGS := --assert --x-assign unique --x-initial unique -Wno-fatal -Wno-lint \
  -Wno-style -Wno-MULTIDRIVEN -j $(VL_THREADS) $(if $(filter 1,$(LINE_COVERAGE)),--coverage-line --coverage-user)
# The generated C++ of a mesh is large, so it is compiled without optimization
VL_CXX_OPT     := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
VL_CONFIG       = $(R_MESH)_t$(R_THERMAL)n$(R_NONMIN)
VL_BUILD        = $(BUILD_DIR)/verilator/$(VL_CONFIG)
VL_MAKE         = $(MAKE) -s -f $(COCOTB_MAKEFILES)/Makefile.sim SIM=verilator \
  TOPLEVEL_LANG=verilog COCOTB_TOPLEVEL=$(SIM_TOP) SIM_BUILD=$(VL_BUILD) \
  VERILOG_SOURCES="$$(grep -v '^+incdir' $(SIM_FILELIST) | tr '\n' ' ') $(SIM_SOURCES)" \
  EXTRA_ARGS="+incdir+$(ROOT)/rtl $(addprefix -G,$(SIM_PARAMS)) $(VERILATOR_ARGS)" \
  BUILD_ARGS="$(VL_CXX_OPT) $(VL_CXX_JOBS)" \
  COCOTB_PLUSARGS="$(if $(filter 1,$(SIM_RANDOM_INIT)),+verilator+rand+reset+2 +verilator+seed+$(SIM_SEED))"

sim_run_verilator = mkdir -p $(VL_BUILD) && cd $(RUN_DIR) && \
  flock $(VL_BUILD).lock $(VL_MAKE) $(VL_BUILD)/Vtop > build.log 2>&1 && \
  $(VL_MAKE) > sim.log 2>&1; echo $$? > sim.rc

# -----------------------------------------------------------------------------
# Regression: test:mesh:seed:thermal:nonminimal:random_init
# -----------------------------------------------------------------------------
REGRESSION := \
  mesh_uniform:2x2x2:1:1:1:0 \
  mesh_uniform:4x4x4:11:1:1:0 \
  mesh_uniform:2x2x2:3:0:1:0 \
  mesh_uniform:2x2x2:5:1:0:0 \
  latency:4x4x4:1:1:1:0 \
  stream:2x2x2:1:1:1:0 \
  saturation:4x4x4:1:1:1:0 \
  transpose:4x4x4:2:1:1:0 \
  hotspot:4x4x4:3:1:1:0 \
  ni_errors:2x2x2:1:1:1:0 \
  ni_errors:2x2x2:1:0:1:0 \
  vc_park:2x2x2:1:1:1:0 \
  vc_contention:2x2x2:4:1:1:0 \
  source_pause:2x2x2:1:1:1:0 \
  reset_traffic:2x2x2:6:1:1:0 \
  reset_first_cycle:2x2x2:1:1:1:0 \
  random_init:2x2x2:7:1:1:1 \
  apb_registers:2x2x2:1:1:1:0 \
  apb_registers:2x2x2:1:0:1:0 \
  temperature:2x2x2:1:1:1:0 \
  drain_latency:2x2x2:1:1:1:0 \
  drain_latency:4x4x4:2:1:1:0 \
  flip_corners:2x2x2:1:1:1:0 \
  throttle:2x2x2:1:1:1:0 \
  thermal_loop:2x2x2:1:1:1:0 \
  drain_while_dropping:2x2x2:1:1:1:0 \
  drain_while_dropping:4x4x4:2:1:1:0 \
  reset_thermal:2x2x2:1:1:1:0 \
  flip_no_stall:2x2x2:1:1:1:0 \
  thermal_throttle_loop:2x2x2:1:1:1:0 \
  drain_backpressure:2x2x2:1:1:1:0 \
  drain_backpressure:4x4x4:2:1:1:0 \
  flip_corners:2x2x2:1:1:0:0 \
  thermal_loop:2x2x2:1:1:0:0 \
  last_max:2x2x2:1:1:1:0 \
  reg_simultaneous:2x2x2:1:1:1:0 \
  reg_held_sample:2x2x2:1:1:1:0 \
  w1c_runt_stream:2x2x2:1:1:1:0 \
  err_saturation:2x2x2:1:1:1:0 \
  vc_park_deep:2x2x2:1:1:1:0 \
  vc_park_deep:2x2x2:1:0:1:0 \
  class_ready_sweep:2x2x2:1:1:1:0 \
  flip_transient:4x4x4:1:1:1:0 \
  drain_tile_hold:2x2x2:1:1:1:0 \
  space_source:2x2x2:1:1:1:0

# Node testbench runs; the mesh size sets the node's parameters
NODE_REGRESSION := \
  node_first_cycle:2x2x2:1:1:1:0 \
  node_credits:2x2x2:1:1:1:0 \
  node_reset_traffic:2x2x2:2:1:1:0 \
  node_err_long:2x2x2:1:1:1:0
NODE_TESTS      := $(foreach r,$(NODE_REGRESSION),$(firstword $(subst :, ,$(r))))
REGRESSION      += $(NODE_REGRESSION)

# Runs that fail against the specification and stay in as known issues, each
# with a line in the known-issues list of the test plan
KNOWN_ISSUES ?=

# Performance runs on 4x4x4, outside the regression because each takes minutes
# (make perf). The saturation runs print the bandwidth-loss breakdown.
PERF_RUNS := \
  saturation:4x4x4:11:1:1:0 \
  saturation:4x4x4:12:1:1:0 \
  saturation:4x4x4:13:1:1:0 \
  saturation:4x4x4:14:1:1:0 \
  saturation:4x4x4:15:1:1:0 \
  load_sweep:4x4x4:11:1:1:0 \
  saturation_thb:4x4x4:11:1:1:0
PERF_KNOWN_ISSUES ?= saturation_4x4x4_12_1_1_0 saturation_4x4x4_15_1_1_0

SINGLE    := $(TEST):$(MESH):$(SEED):$(THERMAL_EN):$(NONMINIMAL_EN):$(RANDOM_INIT)
fields     = $(subst :, ,$(1))
run_name   = $(subst :,_,$(1))
RUNS      := $(sort $(REGRESSION) $(PERF_RUNS) $(if $(strip $(TEST)),$(SINGLE)))

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: test regression model single coverage-runs perf clean FORCE

ifeq ($(strip $(TEST)),)
test: regression
else
test: single
endif

# Make starts runs in the order of their list, so the 4x4x4 runs and the runs
# that step the error counters to saturation, the longest, go first
LONG_TESTS := node_err_long err_saturation reg_simultaneous
LONG_RUNS   = $(foreach r,$(1),$(if $(filter $(LONG_TESTS),$(word 1,$(call fields,$(r)))),$(r))) \
  $(foreach r,$(1),$(if $(filter 4x4x4,$(word 2,$(call fields,$(r)))),$(r)))
LONG_FIRST  = $(call LONG_RUNS,$(1)) $(filter-out $(call LONG_RUNS,$(1)),$(1))

regression: $(foreach r,$(call LONG_FIRST,$(REGRESSION)),$(BUILD_DIR)/run/$(SIM)/$(call run_name,$(r))/status) model
	@$(PYTHON) $(DV_DIR)/results.py --summary --known "$(KNOWN_ISSUES)" \
	  --pytest $(BUILD_DIR)/model $(foreach r,$(REGRESSION),$(BUILD_DIR)/run/$(SIM)/$(call run_name,$(r)))

single: $(BUILD_DIR)/run/$(SIM)/$(call run_name,$(SINGLE))/status
	@$(PYTHON) $(DV_DIR)/results.py --summary $(BUILD_DIR)/run/$(SIM)/$(call run_name,$(SINGLE))

perf: $(foreach r,$(PERF_RUNS),$(BUILD_DIR)/run/$(SIM)/$(call run_name,$(r))/status)
	@$(PYTHON) $(DV_DIR)/results.py --summary --known "$(PERF_KNOWN_ISSUES)" \
	  $(foreach r,$(PERF_RUNS),$(BUILD_DIR)/run/$(SIM)/$(call run_name,$(r)))

# Runs of the coverage measurement: every 2x2x2 run of the regression. The
# first run of each build is listed first, so that all builds start together,
# and the runs of the default mesh build, which takes longest, come last.
# The runs that step the error counters to saturation are left out: under
# Verilator err_saturation had not ended after nine minutes, and the
# saturation carries no coverage point of its own. reg_simultaneous takes 18
# minutes under Verilator, and w1c_runt_stream hits its cover point.
COVERAGE_SKIP  := err_saturation node_err_long reg_simultaneous
COVERAGE_RUNS  := $(foreach r,$(REGRESSION),$(if $(filter 2x2x2,$(word 2,$(call fields,$(r)))),$(if $(filter $(COVERAGE_SKIP),$(word 1,$(call fields,$(r)))),,$(r))))
build_key       = $(if $(filter $(word 1,$(call fields,$(1))),$(NODE_TESTS)),node)_$(word 4,$(call fields,$(1)))$(word 5,$(call fields,$(1)))
BUILD_KEYS     := $(sort $(foreach r,$(COVERAGE_RUNS),$(call build_key,$(r))))
first_run       = $(firstword $(foreach r,$(COVERAGE_RUNS),$(if $(filter $(1),$(call build_key,$(r))),$(r))))
COVERAGE_FIRST := $(foreach k,$(BUILD_KEYS),$(call first_run,$(k)))
COVERAGE_REST  := $(filter-out $(COVERAGE_FIRST),$(COVERAGE_RUNS))
COVERAGE_ORDER := $(COVERAGE_FIRST) $(foreach k,$(filter-out _11,$(BUILD_KEYS)) $(filter _11,$(BUILD_KEYS)),\
  $(foreach r,$(COVERAGE_REST),$(if $(filter $(k),$(call build_key,$(r))),$(r))))

coverage-runs: $(foreach r,$(COVERAGE_ORDER),$(BUILD_DIR)/run/$(SIM)/$(call run_name,$(r))/status)
	@$(PYTHON) $(DV_DIR)/results.py --summary --known "$(KNOWN_ISSUES)" \
	  $(foreach r,$(COVERAGE_RUNS),$(BUILD_DIR)/run/$(SIM)/$(call run_name,$(r)))

model:
	@mkdir -p $(BUILD_DIR)/model
	@cd $(DV_DIR) && $(PYTHON) -m pytest -q -p no:cacheprovider tests \
	  --junitxml=$(BUILD_DIR)/model/results.xml > $(BUILD_DIR)/model/pytest.log 2>&1; \
	  tail -n 1 $(BUILD_DIR)/model/pytest.log

clean:
	rm -rf $(BUILD_DIR)

# -----------------------------------------------------------------------------
# One simulation per run folder
# -----------------------------------------------------------------------------
# $(1): test mesh seed thermal nonminimal random_init
define run_rule
$(BUILD_DIR)/run/$(SIM)/$(subst $(eval) ,_,$(1))/status: FORCE
	@$$(MAKE) --no-print-directory sim-run RUN=$(subst $(eval) ,_,$(1)) \
	  R_TEST=$(word 1,$(1)) R_MESH=$(word 2,$(1)) R_SEED=$(word 3,$(1)) \
	  R_THERMAL=$(word 4,$(1)) R_NONMIN=$(word 5,$(1)) R_RANDOM=$(word 6,$(1))
endef
$(foreach r,$(RUNS),$(eval $(call run_rule,$(call fields,$(r)))))

# One Verilator build per configuration is made before its runs start, so that
# no run holds a job slot while it waits for the build. A failed build lets
# its runs go on, and each run fails on its own build log.
vl_config = $(if $(filter $(word 1,$(1)),$(NODE_TESTS)),node_)$(word 2,$(1))_t$(word 4,$(1))n$(word 5,$(1))

define build_rule
$(BUILD_DIR)/run/verilator/$(subst $(eval) ,_,$(1))/status: $(BUILD_DIR)/verilator/$(call vl_config,$(1)).built
endef

define config_rule
$(BUILD_DIR)/verilator/$(call vl_config,$(1)).built:
	@$$(MAKE) --no-print-directory sim-build RUN=build_$(call vl_config,$(1)) \
	  R_TEST=$(word 1,$(1)) R_MESH=$(word 2,$(1)) R_SEED=$(word 3,$(1)) \
	  R_THERMAL=$(word 4,$(1)) R_NONMIN=$(word 5,$(1)) R_RANDOM=$(word 6,$(1))
endef

ifeq ($(SIM),verilator)
VL_CONFIGS := $(sort $(foreach r,$(RUNS),$(call vl_config,$(call fields,$(r)))))
$(foreach r,$(RUNS),$(eval $(call build_rule,$(call fields,$(r)))))
$(foreach c,$(VL_CONFIGS),$(eval $(call config_rule,$(call fields,$(firstword \
  $(foreach r,$(RUNS),$(if $(filter $(c),$(call vl_config,$(call fields,$(r)))),$(r))))))))
endif

mesh_dim = $(word $(2),$(subst x, ,$(1)))

.PHONY: sim-run sim-build
sim-run: RUN_DIR = $(BUILD_DIR)/run/$(SIM)/$(RUN)
sim-build: RUN_DIR = $(BUILD_DIR)/verilator/$(RUN)
sim-run sim-build: SIM_FILELIST = $(RUN_DIR)/files.f
sim-run sim-build: NODE_RUN = $(filter $(R_TEST),$(NODE_TESTS))
sim-run sim-build: SIM_TOP = $(if $(NODE_RUN),$(NODE_TOP),sw_mesh_tb)
sim-run sim-build: SIM_SOURCES = $(if $(NODE_RUN),$(NODE_SOURCES),$(TB_SOURCES))
sim-run sim-build: RUN_FILELIST = $(if $(NODE_RUN),$(NODE_FILELIST),$(RTL_FILELIST))
sim-run sim-build: RUN_MODULES = $(if $(NODE_RUN),$(NODE_MODULES),$(COCOTB_MODULES))
sim-run sim-build: VL_CONFIG = $(if $(NODE_RUN),node_)$(R_MESH)_t$(R_THERMAL)n$(R_NONMIN)
sim-run sim-build: SIM_SEED = $(R_SEED)
sim-run sim-build: SIM_RANDOM_INIT = $(R_RANDOM)
sim-run sim-build: SIM_PARAMS = MX=$(call mesh_dim,$(R_MESH),1) MY=$(call mesh_dim,$(R_MESH),2) \
  MZ=$(call mesh_dim,$(R_MESH),3) THERMAL_EN=$(R_THERMAL) NONMINIMAL_EN=$(R_NONMIN)

sim-build:
	@rm -rf $(RUN_DIR) && mkdir -p $(RUN_DIR) $(VL_BUILD)
	@sed -e 's|^+incdir+rtl|+incdir+$(ROOT)/rtl|' -e 's|^rtl/|$(ROOT)/rtl/|' \
	  $(RUN_FILELIST) > $(SIM_FILELIST)
	@echo "build $(VL_CONFIG) on verilator"
	@start=$$(date +%s); cd $(RUN_DIR) && \
	  { flock $(VL_BUILD).lock $(VL_MAKE) $(VL_BUILD)/Vtop > build.log 2>&1 \
	    || echo "build $(VL_CONFIG) failed, see $(RUN_DIR)/build.log"; }; \
	  echo $$(( $$(date +%s) - start )) > seconds; times > times
	@touch $(VL_BUILD).built

sim-run:
	@rm -rf $(RUN_DIR) && mkdir -p $(RUN_DIR)
	@sed -e 's|^+incdir+rtl|+incdir+$(ROOT)/rtl|' -e 's|^rtl/|$(ROOT)/rtl/|' \
	  $(RUN_FILELIST) > $(SIM_FILELIST)
	@echo "run $(RUN) on $(SIM)"
	@start=$$(date +%s); \
	export COCOTB_TEST_MODULES=$(RUN_MODULES) \
	  COCOTB_TEST_FILTER='[.]$(R_TEST)$$' \
	  COCOTB_TOPLEVEL=$(SIM_TOP) \
	  COCOTB_RESULTS_FILE=$(RUN_DIR)/results.xml \
	  COCOTB_RANDOM_SEED=$(R_SEED) \
	  PYGPI_PYTHON_BIN=$$(cocotb-config --python-bin) \
	  GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	  PYTHONPATH=$(DV_DIR)/tests:$(DV_DIR)/model:$$PYTHONPATH \
	  SW_MESH=$(R_MESH) SW_SEED=$(R_SEED) SW_THERMAL_EN=$(R_THERMAL) \
	  SW_NONMINIMAL_EN=$(R_NONMIN) SW_RANDOM_INIT=$(R_RANDOM); \
	$(sim_run_$(SIM)); \
	echo $$(( $$(date +%s) - start )) > $(RUN_DIR)/seconds; times > $(RUN_DIR)/times
	@$(PYTHON) $(DV_DIR)/results.py --status $(RUN_DIR)
