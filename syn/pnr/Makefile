# ============================================================================
# Makefile : layout of the node and AXI5 NI units and of one link half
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
NODE_UNIT_LIST := input_unit output_unit xbar ni regulation route_unit vc_alloc sw_alloc
AXI_UNIT_LIST  := axi_rd_path axi_wr_path axi_cpl axi_port axi_regs

UNITS     ?= $(NODE_UNIT_LIST)
AXI_UNITS ?= $(AXI_UNIT_LIST)
HBL_UNITS ?= hbl

TOP_input_unit  := sw_input_unit
TOP_output_unit := sw_output_unit
TOP_xbar        := sw_xbar
TOP_ni          := sw_ni
TOP_regulation  := sw_regulation
TOP_route_unit  := sw_route_unit
TOP_vc_alloc    := sw_vc_alloc
TOP_sw_alloc    := sw_sw_alloc

TOP_axi_rd_path := sw_axi_rd_path
TOP_axi_wr_path := sw_axi_wr_path
TOP_axi_cpl     := sw_axi_cpl
TOP_axi_port    := sw_axi_port
TOP_axi_regs    := sw_axi_regs

TOP_hbl         := sw_hbl

$(foreach unit,$(NODE_UNIT_LIST) $(AXI_UNIT_LIST) $(UNITS) $(AXI_UNITS) $(HBL_UNITS),$(if $(TOP_$(unit)),,$(error unknown unit $(unit))))
$(foreach unit,$(NODE_UNIT_LIST),$(eval GROUP_$(unit) := node))
$(foreach unit,$(AXI_UNIT_LIST),$(eval GROUP_$(unit) := axi))
$(foreach unit,$(HBL_UNITS),$(eval GROUP_$(unit) := hbl))

# ----------------------------------------------------------------------------
# Sources, constraints and libraries of each group
# ----------------------------------------------------------------------------
FILE_LIST_node  := rtl/sw_node.f
FILE_LIST_axi   := rtl/sw_axi_ni.f
FILE_LIST_hbl   := rtl/sw_hbl.f
SOURCE_DIR_node := $(PNR_BUILD)/src
SOURCE_DIR_axi  := $(PNR_BUILD)/axi_src
SOURCE_DIR_hbl  := $(PNR_BUILD)/hbl_src
CONFIG_node     := $(PNR_DIR)/config.mk
CONFIG_axi      := $(PNR_DIR)/axi_config.mk
CONFIG_hbl      := $(PNR_DIR)/hbl_config.mk
SCRIPTS_node    :=
SCRIPTS_axi     := $(PNR_DIR)/axi_macros.tcl
SCRIPTS_hbl     :=
SDC_node        := $(PNR_DIR)/sw_unit.sdc
SDC_axi         := $(PNR_DIR)/sw_axi_unit.sdc
SDC_hbl         := $(ROOT)/syn/sw_hbl.sdc
MACRO_LIBS_node :=
MACRO_LIBS_axi  := $(ASAP7_RF_LIB)
MACRO_LIBS_hbl  :=

rtl_files = $(addprefix $(ROOT)/,$(shell grep -v '^+' $(ROOT)/$(FILE_LIST_$(1))))
RTL_FILES_node := $(call rtl_files,node)
RTL_FILES_axi  := $(call rtl_files,axi)
RTL_FILES_hbl  := $(call rtl_files,hbl)

# Settings of the unit that a rule below makes, named by its stem
unit_group      = $(GROUP_$*)
unit_sources    = $(SOURCE_DIR_$(unit_group))
unit_args       = -f $(FILE_LIST_$(unit_group))
unit_config     = $(CONFIG_$(unit_group))
PNR_SDC         = $(SDC_$(unit_group))
PNR_MACRO_LIBS  = $(MACRO_LIBS_$(unit_group))
PNR_SYNTH_LIBS  = $(ASAP7_SS_LIBS) $(PNR_MACRO_LIBS)
PNR_CHECK_LIBS  = $(PNR_SYNTH_LIBS)
PNR_DONT_USE   := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

include $(ROOT)/tools/pnr.mk

results_dir = $(PNR_BUILD)/$(1)/results/asap7/$(1)/base

# ----------------------------------------------------------------------------
# Targets
# ----------------------------------------------------------------------------
.PHONY: all summary axi hbl top top-node top-axi clean FORCE
.SECONDARY:
.SECONDEXPANSION:

all: summary top

summary: $(foreach unit,$(UNITS) $(AXI_UNITS) $(HBL_UNITS),$(PNR_BUILD)/$(unit)/equiv.done)
	set -o pipefail; python3 $(PNR_DIR)/summary.py $(PNR_BUILD) $(UNITS) $(AXI_UNITS) $(HBL_UNITS) \
	  | tee $(PNR_BUILD)/summary.txt

# The AXI5 network interface alone
axi: $(foreach unit,$(AXI_UNITS),$(PNR_BUILD)/$(unit)/equiv.done) top-axi
	set -o pipefail; python3 $(PNR_DIR)/summary.py $(PNR_BUILD) $(AXI_UNITS) \
	  | tee $(PNR_BUILD)/axi_summary.txt

# One link controller half, laid out whole
hbl: $(foreach unit,$(HBL_UNITS),$(PNR_BUILD)/$(unit)/equiv.done)
	set -o pipefail; python3 $(PNR_DIR)/summary.py $(PNR_BUILD) $(HBL_UNITS) \
	  | tee $(PNR_BUILD)/hbl_summary.txt

