# =============================================================================
# Makefile : line, branch and cover-point coverage under Verilator
# =============================================================================

ROOT      := $(abspath ../..)
COV_DIR   := $(ROOT)/dv/coverage
BUILD_DIR ?= $(ROOT)/build/coverage
PYTHON    ?= python3

MESH_BUILD := $(BUILD_DIR)/dv
UNIT_BUILD := $(BUILD_DIR)/unit
MERGED     := $(BUILD_DIR)/merged.dat
ANNOTATED  := $(BUILD_DIR)/annotated

.PHONY: all report mesh-runs unit-runs held-proof clean

all: report

# -----------------------------------------------------------------------------
# Runs
# -----------------------------------------------------------------------------
# A failed run leaves a mark and the report is still written, so that a
# failure shows its coverage as well
mesh-runs:
	@mkdir -p $(BUILD_DIR)
	@rm -rf $(MESH_BUILD)/run $(BUILD_DIR)/mesh.failed
	@$(MAKE) --no-print-directory -C $(ROOT)/dv coverage-runs SIM=verilator LINE_COVERAGE=1 \
	  BUILD_DIR=$(MESH_BUILD) || touch $(BUILD_DIR)/mesh.failed

unit-runs:
	@mkdir -p $(BUILD_DIR)
	@rm -rf $(UNIT_BUILD) $(BUILD_DIR)/unit.failed
	@$(MAKE) --no-print-directory -C $(ROOT)/dv/unit test SIM=verilator LINE_COVERAGE=1 \
	  BUILD_DIR=$(UNIT_BUILD) || touch $(BUILD_DIR)/unit.failed

# Proof behind the exclusion of the cover point c_held_dropped
held-proof:
	@mkdir -p $(BUILD_DIR)
	@rm -rf $(BUILD_DIR)/held_dropped $(BUILD_DIR)/proof.failed
	@cd $(COV_DIR) && sby -f held_dropped.sby -d $(BUILD_DIR)/held_dropped \
	  > $(BUILD_DIR)/held_dropped.log 2>&1 \
	  || { tail -5 $(BUILD_DIR)/held_dropped.log; touch $(BUILD_DIR)/proof.failed; }

# -----------------------------------------------------------------------------
# Merge, annotate and report
# -----------------------------------------------------------------------------
report: mesh-runs unit-runs held-proof
	@rm -rf $(MERGED) $(ANNOTATED) $(BUILD_DIR)/report
	@find $(MESH_BUILD)/run $(UNIT_BUILD) -name status -printf '%h\n' | sort > $(BUILD_DIR)/runs.txt
	@find $(MESH_BUILD)/run $(UNIT_BUILD) -name coverage.dat | sort > $(BUILD_DIR)/inputs.txt
	verilator_coverage --write $(MERGED) $$(cat $(BUILD_DIR)/inputs.txt)
	verilator_coverage --annotate $(ANNOTATED) --annotate-all --annotate-min 1 $(MERGED) \
	  > $(BUILD_DIR)/annotate.log 2>&1
	verilator_coverage --write-info $(BUILD_DIR)/merged.info $(MERGED)
	@status=0; \
	$(PYTHON) $(COV_DIR)/report.py --data $(MERGED) --rtl $(ROOT)/rtl \
	  --exclusions $(COV_DIR)/exclusions.txt --tool-log $(BUILD_DIR)/annotate.log \
	  --out $(BUILD_DIR)/report --runs $$(cat $(BUILD_DIR)/runs.txt) || status=1; \
	for part in mesh unit proof; do \
	  if [ -e $(BUILD_DIR)/$$part.failed ]; then \
	    echo "coverage: FAIL $$part runs failed"; status=1; fi; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD_DIR)
