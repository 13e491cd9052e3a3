# ============================================================================
# sw_top_wires.sdc : wire estimate between the units of an assembled block
# ============================================================================

# The nets between units have no layout. Every net that reaches a unit pin,
# but the clock, gets the same lumped load (TOP_WIRE_LOAD, in fF), and the
# gates between units see it in synthesis as in timing. Wire resistance is
# not modelled. The clock is left out because its tree is modelled apart.
set wire_load    $::env(TOP_WIRE_LOAD)
set unit_modules $::env(TOP_UNIT_MODULES)

set unit_pins {}
foreach cell [get_cells *] {
  if {[lsearch -exact $unit_modules [get_property $cell ref_name]] >= 0} {
    lappend unit_pins {*}[get_pins [get_full_name $cell]/*]
  }
}
if {[llength $unit_pins] == 0} {
  error "sw_top_wires.sdc: no unit instance among [llength [get_cells *]] cells"
}

set clock_net_names {}
foreach net [get_nets -quiet -of_objects [get_ports clk_i]] {
  lappend clock_net_names [get_full_name $net]
}
set wire_nets {}
foreach net [get_nets -of_objects $unit_pins] {
  if {[lsearch -exact $clock_net_names [get_full_name $net]] < 0} {
    lappend wire_nets $net
  }
}
if {$wire_load > 0} {
  set_load $wire_load $wire_nets
}
