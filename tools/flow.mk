# ============================================================================
# flow.mk : command lines of the synthesis tool
# ============================================================================

# Elaboration checks: chip rules, no latches, no loops, no undriven or
# multiply driven nets
SYNTH_LINT := gatesyn lint --rules chip --no-latches --portable

# Synthesis and timing: tools/synth.tcl TOP FILE_LIST SDC OUT_DIR LIBS...
SYNTH_RUN     := gatesyn tools/synth.tcl
SYNTH_SUMMARY := python3 tools/synth_summary.py

# Log lines of a constraint the tool could not apply; the run only warns
SYNTH_SDC_REFUSED := \[SDC-002\]
