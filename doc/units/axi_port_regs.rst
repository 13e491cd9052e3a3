===================================================================
AXI5 NI port and registers (``sw_axi_port``, ``sw_axi_regs``)
===================================================================

``sw_axi_port`` joins the three packet sources of the AXI5 network interface
to the node's ingress and steers the node's egress to the three sinks.
``sw_axi_regs`` is the interface's APB register block. Both are small and
hold no storage beyond a few control registers. The top ``sw_axi_ni`` only
connects them with the read path, the write path and the completer.

1. Structure
============

The units are split into the modules below.

.. table:: Modules

   ===============  ===============================================================
   Module           Function
   ===============  ===============================================================
   sw_axi_ni        Top, parameter checks, connections
   sw_axi_port      Injection arbiter and packet lock, ejection steering, readies
   sw_axi_regs      APB decode, status, counters, first error capture, interrupt
   sw_axi_reg_pkg   Register offsets and field layouts
   ===============  ===============================================================

2. Injection
============

2.1 Admission and pick
----------------------

The rules of the block datasheet (section 8.1) are split between a
registered pick and an offer check. The space bounds ``space_bound_q[c]``,
four bits per class, are loaded at every clock edge. While ``locked_q`` is
low, which includes the cycle of a head, the bound takes
``node_tx_space_i[c]``, less one when a beat of class c is accepted. While
``locked_q`` is high it keeps its value, less one per accepted beat of class
c. Both saturate at zero and reset to zero.

A source is a candidate when it has a packet, holds the class 0 turn where
that applies, and its class bound covers it (at least ``*_len_i`` for class
0, non-zero for class 1). The pick searches the candidates from the
round-robin pointer ``first_q`` in the order read, write, completer. With no
candidate it searches the sources that have a packet under the same turn.
The class 0 turn is the register ``wr_turn_q``, set when a read request
packet ends and cleared when a write request packet ends. While both class 0
sources have a packet, the one off its turn is neither a candidate nor
picked. When a packet's last beat is accepted, the pointer moves to the
source after the one that sent it. A source that stays a candidate is
therefore picked after at most two packets of other sources.

The offer check is the only logic on ``node_tx_space_i`` that reaches an
output. TVALID is the pick's valid ANDed with a compare of the space of the
picked class against the picked length (class 0) or against zero (class 1).
The class and length come from the pick, which depends on registers and the
sources' outputs only, so the late space passes one four-bit compare and one
gate. A space that passes the check is non-zero, so the node's TREADY is high
and the head is accepted in the cycle in which it is offered.

2.2 Packet lock
---------------

The beat multiplexer of TDATA, TLAST, TDEST and TUSER is selected by the
pick and never by the space. When a head without ``last`` is accepted, the
owner is stored in ``owner_q`` and ``locked_q`` is set. The lock is cleared
when the beat with ``last`` is accepted. While locked, TVALID is the owner's
valid, which the source holds high to its last beat, and a beat that waits
for TREADY stays offered with the same value. The ready of a source is TREADY
while it owns the port.

The source arrays have four slots for the two-bit source index, and the fourth
slot is tied off so that no read of them passes the end.

3. Ejection
===========

A register ``in_packet_q`` is set by every accepted beat without TLAST and
cleared by a beat with TLAST. Outside a packet the sink is chosen from TUSER
and bits 1:0 of TDATA, and inside one from ``sink_q``, which holds the sink
of the header. The valid of a sink is the egress handshake of a beat for that
sink. The beat carries TDATA, TLAST, TID as the node and TUSER as the class to
all three sinks.

``node_rx_tready_o`` and class 1 ready are the register ``out_of_reset_q``,
which is reset low and set at the first clock edge after the reset is
released. Class 0 ready is the completer's register ANDed with it.

4. Registers
============

The block follows the APB conventions of the node's register block. In the
setup phase it decodes the address, forms the read data and the error flag,
and registers both, so PRDATA and PSLVERR are valid in the access phase with
no wait state. PREADY is the reset net. A write takes effect in the access
phase when a setup phase preceded it and its error flag is clear.

Every error report is an ``sw_axi_err_t`` with a valid bit. The reports are
counted per kind in each cycle (up to four at once), and each counter adds the
count with saturation at 0xFFFF. The first error capture holds one
``sw_axi_err_t`` and takes the first valid report of the cycle in the order
read request, write request, read response, write response while its valid
bit is clear. A write to ERR_STATUS that leaves all bits clear sets the
capture to zero, which clears its valid bit and arms it. The interrupt is a
register of OR(ERR_STATUS AND IRQ_ENABLE) taken from the next values of both,
so irq_o equals that expression of the current register values in every
cycle.

5. Reset
========

Every control register is reset: the lock, the owner, the round-robin pointer,
the class 0 turn, the ejection state, the register contents, the capture and the APB flags.
While ``rst_ni`` is low, TVALID toward the node and every ready toward the
node are low, and so is PREADY. ``out_of_reset_q`` also holds TVALID, the
egress readies and the three source readies low in the first cycle out of
reset, so the port first accepts or offers a beat in the second cycle (block
datasheet, section 12). The reset net is used only as the asynchronous reset
of the port's registers.

6. Assertions
=============

The modules carry the assertions below, on with the simulator's assertion
option.

.. table:: Assertions

   ========================  ===========  =============================================
   Assertion                 Module       Checks
   ========================  ===========  =============================================
   a_tx_handshake            sw_axi_port  TVALID held and beat stable until TREADY
   a_tx_no_bubble            sw_axi_port  TVALID high in every cycle of a locked packet
   a_tx_owner_stable         sw_axi_port  Owner unchanged while locked
   a_tx_req_head_fits        sw_axi_port  A class 0 head offered only into space for
                                          its whole packet
   a_tx_head_taken           sw_axi_port  A head offered outside a packet is accepted
                                          in the same cycle
   a_tx_rsp_head_room        sw_axi_port  A class 1 head offered only on non-zero space
   a_rd_req_class and two    sw_axi_port  Each source offers its own class
   more
   a_len_range               sw_axi_port  Packet length of the owner from 2 to 8
   a_rx_one_sink             sw_axi_port  A beat reaches at most one sink
   a_rx_class_held           sw_axi_port  TUSER constant over an ejected packet
   a_tx_known                sw_axi_port  Handshake outputs known outside reset
   a_rx_ready_after_reset    sw_axi_port  Egress readies low in reset and in the
                                          first cycle out of reset
   a_tx_ready_after_reset    sw_axi_port  TVALID and source readies low in reset and
                                          in the first cycle out of reset
   a_irq_level               sw_axi_regs  irq_o equals OR(ERR_STATUS AND IRQ_ENABLE)
   a_pslverr_in_access       sw_axi_regs  PSLVERR only in an access phase
   a_event_sets_status       sw_axi_regs  A report sets a status bit
   a_count_saturates         sw_axi_regs  A full counter stays full
   a_first_held              sw_axi_regs  A held capture does not change
   a_first_with_status       sw_axi_regs  A held capture implies a set status bit
   a_refused_no_effect       sw_axi_regs  A refused access leaves IRQ_ENABLE alone
   a_handshakes_known        sw_axi_ni    Every valid and ready output known outside
                                          reset
   a_manager_aw_unique and   sw_axi_ni    AWIDUNQ and ARIDUNQ high with their valids
   a_manager_ar_unique
   ========================  ===========  =============================================

The cover points ``c_tx_head_waits``, ``c_rsp_passes_blocked_req``,
``c_all_sources_wait``, ``c_request_holds_turn``, ``c_w1c_meets_event`` and
``c_two_events_one_kind`` mark the cases that the tests must reach.

7. Verification
===============

The port has no testbench of its own. It is exercised by the mesh tests of
the AXI5 network interface on ``sw_axi_mesh_tb``, which instantiates one
``sw_axi_ni`` at every node of ``sw_mesh`` and checks the injection rules
with assertions on every tile. The register block has a unit testbench
written from the block datasheet (``make -C dv/unit test UNIT=axiregs``),
which reaches its two cover points and the saturation of its counters, and
the mesh tests check it through APB as well. The C header
``include/sw_axi_ni_regs.h`` carries the register map of the block datasheet
(section 9.2).
