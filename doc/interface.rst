=====================================
Sternway-NoC Node Interface Datasheet
=====================================

The Sternway-NoC node is one router of a three-dimensional mesh of up to
8×8×4 nodes. Each node contains a seven-port wormhole router with four
virtual channels per port, an AXI4-Stream network interface (NI) on the local
port, a sideband node for the drain barrier and the temperature reduction, an
APB register block, and a regulation controller that is active in the root
node only. This document specifies everything that is seen at the ports and
registers of the node (``sw_node``) and of the reference mesh (``sw_mesh``).
It is complete enough to write a reference model and tests from.

Routing follows Fig. 2 of the reference paper "ArR-DTM: A routing-based DTM
for 3D NoCs by adaptive degree regulation" (section 3). The regulation
follows Fig. 4 of the same paper, changed as described in section 9.

1. Conventions
==============

1.1 Clock, reset and naming
---------------------------

Every port is synchronous to the rising edge of ``clk_i``, except
``rst_ni`` and ``temp_code_i``. A cycle is one period of ``clk_i``. A transfer
"in cycle c" means that its handshake signals are sampled high at the rising
edge that ends cycle c.

1.2 Coordinates and ports
-------------------------

Layer z = 0 sits on the heat sink. A node's coordinates are static inputs.
Coordinates are packed as follows, and TDEST, TID and the header fields use
this layout.

.. table:: Coordinate layout (``sw_coord_t``)

   =====  =====  ====================
   Bits   Field  Range
   =====  =====  ====================
   2:0    x      0 to MX-1 (MX ≤ 8)
   5:3    y      0 to MY-1 (MY ≤ 8)
   7:6    z      0 to MZ-1 (MZ ≤ 4)
   =====  =====  ====================

The router ports are numbered as below. Link, credit and sideband port arrays
are indexed by the same numbers (0 to 5). The route mask has one bit per port,
bit i for port i.

.. table:: Port numbering (``sw_port_e``)

   ======  =======  =========
   Number  Name     Direction
   ======  =======  =========
   0       East     +x
   1       West     -x
   2       North    +y
   3       South    -y
   4       Up       +z
   5       Down     -z (toward the heat sink)
   6       Local    network interface
   ======  =======  =========

1.3 Build parameters
--------------------

The node and the mesh take the parameters below. Ports are the same in every
build, and outputs of logic that a build leaves out are driven to constants.

.. table:: Parameters

   ==============  =======  ============================================================
   Parameter       Default  Meaning
   ==============  =======  ============================================================
   MX, MY, MZ      8, 8, 4  Mesh size, used for destination checks and the sideband tree
   THERMAL_EN      1        0 leaves out the sideband node, the controller and epoch 1
   NONMINIMAL_EN   1        0 leaves out the Th_B non-minimal downward moves
   SB_VERT_LEVELS  1        Levels that each vertical hop of the sideband tree counts in
                            the delay equalization (section 8.2)
   ==============  =======  ============================================================

With THERMAL_EN = 0 only VCs 0 and 1 exist, every packet is stamped Tr_B with
epoch 0, the sideband outputs are zero and the controller registers read as
zero. The node then holds the reset state word of section 11 forever.

2. Packets, flits and virtual channels
======================================

2.1 Packets
-----------

A packet is 2 to 8 flits. Each flit carries 256 bits of payload, which is one
AXI4-Stream beat. The first flit is the head and the last the tail. A header
travels on dedicated link wires alongside the head flit and is ignored on the
other flits.

.. table:: Header (``sw_header_t``, 29 bits, most significant field first)

   ==========  =====  ============================================================
   Field       Width  Meaning
   ==========  =====  ============================================================
   dst         8      Destination coordinates
   src         8      Source coordinates
   msg_class   1      Message class, from TUSER
   mode        1      Routing mode stamped at injection, 0 = Tr_B, 1 = Th_B
   lth         3      Threshold layer L_th stamped at injection, 0 to MZ
   epoch       1      Epoch stamped at injection
   route_mask  7      Ports permitted at the receiving router (section 4)
   ==========  =====  ============================================================

L_th = MZ means that no layer is hot. Packets stamped Tr_B carry L_th = MZ.

2.2 Virtual channels
--------------------

Every port has one VC for each pair of message class and epoch. The VC number
is {epoch, class}, so VC 0 and 1 form epoch set 0 and VC 2 and 3 form epoch
set 1. A packet keeps the VC number given by its stamps on every hop.

Every receiver of a link (each router input port and the NI egress) holds one
class buffer of ten flit slots per message class. The two VCs of a class, one
per epoch, share its slots, and each VC keeps its own first-in first-out
order. Every slot holds the header of its flit, so one VC can hold four
two-flit packets with all four headers. A VC is guaranteed two slots and holds
at most eight. With THERMAL_EN = 0 each class has one VC and its class buffer
has eight slots.

3. Router links
===============

3.1 Link signals
----------------

Each of the six directions has one link in each direction. A link carries
at most one flit forward and one credit backward per cycle. Every link output
is driven from a register.

.. table:: Flit (``sw_flit_t``, 290 bits, most significant field first)

   ======  =====  ==============================================
   Field   Width  Meaning
   ======  =====  ==============================================
   valid   1      A flit is present
   vc      2      VC number
   head    1      First flit of a packet, header is valid
   tail    1      Last flit of a packet
   header  29     Header (section 2.1), don't care unless head
   data    256    Payload
   ======  =====  ==============================================

.. table:: Credit (``sw_credit_t``, 3 bits)

   =====  =====  ===============================
   Field  Width  Meaning
   =====  =====  ===============================
   valid  1      One buffer slot of VC was freed
   vc     2      VC number
   =====  =====  ===============================

3.2 Credit protocol
-------------------

A sender counts, for every VC of the receiver, the flits it has sent on that
VC and not yet had credited back (outstanding, zero after reset). For a VC e
whose class has the other epoch VC ē, a flit may be sent on e only when

   outstanding(e) + 1 + max(outstanding(ē), 2) ≤ 10

With THERMAL_EN = 0 the rule is outstanding(e) + 1 ≤ 8. The free count of a
VC is the number of flits the rule still allows:

   free(e) = 10 − max(outstanding(ē), 2) − outstanding(e)

or 8 − outstanding(e) with THERMAL_EN = 0. It lies between 0 and 8. A sender
therefore never has more than ten flits of one class, or eight of one VC, in
flight and buffered, and every VC can always have two.

The receiver returns one credit on the flit's VC for every flit that leaves its
buffer, at most one per cycle. A credit that the receiver returns in cycle c
lowers the outstanding count at the end of cycle c. A packet that already owns
the output VC can spend it from cycle c+1, so its next flit is on the link in
cycle c+3 at the earliest. A head that still waits for the output VC sees the
new free count in output selection in cycle c+1 (section 5.2) and can be
granted from cycle c+2, so it is on the link in cycle c+4 at the earliest. The
NI spends a credit that reaches it in cycle c from cycle c+1. The loop from a flit leaving the sender's allocation
stage to its credit being usable again is five cycles, so one VC with eight
slots sustains one flit per cycle.

While the other VC of its class has more than two flits outstanding, a VC is
held to the remaining slots. Right after an epoch flip, on a link whose old VC
still holds eight flits behind a blocked packet, the new VC can have only two
flits outstanding until the old traffic on that link clears. Injection does
not stop.

With two flits outstanding, each flit waits for the credit of the flit sent
two places before it. A body flit is switched five cycles after that earlier
flit, as the credit loop above gives. A head whose credit is already usable
in the cycle after the tail ahead of it is switched follows that tail at
once, five cycles after the flit two places before it. A head that still
waits for the credit sees it in output selection one cycle later, so it is
switched six cycles after that flit. For even L every head waits, and a
stream of L-flit packets on the new VC sends one packet every floor(5L/2) + 1
cycles. For odd L every second head follows its tail at once, so the gaps
between successive heads alternate (6 and 10 cycles for L = 3) and two
packets take 2(floor(5L/2) + 1) cycles. Either way the stream carries L /
(floor(5L/2) + 1) flits per cycle. For eight-flit packets the flits of a
packet leave 1, 4, 1, 4, 1, 4 and 1 cycles apart and the next head follows
the tail after 5 cycles, so any eight consecutive flits span exactly 21
cycles (8/21, about 0.381 flits per cycle).

The table below gives the rate for each packet length, with the cycles per
packet averaged over two packets.

.. table:: New VC past a full old VC, rate by packet length

   ===============  =================  ===============
   Packet length L  Cycles per packet  Flits per cycle
   ===============  =================  ===============
   2                6                  0.333
   3                8                  0.375
   4                11                 0.364
   5                13                 0.385
   6                16                 0.375
   7                18                 0.389
   8                21                 0.381
   ===============  =================  ===============

The rule is symmetric, so once the new VC has taken the slots, the rest of the
old traffic on that link is held to the slots left to its VC, at least two, and
an old set drains more slowly under heavy new traffic than on idle links.

A link whose neighbor is outside the mesh is tied off by the mesh: its flit and
credit inputs are held at zero. The routing function never selects such an
output.

3.3 Packet order on a link
--------------------------

An output VC is given to one packet at a time. Flits of that packet are sent
in order, and the VC is given to the next packet in the cycle after the tail
has been switched. Flits of different VCs interleave freely on a link.

4. Routing
==========

4.1 Route mask
--------------

Routing is lookahead. The sender of a head flit computes the set of ports that
the routing function permits at the receiving router and places it in
route_mask. The NI computes it for the source router, and each router computes
it for the next router along the output it has chosen. A router chooses one
port from the mask it received (section 5.2). The receiving router never
re-evaluates the function.

4.2 Routing function
--------------------

The function takes the current node C, the source S and destination D from the
header, and mode and L_th from the header. It never uses global state. Let
ex = Dx - Cx, ey = Dy - Cy, ez = Dz - Cz.

If ex = 0 and ey = 0, the result is Up if ez > 0, Down if ez < 0 and Local
if ez = 0.

Otherwise the lateral ports come from the odd-even turn model rotated for the
layer of C (section 4.3), and the vertical rules of the packet's mode are
applied:

* Tr_B: if ez > 0, Up is added when Dz is odd or ez ≠ 1, and the lateral
  ports are removed when Cz ≠ Sz and Cz is even. If ez < 0, Down is added, and
  the lateral ports are removed when Cz is odd.
* Th_B, hot-region traffic (Sz ≥ L_th and Dz ≥ L_th): Down is added when
  Cz ≠ 0. This move is taken even when it is not minimal.
* Th_B, other traffic: Down is added when ez < 0. Up is never added while
  lateral distance remains.
* With NONMINIMAL_EN = 0, hot-region traffic follows the rule for other Th_B
  traffic.

Every path is therefore at most the minimal hop count plus 2(MZ - 1) hops. The
set is never empty.

4.3 Rotated odd-even model
--------------------------

The lateral ports use the minimal odd-even routing of the odd-even turn model
(Chiu, 2000) evaluated in a rotated frame. For the layer of C the coordinates
of C, S and D are mapped to primed coordinates, the unrotated algorithm below
runs on the primed values, and the primed ports it returns are mapped back.

.. table:: Rotation by layer

   ======  =====  ============  ====  ====  ====  ====
   z mod   Angle  (x', y')      E'    W'    N'    S'
   ======  =====  ============  ====  ====  ====  ====
   0       270°   (y, -x)       N     S     W     E
   1       180°   (-x, -y)      W     E     S     N
   2       90°    (-y, x)       S     N     E     W
   3       0°     (x, y)        E     W     N     S
   ======  =====  ============  ====  ====  ====  ====

Angles are clockwise rotations of the model seen from +z, so at 90° the
model's East points South. A rotation about the origin keeps the parity of
every coordinate.

The unrotated algorithm, with e0 = D'x - C'x and e1 = D'y - C'y, where
"odd" means an odd coordinate value (the parity of -v equals that of v):

* e0 = 0: N' if e1 > 0, S' if e1 < 0.
* e0 > 0 and e1 = 0: E'.
* e0 > 0 and e1 ≠ 0: N' or S' (by the sign of e1) when C'x is odd or
  C'x = S'x, and E' when D'x is odd or e0 ≠ 1.
* e0 < 0: W', and N' or S' (by the sign of e1) when C'x is even and e1 ≠ 0.

4.4 Deadlock freedom
--------------------

The reference model builds the channel dependency graph of every routing
state (Tr_B, and Th_B with each L_th from 0 to MZ, with and without the
non-minimal moves) over 8×8×4 and checks that it is acyclic. Each state uses
one VC per class, and states of different epochs never share a VC. The check
finds no cycle in any state, so the rules of sections 4.2 and 4.3 need no
further turn restriction (``make test`` runs it).

5. Router behavior
==================

5.1 Pipeline and zero-load latency
----------------------------------

A head flit spends three cycles in each router and body flits follow one per
cycle. A flit arriving on a link in cycle t is written into its VC buffer in
cycle t, takes part in allocation in cycle t+1, and crosses the switch into the
output link register in cycle t+2, so it is on the next link in cycle t+3.

If the first beat of a packet is accepted at the source AXI slave in cycle c
and the network is otherwise empty, TVALID of the first beat at the destination
AXI master rises in cycle c + 3(D+1) + 4, where D is the hop count of its path.
The 4 covers two cycles in each NI. This is the zero-load latency limit, and
the design meets it exactly.

5.2 Output selection
--------------------

A head that does not yet own an output VC chooses among the ports of its
route mask. A port is eligible when its VC of the packet's VC number has a
free count above zero (section 3.2) and is owned by no packet, or is owned by
a packet whose tail is at the front of its input buffer. The second case lets the next packet take
the VC in the cycle after the tail is switched. VC allocation grants only a VC
that is actually free. Among eligible ports the one with
the highest free count is chosen, using the free counts of the previous cycle.
Ties go to the first in the order Down, East, West, North, South, Up. The
choice is refreshed every cycle until the head is granted an output VC, and is
fixed from then on.

5.3 Allocation and fairness
---------------------------

Each input VC counts the cycles its front flit has waited, saturating at 15.
The VC allocator gives each free output VC to one of the heads that chose it,
the oldest first, and round-robin among equal ages. The switch allocator is
input-first: each input picks one VC, then each output picks one input.
Requests of VCs that already own an output VC come before speculative head
requests in both stages, then the oldest, then round-robin. A speculative
switch grant whose VC allocation failed is dropped. The order in which packets
from different inputs leave an output is otherwise free, and waits are bounded.

