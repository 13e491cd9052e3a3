# ============================================================================
# Makefile : unit-by-unit layout of the node
# ============================================================================

SHELL      := /bin/bash
PNR_DIR    := $(abspath .)
ROOT       := $(abspath ../..)
BUILD      ?= $(ROOT)/build
PNR_BUILD  := $(BUILD)/pnr
NUM_CORES  ?= 4

include $(ROOT)/syn/asap7.mk

# ----------------------------------------------------------------------------
# Units
# ----------------------------------------------------------------------------
UNITS ?= input_unit output_unit xbar ni regulation route_unit vc_alloc sw_alloc

TOP_input_unit  := sw_input_unit
TOP_output_unit := sw_output_unit
TOP_xbar        := sw_xbar
TOP_ni          := sw_ni
TOP_regulation  := sw_regulation
TOP_route_unit  := sw_route_unit
TOP_vc_alloc    := sw_vc_alloc
TOP_sw_alloc    := sw_sw_alloc

$(foreach unit,$(UNITS),$(if $(TOP_$(unit)),,$(error unknown unit $(unit))))

# ----------------------------------------------------------------------------
# Sources, constraints and libraries
# ----------------------------------------------------------------------------
FILE_LIST    := rtl/sw_node.f
SOURCE_ARGS  := -f $(FILE_LIST)
RTL_FILES    := $(addprefix $(ROOT)/,$(shell grep -v '^+' $(ROOT)/$(FILE_LIST)))

PNR_SDC        := $(PNR_DIR)/sw_unit.sdc
PNR_SYNTH_LIBS := $(ASAP7_SS_LIBS)
PNR_CHECK_LIBS := $(ASAP7_SS_LIBS)
PNR_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

include $(ROOT)/tools/pnr.mk

results_dir = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: all summary clean
.SECONDARY:

all: summary

summary: $(foreach unit,$(UNITS),$(PNR_BUILD)/$(unit)/equiv.done)
	set -o pipefail; python3 $(PNR_DIR)/summary.py $(PNR_BUILD) $(UNITS) \
	  | tee $(PNR_BUILD)/summary.txt

# Copy of the sources
# Every unit's synthesis and equivalence reference read one copy, so an edit
# made during the run cannot put units or their proofs out of step.
SOURCE_DIR := $(PNR_BUILD)/src

$(SOURCE_DIR)/copy.done: $(RTL_FILES)
	rm -rf $(SOURCE_DIR) && mkdir -p $(SOURCE_DIR)
	cp -r $(ROOT)/rtl $(SOURCE_DIR)/
	touch $@

# Synthesis of one unit
$(PNR_BUILD)/%/synth.done: $(SOURCE_DIR)/copy.done $(PNR_SDC)
	rm -rf $(PNR_BUILD)/$*/synth && mkdir -p $(PNR_BUILD)/$*/synth
	$(call pnr_synth,$(TOP_$*),$(PNR_BUILD)/$*/synth,$(SOURCE_DIR),$(SOURCE_ARGS))
	touch $@

# Layout from the netlist to GDS
# Old flow results are removed first, because the flow does not remake a
# stage whose netlist it was told to take as given.
$(PNR_BUILD)/%/layout.done: $(PNR_BUILD)/%/synth.done $(PNR_DIR)/config.mk $(PNR_DIR)/unit_report.tcl
	rm -rf $(addprefix $(PNR_BUILD)/$*/,results logs reports objects)
	mkdir -p $(call results_dir,$*)
	cp $(PNR_BUILD)/$*/synth/$(TOP_$*).v $(call results_dir,$*)/1_2_yosys.v
	cp $(PNR_SDC) $(call results_dir,$*)/1_2_yosys.sdc
	$(PNR_FLOW) DESIGN_CONFIG=$(PNR_DIR)/config.mk WORK_HOME=$(PNR_BUILD)/$* \
	  UNIT=$* UNIT_TOP=$(TOP_$*) UNIT_NETLIST=$(PNR_BUILD)/$*/synth/$(TOP_$*).v \
	  UNIT_SOURCES="$(subst $(ROOT)/,$(SOURCE_DIR)/,$(RTL_FILES))" \
	  -o $(call results_dir,$*)/1_2_yosys.v -o $(call results_dir,$*)/1_2_yosys.sdc \
	  finish > $(PNR_BUILD)/$*/flow.log 2>&1 \
	  || { tail -30 $(PNR_BUILD)/$*/flow.log; exit 1; }
	touch $@

# Equivalence of the routed netlist to the RTL
$(PNR_BUILD)/%/equiv.done: $(PNR_BUILD)/%/layout.done
	$(call pnr_equiv,$(TOP_$*),$(PNR_BUILD)/$*/equiv,$(call results_dir,$*)/6_final.v,$(PNR_BUILD)/$*/synth/stages,$(SOURCE_DIR),$(SOURCE_ARGS))
	cp $(PNR_BUILD)/$*/equiv/result.txt $(PNR_BUILD)/$*/equivalence.txt
	touch $@

clean:
	rm -rf $(PNR_BUILD)
