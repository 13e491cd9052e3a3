# ============================================================================
# Makefile : SymbiYosys proofs of the units at small sizes
# ============================================================================

ROOT      := $(abspath ../..)
BUILD_DIR ?= $(ROOT)/build/formal
SBY       ?= sby
PYTHON    ?= python3
TIMEOUT   ?= 480

# Proofs: file stem after fv_, then the task of the .sby file if it has tasks
PROOFS := input_unit \
          credit_link \
          ni_ingress \
          ctrl \
          sideband.mesh211 \
          sideband.mesh221 \
          sideband.mesh222 \
          vc_alloc \
          sw_alloc \
          age_arbiter.vc_bound \
          age_arbiter.sa_bound \
          age_arbiter.age_width \
          axi_order_chain \
          axi_rd_pool.rec2_tag3 \
          axi_rd_pool.rec3_tag2 \
          axi_rd_pool.rec4_tag4 \
          axi_rd_pool.ret \
          axi_rd_pool.ret_rec3 \
          axi_rd_pool.ret_tag3 \
          axi_wr_pool.rec2_tag3 \
          axi_wr_pool.rec3_tag2 \
          axi_wr_pool.rec4_tag4

RESULTS := $(addprefix $(BUILD_DIR)/,$(addsuffix .result,$(PROOFS)))

.PHONY: all clean FORCE

all: $(RESULTS)
	@$(PYTHON) summary.py $(BUILD_DIR) $(PROOFS)

# ----------------------------------------------------------------------------
# One proof
# ----------------------------------------------------------------------------
# The result file holds the exit code and the seconds taken. A time-out shows
# as exit code 124 and fails in the summary like any other non-pass.
stem = $(firstword $(subst ., ,$(1)))
task = $(word 2,$(subst ., ,$(1)))

$(BUILD_DIR)/%.result: FORCE
	@mkdir -p $(BUILD_DIR)
	@command -v $(SBY) > /dev/null || { echo "formal: $(SBY) not found"; exit 1; }
	@start=$$(date +%s); \
	  timeout $(TIMEOUT) $(SBY) -f -d $(BUILD_DIR)/$* fv_$(call stem,$*).sby $(call task,$*) \
	    > $(BUILD_DIR)/$*.log 2>&1; \
	  rc=$$?; echo "$$rc $$(( $$(date +%s) - start ))" > $@

clean:
	rm -rf $(BUILD_DIR)

FORCE:
