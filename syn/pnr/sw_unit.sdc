# ============================================================================
# sw_unit.sdc : timing constraints of one unit laid out alone
# ============================================================================

# Units are picoseconds, as in the ASAP7 libraries. The same file serves every
# unit: it constrains all ports alike but the clock and the NI's stream ports.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set period            3125
set setup_uncertainty 100
set hold_uncertainty  20
create_clock -name clk -period $period [get_ports clk_i]

# Setup keeps the node's margin for jitter and skew. Hold compares launch and
# capture on the same edge, which has no jitter, and the skew is in the
# propagated clock after the tree is built, so only a small margin is kept.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# A unit input is driven from a register of another unit through that unit's
# own logic and the wire between them, so it arrives at 30% of the period.
# An output feeds logic and a register in another unit, so it must be ready at
# 70%. A path that passes through the unit without a register gets the middle
# 40%. The minimum delays are a clock-to-output of a register for inputs and a
# register's hold time for outputs, as in the node's own constraints.
set in_max   [expr {0.30 * $period}]
set in_min   40
set out_max  [expr {0.30 * $period}]
set out_min  -40

set data_inputs [all_inputs -no_clocks]
set_input_delay  -clock clk -max $in_max  $data_inputs
set_input_delay  -clock clk -min $in_min  $data_inputs
set_output_delay -clock clk -max $out_max [all_outputs]
set_output_delay -clock clk -min $out_min [all_outputs]

# The sensor code enters the regulation unit asynchronously and has the
# node's bound on its delay to the synchronizers instead of a budget.
set sensor_max_delay 800
set sensor_ports     [get_ports -quiet temp_code_i*]
if {[llength $sensor_ports] > 0} {
  set_input_delay -clock clk 0 $sensor_ports
  set_max_delay $sensor_max_delay -ignore_clock_latency -from $sensor_ports
  set_false_path -hold -from $sensor_ports
}

# The NI's ingress space and stream inputs are ports of the node as well, and
# the AXI5 network interface admits a packet from the space in the same cycle.
# They keep the node's budgets, which are tighter than those above: the space
# is valid by 1,250 ps and the ingress beat arrives at 1,650 ps.
set space_out_max  1875
set ingress_in_max 1650
set space_ports    [get_ports -quiet s_axis_space_o*]
set ingress_ports  [get_ports -quiet {s_axis_tvalid_i s_axis_tdata_i* s_axis_tlast_i
                                      s_axis_tdest_i* s_axis_tuser_i*}]
if {[llength $space_ports] > 0} {
  if {[llength $ingress_ports] == 0} {
    error "sw_unit.sdc: the ingress space has no stream inputs beside it"
  }
  set_output_delay -clock clk -max $space_out_max  $space_ports
  set_input_delay  -clock clk -max $ingress_in_max $ingress_ports
}

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
# An output drives a wire to another unit, which the timing of the assembled
# block takes as a lumped 25 fF, so the unit is laid out against that load.
set_load 25.0 [all_outputs]
