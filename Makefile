# ============================================================================
# Makefile : Sternway-NoC build, lint, test and implementation targets
# ============================================================================

SHELL        := /bin/bash
ROOT         := $(abspath .)
BUILD        ?= $(ROOT)/build
NODE_FILES   := rtl/sw_node.f
MESH_FILES   := rtl/sw_mesh.f

# Shipped builds: name and top parameters
BUILDS              := default thermal_off nonminimal_off
PARAMS_default        :=
PARAMS_thermal_off    := -GTHERMAL_EN=0
PARAMS_nonminimal_off := -GNONMINIMAL_EN=0

# Tool commands of the synthesis tool and the simulator
include tools/flow.mk
include syn/asap7.mk

.PHONY: all ci lint elab test perf coverage formal synth pnr gls model mutants mutants-ci clean help

all: lint test elab

help:
	@echo "make lint     Verilator -Wall and slang on every shipped build"
	@echo "make elab     synthesis-tool elaboration checks on every shipped build"
	@echo "make test     regression; TEST=name MESH=XxYxZ SEED=n SIM=... for one test"
	@echo "make perf     saturation breakdown, load sweep and Th_B saturation on 4x4x4"
	@echo "make coverage line, branch and cover-point coverage under Verilator"
	@echo "make formal   SymbiYosys proofs of the units at small sizes"
	@echo "make synth    synthesis and timing of the full-size node"
	@echo "make pnr      layout unit by unit, layout summary and netlist equivalence"
	@echo "make gls      gate-level test and reset from X of the synthesized node"
	@echo "make model    Murphi models of the drain barrier"
	@echo "make mutants  planted-fault runs of the units whose tests pass"

# ----------------------------------------------------------------------------
# Lint
# ----------------------------------------------------------------------------
LINT_STAMPS := $(foreach b,$(BUILDS),$(BUILD)/lint/$(b).node.ok $(BUILD)/lint/$(b).mesh.ok)

lint: $(LINT_STAMPS)
	@echo "lint: all builds clean"

$(BUILD)/lint/%.node.ok: FORCE
	@mkdir -p $(@D)
	verilator --lint-only -Wall -Wno-fatal --top-module sw_node $(PARAMS_$*) \
	  rtl/lint/verilator.vlt -f $(NODE_FILES) > $(@D)/$*.node.verilator.log 2>&1 || true
	@if grep -E '^%(Warning|Error)' $(@D)/$*.node.verilator.log; then \
	  echo "lint: Verilator findings in build $* (sw_node)"; exit 1; fi
	slang --top sw_node $(PARAMS_$*) -f $(NODE_FILES) > $(@D)/$*.node.slang.log 2>&1 \
	  || { cat $(@D)/$*.node.slang.log; exit 1; }
	@if grep -E '(warning|error):' $(@D)/$*.node.slang.log; then \
	  echo "lint: slang findings in build $* (sw_node)"; exit 1; fi
	@touch $@

$(BUILD)/lint/%.mesh.ok: FORCE
	@mkdir -p $(@D)
	verilator --lint-only -Wall -Wno-fatal --top-module sw_mesh -GMX=2 -GMY=2 -GMZ=2 $(PARAMS_$*) \
	  rtl/lint/verilator.vlt -f $(MESH_FILES) > $(@D)/$*.mesh.verilator.log 2>&1 || true
	@if grep -E '^%(Warning|Error)' $(@D)/$*.mesh.verilator.log; then \
	  echo "lint: Verilator findings in build $* (sw_mesh)"; exit 1; fi
	slang --top sw_mesh -GMX=2 -GMY=2 -GMZ=2 $(PARAMS_$*) -f $(MESH_FILES) \
	  > $(@D)/$*.mesh.slang.log 2>&1 || { cat $(@D)/$*.mesh.slang.log; exit 1; }
	@if grep -E '(warning|error):' $(@D)/$*.mesh.slang.log; then \
	  echo "lint: slang findings in build $* (sw_mesh)"; exit 1; fi
	@touch $@

# ----------------------------------------------------------------------------
# Elaboration checks: latches, loops, undriven and multiply driven nets
# ----------------------------------------------------------------------------
ELAB_STAMPS := $(foreach b,$(BUILDS),$(BUILD)/elab/$(b).ok)

elab: $(ELAB_STAMPS)
	@echo "elab: all builds clean"

$(BUILD)/elab/%.ok: FORCE
	@mkdir -p $(@D)
	$(SYNTH_LINT) --top sw_node $(PARAMS_$*) -f $(NODE_FILES) > $(@D)/$*.log 2>&1 \
	  || { tail -40 $(@D)/$*.log; echo "elab: build $* refused"; exit 1; }
	@touch $@

# ----------------------------------------------------------------------------
# Tests
# ----------------------------------------------------------------------------
# Unit testbenches, then the mesh regression; TEST=name runs one mesh test
test:
ifeq ($(strip $(TEST)),)
	$(MAKE) -C dv/unit test
endif
	$(MAKE) -C dv test

# Performance runs on 4x4x4, outside CI
perf:
	$(MAKE) -C dv perf

# ----------------------------------------------------------------------------
# Coverage and formal proofs
# ----------------------------------------------------------------------------
coverage:
	$(MAKE) -C dv/coverage

formal:
	$(MAKE) -C dv/formal

# ----------------------------------------------------------------------------
# Synthesis and timing of the full-size node
# ----------------------------------------------------------------------------
synth:
	@mkdir -p $(BUILD)/synth
	$(SYNTH_RUN) sw_node $(NODE_FILES) syn/sw_node.sdc $(BUILD)/synth/sw_node $(ASAP7_SS_LIBS) \
	  > $(BUILD)/synth/sw_node.log 2>&1 || { tail -20 $(BUILD)/synth/sw_node.log; exit 1; }
	@if grep -E '$(SYNTH_SDC_REFUSED)' $(BUILD)/synth/sw_node.log; then \
	  echo "synth: a constraint was not applied"; exit 1; fi
	$(SYNTH_SUMMARY) $(BUILD)/synth/sw_node | tee $(BUILD)/synth/summary.txt

# ----------------------------------------------------------------------------
# Layout, equivalence and gate-level simulation (outside CI)
# ----------------------------------------------------------------------------
pnr:
	$(MAKE) -C syn/pnr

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
	python3 dv/mutants/mutants.py run --jobs $(or $(JOBS),4)

mutants-ci:
	python3 dv/mutants/mutants.py run --ci --jobs $(or $(JOBS),4)

# ----------------------------------------------------------------------------
# Continuous integration: the README's test command
# ----------------------------------------------------------------------------
ci:
	$(MAKE) lint
	$(MAKE) elab
	$(MAKE) formal
	$(MAKE) mutants-ci
	$(MAKE) test
	$(MAKE) coverage

clean:
	rm -rf $(BUILD)

FORCE:
