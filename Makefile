# ============================================================================
# Makefile : Sternway-NoC build, lint, test and implementation targets
# ============================================================================

# A pipe fails when any of its commands fails, so that a recipe piped into
# tee keeps the status of the command before it
SHELL        := /bin/bash
.SHELLFLAGS  := -o pipefail -c
ROOT         := $(abspath .)
BUILD        ?= $(ROOT)/build
NODE_FILES   := rtl/sw_node.f
MESH_FILES   := rtl/sw_mesh.f

# Shipped builds: name and top parameters
BUILDS                := default thermal_off nonminimal_off vert2
PARAMS_default        :=
PARAMS_thermal_off    := -GTHERMAL_EN=0
PARAMS_nonminimal_off := -GNONMINIMAL_EN=0
# Node of a mesh with a link controller pair on every vertical link
PARAMS_vert2          := -GSB_VERT_LEVELS=2

# Tool commands of the synthesis tool and the simulator
include tools/flow.mk
include syn/asap7.mk

.PHONY: all ci lint elab test test-unit test-axi test-node test-hbl perf coverage formal synth synth-node synth-axi synth-hbl synth-hbl-pair pnr pnr-axi pnr-hbl pnr-top gls model mutants mutants-ci clean help

all: lint test elab

help:
	@echo "make lint     Verilator -Wall and slang on every shipped build, the AXI5 NI and one"
	@echo "              half of the hybrid-bond link controller"
	@echo "make elab     synthesis-tool elaboration checks on every shipped build, the AXI5 NI and"
	@echo "              one half of the hybrid-bond link controller"
	@echo "make test     regression; TEST=name MESH=XxYxZ SEED=n SIM=... for one test"
	@echo "make perf     node saturation, load sweep, Th_B saturation and AXI5 NI targets on 4x4x4"
	@echo "make coverage line, branch and cover-point coverage under Verilator"
	@echo "make formal   SymbiYosys proofs of the units at small sizes, then the link controller harness simulation"
	@echo "make synth    synthesis and timing of every block: the four targets below"
	@echo "make synth-node synthesis and timing of the full-size node"
	@echo "make synth-axi synthesis and timing of the AXI5 network interface"
	@echo "make synth-hbl synthesis and timing of one link controller half"
	@echo "make synth-hbl-pair synthesis and timing of a pair of halves between node units"
	@echo "make pnr      layout of every block (the node and the AXI5 NI unit by unit, one link"
	@echo "              controller half whole), summary, equivalence and timing of the"
	@echo "              assembled units"
	@echo "make pnr-axi  the same for the AXI5 network interface alone"
	@echo "make pnr-hbl  the same for one link controller half"
	@echo "make pnr-top  timing of the node and the AXI5 NI assembled from their routed units"
	@echo "make gls      gate-level tests and resets from X of the node and AXI5 NI netlists"
	@echo "make model    Murphi models of the drain barrier, AXI5 NI ordering and link replay"
	@echo "make mutants  planted-fault runs of the units whose tests pass"

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
# $(call lint_run,LOG_PREFIX,TOP,ARGS,FILES): Verilator -Wall, then slang. A
# finding fails by its log line, so Verilator runs without -Wfatal. A run that
# is missing, crashes or exits non-zero fails as well, and so does a log that
# lacks the tool's closing line.
define lint_run
verilator --lint-only -Wall -Wno-fatal --top-module $(2) $(3) rtl/lint/verilator.vlt $(4) \
  > $(1).verilator.log 2>&1 \
  || { tail -40 $(1).verilator.log; echo "lint: Verilator failed on $(2)"; exit 1; }
@grep -q 'V e r i l a t i o n   R e p o r t' $(1).verilator.log \
  || { echo "lint: Verilator did not finish on $(2)"; exit 1; }
@if grep -E '^%(Warning|Error)' $(1).verilator.log; then \
  echo "lint: Verilator findings on $(2)"; exit 1; fi
slang --top $(2) $(3) $(4) > $(1).slang.log 2>&1 \
  || { cat $(1).slang.log; echo "lint: slang failed on $(2)"; exit 1; }
@grep -q '^Build succeeded' $(1).slang.log \
  || { echo "lint: slang did not finish on $(2)"; exit 1; }
@if grep -E '(warning|error):' $(1).slang.log; then \
  echo "lint: slang findings on $(2)"; exit 1; fi
endef

# The network interface is linted with the simulation model of its register-file
# macro and elaborated with the macro as a black box
AXI_NI_FILES := rtl/sw_axi_ni.f
AXI_RF_MODEL := dv/models/fakeregfile_128x64.sv
AXI_RF_MACRO := fakeregfile_128x64

# One half of the hybrid-bond link controller
HBL_FILES := rtl/sw_hbl.f

LINT_STAMPS := $(foreach b,$(BUILDS),$(BUILD)/lint/$(b).node.ok $(BUILD)/lint/$(b).mesh.ok) \
  $(BUILD)/lint/axi_ni.ok $(BUILD)/lint/hbl.ok

lint: $(LINT_STAMPS)
	@echo "lint: all builds clean"

$(BUILD)/lint/%.node.ok: FORCE
	@mkdir -p $(@D)
	$(call lint_run,$(@D)/$*.node,sw_node,$(PARAMS_$*),-f $(NODE_FILES))
	@touch $@

$(BUILD)/lint/%.mesh.ok: FORCE
	@mkdir -p $(@D)
	$(call lint_run,$(@D)/$*.mesh,sw_mesh,-GMX=2 -GMY=2 -GMZ=2 $(PARAMS_$*),-f $(MESH_FILES))
	@touch $@

$(BUILD)/lint/axi_ni.ok: FORCE
	@mkdir -p $(@D)
	$(call lint_run,$(@D)/axi_ni,sw_axi_ni,,-f $(AXI_NI_FILES) $(AXI_RF_MODEL))
	@touch $@

$(BUILD)/lint/hbl.ok: FORCE
	@mkdir -p $(@D)
	$(call lint_run,$(@D)/hbl,sw_hbl,,-f $(HBL_FILES))
	@touch $@

# ----------------------------------------------------------------------------
# Elaboration checks: latches, loops, undriven and multiply driven nets
# ----------------------------------------------------------------------------
ELAB_STAMPS := $(foreach b,$(BUILDS),$(BUILD)/elab/$(b).ok) $(BUILD)/elab/axi_ni.ok \
  $(BUILD)/elab/hbl.ok

elab: $(ELAB_STAMPS)
	@echo "elab: all builds clean"

$(BUILD)/elab/%.ok: FORCE
	@mkdir -p $(@D)
	$(SYNTH_LINT) --top sw_node $(PARAMS_$*) -f $(NODE_FILES) > $(@D)/$*.log 2>&1 \
	  || { tail -40 $(@D)/$*.log; echo "elab: build $* refused"; exit 1; }
	@touch $@

$(BUILD)/elab/axi_ni.ok: FORCE
	@mkdir -p $(@D)
	$(SYNTH_LINT) --top sw_axi_ni $(call synth_macro,$(AXI_RF_MACRO),$(AXI_RF_MODEL)) -f $(AXI_NI_FILES) \
	  > $(@D)/axi_ni.log 2>&1 || { tail -40 $(@D)/axi_ni.log; echo "elab: sw_axi_ni refused"; exit 1; }
	@touch $@

$(BUILD)/elab/hbl.ok: FORCE
	@mkdir -p $(@D)
	$(SYNTH_LINT) --top sw_hbl -f $(HBL_FILES) > $(@D)/hbl.log 2>&1 \
	  || { tail -40 $(@D)/hbl.log; echo "elab: sw_hbl refused"; exit 1; }
	@touch $@

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Unit testbenches, the node mesh regression, the AXI5 NI regression and the
# link controller regression;
# TEST=name runs one node mesh test
ifeq ($(strip $(TEST)),)
test: test-unit test-axi test-node test-hbl
else
test: test-node
endif

test-unit:
	$(MAKE) -C dv/unit test

test-axi:
	$(MAKE) -C dv/axi test

# Link controller: the pair regression, then the 2x2x2 mesh with a pair on
# every vertical link
test-hbl:
	$(MAKE) -C dv/hbl test
	$(MAKE) -C dv/hbl/mesh test

test-node:
	$(MAKE) -C dv test

# Performance runs on 4x4x4, outside CI
perf:
	$(MAKE) -C dv perf
	$(MAKE) -C dv/axi perf

# ----------------------------------------------------------------------------
# Coverage and formal proofs
# ----------------------------------------------------------------------------
coverage:
	$(MAKE) -C dv/coverage

formal:
	$(MAKE) -C dv/formal BUILD_DIR=$(BUILD)/formal

# ----------------------------------------------------------------------------
# Synthesis and timing
# ----------------------------------------------------------------------------
# Every block at its default parameters. Each target fails on its own, and
# make goes on to the others only under -k.
synth: synth-node synth-axi synth-hbl synth-hbl-pair

# $(call synth_sdc_check,TARGET,LOG): fails on a constraint that the log
# reports as not applied, and on a log that cannot be read
define synth_sdc_check
@if grep -E '$(SYNTH_SDC_REFUSED)' $(2); then \
  echo "$(1): a constraint was not applied"; exit 1; \
elif [ $$? -ne 1 ]; then echo "$(1): cannot read $(2)"; exit 1; fi
endef

# The sensor code is timed by its maximum delay alone, so its worst path is
# reported as a group of its own
NODE_GROUPS := sensor code to synchronizers||temp_code_i*|
NODE_MACROS := 0

synth-node:
	@mkdir -p $(BUILD)/synth
	SYNTH_PATH_GROUPS='$(NODE_GROUPS)' \
	  $(SYNTH_RUN) sw_node $(NODE_FILES) syn/sw_node.sdc $(BUILD)/synth/sw_node $(ASAP7_SS_LIBS) \
	  > $(BUILD)/synth/sw_node.log 2>&1 || { tail -20 $(BUILD)/synth/sw_node.log; exit 1; }
	$(call synth_sdc_check,synth-node,$(BUILD)/synth/sw_node.log)
	$(SYNTH_SUMMARY) --macros $(NODE_MACROS) --groups $(BUILD)/synth/sw_node \
	  | tee $(BUILD)/synth/summary.txt

# The network interface at its default parameters, with the twelve
# register-file macros of its data buffers taken from their liberty
AXI_NI_SDC    := syn/sw_axi_ni.sdc
AXI_NI_MACROS := 12

synth-axi:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_RUN) sw_axi_ni $(AXI_NI_FILES) $(AXI_NI_SDC) $(BUILD)/synth/sw_axi_ni \
	  $(call synth_libs,$(ASAP7_SS_LIBS),$(ASAP7_RF_LIB)) \
	  > $(BUILD)/synth/sw_axi_ni.log 2>&1 || { tail -20 $(BUILD)/synth/sw_axi_ni.log; exit 1; }
	$(call synth_sdc_check,synth-axi,$(BUILD)/synth/sw_axi_ni.log)
	$(SYNTH_SUMMARY) --macros $(AXI_NI_MACROS) $(BUILD)/synth/sw_axi_ni \
	  | tee $(BUILD)/synth/axi_ni_summary.txt

# One half of the link controller, with the cycle budget across the bond
HBL_SDC    := syn/sw_hbl.sdc
HBL_MACROS := 0

synth-hbl:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_RUN) sw_hbl $(HBL_FILES) $(HBL_SDC) $(BUILD)/synth/sw_hbl $(ASAP7_SS_LIBS) \
	  > $(BUILD)/synth/sw_hbl.log 2>&1 || { tail -20 $(BUILD)/synth/sw_hbl.log; exit 1; }
	$(call synth_sdc_check,synth-hbl,$(BUILD)/synth/sw_hbl.log)
	$(SYNTH_SUMMARY) --macros $(HBL_MACROS) $(BUILD)/synth/sw_hbl | tee $(BUILD)/synth/hbl_summary.txt

# Two halves joined at the bond, with the node's output unit, input unit and
# sideband logic on each side, so that the paths across the bond are timed
# whole. The file list is the half's with the node units and the pair added.
HBL_PAIR_UNITS  := rtl/sw_ram_2p.sv rtl/sw_class_buf.sv rtl/sw_send_rule.sv \
  rtl/sw_input_unit.sv rtl/sw_output_unit.sv rtl/sw_sideband.sv
HBL_PAIR_FILES  := $(BUILD)/synth/sw_hbl_pair.f
HBL_PAIR_SDC    := syn/sw_hbl_pair.sdc
HBL_PAIR_MACROS := 0

# Path groups of the pair report, as NAME|FROM|THROUGH|TO, from the node's link
# register through both halves to the node's registers
HBL_PAIR_GROUPS := \
  link register to lane register|g_side*.u_output_unit.*||g_side*.u_half.u_rx.lanes_q*; \
  transmit half to lane register|g_side*.u_half.u_tx.*||g_side*.u_half.u_rx.lanes_q*; \
  delivery to input unit|g_side*.u_half.u_rx.*||g_side*.u_input_unit.*; \
  credit to output unit|g_side*.u_half.u_rx.*||g_side*.u_output_unit.*; \
  node sideband to node sideband|g_side*.u_sideband.*|bond_data*|g_side*.u_sideband.*; \
  any source to node sideband||bond_data*|g_side*.u_sideband.*; \
  sideband lanes to half registers||bond_data*|g_side*.u_half.u_sideband.*; \
  partial to node sideband|g_side*.u_half.u_sideband.*||g_side*.u_sideband.*; \
  management lanes||bond_mgmt*|; \
  any path across the bond||bond_data* bond_mgmt*|

