# =============================================================================
# sw_axi_rd.mk : unit testbench of the AXI5 NI read path
# =============================================================================

ROOT      := $(abspath ../..)
UNIT_DIR  := $(ROOT)/dv/unit
BUILD_DIR ?= $(ROOT)/build/unit_axi_rd
PYTHON    ?= python3

SEED ?= 1
SIM  ?=
ONLY ?=

include $(ROOT)/tools/sim.mk

ifeq ($(strip $(SIM)),)
SIM := $(SIM_DEFAULT)
endif

CHAIN_FILE ?= $(ROOT)/rtl/sw_axi_order_chain.sv

RD_FILES := \
  $(ROOT)/rtl/sw_pkg.sv \
  $(ROOT)/rtl/sw_axi_pkg.sv \
  $(ROOT)/rtl/sw_axi_rd_pkg.sv \
  $(ROOT)/dv/models/fakeregfile_128x64.sv \
  $(ROOT)/rtl/sw_axi_rf.sv \
  $(CHAIN_FILE) \
  $(ROOT)/rtl/sw_axi_rd_table.sv \
  $(ROOT)/rtl/sw_axi_rd_req.sv \
  $(ROOT)/rtl/sw_axi_rd_ret.sv \
  $(ROOT)/rtl/sw_axi_rd_path.sv

# -----------------------------------------------------------------------------
# Runs: test filter, top parameters and defines of each
# -----------------------------------------------------------------------------
RUNS := rd_default rd_small rd_unmatched

FILTER_rd_default := test_rd_(latency|cut|out_of_order|long_bursts|errors|hazard|throughput|reset|chain_reuse|tag_order|hazard_back_to_back|alloc_at_rlast)$$
PARAMS_rd_default := MX=4 MY=4 MZ=4 RD_RECORDS=16 RD_TAGS=32

FILTER_rd_small := test_rd_(latency|cut|out_of_order|long_bursts|errors|hazard|reset|chain_reuse|tag_order|hazard_back_to_back|alloc_at_rlast)$$
PARAMS_rd_small := MX=4 MY=4 MZ=4 RD_RECORDS=2 RD_TAGS=2

# The unmatched-response assertion is off where such responses are injected
FILTER_rd_unmatched  := test_rd_unmatched$$
PARAMS_rd_unmatched  := MX=4 MY=4 MZ=4 RD_RECORDS=16 RD_TAGS=32
DEFINES_rd_unmatched := SW_AXI_ALLOW_UNMATCHED

SELECTED := $(if $(strip $(ONLY)),$(filter $(ONLY),$(RUNS)),$(RUNS))

.PHONY: test clean sim-run FORCE

test: $(foreach r,$(SELECTED),$(BUILD_DIR)/$(SIM)/$(r)/status)
	@$(PYTHON) $(ROOT)/dv/results.py --summary --known "" \
	  $(foreach r,$(SELECTED),$(BUILD_DIR)/$(SIM)/$(r))

clean:
	rm -rf $(BUILD_DIR)

$(BUILD_DIR)/$(SIM)/%/status: FORCE
	@$(MAKE) --no-print-directory -f sw_axi_rd.mk sim-run RUN=$*

# -----------------------------------------------------------------------------
# One simulation per run folder
# -----------------------------------------------------------------------------
sim-run: RUN_DIR = $(BUILD_DIR)/$(SIM)/$(RUN)
sim-run: SIM_FILELIST = $(RUN_DIR)/files.f
sim-run: SIM_SOURCES = $(UNIT_DIR)/tb/sw_axi_rd_path_tb.sv
sim-run: SIM_TOP = sw_axi_rd_path_tb
sim-run: SIM_PARAMS = $(PARAMS_$(RUN))
sim-run: SIM_SEED = $(SEED)
sim-run: SIM_RANDOM_INIT = 0
sim-run:
	@rm -rf $(RUN_DIR) && mkdir -p $(RUN_DIR)
	@echo "+incdir+$(ROOT)/rtl" > $(SIM_FILELIST)
	@for d in $(DEFINES_$(RUN)); do echo "+define+$$d" >> $(SIM_FILELIST); done
	@for f in $(RD_FILES); do echo "$$f" >> $(SIM_FILELIST); done
	@echo "run $(RUN) on $(SIM)"
	@start=$$(date +%s); \
	export COCOTB_TEST_MODULES=sw_axi_rd_test \
	  COCOTB_TEST_FILTER='$(FILTER_$(RUN))' \
	  COCOTB_TOPLEVEL=$(SIM_TOP) \
	  COCOTB_RESULTS_FILE=$(RUN_DIR)/results.xml \
	  COCOTB_RANDOM_SEED=$(SEED) \
	  PYGPI_PYTHON_BIN=$$(cocotb-config --python-bin) \
	  GPI_USERS="$$(cocotb-config --libpython);$$(cocotb-config --pygpi-entry-point)" \
	  PYTHONPATH=$(UNIT_DIR):$$PYTHONPATH \
	  UNIT_PARAMS="$(SIM_PARAMS)" UNIT_SEED=$(SEED); \
	$(sim_run_$(SIM)); \
	echo $$(( $$(date +%s) - start )) > $(RUN_DIR)/seconds
	@$(PYTHON) $(ROOT)/dv/results.py --status $(RUN_DIR)

# -----------------------------------------------------------------------------
# Verilator with cocotb over VPI, from a random initial state
# -----------------------------------------------------------------------------
COCOTB_LIB_DIR  = $(shell cocotb-config --lib-dir)
VERILATOR_MAIN  = $(shell cocotb-config --share)/lib/verilator/verilator.cpp
VERILATOR_FLAGS = -cc --exe --build -j 2 --vpi --public-flat-rw --assert \
  --timescale 1ns/1ps --x-assign unique --x-initial unique -Wno-fatal \
  --prefix Vtop -o Vtop -Mdir obj \
  -LDFLAGS "-Wl,-rpath,$(COCOTB_LIB_DIR) -L$(COCOTB_LIB_DIR) -lcocotbvpi_verilator"

sim_run_verilator = cd $(RUN_DIR) && { verilator $(VERILATOR_FLAGS) --top-module $(SIM_TOP) \
  $(addprefix -G,$(SIM_PARAMS)) -f $(SIM_FILELIST) $(SIM_SOURCES) $(VERILATOR_MAIN) \
  > build.log 2>&1 || { tail -20 build.log; false; }; } \
  && ./obj/Vtop +verilator+seed+$(SIM_SEED) +verilator+rand+reset+2 > sim.log 2>&1; \
  echo $$? > sim.rc

FORCE:
