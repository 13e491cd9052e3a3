=================================
Network Interface (``sw_ni``)
=================================

The network interface connects the tile's AXI4-Stream ports to the local port
of the router. Ingress turns beats into flits one for one, stamps the head and
sends each flit under the sending rule. Egress buffers ejected flits in one
class buffer per class and streams one packet at a time to the master port.
Both directions carry per-class flow control toward the tile. A token counter
limits injection at hot nodes.

1. Structure
============

The unit is split into the modules below. ``sw_ni`` only connects them and
combines the idle flags.

.. table:: Modules of the network interface

   ==================  ===============================================================
   Module              Function
   ==================  ===============================================================
   sw_ni               Top, idle flag combination
   sw_ni_ingress       Packetizing, error handling, stamping, sending rule, ingress
                       space, state adoption
   sw_ni_egress        Class buffers, packet arbiter with class ready, output stage,
                       credit return
   sw_send_rule        Sending rule and free counts (two instances in ingress)
   sw_class_buf        Class buffer (one per class in egress)
   sw_ni_throttle      Token counter
   sw_route_fn         Route mask of the source router (one instance in ingress)
   ==================  ===============================================================

2. Ingress
==========

2.1 Pipeline
------------

An accepted beat is held in the accepted-beat register. In the next cycle it
moves into the flit register that drives ``inj_flit_o`` if the sending rule
allows a flit on its VC, and the route mask is computed on the way. A first beat accepted in
cycle c is on ``inj_flit_o`` in cycle c+2. The accepted-beat register is freed
in the cycle its flit moves on, so a new beat can be accepted in the same
cycle and one beat per cycle is sustained while credits last.

TREADY depends on registers only, as the table below shows. Beats that are
being dropped never wait for credits or tokens.

.. table:: TREADY by ingress state

   =======  =================================================  =====================================
   State    Meaning                                            TREADY
   =======  =================================================  =====================================
   IDLE     Next beat is a first beat                          Beat register free and throttle allows
   SEND     Inside a packet that is being sent                 Beat register free
   DROP     Dropping the rest of a packet                      Always
   =======  =================================================  =====================================

The beat register is free when it is empty or when its flit moves on in the
same cycle, which needs the sending rule to allow a flit on the packet's VC.
TREADY is also gated by a flag register that is reset low and set at the first
rising edge out of reset, so no beat is taken during reset or in the first
cycle after it. The reset net itself feeds no logic.

2.2 Packetizing and errors
--------------------------

The state machine acts on each accepted beat as follows. Checks are made in
the order of the table, so a one-beat packet is a runt whatever its TDEST.

.. table:: Ingress transitions on an accepted beat

   =======  ==============================  ==========================  ==========  ==========
   State    Beat                            Action                      Pulse       Next state
   =======  ==============================  ==========================  ==========  ==========
   IDLE     TLAST                           Drop                        err_runt    IDLE
   IDLE     TDEST outside MX×MY×MZ          Drop                        err_dest    DROP
   IDLE     Otherwise                       Send as head                            SEND
   SEND     TLAST                           Send as tail                            IDLE
   SEND     Eighth beat without TLAST       Send as tail                err_long    DROP
   SEND     Otherwise                       Send as body                            SEND
   DROP     TLAST                           Drop                                    IDLE
   DROP     Otherwise                       Drop                                    DROP
   =======  ==============================  ==========================  ==========  ==========

Each error pulse is a register and is high for one cycle, in the cycle after
the beat that caused it. At most one pulse is high in any cycle.

2.3 Stamping and credits
------------------------

The header is captured with the first beat and carried on every flit of the
packet. The fields come from the sources below.

.. table:: Header stamp

   ==========  ===========================================================
   Field       Source
   ==========  ===========================================================
   dst         TDEST of the first beat
   src         ``node_coord_i``
   msg_class   TUSER of the first beat
   mode, lth   Adopted state word (Tr_B and MZ when THERMAL_EN = 0)
   epoch       Adopted state word (0 when THERMAL_EN = 0)
   route_mask  ``sw_route_fn`` evaluated at ``node_coord_i``
   ==========  ===========================================================

The VC is {epoch, class}. One counter per VC holds the flits outstanding
toward the router. It starts at zero, counts up when a flit moves into the
flit register and down with ``inj_credit_i``. A ``sw_send_rule`` instance
turns the counts into the send permission of each VC, so a returned credit
can be spent from the next cycle.

2.4 Ingress space
-----------------

``space_o[c]`` is the free count of VC {adopted epoch, c}, computed by a
second ``sw_send_rule`` instance from the counts plus the flit that moves into
the flit register in this cycle. It is zero unless the state is IDLE and
TREADY is high. The space therefore depends on registers only, and it follows
the adopted epoch in the same cycle as the stamp of a first beat. An
assertion (``a_space_kept``) checks in every simulation that a packet started
within its space never sees TREADY low before its tail.

2.5 State word adoption
-----------------------