# Copy of the sources
# The units of a group read one copy of the sources for synthesis and for the
# equivalence reference, so an edit made during the run cannot put units or
# their proofs out of step.
RTL_HEADERS := $(wildcard $(ROOT)/rtl/*.svh)
$(SOURCE_DIR_node)/copy.done: $(RTL_FILES_node) $(ROOT)/$(FILE_LIST_node) $(RTL_HEADERS)
$(SOURCE_DIR_axi)/copy.done: $(RTL_FILES_axi) $(ROOT)/$(FILE_LIST_axi) $(RTL_HEADERS)
$(SOURCE_DIR_hbl)/copy.done: $(RTL_FILES_hbl) $(ROOT)/$(FILE_LIST_hbl) $(RTL_HEADERS)
$(SOURCE_DIR_node)/copy.done $(SOURCE_DIR_axi)/copy.done $(SOURCE_DIR_hbl)/copy.done:
	rm -rf $(@D) && mkdir -p $(@D)
	cp -r $(ROOT)/rtl $(@D)/
	touch $@

# Commands and libraries that every step takes
PNR_SETTINGS := $(ROOT)/tools/pnr.mk $(ROOT)/syn/asap7.mk

# Synthesis of one unit
$(PNR_BUILD)/%/synth.done: $$(unit_sources)/copy.done $$(PNR_SDC) $(PNR_SETTINGS)
	rm -rf $(PNR_BUILD)/$*/synth && mkdir -p $(PNR_BUILD)/$*/synth
	$(call pnr_synth,$(TOP_$*),$(PNR_BUILD)/$*/synth,$(unit_sources),$(unit_args))
	touch $@

# Layout from the netlist to GDS
# Old flow results are removed first, because the flow does not remake a
# stage whose netlist it was told to take as given.
$(PNR_BUILD)/%/layout.done: $(PNR_BUILD)/%/synth.done $$(unit_config) $(PNR_DIR)/config.mk \
                            $$(SCRIPTS_$$(unit_group)) $(PNR_DIR)/unit_report.tcl
	rm -rf $(addprefix $(PNR_BUILD)/$*/,results logs reports objects)
	mkdir -p $(call results_dir,$*)
	cp $(PNR_BUILD)/$*/synth/$(TOP_$*).v $(call results_dir,$*)/1_2_yosys.v
	cp $(PNR_SDC) $(call results_dir,$*)/1_2_yosys.sdc
	$(PNR_FLOW) DESIGN_CONFIG=$(unit_config) WORK_HOME=$(PNR_BUILD)/$* \
	  UNIT=$* UNIT_TOP=$(TOP_$*) UNIT_NETLIST=$(PNR_BUILD)/$*/synth/$(TOP_$*).v \
	  UNIT_SOURCES="$(subst $(ROOT)/,$(unit_sources)/,$(RTL_FILES_$(unit_group)))" \
	  -o $(call results_dir,$*)/1_2_yosys.v -o $(call results_dir,$*)/1_2_yosys.sdc \
	  finish > $(PNR_BUILD)/$*/flow.log 2>&1 \
	  || { tail -30 $(PNR_BUILD)/$*/flow.log; exit 1; }
	touch $@

# Equivalence of the routed netlist to the RTL
# The RAMs of a class buffer hold ten slots under four-bit slot numbers, and
# a read past the tenth, which no state makes, leaves the value unknown in the
# reference of the units below. Their check lets that value take any value.
# Every other unit fails on an unknown value in its reference.
PNR_EQ_UNKNOWNS := input_unit ni

$(PNR_BUILD)/%/equiv.done: $(PNR_BUILD)/%/layout.done $(PNR_SETTINGS)
	$(call pnr_equiv,$(TOP_$*),$(PNR_BUILD)/$*/equiv,$(call results_dir,$*)/6_final.v,$(PNR_BUILD)/$*/synth/stages,$(unit_sources),$(unit_args),$(if $(filter $*,$(PNR_EQ_UNKNOWNS)),allow,refuse))
	cp $(PNR_BUILD)/$*/equiv/result.txt $(PNR_BUILD)/$*/equivalence.txt
	cp $(PNR_BUILD)/$*/equiv/boxes.txt $(PNR_BUILD)/$*/equivalence_boxes.txt
	touch $@

# ----------------------------------------------------------------------------
# Timing of the assembled units
# ----------------------------------------------------------------------------
# The node and the AXI5 network interface are timed from their routed unit
# netlists and parasitics, with the block's own constraints, at both corners.
# UNIT_BUILD names another build whose unit layouts are to be timed.
UNIT_BUILD       ?= $(PNR_BUILD)
TOP_CORNERS      := WC BC
TOP_DESIGN_node  := sw_node
TOP_DESIGN_axi   := sw_axi_ni
TOP_SDC_node     := $(ROOT)/syn/sw_node.sdc
TOP_SDC_axi      := $(ROOT)/syn/sw_axi_ni.sdc
TOP_UNITS_node   := $(NODE_UNIT_LIST)
TOP_UNITS_axi    := $(AXI_UNIT_LIST)
TOP_LIBS_WC      := $(ASAP7_SS_LIBS)
TOP_LIBS_BC      := $(ASAP7_FF_LIBS)

# The block constraints leave the reset untimed, and the assembled timing
# gives it the budget of the unit constraints
TOP_RESET_MAX_node := 937.5
TOP_RESET_MAX_axi  := 400
TOP_RESET_MIN      := 40

# Wires between units have no layout. Each net between units is given a
# lumped load of 25 fF, about 145 um of signal wire at the platform's
# 0.173 fF/um, which is half the side of either block's area.
TOP_WIRE_LOAD    ?= 25
TOP_WIRE_SDC     := $(PNR_DIR)/sw_top_wires.sdc

top_unit_results  = $(UNIT_BUILD)/$(1)/results/asap7/$(1)/base
top_unit_modules  = $(foreach unit,$(TOP_UNITS_$(1)),$(TOP_$(unit)))
top_unit_args     = $(foreach unit,$(TOP_UNITS_$(1)),$(unit) $(TOP_$(unit)) \
                      $(call top_unit_results,$(unit))/6_final.v \
                      $(call top_unit_results,$(unit))/6_final.spef)

top: top-node top-axi
top-node: $(PNR_BUILD)/top_node/summary.done
top-axi: $(PNR_BUILD)/top_axi/summary.done

# The wire load in use is kept in a file that changes with it, so that a new
# value rebuilds the netlists and their timing.
TOP_WIRE_STAMP := $(PNR_BUILD)/top_wire_load.txt
$(TOP_WIRE_STAMP): FORCE
	@mkdir -p $(@D)
	@if [ "$$(cat $@ 2>/dev/null)" != "$(TOP_WIRE_LOAD)" ]; then echo $(TOP_WIRE_LOAD) > $@; fi

# Logic between units, with the units as black boxes
# The parameters of each unit instance are compared with those at which the
# unit was laid out, its defaults.
$(PNR_BUILD)/top_%/netlist.done: $$(SOURCE_DIR_$$*)/copy.done $$(TOP_SDC_$$*) $(TOP_WIRE_SDC) \
                                 $(TOP_WIRE_STAMP) $(PNR_DIR)/unit_params.py $(PNR_SETTINGS)
	rm -rf $(@D) && mkdir -p $(@D)
	export TOP_WIRE_LOAD=$(TOP_WIRE_LOAD) TOP_UNIT_MODULES="$(call top_unit_modules,$*)" && \
	  $(call pnr_top_synth,$(TOP_DESIGN_$*),$(@D),$(SOURCE_DIR_$*),-f $(FILE_LIST_$*),$(call top_unit_modules,$*),$(TOP_SDC_$*) $(TOP_WIRE_SDC),$(ASAP7_SS_LIBS) $(MACRO_LIBS_$*))
	cd $(SOURCE_DIR_$*) && slang -q --ignore-unknown-modules -f $(FILE_LIST_$*) --top $(TOP_DESIGN_$*) \
	  --ast-json $(@D)/top_ast.json
	cd $(SOURCE_DIR_$*) && slang -q --ignore-unknown-modules -f $(FILE_LIST_$*) \
	  $(foreach module,$(call top_unit_modules,$*),--top $(module)) --ast-json $(@D)/unit_ast.json
	set -o pipefail; python3 $(PNR_DIR)/unit_params.py $(@D)/top_ast.json $(@D)/unit_ast.json \
	  $(TOP_DESIGN_$*) $(call top_unit_modules,$*) > $(@D)/parameters.txt
	touch $@

# One corner
define top_corner_rule
$(PNR_BUILD)/top_%/$(1).done: $(PNR_BUILD)/top_%/netlist.done $(PNR_DIR)/top_timing.tcl \
                              $(TOP_WIRE_SDC) $(TOP_WIRE_STAMP) \
                              $$$$(foreach unit,$$$$(TOP_UNITS_$$$$*),$$(UNIT_BUILD)/$$$$(unit)/layout.done)
	TOP_DESIGN=$$(TOP_DESIGN_$$*) TOP_NETLIST=$$(@D)/$$(TOP_DESIGN_$$*).v \
	  TOP_SDC=$$(TOP_SDC_$$*) TOP_WIRE_SDC=$$(TOP_WIRE_SDC) TOP_CORNER=$(1) \
	  TOP_WIRE_LOAD=$$(TOP_WIRE_LOAD) TOP_UNIT_MODULES="$$(call top_unit_modules,$$*)" \
	  TOP_RESET_MAX=$$(TOP_RESET_MAX_$$*) TOP_RESET_MIN=$$(TOP_RESET_MIN) \
	  TOP_LIBS="$$(TOP_LIBS_$(1)) $$(MACRO_LIBS_$$*)" TOP_UNITS="$$(call top_unit_args,$$*)" \
	  TOP_REPORT=$$(@D)/$(1).txt $$(PNR_TIMING) $(PNR_DIR)/top_timing.tcl > $$(@D)/$(1).log 2>&1 \
	  || { tail -20 $$(@D)/$(1).log; exit 1; }
	grep -q '^end$$$$' $$(@D)/$(1).txt
	touch $$@
endef
$(foreach corner,$(TOP_CORNERS),$(eval $(call top_corner_rule,$(corner))))

# Summary of both corners, which fails on any negative slack between units
$(PNR_BUILD)/top_%/summary.done: $$(foreach corner,$(TOP_CORNERS),$(PNR_BUILD)/top_%/$$(corner).done) \
                                 $(PNR_DIR)/top_summary.py
	set -o pipefail; python3 $(PNR_DIR)/top_summary.py $(@D) $(UNIT_BUILD) $(TOP_CORNERS) \
	  | tee $(@D)/summary.txt
	touch $@

clean:
	rm -rf $(PNR_BUILD)
