# ============================================================================
# sw_node.sdc : timing constraints of the node
# ============================================================================

# Units are picoseconds, as in the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set period        3125
set clock_latency 0
create_clock -name clk -period $period [get_ports clk_i]
set_clock_uncertainty 100 [get_clocks clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Links and sideband links leave and enter through registers on both sides.
# The wire between two nodes gets 40% of the period, the receiving stage the
# rest, so the input arrives at 40% and the output must be ready at 60%.
set link_in_max   1250
set link_in_min   40
set link_out_max  1250
set link_out_min  -40

# The tile's AXI4-Stream and APB logic is assumed registered at its edge with
# local wiring, so a third of the period is left to it on each side.
set tile_in_max   1050
set tile_in_min   40
set tile_out_max  1050
set tile_out_min  -40

proc port_delays {ports in_max in_min out_max out_min} {
  set inputs  [get_ports -quiet $ports -filter "direction == in"]
  set outputs [get_ports -quiet $ports -filter "direction == out"]
  if {[llength $inputs] > 0} {
    set_input_delay  -clock clk -max $in_max  $inputs
    set_input_delay  -clock clk -min $in_min  $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -clock clk -max $out_max $outputs
    set_output_delay -clock clk -min $out_min $outputs
  }
}

port_delays {link_* sb_*}            $link_in_max $link_in_min $link_out_max $link_out_min
port_delays {s_axis_* m_axis_* p* irq_o} $tile_in_max $tile_in_min $tile_out_max $tile_out_min

# ----------------------------------------------------------------------------
# Untimed inputs
# ----------------------------------------------------------------------------
# The sensor code is asynchronous and enters through a synchronizer.
set_false_path -from [get_ports temp_code_i*]

# The coordinate straps are tied off and never change while the clock runs.
set_false_path -from [get_ports node_coord_i*]

# The reset is released synchronously by the mesh. Its recovery and removal
# are checked after the reset tree is built in layout.
set_false_path -from [get_ports rst_ni]

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_load 2.0 [all_outputs]