6. Network interface
====================

6.1 AXI4-Stream ports
---------------------

The slave port accepts packets from the tile and the master port delivers
packets to it. Each beat is one flit.

.. table:: AXI4-Stream slave (ingress)

   =================  =====  =========  =====================================
   Signal             Width  Direction  Meaning
   =================  =====  =========  =====================================
   s_axis_tvalid_i    1      in         Beat valid
   s_axis_tready_o    1      out        Beat accepted
   s_axis_tdata_i     256    in         Payload
   s_axis_tlast_i     1      in         Last beat of the packet
   s_axis_tdest_i     8      in         Destination coordinates, first beat
   s_axis_tuser_i     1      in         Message class, first beat
   =================  =====  =========  =====================================

Two further signals carry per-class flow control (sections 6.5 and 6.6). A
tile that ties ``m_axis_class_ready_i`` high and ignores ``s_axis_space_o``
sees the behavior of release 1.0.

.. table:: Per-class flow control

   ====================  =====  =========  ================================================
   Signal                Width  Direction  Meaning
   ====================  =====  =========  ================================================
   s_axis_space_o        2×4    out        Ingress space of class c in bits 4c+3:4c
   m_axis_class_ready_i  2      in         Egress may start a packet of class c (bit c)
   ====================  =====  =========  ================================================

In ``sw_node`` they are ``[NUM_CLASSES-1:0][SPACE_W-1:0] s_axis_space_o`` and
``[NUM_CLASSES-1:0] m_axis_class_ready_i`` with SPACE_W = 4.

.. table:: AXI4-Stream master (egress)

   =================  =====  =========  =====================================
   Signal             Width  Direction  Meaning
   =================  =====  =========  =====================================
   m_axis_tvalid_o    1      out        Beat valid
   m_axis_tready_i    1      in         Beat accepted
   m_axis_tdata_o     256    out        Payload
   m_axis_tlast_o     1      out        Tail flit
   m_axis_tid_o       8      out        Source coordinates
   m_axis_tuser_o     1      out        Message class
   =================  =====  =========  =====================================

TDEST and TUSER are read from the first beat of a packet and ignored on the
others. TID and TUSER are constant over a delivered packet.

6.2 Ingress
-----------

Ingress is cut-through. The NI stamps the head with its source coordinates,
the class, and mode, L_th and epoch from the state word it has adopted
(section 8.3), computes the route mask for its own router, and sends each beat
as a flit on VC {epoch, class} when the rule of section 3.2 allows it. It accepts at most
one beat per cycle and sustains one per cycle while credits last. TREADY may
stay low for any number of cycles, and a beat is never lost once accepted.

The source must follow one rule. Once the first beat of a packet has been
offered, the remaining beats must follow without waiting on any packet that
the tile receives. A source may pause mid-packet for other reasons, but the
packet then holds its VCs, and any drain that includes it, until its tail
arrives.

6.3 Ingress errors
------------------

Errors are handled as follows. Each one increments its counter and sets its
status bit (section 10). No error leaves a packet open in the network.

.. table:: Ingress errors

   ================  ======================================  ===================================
   Error             Condition                               Action
   ================  ======================================  ===================================
   Runt              TLAST on the first beat                 The beat is accepted and dropped
   Over-long         No TLAST by the eighth beat             The eighth flit is sent as the tail,
                                                             later beats up to TLAST are
                                                             accepted and dropped
   Bad destination   TDEST outside MX×MY×MZ                  Every beat up to TLAST is accepted
                                                             and dropped
   ================  ======================================  ===================================

A one-beat packet counts as a runt whatever its TDEST. A packet addressed to
its own node is legal and is delivered through the router.

6.4 Egress
----------

Egress has a class buffer per class (section 2.2). A packet arbiter picks,
round-robin, a VC whose front flit is a head and whose class is ready (section
6.6), and streams that packet to the master port until its tail, which sets
TLAST. TVALID may drop inside a packet while the next
flit is on its way. Packets between one pair of nodes can arrive in any order,
and the flits of one packet always arrive in order. The tile must keep
accepting delivered packets independently of its own injection. With TREADY
held high the egress delivers one flit per cycle.

6.5 Ingress space
-----------------

For each class c the node drives ``s_axis_space_o[c]``, the number of beats
of a class c packet started in this cycle that the NI is certain to accept
and pass on to its router without TREADY going low, when the beats are offered
one per cycle. It is computed from registered state only, so no input changes
it within the cycle. Its value in cycle t is

   space[c] = free({epoch, c}), counting a beat that the NI still holds as sent

when the slave port is at a packet boundary and TREADY is high in cycle t, and
zero otherwise. The port is at a packet boundary when the last beat it
accepted had TLAST, or when it has accepted no beat since reset. Here epoch is
the NI's adopted epoch in cycle t, which is the epoch that a first beat
accepted in cycle t is stamped with, and free is the free count of section 3.2
over the flits that the NI has sent to its router's local input and not yet
had credited back. The space is therefore zero in reset, while a packet is in
progress or being dropped, while the throttle holds packet starts (section 9),
while the NI holds a beat that has no credit, and in the first cycle out of
reset.

The space changes as follows.

* A credit that reaches the NI in cycle c raises the space from cycle c+1.
* Every beat that the NI sends lowers the free count of its VC, and a send on
  one VC can lower the free count of the other epoch VC of its class.
* An epoch adoption in cycle c (section 8.3) switches the space to the new VC
  from cycle c+1, the first cycle in which a packet can be stamped with the new
  epoch. The space of the new VC can be lower than that of the old one.
* The throttle and the packet boundary act in the cycle in which they change
  TREADY.

A tile must compare the space with the packet length in the cycle in which it
offers the first beat, because a value seen one cycle earlier can be higher.
A source that starts a packet only when the space covers all of it never sees
TREADY low inside the packet. At best, with the router forwarding every flit
at once, such a source starts a packet of L beats every max(L, 2L − 4) cycles,
for example an eight-beat packet every twelve cycles (0.67 beats per cycle),
because four credits of the previous packet are still on their way back. A
class 1 packet may start on any non-zero space, since class 1 always drains and
its stall is bounded.

Right after an adoption the old VC of a class can still have up to eight flits
outstanding, and the space of the class is then as low as two until those
credits return. A source that waits for the space is delayed, and one that
does not is accepted at a reduced rate. Injection never stops.

6.6 Egress class ready
----------------------

The egress starts a packet of class c only while ``m_axis_class_ready_i[c]``
is high. It picks the next packet in a cycle t in which it is not streaming a
packet, and its output stage is empty or holds a beat that is taken in cycle t
(TVALID and TREADY high). In that cycle it picks, round-robin over its VCs,
one whose front flit is a head and whose class ready is high in cycle t. The
head of that packet is presented (TVALID high) from cycle t+1, and the packet
is then streamed to its tail whatever class ready does. The earliest pick
after a packet is the cycle in which its tail is taken, so the class ready of
that cycle decides whether the next packet follows at once.

Once a head is presented, the tile must accept the whole packet without
waiting on its own injection. In every cycle t in which class ready c is high,
the tile must have room for every class c packet picked up to and including
cycle t. The pick of cycle t is only seen in cycle t+1, so a tile whose class
ready is a register holds it high only while it has room for two whole packets
beyond those presented to it. A request and response protocol on top of the
node stays free of protocol deadlock when its endpoints hold class 1 ready high
in every cycle (the room for responses is reserved when the request is
issued), lower class 0 ready only while full, and start a class 0 packet only
when the ingress space covers all of it.

Class 0 back-pressure from a tile and the throttle, which applies to both
classes, delay drain confirmation (section 8.4), because an old-epoch packet
held in the egress keeps its set's idle flag low, as a paused source does.

7. APB port
===========

The register block is an APB4 slave. It has zero wait states from the second
cycle out of reset (section 11).

.. table:: APB signals

   =========  =====  =========  ==================================================
   Signal     Width  Direction  Meaning
   =========  =====  =========  ==================================================
   psel_i     1      in         Select
   penable_i  1      in         Access phase
   pwrite_i   1      in         Write
   paddr_i    12     in         Byte address, bits 1:0 ignored
   pwdata_i   32     in         Write data
   pstrb_i    4      in         Write strobes, must be all ones
   pprot_i    3      in         Ignored
   prdata_o   32     out        Read data, valid in the access phase
   pready_o   1      out        Low in reset and in the first cycle out of reset
   pslverr_o  1      out        Error, valid in the access phase
   =========  =====  =========  ==================================================

PSLVERR is raised, and the access has no effect, for an unmapped address, a
write to a read-only register outside the inactive controller registers
(section 10), a write with any PSTRB bit low, and a refused
write (section 10). Reads of unmapped addresses return zero. The address is
decoded in the setup phase, so a read returns the register value of the setup
cycle.

PREADY is high in every cycle from the second cycle out of reset on. A
transfer whose setup phase falls in the first cycle out of reset or later
therefore completes in its first access cycle.

An access phase that follows no setup phase is ignored. This is a cycle with
PSEL and PENABLE high in which the cycle before was not a setup phase seen by
the block, for example a setup phase in reset or a further cycle of an access
phase held after it completed. No register is read or written, PRDATA is zero
and PSLVERR is low. It completes like any access phase, in the same cycle when
PREADY is high, or in the second cycle out of reset when it falls in the first.

8. Sideband and thermal regulation
==================================

8.1 Temperature input
---------------------

``temp_code_i`` is the node's 10-bit temperature code, larger meaning hotter.
It may change at any time relative to ``clk_i``. The node passes it through a
two-flop synchronizer and accepts a new value only when two successive
synchronized samples are equal, so a code torn by a change mid-capture is never
used. A code that stays stable is in use within five cycles.

