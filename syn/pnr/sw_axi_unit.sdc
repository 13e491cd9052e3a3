# ============================================================================
# sw_axi_unit.sdc : timing constraints of one AXI5 NI unit laid out alone
# ============================================================================

# Units are picoseconds, as in the ASAP7 libraries. The same file serves every
# unit of the AXI5 network interface. Ports of the interface keep the budgets
# of its own constraints, and ports between units share the cycle as below.

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set period            3125
set setup_uncertainty 100
set hold_uncertainty  20
create_clock -name clk -period $period [get_ports clk_i]

# Hold compares launch and capture on the same edge, so only a small margin
# is kept for skew, as in the node's unit constraints.
set_clock_uncertainty -setup $setup_uncertainty [get_clocks clk]
set_clock_uncertainty -hold  $hold_uncertainty  [get_clocks clk]

# ----------------------------------------------------------------------------
# Budgets
# ----------------------------------------------------------------------------
# Minimum delays are a register's clock-to-output for inputs and its hold
# time for outputs, as in the node's unit constraints.
set in_min          40
set out_min         -40

# Interface ports
set axi_in_max      1050
set axi_out_max     1050
set node_in_max     2075
set node_out_max    2075
set space_in_max    1250

# The injection outputs follow the space through one compare and a 2:1
# select. They are due at the node's own ingress budget of 1,650 ps.
set ingress_out_max [expr {$period - $setup_uncertainty - 1650}]

# Status toward the register block is registered on both sides and gets the
# node's unit budget of 30% of the period at each end.
set status_in_max   [expr {0.30 * $period}]
set status_out_max  [expr {0.30 * $period}]

# The node port is combinational between the node and the other units, so
# four kinds of path cross two units in one cycle. Each is cut at the time
# below, by which the first unit must deliver and from which the second unit
# takes over. The clock uncertainty is charged to the second unit alone, for
# setup and hold, so the two shares add up to the budget of the whole
# interface.
#   offer     source register through the node port, out to the node by 1,650 ps
#   ready     TREADY at 2,075 ps through the node port to the source registers
#   delivery  node beat at 2,075 ps through the node port to the sink registers
#   class     completer register through the node port to the class ready
# The source registers of the offer start late by the insertion delay of
# their clock tree, which the node port does not have, so the cut leaves the
# larger share to the source.
set offer_at       500
set offer_beat_at  750
set ready_at       2225
set delivery_at    2300
set class_at       750

# The reset comes from the tile's synchronizer register and gates the readies
# at the ports. It is timed with an early budget, so that those gates and the
# recovery and removal at the end of the reset tree are checked in layout.
set reset_in_max   400

# ----------------------------------------------------------------------------
# Port groups
# ----------------------------------------------------------------------------
# Each port of a unit must fall in one group below. A pattern may match
# nothing, because each unit has only some of the groups.
set budgeted [get_ports clk_i]

proc ports_of {patterns} {
  set ports {}
  foreach pattern $patterns {
    lappend ports {*}[get_ports -quiet $pattern]
  }
  return $ports
}

proc input_budget {patterns max} {
  global in_min budgeted
  set ports [ports_of $patterns]
  if {[llength $ports] > 0} {
    set_input_delay -clock clk -max $max    $ports
    set_input_delay -clock clk -min $in_min $ports
    lappend budgeted {*}$ports
  }
}

proc output_budget {patterns max {min ""}} {
  global out_min budgeted
  if {$min eq ""} {
    set min $out_min
  }
  set ports [ports_of $patterns]
  if {[llength $ports] > 0} {
    set_output_delay -clock clk -max $max $ports
    set_output_delay -clock clk -min $min $ports
    lappend budgeted {*}$ports
  }
}