synth-hbl-pair:
	@mkdir -p $(BUILD)/synth
	@{ cat $(HBL_FILES); printf '%s\n' $(HBL_PAIR_UNITS) syn/sw_hbl_pair.sv; } \
	  | awk '!seen[$$0]++' > $(HBL_PAIR_FILES)
	SYNTH_PATH_GROUPS='$(strip $(HBL_PAIR_GROUPS))' \
	  $(SYNTH_RUN) sw_hbl_pair $(HBL_PAIR_FILES) $(HBL_PAIR_SDC) $(BUILD)/synth/sw_hbl_pair \
	  $(ASAP7_SS_LIBS) > $(BUILD)/synth/sw_hbl_pair.log 2>&1 \
	  || { tail -20 $(BUILD)/synth/sw_hbl_pair.log; exit 1; }
	$(call synth_sdc_check,synth-hbl-pair,$(BUILD)/synth/sw_hbl_pair.log)
	$(SYNTH_SUMMARY) --macros $(HBL_PAIR_MACROS) --groups $(BUILD)/synth/sw_hbl_pair \
	  | tee $(BUILD)/synth/hbl_pair_summary.txt

# ----------------------------------------------------------------------------
# Layout, equivalence and gate-level simulation (outside CI)
# ----------------------------------------------------------------------------
pnr:
	$(MAKE) -C syn/pnr

pnr-axi:
	$(MAKE) -C syn/pnr axi

pnr-hbl:
	$(MAKE) -C syn/pnr hbl

pnr-top:
	$(MAKE) -C syn/pnr top

gls:
	$(MAKE) -C dv/gls

# ----------------------------------------------------------------------------
# Protocol models
# ----------------------------------------------------------------------------
model:
	$(MAKE) -C dv/murphi

# ----------------------------------------------------------------------------
# Mutants
# ----------------------------------------------------------------------------
mutants:
	+python3 dv/mutants/mutants.py run --jobs $(or $(JOBS),4)

# Under make -j the script takes its job slots from make, and JOBS caps them
mutants-ci:
	+python3 dv/mutants/mutants.py run --ci --jobs $(or $(JOBS),8)

# ----------------------------------------------------------------------------
# Continuous integration: the README's test command
# ----------------------------------------------------------------------------
# Every stage is one target of this make, so under -j all stages share its
# job slots and a short stage runs beside the tail of a long one. A stage that
# fails does not stop the others. Each stage's output goes to its log in
# build/ci, and the closing table gives every stage's result, wall time and
# processor time, and fails if any stage failed. Stages are listed longest
# first, because make starts them in this order.
CI_DIR    := $(BUILD)/ci
CI_STAGES := coverage test-node test-hbl test-axi test-unit mutants-ci formal lint elab
CI_JOBS   := $(addprefix ci-,$(CI_STAGES))

.PHONY: $(CI_JOBS)

ci: $(CI_JOBS)
	@python3 dv/results.py --stages $(CI_DIR) $(CI_STAGES) | tee $(CI_DIR)/stages.txt; \
	  status=$${PIPESTATUS[0]}; \
	  python3 dv/results.py --jobs $(BUILD)/unit $(BUILD)/axi/run $(BUILD)/dv/run \
	    $(BUILD)/coverage > $(CI_DIR)/jobs.txt; \
	  exit $$status

# Times are recorded as: start, end, then real, user and system seconds of the
# stage and all its children
$(CI_JOBS): ci-%:
	@mkdir -p $(CI_DIR) && rm -f $(CI_DIR)/$*.rc $(CI_DIR)/$*.time
	+@start=$$(date +%s.%N); TIMEFORMAT='%R %U %S'; \
	  { time { $(MAKE) --no-print-directory $* > $(CI_DIR)/$*.log 2>&1; \
	           echo $$? > $(CI_DIR)/$*.rc; }; } 2> $(CI_DIR)/$*.clock; \
	  echo "$$start $$(date +%s.%N) $$(cat $(CI_DIR)/$*.clock)" > $(CI_DIR)/$*.time; \
	  if [ "$$(cat $(CI_DIR)/$*.rc)" = 0 ]; then echo "ci: $* passed"; \
	  else echo "ci: $* FAILED, end of its log:"; tail -60 $(CI_DIR)/$*.log; fi

clean:
	rm -rf $(BUILD)

FORCE:
