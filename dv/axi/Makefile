# =============================================================================
# Makefile : AXI5 network interface model tests and mesh regression
# =============================================================================

SHELL     := /bin/bash
ROOT      := $(abspath ../..)
AXI_DIR   := $(ROOT)/dv/axi
BUILD     ?= $(ROOT)/build
BUILD_DIR ?= $(BUILD)/axi
PYTHON    ?= python3

# -----------------------------------------------------------------------------
# Run selection
# -----------------------------------------------------------------------------
TEST  ?=
MESH  ?= 2x2x2
SEED  ?= 1
POOLS ?= default
SIM   ?=
LINE_COVERAGE ?= 0

include $(ROOT)/tools/sim.mk

ifeq ($(strip $(SIM)),)
SIM := $(SIM_DEFAULT)
endif

# -----------------------------------------------------------------------------
# Verilator through cocotb's own makefiles (SIM=verilator)
# -----------------------------------------------------------------------------
# One build per mesh and pool configuration, shared by its runs under a lock
COCOTB_MAKEFILES = $(shell cocotb-config --makefiles)

# Under make -j the C++ compile takes its slots from make, and Verilator's own
# step runs on one thread. Alone, both use three.
VL_THREADS     := $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),1,3)
VL_CXX_JOBS    := $(if $(filter -j% --jobserver%,$(MAKEFLAGS)),,-j 3)
VERILATOR_ARGS := --assert -Wno-fatal -Wno-lint -Wno-style -Wno-MULTIDRIVEN -j $(VL_THREADS) \
  $(if $(filter 1,$(LINE_COVERAGE)),--coverage-line --coverage-user)
VL_CXX_OPT     := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
VL_BUILD        = $(BUILD_DIR)/verilator/$(R_MESH)_$(R_POOLS)
VL_MAKE         = $(MAKE) -s -f $(COCOTB_MAKEFILES)/Makefile.sim SIM=verilator \
  TOPLEVEL_LANG=verilog COCOTB_TOPLEVEL=$(SIM_TOP) SIM_BUILD=$(VL_BUILD) \
  VERILOG_SOURCES="$$(grep -v '^+incdir' $(SIM_FILELIST) | tr '\n' ' ')" \
  EXTRA_ARGS="+incdir+$(ROOT)/rtl $(addprefix -G,$(SIM_PARAMS)) $(VERILATOR_ARGS)" \
  BUILD_ARGS="$(VL_CXX_OPT) $(VL_CXX_JOBS)"

sim_run_verilator = mkdir -p $(VL_BUILD) && cd $(RUN_DIR) && \
  flock $(VL_BUILD).lock $(VL_MAKE) $(VL_BUILD)/Vtop > build.log 2>&1 && \
  $(VL_MAKE) > sim.log 2>&1; echo $$? > sim.rc

COCOTB_MODULES := axi_traffic,axi_errors,axi_reset,axi_perf,axi_master_ram,axi_order_rules
SIM_TOP        := sw_axi_mesh_tb
TB_FILELIST    := $(ROOT)/dv/tb/sw_axi_mesh_tb.f

# Pool parameters of each configuration; min is the smallest the datasheet allows
POOL_PARAMS_default :=
POOL_PARAMS_min     := RD_RECORDS=2 WR_RECORDS=2 RD_TAGS=2 WR_TAGS=2 CPL_ENTRIES=4

# -----------------------------------------------------------------------------
# Regression on 2x2x2: test:mesh:seed:pools
# -----------------------------------------------------------------------------
REGRESSION := \
  smoke:2x2x2:1:default \
  burst_types:2x2x2:2:default \
  long_bursts:2x2x2:3:default \
  long_bursts:2x2x2:3:min \
  random_traffic:2x2x2:4:default \
  random_traffic:2x2x2:5:min \
  backpressure:2x2x2:6:default \
  same_id_streams:2x2x2:7:default \
  hazards:2x2x2:8:default \
  single_id_reuse:2x2x2:9:min \
  single_id_reuse:2x2x2:9:default \
  fixed_writes:2x2x2:10:default \
  fixed_writes:2x2x2:10:min \
  local_errors:2x2x2:11:default \
  memory_errors:2x2x2:12:default \
  registers:2x2x2:13:default \
  reset_traffic:2x2x2:14:default \
  reset_first_cycle:2x2x2:15:default \
  wakeup:2x2x2:16:default \
  master_ram:2x2x2:17:default \
  hotspot:2x2x2:18:default \
  long_backpressure:2x2x2:21:default \
  long_backpressure:2x2x2:22:min \
  hotspot:2x2x2:19:min \
  backpressure:2x2x2:20:min \
  zero_load:2x2x2:1:default \
  hazard_hold:2x2x2:23:default \
  hazard_aw_hold:2x2x2:28:default \
  hazard_release:2x2x2:29:default \
  class0_turn:2x2x2:24:default \
  error_collisions:2x2x2:25:default \
  unmatched_response:2x2x2:26:default \
  write_response_no_data:2x2x2:27:default

# Runs that fail against the datasheet and stay in as known issues, each with
# a line in the known issues of the test plan
KNOWN_ISSUES ?=

# Targets on 4x4x4 (make perf)
PERF_RUNS := \
  read_throughput:4x4x4:1:default \
  write_throughput:4x4x4:1:default \
  zero_load:4x4x4:1:default
PERF_KNOWN_ISSUES ?=

SINGLE   := $(TEST):$(MESH):$(SEED):$(POOLS)
fields    = $(subst :, ,$(1))
run_name  = $(subst :,_,$(1))
RUNS     := $(sort $(REGRESSION) $(PERF_RUNS) $(if $(strip $(TEST)),$(SINGLE)))
RUN_ROOT := $(BUILD_DIR)/run/$(SIM)

# -----------------------------------------------------------------------------
# Targets
# -----------------------------------------------------------------------------
.PHONY: test regression model single perf clean FORCE

ifeq ($(strip $(TEST)),)
test: regression
else
test: single
endif

regression: model $(foreach r,$(REGRESSION),$(RUN_ROOT)/$(call run_name,$(r))/status)
	@$(PYTHON) $(ROOT)/dv/results.py --summary --known "$(KNOWN_ISSUES)" \
	  --pytest $(BUILD_DIR)/model $(foreach r,$(REGRESSION),$(RUN_ROOT)/$(call run_name,$(r)))

single: $(RUN_ROOT)/$(call run_name,$(SINGLE))/status
	@$(PYTHON) $(ROOT)/dv/results.py --summary $(RUN_ROOT)/$(call run_name,$(SINGLE))

perf: $(foreach r,$(PERF_RUNS),$(RUN_ROOT)/$(call run_name,$(r))/status)
	@$(PYTHON) $(ROOT)/dv/results.py --summary --known "$(PERF_KNOWN_ISSUES)" \
	  $(foreach r,$(PERF_RUNS),$(RUN_ROOT)/$(call run_name,$(r)))
	@grep -h '^target' $(foreach r,$(PERF_RUNS),$(RUN_ROOT)/$(call run_name,$(r))/sim.log) || true

model:
	@mkdir -p $(BUILD_DIR)/model
	@cd $(AXI_DIR) && $(PYTHON) -m pytest -q -p no:cacheprovider . \
	  --junitxml=$(BUILD_DIR)/model/results.xml > $(BUILD_DIR)/model/pytest.log 2>&1; \
	  tail -n 1 $(BUILD_DIR)/model/pytest.log

clean:
	rm -rf $(BUILD_DIR)

# -----------------------------------------------------------------------------
# One simulation per run folder
# -----------------------------------------------------------------------------
# $(1): test mesh seed pools
define run_rule
$(RUN_ROOT)/$(subst $(eval) ,_,$(1))/status: FORCE
	@$$(MAKE) --no-print-directory sim-run RUN=$(subst $(eval) ,_,$(1)) \
	  R_TEST=$(word 1,$(1)) R_MESH=$(word 2,$(1)) R_SEED=$(word 3,$(1)) R_POOLS=$(word 4,$(1))
endef
$(foreach r,$(RUNS),$(eval $(call run_rule,$(call fields,$(r)))))

# One Verilator build per configuration is made before its runs start, so that
# no run holds a job slot while it waits for the build. A failed build lets
# its runs go on, and each run fails on its own build log.
vl_config = $(word 2,$(1))_$(word 4,$(1))

define build_rule
$(RUN_ROOT)/$(subst $(eval) ,_,$(1))/status: $(BUILD_DIR)/verilator/$(call vl_config,$(1)).built
endef

