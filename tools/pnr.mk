# ============================================================================
# pnr.mk : synthesis, layout and equivalence commands of make pnr
# ============================================================================

# The including makefile sets ROOT, FLOW_HOME, NUM_CORES, PNR_SDC,
# PNR_SYNTH_LIBS, PNR_CHECK_LIBS, PNR_MACRO_LIBS and PNR_DONT_USE.

# A missing layout tool is passed on by name, so the flow stops at its check
# of OPENROAD_EXE instead of falling back to another binary.
PNR_LAYOUT_EXE  := $(or $(shell command -v laypnr),laypnr)
PNR_EQ_BUDGET_S ?= 1800

# ----------------------------------------------------------------------------
# Layout flow
# ----------------------------------------------------------------------------
# The flow takes the unit's netlist as already synthesized. Naming its
# netlist and SDC with -o keeps the flow's own synthesis step from running.
# The flow's makefile runs its stages one at a time, because its rules race
# for the stage SDC files under -j. Units still run side by side.
PNR_FLOW = $(MAKE) -j1 --no-print-directory -f $(FLOW_HOME)/Makefile \
  OPENROAD_EXE=$(PNR_LAYOUT_EXE) NUM_CORES=$(NUM_CORES)

# ----------------------------------------------------------------------------
# Unit synthesis: $(call pnr_synth,TOP,OUT_DIR,SOURCE_DIR,SOURCE_ARGS)
# ----------------------------------------------------------------------------
define pnr_synth
cd $(3) && gatesyn --top $(1) \
  $(foreach lib,$(PNR_SYNTH_LIBS),--lib $(lib)) \
  $(foreach cell,$(PNR_DONT_USE),--dont-use '$(cell)') \
  --sdc $(PNR_SDC) --same-polarity --threads $(NUM_CORES) \
  --stages $(2)/stages --stat $(2)/stat.txt -o $(2)/$(1).v \
  $(4) > $(2)/synth.log 2>&1 \
  || { tail -20 $(2)/synth.log; exit 1; }
endef

# ----------------------------------------------------------------------------
# Logic between units: $(call pnr_top_synth,TOP,OUT_DIR,SOURCE_DIR,SOURCE_ARGS,UNIT_MODULES,SDCS,LIBS)
# ----------------------------------------------------------------------------
# The unit modules stay black boxes, which the netlist names with their
# parameters. They are removed for the timer, which takes no parameters on a
# gate netlist. The layout makefile checks that every unit instance is at the
# parameters of its layout.
define pnr_top_synth
cd $(3) && gatesyn --top $(1) \
  $(foreach lib,$(7),--lib $(lib)) \
  $(foreach cell,$(PNR_DONT_USE),--dont-use '$(cell)') \
  $(foreach module,$(5),--blackbox $(module)) \
  $(foreach sdc,$(6),--sdc $(sdc)) --same-polarity --threads $(NUM_CORES) \
  -o $(2)/$(1)_boxed.v $(4) > $(2)/synth.log 2>&1 \
  || { tail -20 $(2)/synth.log; exit 1; }
sed -E 's/^( *)($(subst $(pnr_space),|,$(strip $(5)))) #\(.*\) /\1\2 /' \
  $(2)/$(1)_boxed.v > $(2)/$(1).v
endef

# Timing of the assembled units: $(PNR_TIMING) SCRIPT
PNR_TIMING = $(PNR_LAYOUT_EXE) -exit

# ----------------------------------------------------------------------------
# Equivalence: $(call pnr_equiv,TOP,EQ_DIR,NETLIST,STAGES,SOURCE_DIR,SOURCE_ARGS,UNKNOWNS)
# ----------------------------------------------------------------------------
# A reference that leaves a value unknown is checked with that value free to
# take any value (golden_x: dont_care) only where UNKNOWNS is allow, and
# fails otherwise.
# The checker refuses inputs in its working folder, so they are copied one
# folder below it. Exit 0 alone is a proof; the result file records the code.
# Macros of PNR_MACRO_LIBS stay cells of the reference. The checker compares
# them at their pins in both designs, and the box file records how many it
# compared, for the summary to match against the layout.
define pnr_equiv
rm -rf $(2) && mkdir -p $(2)/in
cd $(5) && gatesyn ref --top $(1) $(foreach lib,$(PNR_MACRO_LIBS),--lib $(lib)) \
  -o $(2)/in/ref.v --findings $(2)/in/ref.found \
  $(6) > $(2)/ref.log 2>&1 || { tail -20 $(2)/ref.log; exit 1; }
cp $(3) $(2)/in/net.v
cp -r $(4) $(2)/in/stages
{ echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(1)'"; \
  echo "verilog_design2_top: '$(1)'"; \
  echo "liberty_files: [$(pnr_lib_list)]"; \
  echo "mode: replace"; \
  if ! grep -qE '^(x|undriven|full_case|parallel_case)\b' $(2)/in/ref.found; then \
    echo "golden_x: free"; \
  elif [ "$(7)" = allow ]; then echo "golden_x: dont_care"; \
  else grep -E '^(x|undriven|full_case|parallel_case)\b' $(2)/in/ref.found >&2; \
    echo "$(1): the reference leaves values unknown" >&2; exit 1; fi; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk_i']"; \
  echo "hints: ['in/stages']"; \
  echo "threads: $(NUM_CORES)"; \
  echo "budget_wall_s: $(PNR_EQ_BUDGET_S)"; \
  echo "report_json: report.json"; \
  echo "log_file: check.log"; } > $(2)/job.yaml
cd $(2) && { eqcheck --config job.yaml > run.log 2>&1; echo $$? > exit_code; }
if [ "$$(cat $(2)/exit_code)" = 0 ]; then echo proved > $(2)/result.txt; \
  else echo "not proved (exit $$(cat $(2)/exit_code))" > $(2)/result.txt; fi
{ grep -o 'boxes, compared at their pins alone: [0-9]*' $(2)/run.log \
  | grep -o '[0-9]*$$' || echo 0; } | tail -1 > $(2)/boxes.txt
endef

pnr_comma    := ,
pnr_empty    :=
pnr_space    := $(pnr_empty) $(pnr_empty)
pnr_lib_list  = $(subst $(pnr_space),$(pnr_comma)$(pnr_space),$(strip \
                  $(foreach lib,$(PNR_CHECK_LIBS),'$(lib)')))
