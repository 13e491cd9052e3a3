# =============================================================================
# gls.mk : synthesis and simulator command lines of the gate-level runs
# =============================================================================

# -----------------------------------------------------------------------------
# Netlist of one block
# -----------------------------------------------------------------------------
# tools/gls_synth.tcl TOP FILE_LIST SDC OUT_DIR THREADS "NAME=VALUE.." LIBS..
# writes OUT_DIR/TOP.v (flat) and the register record OUT_DIR/registers.rpt.
GLS_SYNTH   := gatesyn tools/gls_synth.tcl
GLS_PROBE   := python3 tools/gls_probe.py
GLS_THREADS ?= 3

# Liberty files of cells $(1) and macros $(2) in the order GLS_SYNTH needs. The
# first file read sets the time unit, and the macro libraries are in
# nanoseconds, so they go last.
gls_libs = $(1) $(2)

# -----------------------------------------------------------------------------
# Cell models and simulator options
# -----------------------------------------------------------------------------
# The kit's cell models are read as library files. The netlist runs without
# timing, so the specify blocks are switched off.
GLS_CELL_DIR    := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELL_MODELS := $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_SIM_OPTIONS := -nospecify $(addprefix -v ,$(GLS_CELL_MODELS))

# File list words that put the files after them into library $(1), which a
# configuration then binds by instance
gls_library = -work $(1)

# File list word that ends the run at simulated time $(1) in picoseconds, with
# exit code 1
gls_time_limit = -timeout $(1)

# Self-checking SystemVerilog testbench: RUN_DIR, SIM_FILELIST, SIM_TOP and
# SIM_PARAMS from the including makefile. The simulator exits 1 on $error.
gls_sv_run = cd $(RUN_DIR) && $(POPPY) sim -f $(SIM_FILELIST) --top $(SIM_TOP) \
  $(addprefix -G ,$(SIM_PARAMS)) --timescale 1ns/1ps --cache $(POPPY_CACHE) \
  > sim.log 2>&1; echo $$? > sim.rc
