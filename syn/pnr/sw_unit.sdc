# ============================================================================
# sw_unit.sdc : timing constraints of one unit laid out alone
# ============================================================================

# Units are picoseconds, as in the ASAP7 libraries. The same file serves every
# unit: it names only the clock port and constrains all other ports alike.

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

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_load 2.0 [all_outputs]
