=================================
Network Interface (``sw_ni``)
=================================

The network interface connects the tile's AXI4-Stream ports to the local port
of the router. Ingress turns beats into flits one for one, stamps the head and
sends each flit on credit. Egress buffers ejected flits per VC and streams one
packet at a time to the master port. A token counter limits injection at hot
nodes.

1. Structure
============

The unit is split into the modules below. ``sw_ni`` only connects them and
combines the idle flags.

.. table:: Modules of the network interface

   ==================  ===============================================================
   Module              Function
   ==================  ===============================================================
   sw_ni               Top, idle flag combination
   sw_ni_ingress       Packetizing, error handling, stamping, credits, state adoption
   sw_ni_egress        Per-VC buffers, packet arbiter, output stage, credit return
   sw_ni_throttle      Token counter
   sw_route_fn         Route mask of the source router (one instance in ingress)
   ==================  ===============================================================

2. Ingress
==========

2.1 Pipeline
------------

An accepted beat is held in the accepted-beat register. In the next cycle it
moves into the flit register that drives ``inj_flit_o`` if its VC has a
credit, and the route mask is computed on the way. A first beat accepted in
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
same cycle, which needs a credit for the packet's VC. TREADY is also gated by
``rst_ni`` itself, so no beat is taken during reset and one can be taken in
the first cycle after it.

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

The VC is {epoch, class}. One credit counter per VC starts at five, is
decremented when a flit moves into the flit register and is incremented by
``inj_credit_i``. A returned credit can be spent from the next cycle.

2.4 State word adoption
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

Each VC has a five-entry buffer (``sw_ram_2p``). An entry holds the payload,
the head and tail bits, and the source and class of a head, so every head
keeps its own header. A round-robin arbiter picks among the VCs whose front
entry is a head, and the picked VC is kept until its tail has moved into the
output stage. The arbiter pointer moves past a VC when that VC starts a
packet. The first flit of the next packet can move in the cycle after a tail.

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
   ingress   Every ingress credit counter of a set-s VC is at five
   egress    The output stage holds no flit of set s
   ========  ==========================================================================

A flit in the flit register has already taken its credit, so it keeps the
credit condition low.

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
``inj_flit_o`` carry no valid. After reset every ingress credit counter is at
five, the egress buffers are empty, the adopted word is Tr_B with L_th = MZ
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
   Ingress credits               ingress: each counter within 0 to 5, no return to a full counter,
                                 at most five flits per VC outstanding as seen at the ports
   Packet framing                ingress: on ``inj_flit_o`` head and tail alternate per VC, no
                                 one-flit packet, at most eight flits
   Ejected framing               egress: head and tail alternate per VC on ``ej_flit_i``
   Egress buffers                egress: no write to a full buffer, no pop from an empty one,
                                 no head at the front of a VC that is streaming
   Egress credit                 egress: one credit per flit moved into the output stage
   TID and TUSER                 egress: constant over a delivered packet
   Throttle                      throttle: counter within -7 to 8
   Error pulses                  top: at most one pulse per cycle
   Adopted set                   top: the adopted epoch's idle flag is low
   ============================  ==================================================================