The adopted mode, L_th and epoch load ``state_i`` in every cycle in which the
ingress state is IDLE or DROP. A packet is stamped with the adopted word as it
stands in the cycle its first beat is accepted, and the word may be replaced
at the end of that same cycle, so adoption continues under back-to-back
traffic. ``epoch_o`` is the adopted epoch. With THERMAL_EN = 0, ``state_i`` is
ignored.

3. Egress
=========

3.1 Buffers and arbiter
-----------------------

Each class has a class buffer (``sw_class_buf``) of ten slots shared by its
two epoch VCs, eight slots for one VC when THERMAL_EN = 0, organized as in the
input unit. A slot holds the payload and the source of its flit (264 bits),
and the head and tail bits sit in the attribute arrays, so every head keeps
its own source for TID. TUSER is the class of the VC.

A round-robin arbiter picks among the VCs whose front entry is a head and
whose class has ``class_ready_i`` high in the cycle of the pick, and the
picked VC is kept until its tail has moved into the output stage. The arbiter
pointer moves past a VC when that VC starts a packet. The first flit of the
next packet can move in the cycle after a tail, which is the earliest cycle
in which the tail is taken from the output stage. The data of the picked VC
is read at its front slot in the cycle it moves.

3.2 Output stage and credit
---------------------------

The output stage is a register that drives the master port. It is loaded when
it is empty or when its flit is taken in the same cycle. A flit moving into it
returns its credit on ``ej_credit_o`` in the next cycle. TID and TUSER are
loaded only from a head entry and are held for the rest of the packet. A flit
that arrives on ``ej_flit_i`` in cycle t raises TVALID in cycle t+2 when the
master port is idle, and with TREADY held high one flit per cycle is
delivered.

4. Idle flags
=============

``idle_o[s]`` is high when all of the conditions below hold. It depends on
registers only and is registered in the node.

.. table:: NI conditions of idle[s]

   ========  ==========================================================================
   Module    Condition
   ========  ==========================================================================
   ingress   Adopted epoch differs from s
   ingress   No packet of set s is in the SEND state or in the accepted-beat register
   ingress   No flit of a set-s VC is outstanding toward the router
   egress    The output stage holds no flit of set s
   ========  ==========================================================================

A flit in the flit register is already counted as outstanding, so it keeps
the condition low.

5. Throttle
===========

The throttle is active in the cycle after ``state_i.throttle`` is set and
``temp_i`` is above ``state_i.t_l``, and ``throttle_active_o`` shows it. It is
never active when THERMAL_EN = 0. The counter values are given below.

.. table:: Token counter

   ===============  ===================================================
   Item             Value
   ===============  ===================================================
   Refill           Carry of an 8-bit accumulator that adds ``floor``
                    every cycle (``floor`` tokens per 256 cycles)
   Maximum          8
   Minimum          -7 (an eight-flit packet started on the last token)
   Cost             One token per accepted beat that is sent
   Start rule       A first beat is accepted only while the counter is
                    above zero
   While inactive   Held at 8
   ===============  ===================================================

Dropped beats cost no token, but a first beat waits for a token even when it
is then dropped. Over a window of 256·n cycles in which the throttle stays
active the counter can supply at most its 8 tokens, n·floor refills and a
debt of 7, which is within the injection bound of the interface datasheet
(section 9).

6. Reset
========

During reset TREADY and TVALID are low and ``ej_credit_o`` and
``inj_flit_o`` carry no valid, and the ingress space is zero. After reset no
flit is outstanding, the space of each class is eight, the egress buffers are
empty, the adopted word is Tr_B with L_th = MZ
and epoch 0, and the token counter is full.

7. Assertions
=============

The unit carries the concurrent checks below.

.. table:: Assertions of the network interface

   ============================  ==================================================================
   Check                         Module and property
   ============================  ==================================================================
   Slave inputs                  ingress: TVALID known, held and with stable payload until TREADY
                                 (assumptions)
   Master handshake              egress: TVALID held with stable payload until TREADY
   Ingress credits               ingress: each count within 0 to 8, no credit for a VC with none
                                 outstanding, a send only when the rule allows, at most eight
                                 flits per VC outstanding as seen at the ports
   Ingress space                 ingress: at most eight, zero outside an open boundary and in
                                 reset, and a packet started within its space is never stalled
   Packet framing                ingress: on ``inj_flit_o`` head and tail alternate per VC, no
                                 one-flit packet, at most eight flits
   Ejected framing               egress: head and tail alternate per VC on ``ej_flit_i``
   Egress buffers                egress: no VC past eight flits, no pop from an empty one, no head
                                 at the front of a VC that is streaming, and the class buffer
                                 checks of the input unit datasheet
   Class ready                   egress: a packet starts only while its class is ready, and the
                                 class of a head matches its VC
   Egress credit                 egress: one credit per flit moved into the output stage
   TID and TUSER                 egress: constant over a delivered packet
   Throttle                      throttle: counter within -7 to 8
   Error pulses                  top: at most one pulse per cycle
   Adopted set                   top: the adopted epoch's idle flag is low
   ============================  ==================================================================