define config_rule
$(BUILD_DIR)/verilator/$(call vl_config,$(1)).built:
	@$$(MAKE) --no-print-directory sim-build RUN=build_$(call vl_config,$(1)) \
	  R_TEST=$(word 1,$(1)) R_MESH=$(word 2,$(1)) R_SEED=$(word 3,$(1)) R_POOLS=$(word 4,$(1))
endef

ifeq ($(SIM),verilator)
VL_CONFIGS := $(sort $(foreach r,$(RUNS),$(call vl_config,$(call fields,$(r)))))
$(foreach r,$(RUNS),$(eval $(call build_rule,$(call fields,$(r)))))
$(foreach c,$(VL_CONFIGS),$(eval $(call config_rule,$(call fields,$(firstword \
  $(foreach r,$(RUNS),$(if $(filter $(c),$(call vl_config,$(call fields,$(r)))),$(r))))))))
endif

mesh_dim = $(word $(2),$(subst x, ,$(1)))

# Nested file lists are flattened into one list of absolute paths
define flatten_filelist
while read -r line; do \
  case "$$line" in \
    -f\ *) sed -e 's|^+incdir+rtl|+incdir+$(ROOT)/rtl|' -e 's|^rtl/|$(ROOT)/rtl/|' \
             -e 's|^dv/|$(ROOT)/dv/|' $(ROOT)/$${line#-f };; \
    dv/*|rtl/*) echo "$(ROOT)/$$line";; \
    *) echo "$$line";; \
  esac; \
done < $(1) | awk '!seen[$$0]++' > $(2)
endef

.PHONY: sim-run sim-build
sim-run: RUN_DIR = $(RUN_ROOT)/$(RUN)
sim-build: RUN_DIR = $(BUILD_DIR)/verilator/$(RUN)
sim-run sim-build: SIM_FILELIST = $(RUN_DIR)/files.f
sim-run sim-build: SIM_SOURCES =
sim-run sim-build: SIM_SEED = $(R_SEED)
sim-run sim-build: SIM_RANDOM_INIT = 0
sim-run sim-build: SIM_PARAMS = MX=$(call mesh_dim,$(R_MESH),1) MY=$(call mesh_dim,$(R_MESH),2) \
  MZ=$(call mesh_dim,$(R_MESH),3) $(POOL_PARAMS_$(R_POOLS))

sim-build:
	@rm -rf $(RUN_DIR) && mkdir -p $(RUN_DIR) $(VL_BUILD)
	@$(call flatten_filelist,$(TB_FILELIST),$(SIM_FILELIST))
	@echo "build $(R_MESH)_$(R_POOLS) on verilator"
	@start=$$(date +%s); cd $(RUN_DIR) && \
	  { flock $(VL_BUILD).lock $(VL_MAKE) $(VL_BUILD)/Vtop > build.log 2>&1 \
	    || echo "build $(R_MESH)_$(R_POOLS) failed, see $(RUN_DIR)/build.log"; }; \
	  echo $$(( $$(date +%s) - start )) > seconds; times > times
	@touch $(VL_BUILD).built
sim-run:
	@rm -rf $(RUN_DIR) && mkdir -p $(RUN_DIR)
	@$(call flatten_filelist,$(TB_FILELIST),$(SIM_FILELIST))
	@echo "run $(RUN) on $(SIM)"
	@start=$$(date +%s); \
	export COCOTB_TEST_MODULES=$(COCOTB_MODULES) \
	  COCOTB_TEST_FILTER='[.]$(R_TEST)$$' \
	  COCOTB_TOPLEVEL=$(SIM_TOP) \
	  COCOTB_RESULTS_FILE=$(RUN_DIR)/results.xml \
	  COCOTB_RANDOM_SEED=$(R_SEED) \
	  PYGPI_PYTHON_BIN=$$(cocotb-config --python-bin) \
	  GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	  PYTHONPATH=$(AXI_DIR)/tests:$(AXI_DIR):$$PYTHONPATH \
	  AXI_MESH=$(R_MESH) AXI_SEED=$(R_SEED) AXI_POOLS=$(R_POOLS) \
	  AXI_ROOT=$(ROOT); \
	$(sim_run_$(SIM)); \
	echo $$(( $$(date +%s) - start )) > $(RUN_DIR)/seconds; times > $(RUN_DIR)/times
	@$(PYTHON) $(ROOT)/dv/results.py --status $(RUN_DIR)
