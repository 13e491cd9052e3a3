# ============================================================================
# sw_axi_ni.sdc : timing constraints of the AXI5 network interface
# ============================================================================

# Units are picoseconds, as in the ASAP7 libraries.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set period        3125
create_clock -name clk -period $period [get_ports clk_i]

# Setup keeps a margin for jitter and skew. Hold compares launch and capture
# on the same edge, and once the trees are built the skew is in the
# propagated clock, so hold keeps the small margin of the unit constraints.
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold  20  [get_clocks clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# The tile's AXI5 managers, its memory and its APB bridge are assumed
# registered at their edge with local wiring, so a third of the period is
# left to them on each side, as for the tile ports of the node.
set axi_in_max    1050
set axi_in_min    40
set axi_out_max   1050
set axi_out_min   -40

# The node leaves a third of the period to the tile on each side of its
# stream ports. Seen from the interface the node takes the other two thirds,
# so a node output arrives at two thirds of the period and a node input must
# be driven by one third.
set node_in_max   2075
set node_in_min   40
set node_out_max  2075
set node_out_min  -40

# The node's ingress space is a port that its own constraints leave untimed.
# It comes from the node's credit counters through its send rule, later than
# the node's registered outputs, so it is budgeted at 40% of the period, as
# the node's link inputs are.
set space_in_max  1250
set space_in_min  40

# The injection outputs follow the space through one compare and a 2:1
# select, so they cannot meet the node's two thirds. The node's constraints
# take its ingress inputs at 1,650 ps, and the output delay below is what is
# left of the period after that arrival and the clock uncertainty.
set ingress_out_max 1375
set ingress_out_min -40

# Ports are picked by name, inputs ending in _i and outputs in _o. A pattern
# that matches nothing raises an error, which fails the synthesis run, and so
# does a port that no pattern picks.
set budgeted {}

proc ports_of {patterns} {
  set ports {}
  foreach pattern $patterns {
    set matched [get_ports -quiet $pattern]
    if {[llength $matched] == 0} {
      error "sw_axi_ni.sdc: no port matches $pattern"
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

# Subordinate port
input_budget  {s_axi_aw*_i s_axi_w*_i s_axi_bready_i s_axi_ar*_i s_axi_rready_i} \
              $axi_in_max $axi_in_min
output_budget {s_axi_awready_o s_axi_wready_o s_axi_b*_o s_axi_arready_o s_axi_r*_o} \
              $axi_out_max $axi_out_min

# Manager port
input_budget  {m_axi_awready_i m_axi_wready_i m_axi_b*_i m_axi_arready_i m_axi_r*_i} \
              $axi_in_max $axi_in_min
output_budget {m_axi_aw*_o m_axi_w*_o m_axi_bready_o m_axi_ar*_o m_axi_rready_o} \
              $axi_out_max $axi_out_min

# APB and interrupt
input_budget  {psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*} \
              $axi_in_max $axi_in_min
output_budget {prdata_o* pready_o pslverr_o irq_o} $axi_out_max $axi_out_min

# Node ingress and egress
input_budget  {node_tx_tready_i node_rx_tvalid_i node_rx_tdata_i* node_rx_tlast_i
               node_rx_tid_i* node_rx_tuser_i} $node_in_max $node_in_min
input_budget  {node_tx_space_i*} $space_in_max $space_in_min
output_budget {node_tx_tvalid_o node_tx_tdata_o* node_tx_tlast_o node_tx_tdest_o*
               node_tx_tuser_o} $ingress_out_max $ingress_out_min
output_budget {node_rx_tready_o node_rx_class_ready_o*} $node_out_max $node_out_min

# ----------------------------------------------------------------------------
# Untimed inputs
# ----------------------------------------------------------------------------
# The reset is released synchronously by the tile. Its recovery and removal
# are checked after the reset tree is built in layout.
set_false_path -from [get_ports rst_ni]
lappend budgeted {*}[get_ports rst_ni] {*}[get_ports clk_i]

# Every port has a budget
foreach port [concat [all_inputs] [all_outputs]] {
  if {[lsearch -exact $budgeted $port] < 0} {
    error "sw_axi_ni.sdc: port [get_full_name $port] has no budget"
  }
}

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
set_load 2.0 [all_outputs]