The filter holds only while the bits of one change reach their synchronizers
within one period of each other, so the skew between the bits is bounded on
both sides of the pins. Inside the node each bit reaches its synchronizer
within 800 ps of the pin (a maximum delay without clock relation in the
node's constraints). The sensor's wiring must therefore bring the ten bits of
one change to ``temp_code_i`` within 2,000 ps of each other, and the code may
change at most once in that time.

8.2 Sideband links and tree
---------------------------

Each direction has one sideband link in each direction, registered at the
sender. The link carries the fields below.

.. table:: Sideband link (``sw_sb_link_t``, 37 bits, most significant field first)

   ================  =====  =====  ============================================
   Field             Bits   Width  Meaning
   ================  =====  =====  ============================================
   partial.idle      36:35  2      Partial idle flags, bit 35+s for epoch set s
   partial.temp_max  34:25  10     Partial temperature maximum
   state             24:0   25     State word (section 8.3)
   ================  =====  =====  ============================================

The tree is dimension-wise. A node with x > 0 has its parent at -x, a node
with x = 0 and y > 0 at -y, and a node at x = y = 0 with z > 0 at -z. The root
is (0,0,0). A node drives its partial only toward its parent and its state
word only toward its children, and every other field of ``sb_o`` is zero. It
reads partials only from its children and the state word only from its parent,
and it expects zero in every other field of ``sb_i``.

Node depth is d = x + y + L·z and the tree depth is
D = (MX-1) + (MY-1) + L·(MZ-1), where L is the build parameter
SB_VERT_LEVELS. Each node delays its own idle flags by D - d cycles before
the AND, so the root's result is the AND of every node's flags sampled in one
cycle, D + 1 cycles earlier. This holds when a partial takes one cycle on a
lateral hop and L cycles on a vertical hop. L = 1 fits a mesh of nodes alone.
L = 2 fits a mesh with a pair of hybrid-bond link halves on every vertical
link, because the receiving half registers the partial once more. Temperature
codes are max-reduced in the same hops without delay equalization. The state
word moves down one register per hop, vertical hops included, since the link
halves pass it without a register.

8.3 State word and epoch adoption
---------------------------------

The state word carries the fields below.

.. table:: State word (``sw_state_word_t``, most significant field first)

   ========  =====  ===================================================
   Field     Width  Meaning
   ========  =====  ===================================================
   mode      1      Routing mode for new packets
   lth       3      L_th for new packets
   epoch     1      Injection epoch for new packets
   drained   1      The root has confirmed the drain of the old set
   throttle  1      Throttle flag
   t_l       10     T_L code
   floor     8      Throttle floor, flits per 256 cycles
   ========  =====  ===================================================

Each node registers the state word once, from its parent's link or, at the
root, from the controller. Its NI adopts mode, L_th and epoch of the
registered word at the end of every cycle in which it is at a packet boundary,
and the throttle (section 9) uses the throttle flag, T_L and floor of the
registered word in every cycle. The NI is at a boundary when no packet is
part-way through ingress, and also while it is dropping the beats of an
over-long packet after its tail or of a packet with a bad destination. A
packet whose first beat was stamped in one epoch finishes in that epoch.

8.4 Idle flags and the drain barrier
------------------------------------

Each node computes idle[s] for epoch set s. It is true when all of the
following hold: the NI's adopted epoch differs from s and no packet of set s
is part-way through the NI ingress, including an accepted beat of set s that
still waits for a credit; every input VC of set s is empty on all
seven ports; no output VC of set s, the local port included, has a flit
outstanding; the NI egress output stage holds no flit of set s; and the NI has
no flit of set s outstanding toward its router. A flit on a link or a credit in
flight counts as outstanding and keeps the flag low.

The root's controller sets the drained bit in the cycle after the reduced
idle flag of the old set is seen high. The bound below is a requirement of the
specification and is measured by the drain tests.

   Drained is set at the root within 2(MX+MY+MZ)+4 cycles of the later of the
   epoch flip and the last old-epoch tail accepted at an AXI master.

The bound follows from two paths, with H = (MX-1) + (MY-1) + (MZ-1) the
largest hop count from the root and D the tree depth of section 8.2.

* From the last old-epoch tail accepted at an AXI master, the egress output
  stage empties (1 cycle), the idle flag is registered (1), the equalized
  reduction brings it to the root (D + 1) and the controller registers it
  (1), D + 4 cycles in all.
* From the flip, the state word reaches the farthest NI (H + 1), is adopted
  (1) and then takes the D + 3 cycles of the first path, H + D + 5 cycles in
  all.

In a mesh of nodes alone D = H, and the longer path takes
2H + 5 = 2(MX+MY+MZ) - 1 cycles, five fewer than the bound. In a mesh with a
pair of link halves on every vertical link (SB_VERT_LEVELS = 2),
D = H + (MZ-1), and the longer path takes 2(MX+MY+MZ) + MZ - 2 cycles. With
MZ = 4 that is three cycles more, 2(MX+MY+MZ) + 2, still two fewer than the
bound, and the bound holds for every MZ up to 6. These figures hold while the
links are active and their lanes error-free. A pair also adds two cycles to
every credit of its vertical link, so a credit of the last tail can keep its
sender's flag low for two cycles longer than in a mesh of nodes alone. That
lengthens the first path to at most D + 6 cycles, which is no longer than the
second path in any mesh with a vertical link (H ≥ 1). A training of a link
delays drain confirmation by its duration, as the hybrid-bond link controller
datasheet states in its section 7.

9. Regulation controller
========================

The controller runs in the root node and is idle elsewhere. Every
SAMPLE_PERIOD cycles it samples the global maximum temperature code and applies
the table below, where the current state is the last applied one.

.. table:: Regulation state machine

   ============================  =============  ================================================
   Current state                 Sample         Result
   ============================  =============  ================================================
   Tr_B                          max > T_L      Th_B with L_th = MZ - 1
   Th_B, L_th > 0                max > T_L      Th_B with L_th - 1
   Th_B, L_th = 0                max > T_L      Throttle on, THROTTLE interrupt
   Any, a change unconfirmed     max > T_L      Throttle on, DRAIN_STALL interrupt, no change,
                                                any held change kept
   Any, a change unconfirmed     max < T_S      Throttle off at once. Where a row below gives a
                                                change, it replaces the held change
   Th_B, L_th < MZ               max < T_S      Th_B with L_th = MZ, throttle off
   Th_B, L_th = MZ               max < T_S      Tr_B, throttle off
   Tr_B                          max < T_S      Throttle off
   Any                           otherwise      Unchanged
   ============================  =============  ================================================

A sample in cycle t takes the largest of the root's own filtered code and the
maxima on its children's sideband links in cycle t−1. Its result is in
CTRL_STATUS from cycle t+1 and in the state word on the children's links from
cycle t+2. The first sample is in cycle 1024 out of reset, and later ones
follow every SAMPLE_PERIOD cycles while CTRL.ENABLE is set. While CTRL.ENABLE
is clear no sample is taken, and the first one after it is set comes
SAMPLE_PERIOD cycles after the access phase of the write. Every routing change
writes mode and L_th and flips the epoch in the same cycle. A change counts as
unconfirmed from its flip until drained is set, and also in the cycle in which
a held change is applied. A sample in that cycle is judged against the state
that the held change applies. A change computed while the previous one is
unconfirmed is held. Only the latest held change is kept, and it is applied in
the cycle after the drain is confirmed, or dropped if it equals the current
state. The throttle flag changes without a flip. A sample above T_L takes
precedence over one below T_S.

While the throttle flag is set, a node whose own temperature code is above
T_L limits its NI's injection to the floor with a token counter. The counter
gains floor tokens per 256 cycles, holds at most 8, and a packet may start only
while it is positive. Every injected flit takes one token, so over any window
of 256·n cycles the node injects at most n·floor + 16 flits and is never
stopped.

10. Registers
=============

All registers are 32 bits wide. Fields not listed read as zero and ignore
writes. The controller registers (0x020 to 0x03C) are active in the root node
of a THERMAL_EN = 1 build. Elsewhere they read as zero, and every write to
them completes without PSLVERR and is ignored, refusable values included. A
write with a PSTRB bit low still raises PSLVERR. A C header with the same map
is in ``include``.

.. table:: Register map

   ======  ===============  ======  =========================================================
   Offset  Name             Access  Fields
   ======  ===============  ======  =========================================================
   0x000   ID               RO      31:16 0x5357, 15:8 version 0x01
   0x004   NODE             RO      7:0 coordinates, 8 THERMAL_EN, 9 NONMINIMAL_EN, 10 root,
                                    18:16 MX-1, 21:19 MY-1, 23:22 MZ-1
   0x008   STATE            RO      0 mode, 3:1 L_th, 4 epoch, 5 drained, 6 throttle (as
                                    received), 7 adopted epoch, 8 local throttle active,
                                    25:16 filtered temperature code
   0x00C   IRQ_STATUS       W1C     0 RUNT, 1 LONG, 2 DEST, 3 THROTTLE, 4 DRAIN_STALL
   0x010   IRQ_ENABLE       RW      Same bits as IRQ_STATUS, reset 0
   0x014   ERR_RUNT         RO      15:0 runt count, saturating
   0x018   ERR_LONG         RO      15:0 over-long count, saturating
   0x01C   ERR_DEST         RO      15:0 bad-destination count, saturating
   0x020   THRESH           RW      9:0 T_L (reset 0x3FF), 25:16 T_S (reset 0x000)
   0x024   SAMPLE_PERIOD    RW      23:0 cycles between samples (reset 1024)
   0x028   THROTTLE_FLOOR   RW      7:0 flits per 256 cycles (reset 64)
   0x02C   CTRL             RW      0 ENABLE sampling (reset 1)
   0x030   CTRL_STATUS      RO      0 mode, 3:1 L_th, 4 epoch, 5 drained, 6 throttle,
                                    7 change held, 8 drain stall, 25:16 last sampled maximum
   0x034   STATE_CHANGES    RO      Routing changes applied, saturating
   0x038   DRAIN_CYCLES     RO      Cycles from the first cycle of the last flip's new
                                    epoch to the first cycle with drained set
   0x03C   TEMP_MAX         RO      9:0 current global maximum at the root
   ======  ===============  ======  =========================================================

The following writes are refused with PSLVERR and leave the register
unchanged: THRESH with T_S ≥ T_L, SAMPLE_PERIOD of zero, and THROTTLE_FLOOR of
zero.

CTRL_STATUS.drain stall is set by the sample that raises DRAIN_STALL and
cleared by the next sample below T_S.

The interrupt output ``irq_o`` is high while any bit is set in both IRQ_STATUS
and IRQ_ENABLE. RUNT, LONG and DEST are set by ingress errors, THROTTLE when
the received throttle flag rises, and DRAIN_STALL by the root's controller.
Each status bit and error counter takes its event at the end of the event's
cycle. For an ingress error this is the cycle after the beat that shows the
error is accepted (the first beat of a runt or of a packet with a bad
destination, the eighth beat of an over-long packet). For THROTTLE it is the
first cycle in which STATE.throttle is set after a cycle in which it was
clear, and for DRAIN_STALL the cycle after the sample.

10.1 Simultaneous events
------------------------

Where a register access and the hardware meet on one register in the same
cycle, the outcome is as follows.

.. table:: Outcomes of simultaneous events

   =====================================================  =============================================
   Events in one cycle                                    Outcome
   =====================================================  =============================================
   W1C of a status bit and a new event of that bit        The bit stays set
   Error event and its counter at 0xFFFF                  The counter stays at 0xFFFF
   THRESH write and a sample                              The sample uses the old thresholds
   SAMPLE_PERIOD write                                    The new period starts at the next sample
   A sample and drain confirmation                        The sample sees the change as unconfirmed
   A sample and the application of a held change          The held change is applied first, and the
                                                          sample sees it as unconfirmed
   =====================================================  =============================================

11. Reset
=========

``rst_ni`` is active low and asynchronous. The mesh passes it through one
reset synchronizer, so nodes leave reset together on the second rising edge
of ``clk_i`` after ``rst_ni`` rises. The whole fabric is one reset domain.
During reset TREADY, PREADY, TVALID and every link and credit valid are low,
the ingress space is zero, and all packets, credits and controller state are
lost. The reset state word is Tr_B with L_th = MZ, epoch 0, drained set,
throttle clear, T_L = 0x3FF and a floor of 64, so both epoch sets count as
drained.

Cycles out of reset are counted from the release of the node's own reset.
The first cycle out of reset is the cycle that ends with the first rising edge
at which that reset is high. In ``sw_mesh`` this is the cycle that ends with
the third rising edge of ``clk_i`` after ``rst_ni`` rises.

TREADY and PREADY are driven from registers that are reset low, so both stay
low and the ingress space stays zero in the first cycle out of reset. Both can
first be high in the second cycle out of reset. A beat offered in the first
cycle is therefore accepted in the second at the earliest. An APB access phase
in the first cycle completes in the second and is ignored, because its setup
phase fell in reset (section 7). An APB transfer whose setup phase is in the
first cycle completes in the second without a wait state.

After reset no flit is outstanding, and from the second cycle out of reset the
space of each class is eight. The router's link inputs have no ready and take
a flit in the first cycle out of reset.

12. Reference mesh
==================

``sw_mesh`` instantiates MX×MY×MZ nodes with their links, sideband links and
edge tie-offs, and the reset synchronizer. Node index k = x + MX·(y + MY·z).
Its ports are the node's AXI4-Stream, per-class flow control, APB,
``temp_code_i`` and ``irq_o`` ports as packed arrays indexed by k, plus
``clk_i`` and ``rst_ni``. The flow control ports are
``[NUM_NODES-1:0][NUM_CLASSES-1:0][SPACE_W-1:0] s_axis_space_o`` and
``[NUM_NODES-1:0][NUM_CLASSES-1:0] m_axis_class_ready_i``.

Tests observe the links inside the mesh through the nets below. Node k is
instantiated as ``g_node[k].u_node``.

.. table:: Observable mesh nets

   ===================================  =============================================================
   Net                                  Meaning
   ===================================  =============================================================
   ``link_flit[k][p]``                  Flit sent by node k on port p (0 to 5)
   ``link_credit[k][p]``                Credit sent by node k on port p for flits it received there
   ``sb_link[k][p]``                    Sideband link sent by node k on port p
   ``g_node[k].u_node.ctrl_state``      State word driven by node k's controller (the root's is used)
   ===================================  =============================================================
