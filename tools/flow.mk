# ============================================================================
# flow.mk : command lines of the synthesis tool
# ============================================================================

# Elaboration checks: chip rules, no latches, no loops, no undriven or
# multiply driven nets
SYNTH_LINT := gatesyn lint --rules chip --no-latches --portable

# Options of SYNTH_LINT that keep macro $(1) a black box, declared by its
# model file $(2), which is read but not judged
synth_macro = --ours $(2) --blackbox $(1)

# Synthesis and timing: tools/synth.tcl TOP FILE_LIST SDC OUT_DIR LIBS...
SYNTH_RUN     := gatesyn tools/synth.tcl
SYNTH_SUMMARY := python3 tools/synth_summary.py

# Liberty files of cells $(1) and macros $(2) in the order SYNTH_RUN needs.
# The first file read sets the time unit, and the macro libraries are in
# nanoseconds, so they go last.
synth_libs = $(1) $(2)

# Log lines of a constraint the tool could not apply; the run only warns
SYNTH_SDC_REFUSED := \[SDC-002\]
