# ============================================================================
# gls_synth.tcl : flat netlist of one block for gate-level simulation
# ============================================================================
# Arguments: top file_list sdc out_dir threads parameters liberty_files...
# parameters is one word of NAME=VALUE pairs separated by blanks. Macro
# liberty files go after the cells', and the macros stay cells of the netlist.

lassign $argv top file_list sdc out_dir threads parameters
set libs [lrange $argv 6 end]
file mkdir $out_dir

# Library
read_liberty -dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*} {*}$libs

# Design
source [file join [file dirname [info script]] file_list.tcl]
lassign [read_file_list $file_list] sources includes
set options {}
foreach dir $includes {
  lappend options -include $dir
}
foreach parameter $parameters {
  lappend options -parameter $parameter
}

# Registers keep the polarity of the source, so a probe of a register bit in
# the netlist reads the value that the RTL holds.
set_design_rules -same_polarity
set_thread_count $threads
read_rtl -top $top {*}$options {*}$sources
link_design $top
read_sdc $sdc

# Build
synthesize -effort medium

# Reports
report_design_area > $out_dir/area.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_results > $out_dir/results.rpt
write_register_record -flat $out_dir/registers.rpt
write_verilog -flat $out_dir/$top.v
