# ============================================================================
# unit_report.tcl : per-corner slack, routing and size of a unit
# ============================================================================

set report_file $::env(REPORTS_DIR)/6_unit.rpt
file delete -force $report_file

proc report_line {file text} {
  set channel [open $file a]
  puts $channel $text
  close $channel
}

# ----------------------------------------------------------------------------
# Clock and worst slack per corner
# ----------------------------------------------------------------------------
report_line $report_file [format "period %.1f" [get_property [get_clocks clk] period]]
foreach corner $::env(CORNERS) {
  foreach {check path} {setup max hold min} {
    set slack [worst_slack -$path -corner $corner]
    report_line $report_file [format "slack %-5s %-3s %.1f" $check $corner $slack]
  }
}

# ----------------------------------------------------------------------------
# Size
# ----------------------------------------------------------------------------
set physical_only [find_physical_only_masters]
set cells 0
set area  0.0
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {[lsearch -exact $physical_only [$master getName]] < 0} {
    incr cells
    set area [expr {$area + [ord::dbu_to_microns [$master getWidth]] \
                          * [ord::dbu_to_microns [$master getHeight]]}]
  }
}
set core [[ord::get_db_block] getCoreArea]
set core_area [expr {[ord::dbu_to_microns [$core dx]] * [ord::dbu_to_microns [$core dy]]}]
report_line $report_file [format "cells %d" $cells]
report_line $report_file [format "area %.1f" $area]
report_line $report_file [format "utilization %.1f" [expr {100.0 * $area / $core_area}]]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
report_line $report_file [format "routed %d" [design_is_routed]]
