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

# Setup keeps a margin for jitter and skew. Hold compares launch and capture
# on the same edge, and once the trees are built the skew is in the
# propagated clock, so hold keeps the small margin of the unit constraints.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold  20  [get_clocks clk]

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

# The AXI5 network interface admits a packet combinationally from the ingress
# space and returns its first beat in the same cycle. The space must be valid
# by 1,250 ps, which leaves 1,875 ps to the interface, and the beat arrives at
# 1,650 ps.
set space_out_max  1875
set space_out_min  -40
set ingress_in_max 1650
set ingress_in_min 40

# Ports are picked by name, inputs ending in _i and outputs in _o. A pattern
# that matches nothing raises an error, which fails make synth, and so does a
# port that no pattern picks, so no port is left untimed.
set budgeted {}

proc ports_of {patterns} {
  set ports {}
  foreach pattern $patterns {
    set matched [get_ports -quiet $pattern]
    if {[llength $matched] == 0} {
      error "sw_node.sdc: no port matches $pattern"
    }
    lappend ports {*}$matched
  }
  return $ports
}

proc input_budget {patterns max min} {
  global budgeted
  set ports [ports_of $patterns]
  set_input_delay -clock clk -max $max $ports
  set_input_delay -clock clk -min $min $ports
  lappend budgeted {*}$ports
}

proc output_budget {patterns max min} {
  global budgeted
  set ports [ports_of $patterns]
  set_output_delay -clock clk -max $max $ports
  set_output_delay -clock clk -min $min $ports
  lappend budgeted {*}$ports
}

input_budget  {link_flit_i* link_credit_i* sb_i*} $link_in_max  $link_in_min
output_budget {link_flit_o* link_credit_o* sb_o*} $link_out_max $link_out_min

input_budget  {s_axis_tvalid_i s_axis_tdata_i* s_axis_tlast_i s_axis_tdest_i* s_axis_tuser_i*} \
              $ingress_in_max $ingress_in_min
input_budget  {m_axis_tready_i m_axis_class_ready_i* psel_i penable_i pwrite_i paddr_i* pwdata_i*
               pstrb_i* pprot_i*} $tile_in_max $tile_in_min
output_budget {s_axis_space_o*} $space_out_max $space_out_min
output_budget {s_axis_tready_o m_axis_tvalid_o m_axis_tdata_o* m_axis_tlast_o m_axis_tid_o*
               m_axis_tuser_o* prdata_o* pready_o pslverr_o irq_o} $tile_out_max $tile_out_min

# ----------------------------------------------------------------------------
# Untimed inputs
# ----------------------------------------------------------------------------
# The sensor code is asynchronous and enters through one synchronizer per bit.
# Its bits are bounded in delay instead of timed to the clock, so that they
# reach their synchronizers within a fraction of a period of each other and
# two successive samples can never hold the same torn code. Hold is not
# checked, since the code is not launched by clk.
set sensor_max_delay 800
set_input_delay -clock clk 0 [get_ports temp_code_i*]
set_max_delay $sensor_max_delay -ignore_clock_latency -from [get_ports temp_code_i*]
set_false_path -hold -from [get_ports temp_code_i*]

# The coordinate straps are tied off and never change while the clock runs.
set_false_path -from [get_ports node_coord_i*]

# The reset is released synchronously by the mesh. Its recovery and removal
# are checked after the reset tree is built in layout.
set_false_path -from [get_ports rst_ni]
lappend budgeted {*}[get_ports {temp_code_i* node_coord_i* rst_ni clk_i}]

# Every port has a budget
foreach port [concat [all_inputs] [all_outputs]] {
  if {[lsearch -exact $budgeted $port] < 0} {
    error "sw_node.sdc: port [get_full_name $port] has no budget"
  }
}

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_load 2.0 [all_outputs]
