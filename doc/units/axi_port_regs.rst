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

   ==================  ===============================================================
   Module              Function
   ==================  ===============================================================
   sw_axi_ni           Top, parameter checks, connections
   sw_axi_port         Injection arbiter and packet lock, ejection steering, readies
   sw_axi_port_select  Start compares, class choice and beat select of one slice
   sw_axi_regs         APB decode, status, counters, first error capture, interrupt
   sw_axi_reg_pkg      Register offsets and field layouts
   ==================  ===============================================================

2. Injection
============

2.1 Finalists and choice
------------------------

The rules of the block datasheet (section 8.1) are split into a choice of
finalists, which sees no space, and a short choice between them on the space
of the cycle. The class 0 turn is the register ``wr_turn_q``, set when a read
request packet ends and cleared when a write request packet ends. The class 0
finalist ``request_source`` is the write requester when it has a packet and
either holds the turn or is alone, and the read requester otherwise. Its
length and beat are read through a multiplexer selected by the sources'
valids and ``wr_turn_q``. The completer is the class 1 finalist.

The round-robin pointer ``first_q`` names the source with the highest
priority and moves, when a packet's last beat is accepted, to the source after
the one that sent it. ``cpl_first`` is high when the completer comes before
the class 0 finalist in the order read, write, completer seen from
``first_q``. It depends on registers and valids only.

In each cycle ``request_fits`` compares class 0 space with the finalist's
length and ``response_fits`` tests class 1 space for non-zero, each ANDed with
its finalist's valid. The completer is chosen (``pick_cpl``) on
``response_fits`` alone when ``cpl_first`` is high and on the inverse of
``request_fits`` alone otherwise. TVALID outside a packet is the OR of the
two compares. The late space therefore passes one four-bit compare and one
2:1 gate before it selects the beat.

2.2 Packet lock and beat select
-------------------------------

TDATA, TLAST, TDEST and TUSER are a 2:1 select between the completer's beat
and the class 0 finalist's beat. Its select ``use_cpl`` is ``pick_cpl``
outside a packet and the owner's class inside one. In the first cycle in
which a head is offered, the owner is stored in ``owner_q`` and ``locked_q``
is set, and both hold until the beat with ``last`` is accepted. While
locked, TVALID is the owner's valid, which the source holds high to its last
beat, and the class 0 finalist is the owner when the owner is a requester.

The compares, the class choice and the select are repeated in
``sw_axi_port_select``, once for each 32-bit slice of TDATA and once more for
TLAST, TDEST and TUSER, so each copy drives its own outputs alone. The module
carries the keep_hierarchy attribute, because synthesis otherwise merges the
copies into one select with a buffer tree behind the compare, and the slack
of the injection outputs then moves by tens of picoseconds between equal
codings.

The ready of a source is TREADY ANDed with TVALID while the source is the
chosen one. In the head cycle that is the completer when ``pick_cpl`` is high
and the class 0 finalist otherwise, and while locked it is the owner in
``owner_q``. The
head cycle must not use ``owner_q``, which is written only at the end of that
cycle, because the source would then keep its head and present it again as
the second beat. Since the node gives space only with TREADY high, a head is
always accepted in the cycle of its offer, and the lock from the offer only
keeps a head stable should a node hold TREADY low.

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
no wait state. PREADY is a flag register that is reset low and set at the
first rising edge out of reset, so it is low in the first cycle after reset. A
write takes effect in the access phase when a setup phase preceded it and its
error flag is clear. An access phase without a setup phase completes with
PRDATA zero and PSLVERR low and writes nothing.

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
                                          in the same cycle, which checks the node's
                                          rule of space only with TREADY
   a_tx_no_idle              sw_axi_port  TVALID high outside a packet whenever a source
                                          may start under its own rule and the turn
   a_tx_turn                 sw_axi_port  A request head offered while both requesters
                                          have a packet belongs to the one with the turn
   a_tx_finalist_held        sw_axi_port  The class 0 finalist stays the same while both
                                          requesters wait and nothing is offered
   a_tx_class_choice         sw_axi_port  The head offered is a finalist that fits, the
                                          completer only when it comes first or the
                                          request does not fit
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
   a_lone_access_quiet       sw_axi_regs  An access phase without a setup phase gives
                                          PSLVERR low and PRDATA zero
   a_lone_access_no_write    sw_axi_regs  An access phase without a setup phase leaves
                                          IRQ_ENABLE alone
   a_pready_in_reset         sw_axi_regs  PREADY low in reset
   a_pready_first_cycle      sw_axi_regs  PREADY low in the first cycle out of reset
   a_pready_after_first      sw_axi_regs  PREADY high from the second cycle out of reset
   a_pready_known            sw_axi_regs  PREADY known outside reset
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

The port is exercised by the mesh tests of the AXI5 network interface on
``sw_axi_mesh_tb``, which instantiates one ``sw_axi_ni`` at every node of
``sw_mesh`` and checks the injection rules with assertions on every tile. Its
injection choice also has a unit testbench (``make -C dv/unit test
UNIT=axiport``), whose model of the rule of the block datasheet (section 8.1)
is written without the RTL's finalist signals. It checks the offered source,
beat and readies in every cycle of four cases: a throttle release with a
write and a response waiting and room for the response alone, a write stream
beside a response held on zero class 1 space followed by a write after a
response, writes and then reads each alone from reset with every head in the
cycle after the previous tail, and 6,000 cycles of random packets, space and
throttle stretches.
Its node gives space only while TREADY is high and holds TREADY high through
an admitted packet. The register block has a unit testbench
written from the block datasheet (``make -C dv/unit test UNIT=axiregs``),
which reaches its two cover points and the saturation of its counters, and
the mesh tests check it through APB as well. The proof ``head_waits.sby``
(``make -C dv/coverage proofs``) shows for the port wired to the node's own
ingress, with free credits, state word and resets, that a head never waits
for TREADY. The C header
``include/sw_axi_ni_regs.h`` carries the register map of the block datasheet
(section 9.2).