# An output cut at time t must arrive by t and hold until the minimum input
# delay, both after the uncertainty. The node port passes the node's beat to
# the sinks as bare wires, which meet this hold check and no tighter one.
proc cut_output {patterns at} {
  global period setup_uncertainty hold_uncertainty in_min
  output_budget $patterns [expr {$period - $setup_uncertainty - $at}] \
                [expr {$hold_uncertainty - $in_min}]
}

# AXI5 subordinate and manager ports, APB and the interrupt
input_budget  {s_axi_aw*_i s_axi_w*_i s_axi_bready_i s_axi_ar*_i s_axi_rready_i
               m_axi_awready_i m_axi_wready_i m_axi_b*_i m_axi_arready_i m_axi_r*_i
               psel_i penable_i pwrite_i paddr_i* pwdata_i* pstrb_i* pprot_i*} $axi_in_max
output_budget {s_axi_awready_o s_axi_wready_o s_axi_b*_o s_axi_arready_o s_axi_r*_o
               m_axi_aw*_o m_axi_w*_o m_axi_bready_o m_axi_ar*_o m_axi_rready_o
               prdata_o* pready_o pslverr_o irq_o} $axi_out_max

# Node ingress and egress
input_budget  {node_tx_tready_i node_rx_tvalid_i node_rx_tdata_i* node_rx_tlast_i
               node_rx_tid_i* node_rx_tuser_i} $node_in_max
input_budget  {node_tx_space_i*} $space_in_max
output_budget {node_tx_tvalid_o node_tx_tdata_o* node_tx_tlast_o node_tx_tdest_o*
               node_tx_tuser_o} $ingress_out_max
output_budget {node_rx_tready_o node_rx_class_ready_o*} $node_out_max

# Offer, read and write paths and the completer to the node port
cut_output    {req_valid_o req_len_o* rsp_valid_o rsp_len_o*} $offer_at
cut_output    {req_beat_o* rsp_beat_o*}                       $offer_beat_at
input_budget  {rd_req_valid_i rd_req_len_i* wr_req_valid_i wr_req_len_i*
               cpl_rsp_valid_i cpl_rsp_len_i*} $offer_at
input_budget  {rd_req_beat_i* wr_req_beat_i* cpl_rsp_beat_i*} $offer_beat_at

# Ready, node port to the read and write paths and the completer
cut_output    {rd_req_ready_o wr_req_ready_o cpl_rsp_ready_o} $ready_at
input_budget  {req_ready_i rsp_ready_i}                       $ready_at

# Delivery, node port to the read and write paths and the completer
cut_output    {rd_rsp_valid_o rd_rsp_beat_o* wr_rsp_valid_o wr_rsp_beat_o*
               cpl_req_valid_o cpl_req_beat_o*} $delivery_at
input_budget  {rsp_valid_i rsp_beat_i* req_valid_i req_beat_i*} $delivery_at

# Class ready, completer to the node port
cut_output    {class0_ready_o}     $class_at
input_budget  {cpl_class0_ready_i} $class_at

# Status, paths and completer to the register block
output_budget {err_req_o* err_rsp_o* records_used_o* tags_used_o* entries_used_o*} \
              $status_out_max
input_budget  {rd_err_req_i* rd_err_rsp_i* wr_err_req_i* wr_err_rsp_i* rd_records_used_i*
               wr_records_used_i* rd_tags_used_i* wr_tags_used_i* cpl_entries_used_i*} \
              $status_in_max

# Reset
input_budget  {rst_ni} $reset_in_max

# Every port has a budget
foreach port [concat [all_inputs] [all_outputs]] {
  if {[lsearch -exact $budgeted $port] < 0} {
    error "sw_axi_unit.sdc: port [get_full_name $port] has no budget"
  }
}

# ----------------------------------------------------------------------------
# Drive and load
# ----------------------------------------------------------------------------
# An output drives a wire to another unit or to the interface's edge, which
# the timing of the assembled interface takes as a lumped 25 fF, so the unit
# is laid out against that load, as the node's units are.
set_load 25.0 [all_outputs]
