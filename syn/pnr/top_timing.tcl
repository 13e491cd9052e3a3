# ============================================================================
# top_timing.tcl : timing of a block assembled from its routed units
# ============================================================================

foreach name {TOP_DESIGN TOP_NETLIST TOP_SDC TOP_WIRE_SDC TOP_UNITS TOP_UNIT_MODULES
              TOP_CORNER TOP_LIBS TOP_WIRE_LOAD TOP_REPORT TOP_RESET_MAX TOP_RESET_MIN} {
  if {![info exists ::env($name)]} {
    error "top_timing.tcl: $name is not set"
  }
}
set corner    $::env(TOP_CORNER)
set wire_load $::env(TOP_WIRE_LOAD)
set report    $::env(TOP_REPORT)

# ----------------------------------------------------------------------------
# Design
# ----------------------------------------------------------------------------
foreach lib $::env(TOP_LIBS) {
  read_liberty $lib
}
read_verilog $::env(TOP_NETLIST)
array set unit_of_module {}
foreach {unit module netlist spef} $::env(TOP_UNITS) {
  read_verilog $netlist
  set unit_of_module($module) $unit
  set spef_of_unit($unit) $spef
}
link_design $::env(TOP_DESIGN)

# Each unit instance takes the parasitics of its own layout
set instances {}
foreach cell [get_cells *] {
  set module [get_property $cell ref_name]
  if {![info exists unit_of_module($module)]} {
    continue
  }
  set instance [get_full_name $cell]
  set unit $unit_of_module($module)
  lappend instances $instance
  set unit_of_instance($instance) $unit
  lappend instances_of_unit($unit) $instance
  read_spef -path $instance $spef_of_unit($unit)
}
foreach {unit module netlist spef} $::env(TOP_UNITS) {
  if {![info exists instances_of_unit($unit)]} {
    error "top_timing.tcl: no instance of $module in $::env(TOP_DESIGN)"
  }
}

read_sdc $::env(TOP_SDC)
set_propagated_clock [all_clocks]

# The block's constraints leave the reset untimed, because its tree is built
# only in layout. Every unit now holds its tree, so the reset is timed from
# the port with the budget of the unit constraints, for recovery and removal.
set reset_port [get_ports rst_ni]
unset_path_exceptions -from $reset_port
set_input_delay -clock [get_clocks clk] -max $::env(TOP_RESET_MAX) $reset_port
set_input_delay -clock [get_clocks clk] -min $::env(TOP_RESET_MIN) $reset_port

source $::env(TOP_WIRE_SDC)

# ----------------------------------------------------------------------------
# Report helpers
# ----------------------------------------------------------------------------
set out [open $report w]
puts $out "corner $corner"
puts $out [format "period %.1f" [get_property [get_clocks clk] period]]
puts $out "wire_load $wire_load"
puts $out "top_nets [llength $wire_nets]"
puts $out "cells [llength [get_cells -hierarchical *]]"
puts $out "instances [llength $instances]"

proc group_of {pin_name} {
  global unit_of_instance
  set slash [string first "/" $pin_name]
  if {$slash < 0} {
    return ports
  }
  set instance [string range $pin_name 0 [expr {$slash - 1}]]
  if {[info exists unit_of_instance($instance)]} {
    return $unit_of_instance($instance)
  }
  return top
}

# Units that a path passes, in order, each named once per visit. They are
# read from the path's report, because the points of a path object are not
# readable once a large search has run.
proc path_units {start_name options keep_file} {
  global report
  set file [file rootname $report].path
  report_checks {*}$options -format full -fields {capacitance slew fanout} -digits 1 \
    -no_line_splits > $file
  set channel [open $file]
  set text [read $channel]
  close $channel
  file delete $file
  if {$keep_file ne ""} {
    set channel [open $keep_file a]
    puts -nonewline $channel $text
    close $channel
  }
  set lines [split $text "\n"]

  # The launch clock path is passed over up to the startpoint
  set started 0
  set visited {}
  foreach line $lines {
    if {[string match "*data arrival time*" $line]} {
      break
    }
    if {![regexp {[\^v] (\S+) \(} $line -> name]} {
      continue
    }
    if {$name eq $start_name} {
      set started 1
    }
    if {!$started} {
      continue
    }
    set group [group_of $name]
    if {[lindex $visited end] ne $group} {
      lappend visited $group
    }
  }
  if {[llength $visited] == 0} {
    error "top_timing.tcl: no path from $start_name in its report"
  }
  return [join $visited ">"]
}

# ----------------------------------------------------------------------------
# Parasitics
# ----------------------------------------------------------------------------
# Every driver inside a unit that has a load takes its wires from the unit's
# layout. Drivers at unit pins are annotated in part, because the wires
# between units have a lumped load alone, and unloaded adder outputs have none.
set annotation_file [file rootname $report].annotation
report_parasitic_annotation -report_unannotated > $annotation_file
set channel [open $annotation_file]
set annotation_lines [split [read $channel] "\n"]
close $channel
set section ""
set unannotated 0
foreach line $annotation_lines {
  if {[regexp {^Found \d+ unannotated} $line]} {
    set section none
    continue
  }
  if {[regexp {^Found \d+ partially unannotated} $line]} {
    set section partial
    continue
  }
  set name [string trim $line]
  if {$name eq "" || $section ne "none" || [lsearch -exact {ports top} [group_of $name]] >= 0} {
    continue
  }
  if {$section eq ""} {
    error "top_timing.tcl: unknown line in $annotation_file: $line"
  }
  set loads [get_pins -quiet -of_objects [get_nets -of_objects [get_pins $name]] \
               -filter "direction==input"]
  if {[llength $loads] > 0} {
    puts "top_timing.tcl: driver $name has loads and no parasitics"
    incr unannotated
  }
}
if {$unannotated > 0} {
  error "top_timing.tcl: $unannotated loaded drivers inside units have no parasitics"
}
puts $out "unannotated $unannotated"

# ----------------------------------------------------------------------------
# Clock insertion per unit
# ----------------------------------------------------------------------------
# Instances of one unit share one layout, so the first instance stands for
# all. The late and early arrivals at its register clock pins are recorded.
set clock_pins [all_registers -clock_pins]
foreach pin $clock_pins {
  set name [get_full_name $pin]
  set group [group_of $name]
  if {$group eq "top"} {
    error "top_timing.tcl: register $name lies outside every unit"
  }
  lappend clock_pins_of($group) $pin
}
foreach unit [lsort [array names instances_of_unit]] {
  set first [lindex $instances_of_unit($unit) 0]
  set late {}
  set early {}
  if {[info exists clock_pins_of($unit)]} {
    foreach pin $clock_pins_of($unit) {
      if {[string first "$first/" [get_full_name $pin]] == 0} {
        lappend late  [get_property $pin arrival_max_rise]
        lappend early [get_property $pin arrival_min_rise]
      }
    }
  }
  if {[llength $late] == 0} {
    puts $out [format "insertion %s %d 0 - - - -" $unit \
                 [llength $instances_of_unit($unit)]]
    continue
  }
  set late  [lsort -real $late]
  set early [lsort -real $early]
  set middle [expr {[llength $late] / 2}]
  puts $out [format "insertion %s %d %d %.1f %.1f %.1f %.1f" $unit \
               [llength $instances_of_unit($unit)] [llength $late] \
               [lindex $early 0] [lindex $early $middle] \
               [lindex $late $middle] [lindex $late end]]
}

# ----------------------------------------------------------------------------
# All paths, inside units too
# ----------------------------------------------------------------------------
puts $out [format "overall setup %.1f" [worst_slack -max]]
puts $out [format "overall hold %.1f" [worst_slack -min]]

# ----------------------------------------------------------------------------
# Paths that cross a unit boundary
# ----------------------------------------------------------------------------
# A path leaves the unit where it starts through one of that unit's outputs,
# so the worst path to each endpoint from the cells of a unit through its
# outputs gives the worst slack of every pair of units that begins there.
# Paths from the block's inputs cross into a unit at once.
set sources {}
foreach unit [lsort [array names instances_of_unit]] {
  set cells {}
  set outputs {}
  foreach instance $instances_of_unit($unit) {
    lappend cells {*}[get_cells $instance/*]
    lappend outputs {*}[get_pins -quiet $instance/* -filter "direction==output"]
  }
  set outputs_of($unit) $outputs
  lappend sources [list $unit $cells]
}
set outputs_of(ports) {}
lappend sources [list ports [all_inputs -no_clocks]]

proc crossing_paths {from through delay count args} {
  set options [list -from $from -path_delay $delay -group_path_count $count {*}$args]
  if {[llength $through] > 0} {
    lappend options -through $through
  }
  return [find_timing_paths {*}$options]
}

proc path_point {name} {
  if {[string first "/" $name] < 0} {
    return [get_ports $name]
  }
  return [get_pins $name]
}

proc path_options {start_name end_name from_group delay} {
  global outputs_of
  set options [list -from [path_point $start_name] -to [path_point $end_name] \
                 -path_delay $delay]
  if {[llength $outputs_of($from_group)] > 0} {
    lappend options -through $outputs_of($from_group)
  }
  return $options
}

# Path objects last only until the next search, so their names are kept.
# The worst path of each pair is reported in full.
set pairs_file [file rootname $report].pairs
close [open $pairs_file w]
set path_limit 1000000
set all_ends {}
foreach check {setup hold} delay {max min} {
  foreach source $sources {
    lassign $source from_group cells
    set ends [crossing_paths $cells $outputs_of($from_group) $delay $path_limit \
                -endpoint_path_count 1]
    if {[llength $ends] >= $path_limit} {
      error "top_timing.tcl: $path_limit endpoints from $from_group, more may be cut off"
    }
    array unset worst
    foreach end $ends {
      set slack [get_property $end slack]
      if {$slack eq "INF" || $slack eq "-INF"} {
        continue
      }
      set start_name [get_full_name [get_property $end startpoint]]
      set end_name   [get_full_name [get_property $end endpoint]]
      set to_group [group_of $end_name]
      lappend all_ends [list $check $slack $from_group $to_group $start_name $end_name]
      if {![info exists worst($to_group)] || $slack < [lindex $worst($to_group) 0]} {
        set worst($to_group) [list $slack $start_name $end_name]
      }
    }
    set searched [llength $ends]
    unset ends
    foreach to_group [lsort [array names worst]] {
      lassign $worst($to_group) slack start_name end_name
      set units [path_units $start_name \
                   [path_options $start_name $end_name $from_group $delay] $pairs_file]
      puts $out [format "pair %s %s %s %.1f %s %s %s" $check $from_group $to_group $slack \
                   $start_name $end_name $units]
    }
    puts $out [format "searched %s %s %d" $check $from_group $searched]
  }
}

# Ten worst of each check over all pairs
set paths_file [file rootname $report].paths
close [open $paths_file w]
foreach check {setup hold} delay {max min} {
  set of_check {}
  foreach item $all_ends {
    if {[lindex $item 0] eq $check} {
      lappend of_check $item
    }
  }
  set rank 0
  foreach item [lrange [lsort -real -index 1 $of_check] 0 9] {
    lassign $item check slack from_group to_group start_name end_name
    incr rank
    set options [path_options $start_name $end_name $from_group $delay]
    puts $out [format "path %s %d %.1f %s %s %s %s %s" $check $rank $slack $from_group \
                 $to_group $start_name $end_name [path_units $start_name $options $paths_file]]
  }
}

puts $out "end"
close $out
