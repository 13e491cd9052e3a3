==============================================
Sternway-NoC hybrid-bond link controller
==============================================

1 Design
========

The hybrid-bond link controller (``sw_hbl``) carries one vertical link of the
fabric across the hybrid bond between two tiers. A pair of identical halves
does this. Half A sits between node A's Up port (layer z) and the bond, and
half B between node B's Down port (layer z+1) and the bond. Towards its node a
half looks like a direct link that is two cycles longer. The node's link ports
are unchanged.

Every cycle each half sends one frame on its outgoing bond lanes, with or
without a flit. The frame carries the flit, its sequence number, the ack and
nak of the half's own receiver, a running credit count per VC and a CRC-32.
The transmitter keeps every flit in a replay buffer until the peer
acknowledges it and replays from the oldest unacknowledged flit (go-back-N)
on a nak or a time-out. The receiver delivers only the flit that it expects,
from a frame whose CRC checks good. The sideband link of the drain barrier
and the temperature maximum travels beside the frame, each field twice.

The 425 logical lanes of a direction are cut into 14 groups of 32, and each
group rides on 34 physical lanes, so that up to two failed lanes per group
are repaired by shifting past them. The halves find failed lanes by training
with a lane pattern and agree on the repair maps over four redundant
management lanes. A link trains after reset, on an error rate and on a
software request.

.. code-block:: text

     node A (Up port)                                            node B (Down port)
       flit, credit, sideband                                    flit, credit, sideband
         |      ^                                                    ^      |
   +-----v------+----------------------+     +----------------------+------v-----+
   |  transmitter      receiver        |     |  receiver      transmitter        |
   |  (replay buffer,  (lane register, |     |                                   |
   |   frame, CRC-32)   CRC, delivery) |     |                                   |
   |  lane map (shift / unshift)       |     |  lane map                         |
   |  lane test    sideband copies     |     |  lane test    sideband copies     |
   |  management channel, link control |     |  management channel, link control |
   |  register block ---> APB, irq_o   |     |  register block ---> APB, irq_o   |
   +-------------+---------------------+     +----------------+------------------+
                 |   476 data + 4 management lanes each way   |
                 +==================== bond ==================+

Every interface of a half runs on the fabric clock ``clk_i`` and in the
fabric's reset domain. The bond lanes are synchronous to ``clk_i``, since
both tiers run from one clock. A half is reset with the fabric and never
alone, because a half reset alone would lose the flits in its replay buffer.

2 Ports
=======

The ports of ``sw_hbl`` are listed below. The node-side ports connect to one
direction of the node's link ports (``link_flit_o``, ``link_credit_i``,
``link_flit_i``, ``link_credit_o``, ``sb_o`` and ``sb_i`` at the Up or Down
index) with the types of the node's package.

.. table:: Ports of one half

   ===============  =========  =====  ============================================
   Signal           Direction  Width  Description
   ===============  =========  =====  ============================================
   clk_i            in         1      Fabric clock
   rst_ni           in         1      Active-low reset of the fabric domain,
                                      asynchronous assertion, synchronous
                                      deassertion
   node_flit_i      in         290    Flit from the node's output unit
                                      (``sw_flit_t``)
   node_credit_o    out        3      Credit into the node's output unit
                                      (``sw_credit_t``)
   node_flit_o      out        290    Flit into the node's input unit
   node_credit_i    in         3      Credit from the node's input unit
   node_sb_i        in         37     Sideband link from the node
                                      (``sw_sb_link_t``)
   node_sb_o        out        37     Sideband link into the node
   bond_data_o      out        476    Physical data lanes toward the peer
   bond_data_i      in         476    Physical data lanes from the peer
   bond_mgmt_o      out        4      Management lanes toward the peer
   bond_mgmt_i      in         4      Management lanes from the peer
   psel_i ...       in, out    APB    APB4 completer as in section 10
   irq_o            out        1      Interrupt, level
   link_active_o    out        1      The half is active and exchanges frames
   ===============  =========  =====  ============================================

Half A's ``bond_data_o`` and ``bond_mgmt_o`` connect to half B's
``bond_data_i`` and ``bond_mgmt_i``, lane for lane, and the other way round.
The half has two parameters, given below. Both set only the reset state
word of section 7.

.. table:: Parameters of one half

   ==============  =======  =======================================================
   Parameter       Default  Meaning
   ==============  =======  =======================================================
   MZ              4        Layer count of the mesh, equal to the mesh's MZ
   SB_FROM_PARENT  1        The peer's node is this node's parent in the sideband
                            tree. Set on the upper half of a vertical link on the
                            column of the root (x = y = 0), and cleared on every
                            other half, whose node receives a zero state word
   ==============  =======  =======================================================

3 Frames and lanes
==================

3.1 Frame
---------

A frame holds the fields below, from the most significant bit down. The
first five fields form the 319-bit body that the CRC covers.

.. table:: Frame fields

   =========  ====  ========  ===========================================================
   Field      Bits  Lanes     Meaning
   =========  ====  ========  ===========================================================
   flit       290   61..350   The node's flit as on a direct link (valid, VC, head,
                              tail, header, payload). All zero with valid low in an
                              empty frame.
   seq        6     55..60    Sequence number of the flit, or of the next flit to be
                              sent when the frame is empty
   ack        6     49..54    Next sequence number that the sender's receiver expects
   nak        1     48        Toggled once for every gap that the sender's receiver finds
   credits    16    32..47    Running count per VC, modulo 16, of the credits that the
                              sender's node has returned, VC 3 in bits 47..44
   crc        32    0..31     CRC-32 of the body
   =========  ====  ========  ===========================================================

The CRC is CRC-32C, with the generator polynomial 0x1EDC6F41 (normal form).
The shift register starts at all ones, takes the body from bit 318 (the
flit's valid) down to bit 0, and its final contents are the ``crc`` field,
without reflection or inversion. Because the register starts at all ones, an
all-zero frame fails the check. At the body's 319 bits this polynomial has a
Hamming distance of 6 (P. Koopman, "32-Bit Cyclic Redundancy Codes for
Internet Applications", table 1), so every corruption of up to five bits is
detected.

3.2 Logical lanes
-----------------

Bit i of the lane vector is logical lane i. The frame takes lanes 0 to 350.
The sideband link of the node (``sw_sb_link_t``, 37 bits, the 25-bit state
word in the low bits and the 12-bit partial above it) is sent twice, the
first copy on lanes 351 to 387 and the second, inverted, on lanes 388 to
424. The two copies of every sideband bit are 37 lanes apart, so they always
lie in different groups. The inversion makes the lanes of a peer that sends
nothing, which are all low, read as two copies that differ. Lanes 425 to 447 are driven low and ignored.

.. table:: Logical lane layout

   ========  ==========  ==============================================
   Lanes     Groups      Contents
   ========  ==========  ==============================================
   0..350    0 to 10     Frame (section 3.1)
   351..387  10 to 12    Sideband link, first copy (state word 351..375,
                         partial 376..387)
   388..424  12, 13      Sideband link, second copy, inverted (state
                         word 388..412, partial 413..424)
   425..447  13          Unused, driven low
   ========  ==========  ==============================================

3.3 Physical lanes and repair
-----------------------------

Group g holds logical lanes 32g to 32g+31 and rides on physical lanes 34g to
34g+33. The repair map of a group lists up to two failed physical lanes of
the group, by their position p (0 to 33) within it. The transmitter drives
logical lane i of the group onto physical position i + s, where s is the
number of failed positions at or below i + s, so the lane shifts past every
failed lane below it. The receiver undoes the same shift. Physical positions
that carry no logical lane are driven low.

The map of a group is 14 bits, ``{count[1:0], first[5:0], second[5:0]}``,
with count failed lanes, first below second, and unused positions zero. A
direction's map is 196 bits, group 13 in the high bits. The shift of every
lane is decoded from the map into registers when the map is loaded, so the
lane path holds one three-input multiplexer per lane in each half and nothing
that depends on the map in the same cycle. Each direction has its own map:
the receiving half computes it during training, and the transmitting half
loads it from the peer's management message (section 8).

The four management lanes are not repaired. Each carries the same message
stream, and a receiver takes a message from any lane whose copy checks good,
or from a stream voted bit by bit from the four lanes (section 8.1).

3.4 Lane pattern and check
--------------------------

During the pattern step of a training the transmitter drives every one of the
476 physical data lanes from a pattern generator, past the lane multiplexers.
The generator is a PRBS-31 register S of 31 bits (polynomial
x^31 + x^28 + 1, Fibonacci form). In pattern cycle t = 0 the register holds
the seed 0x5A3C96E1, and every cycle it moves on as below.

.. code-block:: text

   S(t+1) = {S(t)[29:0], S(t)[30] xor S(t)[27]}

Physical lane k (k = 34g + p for position p of group g) carries bit
k mod 31 of S(t) in pattern cycle t. Bit j of S is the sequence delayed by j
cycles, so two neighbouring lanes carry the same sequence one cycle apart
(delays 30 and 0 where k mod 31 wraps), and lanes 31 apart carry the same
value. The pattern lasts TRAIN_LEN cycles, the first of them being the cycle
in which the transmitter starts it. A TRAIN_LEN of zero acts as one.

A lane error in a pattern cycle is a received value that differs from the
lane's pattern bit. The share of pattern cycles in error for each kind of
fault is listed below.

.. table:: Lane errors per fault

   ==================================  ===========================================
   Fault                               Pattern cycles in error
   ==================================  ===========================================
   Stuck at 0 or at 1                  About one half
   Open (random value)                 About one half
   Bridged with a neighbour, AND or    About one quarter, on each of the two lanes
   OR
   Random bit flip                     One error per flipped bit
   ==================================  ===========================================

The receiver runs a second generator, aligned by the cycle in which pattern
cycle 0 is in its incoming lane register (cycle R below). From cycle R on it
compares the lane register with S(0), S(1) and so on for TRAIN_LEN cycles.
Every physical lane has an error count of eight bits, which the window
starts at zero. A lane error adds one while the count is below
LANE_ERR_LIMIT, and the count then stays at the limit. A lane is failed when
its count has reached LANE_ERR_LIMIT or its LANE_DISABLE bit is set. A limit
of zero acts as one.

The receive map lists, per group, the two lowest failed positions, first
below second, with count equal to the number of failed lanes of the group.
When a group has more than two failed lanes the map is not repairable. Its
entry for that group then holds the two lowest failed positions with a count
of two, and the training fails (section 8).

The cycles of one window are listed below, with R the cycle of pattern cycle
0 in the lane register. The result is ready three cycles after the last
pattern cycle is in the lane register, and it holds until the next window
ends.

.. table:: Receive window

   ==============  =========================================================
   Cycle           Event
   ==============  =========================================================
   R               Pattern cycle 0 checked, counts start at zero
   R+TRAIN_LEN-1   Last pattern cycle checked, counts final at its end
   R+TRAIN_LEN     LANE_DISABLE sampled, failed lanes registered
   R+TRAIN_LEN+1   Failed lanes valid, receive map computed
   R+TRAIN_LEN+2   Receive map and its repairable flag valid, done pulse
   ==============  =========================================================

A window started while another one runs abandons it and starts the counts
and the generator afresh. In the unit testbench of the lanes
(``make -C dv/unit test UNIT=hbllane``, seeds 1 and 2) every stuck, open or
bridged lane had at least 259 errors in a 1,024-cycle window, and random
flips of one frame in a hundred gave no lane more than one error.

4 Replay
========

4.1 Transmitter
---------------

The replay buffer holds 20 flits in two arrays of ten 290-bit entries (even
and odd slots), in flops. Its slots have pointers of their own, modulo 20:
oldest unacknowledged, next to send and next to write. Sequence numbers count
modulo 64 and are never used to index a slot (section 13.4). The buffer can
hold every flit that the node's sending rule allows in flight on one link
(ten per class), and a flit is always acknowledged before its credit can come
back, so the node never waits for the buffer and the buffer never overflows.

Every cycle in which the half is active the transmitter sends one frame:

* the flit at the send pointer, when the send pointer is behind the write
  pointer;
* otherwise the flit that the node presents in this cycle, in the same cycle
  and unregistered, written into the buffer at the same time;
* otherwise an empty frame whose seq is the number of the next flit to be
  written.

A flit from the node is written into the buffer in the cycle it arrives,
whether the half is active or training. The transmitter frees every entry up
to the ack of each good frame from the peer, and rewinds the send pointer to
the oldest entry (after this cycle's ack) when the nak bit of a good frame
differs from the last one seen, or when flits have stayed unacknowledged for
REPLAY_TIMEOUT cycles without an ack that frees an entry. The replay timer
counts the cycles in which a flit is sent or a sent flit is unacknowledged,
and restarts on every freeing ack, nak change and resume, and on its own
time-out. A time-out falls in the cycle in which the count has reached
REPLAY_TIMEOUT, so a flit sent alone in cycle t and never acknowledged is
rewound in cycle t + REPLAY_TIMEOUT, and an ack that frees an entry in that
cycle cancels the time-out. The flit is sent again in the next cycle, so
while every frame toward the half is lost the rewinds fall in cycles
t + REPLAY_TIMEOUT, t + 2 × REPLAY_TIMEOUT + 1, and so on, each counted
once in CNT_REPLAY. A REPLAY_TIMEOUT of zero acts as one. The ack round
trip is three cycles, and a smaller REPLAY_TIMEOUT causes needless rewinds,
which cost time only. An ack that passes
the send pointer moves it up to the ack. A rewind overrides the send
pointer's advance in its cycle. When the half becomes active after training
it rewinds to its oldest entry, so every flit held is sent again.

4.2 Receiver
------------

The receiver registers the incoming physical lanes, undoes the repair, checks
the CRC and compares the frame's seq with its expected number as a 6-bit
difference d = (seq - expected) modulo 64. Frames are taken only while the
half is active.

.. table:: Receiver actions on a frame

   ====================  ===================================================
   Frame                 Action
   ====================  ===================================================
   Bad CRC               Dropped whole (flit, ack, nak and credits), counted
   Good, flit, d = 0     Flit delivered, expected number advanced
   Good, d from 1 to 31  Gap: nak toggled, unless already toggled for this
                         gap. The flit, if any, is dropped
   Good, flit, d 32..63  Duplicate, dropped
   Good, empty, d = 0    Nothing to deliver
   ====================  ===================================================

Ack, nak and credits of every good frame are taken whatever its seq. The nak
stays toggled until the expected flit arrives, and the next gap toggles it
again. A replayed flit that is lost again leaves the receiver in the same
gap, so no second toggle is sent and the replay time-out recovers it. Every
frame that the half sends carries the receiver's current expected number as
ack and its nak bit.

4.3 Delivery bound
------------------

A cycle is clean when both halves are active, the frames checked in both
directions have a good CRC and the sending half does not resume. Over clean
cycles every flit that the node hands to the transmitter reaches the peer's
node within REPLAY_TIMEOUT + 23 cycles, counted from the cycle in which it
was handed over or from the first clean cycle after it, whichever is later.
The bound holds for a REPLAY_TIMEOUT of 3 or more. With a shorter time-out
the needless rewinds of section 4.1 lengthen it, and no bound is given.

The bound is built from the replay rules as follows. A flit that was lost
before the clean cycles begin is rewound either by a nak change, which
reaches the transmitter within three cycles, or by the replay timer. The
timer restarts on the last ack that frees an entry, which arrives at most
two cycles into the clean cycles, and expires REPLAY_TIMEOUT cycles later.
The rewound flit reaches the peer's node three cycles after the rewind, and
each flit held ahead of the one counted, 18 at most when such an ack is
still on its way, adds one cycle (2 + REPLAY_TIMEOUT + 3 + 18). The bound is
an upper bound and is not shown to be reached. The proof of the bound and the
longest waits measured are given in the link controller verification
document (section 6).

5 Credits
=========

The transmitter keeps a running count per VC, modulo 16, of the credits that
its node has returned, and every frame carries the four counts including a
credit that the node returns in the frame's own cycle. The receiver keeps the
last count of every VC taken from a good frame, adds the difference to a
pending count per VC, and passes the pending credits to its node one per
cycle, round-robin over the VCs with credits pending, starting with the VC
after the last one passed (VC 0 first after reset). A credit that finds
nothing pending reaches the peer's node two cycles after the cycle in which
its own node returned it, through the delivery register, like a flit
(section 6). No VC has
more than eight credits pending, so four bits suffice. The counts are never
reset except by the fabric reset, training included, so a lost frame, a
retrain or a dropped frame never loses or duplicates a credit.

A cycle is clean for credits when both halves are active and the frame
checked by the half that passes the credits has a good CRC. Over clean
cycles every credit that a node returns reaches the peer's node within 33
cycles, counted from the cycle in which it was returned or from the first
clean cycle after it, whichever is later. The count that holds the credit
reaches the peer's receiver in the next cycle, round robin reaches its VC
within three more cycles, each of up to seven credits of the same VC ahead
of it takes four cycles of round robin over the four VCs, and the credit
register adds one cycle (1 + 3 + 4 × 7 + 1 = 33). The bound does not depend
on REPLAY_TIMEOUT.

6 Latency and timing budget
===========================

At zero load a flit that node A's output unit presents in cycle t is
presented to node B's input unit in cycle t+2, where a direct link would
present it in cycle t, and a credit from node B's input unit in cycle t
reaches node A's output unit in cycle t+2. The vertical credit loop therefore
grows from five cycles to nine, so one VC alone carries eight flits in nine
cycles and two VCs together one flit per cycle.

.. table:: Latency across a pair of halves

   ================================  =========================================
   Path                              Cycles added to a direct link
   ================================  =========================================
   Flit                              2
   Credit                            2 (at zero load)
   Sideband partial                  1
   Sideband state word               0
   ================================  =========================================

The transmit path is combinational from the node's link register and the
half's own registers to the bond (frame multiplexer, CRC, lane multiplexers).
The receiving half registers the lanes, then checks and registers the flit
and credit once more in a delivery register, which drives the node as a
direct link's register would. The clock period of 3,125 ps is split across
the bond as given below, and the synthesis runs of one half and of a pair
with the node's input units check the split (section 12).

.. table:: Cycle budget of the paths that cross the bond

   ===============================  =============  =============  ============  ========
   Path                             Transmit half  Bond and skew  Receive half  Node
   ===============================  =============  =============  ============  ========
   Frame lanes to the receive lane  1,900 ps       800 ps         425 ps        none
   register
   Sideband state word, node        500 ps         800 ps         600 ps        1,225 ps
   register to node logic
   Management lanes                 700 ps         800 ps         1,625 ps      none
   ===============================  =============  =============  ============  ========

The transmit half's budget starts at the clock edge of the node's link or
sideband register and includes that register's clock-to-output delay. The
management lanes leave a register of the half itself, so their transmit
share also holds the half's own clock tree and output buffer, and their
receive share is a lone register.

7 Sideband
==========

The transmitter sends its node's sideband link twice on the lanes of section
3.2, the second copy inverted. The receiver takes both copies straight from
the pins through the second unshift of the lane map, inverts the second
back, and compares the partial (12 bits) and the state word (25 bits) of the
two copies field by field. The partial is checked
and registered in the receiving half, so a bond crossing adds one cycle to
it. The state word crosses without a register, since the receiver only
compares the two copies and selects.

The copies are taken only while the half counts errors, that is while it is
active and has taken a good frame in an earlier cycle of this activation
(section 9). Before that the peer may not send frames yet, and its lanes
carry nothing or its pattern. When the copies of a field differ, and
whenever the half does not count errors, the receiver substitutes safe
values for that field, as listed below. No drain is
ever confirmed on a corrupted or missing partial, and the temperature maximum
and the state word never run backward. After reset the last good temperature
maximum is zero. The last good state word is the node's reset state word
of the interface specification (section 11), that is Tr_B with L_th = MZ,
epoch 0, drained set, throttle clear, T_L = 0x3FF and a floor of 64, on a
half with SB_FROM_PARENT set, and zero on any other half, because a node
receives the state word only from its parent and checks that every other
neighbor sends zero. In reset the half drives these values to its node, so
the nodes above a link stamp L_th = MZ until the first good state word
crosses it. MZ and SB_FROM_PARENT are the parameters of section 2.

When both halves become active in the same cycle, as after a training
without errors, each takes its first good frame in its second active cycle,
because its lane register holds in its first active cycle a frame sent
before the peer was active. The state word from the copies then reaches the
node from the third active cycle and the partial from the fourth, and the
node sees the substitute values before that.

.. table:: Sideband values toward the node

   ===================  =======================================  ==============================
   Field                Copies equal, half counting errors       Otherwise
   ===================  =======================================  ==============================
   Idle bits            First copy, one cycle later              Zero (not idle), one cycle
                                                                 later
   Temperature maximum  First copy, one cycle later              Last good value
   State word           First copy, in the same cycle            Last good value
   ===================  =======================================  ==============================

A mismatch of either field while the half counts errors is one sideband
mismatch event. The event is registered, so it falls in the cycle in which the
receiver checks the frame that crossed the bond with the same copies, and a
bad frame and a mismatch of one crossing count once toward the retrain
triggers of section 9. A failed sideband lane is therefore repaired like any
other.

The node's build parameter ``SB_VERT_LEVELS`` (1 by default) counts every
vertical hop of the sideband tree as that many levels in the depths of its
delay equalization. A mesh with a pair of halves on every vertical link is
built with ``SB_VERT_LEVELS = 2``, which matches the extra partial register
of every vertical hop. The node's interface specification gives the drain
bound of such a mesh (section 8.4). A training delays drain confirmation and
state adoption above the link by its duration.

8 Training
==========

Both halves of a pair train together, after reset, after a retrain trigger
(section 9) and on a software request. A training runs through the steps
below, and the halves coordinate them with messages on the four management
lanes. Each step has a time-out, and a failed step starts the next attempt,
up to TRAIN_RETRIES times, after which the link is down.

1. Pattern. The half announces its pattern with a TRAIN message and drives
   the lane pattern of section 3.4 on every physical data lane for TRAIN_LEN
   cycles. The peer's lane test checks it in a window that the peer aligns
   from the announcement, and reports the map of its incoming direction.
2. Map. The half sends the map of its incoming direction in a MAP message
   and waits for the peer's map.
3. Ready. With both maps, the half loads its transmit map (the peer's) and
   its receive map (its own), sends READY and waits for the peer's READY or
   ACTIVE.
4. Active. The half sends frames and the ACTIVE message.

A half that gives up goes down and sends DOWN, and its peer goes down when
it reads that message.

8.1 Management messages
-----------------------

Every message is sent serially, one bit per cycle, with the same bit on all
four management lanes. It starts with an 18-bit sync word of seventeen ones
and a zero. The body follows, holding the kind, the form, the attempt number
and, in the long form, the map, each field most significant bit first. The
body is sent in blocks of 16 bits, and every block is followed by a framing
zero. The last block can be shorter and is followed by a framing zero as
well. The CRC and a final framing zero end the message. Messages that carry
no map use the short form of 47 bits, and MAP, READY and ACTIVE use the long
form of 255 bits. The fields are listed below in the order in which they
are sent.

.. table:: Management message fields

   =============  ==========  ==========  ==============================================
   Field          Short form  Long form   Meaning
   =============  ==========  ==========  ==============================================
   sync           18          18          0x3FFFE, seventeen ones then a zero
   kind           3           3           Message kind, as below
   form           4           4           0000 in the short form, 1111 in the long
                                          form
   attempt        4           4           Attempt number of the sender
   map            none        196         Map of the sender's incoming direction, in
                                          the layout of section 3.3, group 13 first
   body zeros     1           13          Framing zeros, one after every 16 body bits
                                          and one after the last
   crc            16          16          CRC-16 of the body as sent
   end            1           1           Final framing zero
   =============  ==========  ==========  ==============================================

Body bit j, counted from 0 for the first bit of kind, is message bit
18 + j + floor(j / 16), counted from 0 for the first bit sent. The positions
that follow from this rule are given below.

.. table:: Bit positions in a message

   ===========  =========================  ==========================================
   Bits         Short form                 Long form
   ===========  =========================  ==========================================
   sync         0 to 17                    0 to 17
   kind         18 to 20                   18 to 20
   form         21 to 24                   21 to 24
   attempt      25 to 28                   25 to 28
   map          none                       29 to 236, past the framing zeros
   body zeros   29                         34 + 17m for m = 0 to 11, and 237
   crc          30 to 45                   238 to 253
   end          46                         254
   ===========  =========================  ==========================================

The CRC uses the generator polynomial 0x1021. The shift register starts at
all ones, takes every body bit as sent, framing zeros included, from the
first bit of kind to the framing zero before the crc field (12 bits in the
short form and 220 in the long form), and its final contents are the
``crc`` field, sent from bit 15 down, without reflection or inversion. At
both lengths this polynomial has a Hamming distance of 4, so every
corruption of up to three bits among the body and the crc field of a copy
is detected. The sync word, the form and the framing zeros are fixed bits
of each form, and a corruption of any of them fails the framing check
below. A window of one form laid over the head of a copy of the other form
differs from every good copy in at least five bits, four of the form and
at least one of the kind, so no corruption of up to three bits turns a copy
of one form into a good copy of the other.

The message kinds are given below.

.. table:: Message kinds

   ========  ====  =====  =====================================================
   Kind      Code  Form   Sent
   ========  ====  =====  =====================================================
   TRAIN     1     Short  Once per attempt, announcing the sender's pattern
   MAP       2     Long   In the map step
   READY     3     Long   In the ready step
   ACTIVE    4     Long   While active
   DOWN      5     Short  While down
   PATTERN   6     Short  In the pattern step, after TRAIN
   ========  ====  =====  =====================================================

The transmitter sends copies of its latest message back to back. The
first bit of a new message is on the lanes in the cycle after the half
enters the step that selects it, and the copy in flight is abandoned. The
single copy of TRAIN is followed directly by copies of PATTERN.

Every receiver lane checks at every bit position whether the last 47 or the
last 255 bits form a copy of that form. A window is a copy when its first 18
bits are the sync word, its form field and every framing-zero position hold
the values of the form, its kind is a legal kind of the form and its CRC
checks good. A fifth stream is checked in the same way. Each of its bits is
the value that at least three of the four lanes hold in that cycle, and the
value of lane 0 when two lanes hold each value. A message is taken from the lowest-numbered
lane whose copy checks good, and from the voted stream when no lane has a
good copy. Corrupted copies are dropped and change nothing.

In a stream that a transmitter sends (whole copies back to back, and copies
cut at any bit by the next message) no message is taken from the bits of
another, whatever the maps and CRC values. This follows from the framing
alone, as below.

1. Within a body and its crc field no more than 16 ones follow each other,
   and the sync word ends with a zero, so the ones of a body never join the
   ones of the next sync word into a longer run.
2. Every zero in a body or crc field has another zero within the 17 bits
   before it. Seventeen ones followed by a zero are therefore the sync word
   of a message, and a window whose first 18 bits are the sync word starts
   where a message starts.
3. A message cut after c bits is followed by the next message, whose first
   17 bits are ones. For c below 18 the window's first 18 bits are not the
   sync word. For c of 18 or more, one of those ones falls on a
   framing-zero position of the window, because these positions lie at most
   17 bits apart and the last bit of the window is one of them.
4. A window of the short form at the head of a long message, or of the long
   form at the head of a short message, fails on the form and the kind.

One good lane of four is therefore enough, and so is a copy in which every
bit is right on three lanes. The second case covers a fault that moves from
lane to lane within a copy. A long copy lasts 255 cycles, so a single bad
lane that moves every few tens of cycles can leave no lane with a whole good
copy, and without the vote such a link would never take a MAP, READY or
ACTIVE message.

A message is taken exactly three cycles after the cycle in which its last
bit was on ``bond_mgmt_i``, from a lane or from the voted stream. Because a
copy is found at any bit position, a receiver needs no lock to the stream
and can join it at any time.

8.2 Pattern alignment
---------------------

A half's pattern starts exactly PATTERN_LEAD = 8 cycles after the cycle in
which the last bit of its TRAIN message is on its management lanes. In the
first pattern cycle the link controller pulses ``pattern_tx_start_o`` and
drives the lanes from the lane test for TRAIN_LEN cycles. The peer pulses
``pattern_rx_start_o`` in the cycle in which the first pattern cycle is in
its lane register, which is PATTERN_LEAD + 1 cycles after the last bit of
TRAIN was on the lanes and six cycles after TRAIN is taken. The lane test
must pulse ``rx_done_o`` exactly RX_DONE_LATENCY cycles after the cycle in
which the last pattern cycle is in its lane register, and must restart a
running window on every ``rx_start_i``, because an attempt can begin while a
window runs. RX_DONE_LATENCY is a parameter of the link controller that the top sets to
the lane test's latency of section 3.4 (3), and an assertion checks the
pulse's cycle.

A half that joins a newer attempt on its TRAIN message aligns from that
message. A half that misses TRAIN cannot check the peer's pattern, so a
message of a newer attempt other than TRAIN, or PATTERN of its own attempt
before TRAIN, fails the step at once. A down half with its rejoin flag does
the same with a newer message while TRAIN_RETRIES is not zero (section
8.4).

8.3 Attempt numbers, time-outs and retries
------------------------------------------

Every message carries the sender's 4-bit attempt number. Attempt a is newer
than attempt b when (a - b) modulo 16 is 1 to 7, or exactly 8 with a larger
than b, and older otherwise. The rule for a distance of 8 lets two halves
whose numbers have drifted that far apart, for example through requests on
one down half while the management lanes toward the other were lost, agree
on the newer attempt instead of ignoring each other. Reset starts attempt 0, and every later start uses the next number, or
the number of the attempt that is joined.

The step timer restarts in the first cycle of every step, and a step that
has lasted STEP_TIMEOUT cycles without ending fails. The pattern step is
timed from its start, announcement included, and lasts up to TRAIN_LEN + 109
cycles without errors, and the map and ready steps up to 518 cycles. So the
step time-out in use is never below TRAIN_LEN + 120 or 530, whatever
STEP_TIMEOUT holds (section 10.3), and the default of 4,096 is above both.

A failed step starts the next attempt and counts one retry. The step that
fails with TRAIN_RETRIES retries already counted takes the half down
instead. An active half that takes no good frame within the step time-out
of becoming active (its first active cycle being the first cycle timed)
fails a step in the same way, and leaves active STEP_TIMEOUT cycles after
it became active. The retry count is cleared when a training starts from
active on a trigger or a request, when a down half starts on a request, and
when an active half takes its first good frame, and entering down clears
it too. A down half that leaves down on its rejoin flag (section 8.4)
therefore starts with a cleared count when it joins on a TRAIN, and with
one retry counted when it fails a step on another kind of message. Becoming active does not clear it, because a peer that is
still in its ready step can yet time out and start an attempt that the
active half joins (section 13.8). A good frame shows that the peer is
active, so it can no longer time out there. Joining an attempt leaves the
count as it is. With these rules the two halves fail
at most 2(TRAIN_RETRIES + 1) steps between two requests, triggers or good
frames, except that one more step can fail when a half that has lost the
peer's DOWN copies for a whole step times out within three cycles of the
peer's request (section 13.8). A pair whose pattern passes but whose frames
never check good goes down.

8.4 Messages in each state
--------------------------

A half takes every message as given below. Messages of an older attempt are
ignored in every state, and "own" means the half's current attempt.

.. table:: Actions on a message

   ========================  ====================================  =============================
   Message                   Pattern, map or ready step            Active
   ========================  ====================================  =============================
   DOWN, own or newer        Down, taking the message's attempt.   Down, as in training
                             With the rejoin flag set, a newer
                             DOWN starts the attempt after it
   TRAIN, newer              Join: start that attempt and align    Join, with a retrain event
                             the window from the message
   Other kind, newer         Failed step, the next attempt         Failed step, as in training
                             following the message's attempt
   TRAIN, own                Align the window, unless aligned      Ignored
   PATTERN, own              Failed step if not aligned            Ignored
   MAP, READY, ACTIVE, own   Pattern or map step: take the         Ignored
                             peer's map. Map step: go to ready,
                             and on READY or ACTIVE to active
                             one cycle later. Ready step: READY
                             or ACTIVE go to active
   ========================  ====================================  =============================

In the pattern step, the lane test's report ends the step. A map that cannot
be repaired (``rx_map_ok_i`` low) fails it. Otherwise the half keeps the map
and goes to the ready step if it has the peer's map already, or to the map
step. Within one attempt the half's own pattern runs to its end through the
map and ready steps. Every start of an attempt, whether on a request, a
trigger, a failed step or a join, stops the pattern at once (the lanes go
low) and starts it afresh from the seed PATTERN_LEAD cycles after the last
bit of the new attempt's TRAIN. Entering active or down ends it as well.

A down half ignores every message, except that it notes newer attempt
numbers. Its attempt number becomes the newest that it has noted, so later
messages are compared with that number, and it abandons the DOWN copy in
flight and announces the number in a new DOWN copy. A peer that is training
in that attempt then takes the DOWN as its own and goes down too, 103 cycles
after its attempt started, instead of failing its steps one by one. A down
half leaves down on its own software request, which starts the attempt
after the newest it has seen, the number of a message taken in the same
cycle included, and the request then takes no other action on that
message.

Every half also keeps a rejoin flag. The flag is set out of reset and by
every software request that starts a training. It is cleared when the half
becomes active, and when the half gives up, that is when a step fails with
TRAIN_RETRIES retries already counted, the step of an active half that took
no good frame in time included. A half that goes down on the peer's DOWN
keeps its flag. The flag changes two rules.

* A down half with the flag set takes a message of a newer attempt other
  than DOWN exactly as a training half does. On a TRAIN it joins: it starts
  that attempt, aligns its window from the message and sends its own TRAIN
  of the attempt. A PATTERN, MAP, READY or ACTIVE, taken when the peer's
  TRAIN was lost, fails a step at once in the message's attempt, which
  counts one retry on the count that entering down cleared, and the half
  starts the attempt after the message's. In practice only PATTERN occurs,
  because the peer sends MAP, READY and ACTIVE of an attempt only after it
  took this half's TRAIN of that attempt. With TRAIN_RETRIES = 0 there is
  no retry to count, and the half only notes such a message, as without
  the flag, so that a down half never gives up again. Either start begins
  a new training, so TRAIN_CYCLES counts from the cycle of the message, and
  neither is a retrain, because the half was not active. A newer DOWN is
  only noted, as without the flag.
* A training half with the flag set that takes a DOWN of a newer attempt
  does not go down. It starts the attempt after the message's, with no
  failed step and no retry counted, and its TRAIN_CYCLES count runs on. A
  DOWN of its own attempt takes it down as before.

Software therefore requests a retrain on both halves, in either order and
at any time apart. When the first request finds the other half down, the
first half goes down again on the other's DOWN with its flag still set, and
it joins the attempt that the second request starts (section 8.7). When the
later half's TRAIN is lost toward it, the first half fails a step on the
later half's PATTERN and starts the next attempt, which the later half
joins on its TRAIN. Requests
on two down halves whose DOWN copies are still on the lanes can each take
the other's DOWN, which is newer than the half's new attempt when the
numbers lie about 8 apart, and the second rule then keeps both training.
When the other half is still down with its flag set from an earlier
request, the first request alone brings the link up, and a second request
that then reaches an active half starts one more training. Software
therefore reads STATUS before it makes the second request.

The flag is cleared on giving up so that the retries stay a bound. A half
that gave up and rejoined with the peer's next attempt could fail again,
and lost management messages could keep two halves failing and rejoining
for ever. It is cleared on becoming active so that a pair whose frames
toward one half never check good ends down. That half gives up in its
active step and goes down, its peer retrains on its run of 32, and the down
half announces the peer's attempt instead of joining, so both halves end
down.

8.5 Retrains
------------

A write of CTRL.RETRAIN starts a training on a half that is active or down.
A request during a training is ignored, since every step ends within its
time-out. The link controller registers the receiver's checks before it
counts them and registers the trigger, so the trigger of the check in cycle
e (the check that reaches the threshold or the run of 32) reaches the link
controller in cycle e + 2, the first cycle of the training, and the half
leaves active in cycle e + 3. A half that is active joins the peer's
training when it reads the peer's TRAIN, and the training then counts as a
retrain of that half too. The peer of a one-sided request, however, sees no
frame from the second cycle of the request on, and at the defaults its run
of 32 starts its own training, in the attempt that the requester started,
before the requester's TRAIN arrives (section 8.7).
Flits and credits are kept across a retrain (sections 4 and 5), and the
transmitter rewinds when the half is active again (``resume_o``).

8.6 Events
----------

The link controller reports the events below to the register block, each as
a one-cycle pulse.

.. table:: Training events

   =================  ============================================  ======================
   Event              Pulse                                         Register
   =================  ============================================  ======================
   ``retrain_o``      A training starts from active on a request,   CNT_RETRAIN
                      a trigger or a join
   ``train_fail_o``   A step fails, the last one before down and    CNT_TRAIN_FAIL
                      the step of a down half on its rejoin flag
                      included, or an active half takes no good
                      frame in time
   ``link_down_o``    The half goes down                            IRQ_STATUS.LINK_DOWN
   ``map_changed_o``  The half becomes active with a transmit or    IRQ_STATUS.MAP_CHANGED
                      receive map that differs from the one loaded
                      before (zero after reset)
   =================  ============================================  ======================

8.7 Training time
-----------------

A training without errors at the defaults takes the cycles below, counted
from its first cycle to the first cycle in which the half is active. The
first cycle is the first cycle out of reset, the cycle in which
CTRL.RETRAIN's request or an error trigger reaches the link controller
(section 8.5), or, for a half that joins from active or from down, the cycle
in which it takes the peer's TRAIN. For a down half that fails a step on
its rejoin flag it is the cycle in which it takes the peer's message. The half is built with
RX_DONE_LATENCY = 3, the lane test's latency of section 3.4, and the counts
change one for one with it.

.. table:: Training time without errors (TRAIN_LEN = 1024)

   ============================================  ============================
   Case                                          Cycles
   ============================================  ============================
   Out of reset, both halves                     1,602
   Requests on both halves in one cycle          1,602
   Request on one half, that half                1,862
   Request on one half, the peer                 1,568, from its run trigger
                                                 35 cycles after the request
   Both halves down, the later of two requests   1,862
   on the two halves
   Both halves down, the half requested first,   1,552, from its join 51
   which joins from down                         cycles after the later
                                                 request
   ============================================  ============================

Every case is within the specification's limit of 2,000 cycles at the
defaults. Out of reset the count is TRAIN_LEN + 47 + 2 × 255 + PATTERN_LEAD +
RX_DONE_LATENCY + 10. The cycles of a training out of reset are given
below, counted from 0 for the first cycle out of reset. Both halves run the
same cycles. A one-sided request costs more, because the peer's pattern
starts 35 cycles later and the requester's MAP copy is abandoned when the
peer's map arrives.

.. table:: Training out of reset

   =====  ===================================================================
   Cycle  Event
   =====  ===================================================================
   0      First cycle out of reset, training starts
   2, 48  First and last bit of TRAIN on the lanes
   56     First pattern cycle, ``pattern_tx_start_o``
   57     Peer's first pattern cycle in the lane register,
          ``pattern_rx_start_o``
   1083   ``rx_done`` of the lane test
   1084   Map step
   1085   First bit of MAP, whose last bit is on the lanes in cycle 1339
   1342   Peer's MAP taken
   1343   Ready step, ``tx_load_o`` and ``rx_load_o``
   1344   First bit of READY
   1601   Peer's READY taken
   1602   Active, ``resume_o``
   =====  ===================================================================

The cycles of a one-sided request are given below, counted from 0 for the
cycle in which the request reaches half A's link controller. Both halves
are active in attempt n before it.

.. table:: Training on a request to half A alone

   ==========  ==========================================================
   Cycle       Event
   ==========  ==========================================================
   0           Request at half A, which starts attempt n + 1
   1           Half A in its pattern step, its data lanes low
   2..35       Half B checks the low lanes, every check a CRC error
   33          Half B's 32nd error in a row
   35          Half B's run trigger: attempt n + 1, retrain event
   37..83      Half B's TRAIN on the lanes
   51          Half B takes half A's TRAIN (own attempt) and aligns its
               window, which opens in cycle 57
   56, 91      First pattern cycles of half A and half B
   1083, 1118  ``rx_done`` of half B and half A, map steps from 1084 and
               1119
   1342        Half A takes half B's MAP, ready step from 1343
   1601        Half B takes half A's READY, which carries the map
   1603        Half B active. Half A sends no frame yet, and half B ignores
               its bad checks until the first good one
   1861        Half A takes half B's ACTIVE
   1862        Half A active, its first check is good
   1863        Half B's first good check. Both halves count errors from
               1864 at the latest, and their retry counts are cleared
   ==========  ==========================================================

Half B's CNT_CRC_ERR grows by the 34 checks of cycles 2 to 35 and half A's
by none. If half B joined on half A's TRAIN instead, its count would be
1,552 from cycle 51 and it would become active in the same cycle 1,603,
since its window is aligned from that TRAIN either way.

With both halves down, a request on one half and a later request on the
other run as follows when the first half has gone down again on the
other's DOWN, which happens 103 cycles after the first request (section
8.4). The later request starts a training like the one-sided request above,
and the first half, down with its rejoin flag set, takes that TRAIN in cycle
51 and joins, as half B would in the paragraph above. Counted from the later
request, the first half is active in cycle 1,603 and the later half in
cycle 1,862. A later request that comes before the first half has gone
down is taken by the first half as the TRAIN of a newer attempt in its
training.

When the later half's single TRAIN copy is lost toward the first half, the
first half takes the later half's first PATTERN copy in cycle 98 instead,
fails a step and starts the next attempt, and the later half joins that
attempt on the first half's TRAIN in cycle 149, from its pattern step.
Counted from the later request, the later half is then active in cycle
1,701 and the first half in cycle 1,960. TRAIN_CYCLES reads 1,701 on the
later half and 1,862 on the first, whose count runs from its failed step,
and only the first half's CNT_TRAIN_FAIL grows, by one. The pair tests
lost_train_a_first_340 and lost_train_b_first_2360, with the requests 340
and 2,360 cycles apart in both orders (``make -C dv/hbl test``), check
these figures.

With ERR_THRESHOLD k from 2 to 31 the window trigger comes first and half
B's training starts in cycle k + 3. Half B still aligns its window from
half A's TRAIN in cycle 51, and half A's map step begins in cycle k + 1087,
before it takes half B's MAP in cycle 1342. Half A's own MAP copy, which
starts in cycle k + 1088, is cut by its READY in cycle 1344 before its last
bit, and a cut copy is never taken (section 8.1), so half B again takes the
map from half A's READY in cycle 1601. Both halves therefore become active
in the same cycles as above, half B after 1,600 - k cycles of its own
training. With ERR_THRESHOLD = 1 half B starts in cycle 4 and half A's MAP
copy ends in cycle 1343, before half A enters its ready step. Half B takes
that MAP in cycle 1346 and half A's READY in cycle 1601, so half B becomes
active in cycle 1,602 and half A, on half B's READY, in cycle 1,606.

The TRAIN_CYCLES register holds the count of the last training that ended
active, measured as defined above over all its attempts and saturating at
0xFFFF. It is zero until the first training ends. The counts of the table
are checked by the pair test of the whole half (``make -C dv/hbl test
TEST=train_cycles``), the one-sided figures of the peer (1,568, and 34
counted errors) included, and the same sequences with RX_DONE_LATENCY = 2
by ``make -C dv/unit test UNIT=hbltrain``, where every count after the
window is one lower (the peer reads 1,567). The unit test also runs the
one-sided request at every ERR_THRESHOLD from 1 to 32 and the two requests
on down halves 100 and 1,000 cycles apart in either order.

9 Errors and triggers
=====================

The receiver counts CRC errors and sideband mismatches in a window of
ERR_WINDOW frames. ERR_THRESHOLD errors within one window, or 32 frames in a
row with an error, start a retrain. Software can request one through
CTRL.RETRAIN. A frame with a bad CRC and a sideband mismatch in the same
cycle count once. The windows follow each other without overlap, and the
frame that completes a window counts in it.

A half counts only from the cycle after the first frame with a good CRC
that it takes in each activation. Until then its peer may not send frames
(it is still in its ready step, or it has left active), so every check
fails, and none of these checks counts toward the window, the run,
CNT_CRC_ERR or CNT_SB_MISMATCH. The window and run counts are zero whenever
the half is not active. As a consequence the check of the first active
cycle after a clean training, which sees the peer's idle lanes, is never
counted, and CNT_CRC_ERR stays zero. A corrupted first frame is not counted
either, whatever its cause. A half that takes no good frame within the step
time-out fails a step (section 8.3), so no half can wait for frames for
ever, and a half can start a retrain on errors only after its peer was
active in the same activation.

The triggers must leave a healthy link alone at one bad frame in a hundred,
the highest error rate of the specification. With independent errors at
that rate a window of 1,024 frames holds 10.2 errors on average, and the
default threshold of 64 is reached with a probability of about 3.6e-30 per
window, while a run of 32 has a probability of 1e-64. A failed frame lane
corrupts about half of all frames, about 512 per window, and so still
starts a retrain within the first window. These figures are computed from
the binomial distribution and were not measured.

10 Registers
============

10.1 Access
-----------

The register block is an APB4 completer with the conventions of the node's
register block. PREADY is driven from a register that is reset low, so it is
low in reset and in the first cycle out of reset, and high in every later
cycle. A transfer whose setup phase falls in the first cycle out of reset or
later completes with zero wait states. The address is decoded in the setup
phase, so a read returns the register value of the setup cycle. PPROT and
address bits 1:0 are ignored. An access phase that follows no setup phase is
ignored: no register is read or written, PRDATA is zero and PSLVERR is low.
PSLVERR is raised, and the access has no effect, for an unmapped address, a
write to a read-only register and a write with any PSTRB bit low. Reads of
unmapped addresses return zero.

10.2 Register map
-----------------

The register map is given below. Addresses are byte offsets, and registers
reset to zero unless the table gives a reset value.

.. table:: Register map

   ===============  ==================  ======  =======  ========================================
   Offset           Name                Access  Reset    Fields
   ===============  ==================  ======  =======  ========================================
   0x000            CTRL                RW      0        0 RETRAIN: a write of one requests a
                                                         retrain, reads zero
   0x004            STATUS              RO      0        2:0 link state (section 8), 3 active,
                                                         4 down, 11:8 attempt number
   0x008            TRAIN_CYCLES        RO      0        15:0 cycles of the last training that
                                                         ended active (section 8)
   0x00C            IRQ_STATUS          W1C     0        0 LINK_DOWN, 1 MAP_CHANGED,
                                                         2 COUNTER_SAT
   0x010            IRQ_ENABLE          RW      0        Same bits as IRQ_STATUS
   0x014            TRAIN_LEN           RW      1024     15:0 pattern cycles
   0x018            TRAIN_RETRIES       RW      3        3:0 failed trainings repeated before
                                                         the link is down
   0x01C            LANE_ERR_LIMIT      RW      8        7:0 pattern errors that mark a lane
                                                         failed
   0x020            REPLAY_TIMEOUT      RW      32       9:0 cycles without progress before a
                                                         rewind
   0x024            ERR_WINDOW          RW      1024     15:0 frames per error window
   0x028            ERR_THRESHOLD       RW      64       15:0 errors in one window that start a
                                                         retrain
   0x02C            STEP_TIMEOUT        RW      4096     15:0 cycles allowed for one training step
   0x040..0x078     LANE_DISABLE0..14   RW      0        Bit b of word w marks physical lane
                                                         32w+b failed at the next training
                                                         (lanes 0 to 475)
   0x080..0x098     RX_MAP0..6          RO      0        Receive map in use: group 2k in bits
                                                         13:0 and group 2k+1 in bits 29:16 of
                                                         word k, each {count, first, second}
   0x0A0..0x0B8     TX_MAP0..6          RO      0        Transmit map in use, as RX_MAP
   0x0C0            CNT_CRC_ERR         RW      0        15:0 frames with a bad CRC counted by
                                                         section 9
   0x0C4            CNT_REPLAY          RW      0        15:0 rewinds (nak or time-out)
   0x0C8            CNT_RETRAIN         RW      0        15:0 trainings started from active
   0x0CC            CNT_TRAIN_FAIL      RW      0        15:0 failed training steps
   0x0D0            CNT_SB_MISMATCH     RW      0        15:0 cycles with a sideband mismatch
                                                         counted by section 9
   0x0D4            CNT_LANES_REPAIRED  RW      0        15:0 failed lanes in every receive map
                                                         loaded, added at each load
   ===============  ==================  ======  =======  ========================================

Every counter saturates at 0xFFFF and can be written, so that software can
clear or preset it. A count and a write in the same cycle take the written
value. CNT_CRC_ERR and CNT_SB_MISMATCH count at the end of the cycle in
which the receiver checks the frame (section 9), so a read whose setup phase
is the next cycle returns the new count. A write takes effect at the end of its access phase, so the register
holds the new value from the next cycle on. A write of one to
CTRL.RETRAIN reaches the link controller in the cycle after the access
phase, which is the first cycle of the training in section 8.7, and the
half leaves its state one cycle later.

The link states in the STATUS register are coded as below. A read returns
the state of its setup phase, so a read whose setup phase is the first cycle
out of reset returns RESET, and every later one at least PATTERN.

.. table:: Link state codes

   ====  =======  =============================================
   Code  State    Meaning
   ====  =======  =============================================
   0     RESET    First cycle out of reset only
   1     PATTERN  Training, pattern step
   2     MAP      Training, waiting for the peer's map
   3     READY    Training, waiting for the peer's ready
   4     ACTIVE   Frames are exchanged (STATUS bit 3 set)
   5     DOWN     Link down (STATUS bit 4 set)
   ====  =======  =============================================

10.3 Configuration values
-------------------------

The configuration registers take every value of their fields. The values
in use, and the cycle from which a write applies, are given below.

.. table:: Configuration values in use

   ==============  ========================================  ===========================
   Register        Value in use                              A write applies
   ==============  ========================================  ===========================
   TRAIN_LEN       The register, zero acting as one          At the next attempt's start
   TRAIN_RETRIES   The register. Zero takes the half down    At the next failed step
                   on its first failed step
   LANE_ERR_LIMIT  The register, zero acting as one          In the next cycle
   REPLAY_TIMEOUT  The register, zero acting as one          In the next cycle
   ERR_WINDOW      The register, zero acting as one          At the next frame counted
   ERR_THRESHOLD   The register. Zero turns the window       At the next error counted
                   trigger off and leaves the run of 32
   STEP_TIMEOUT    The largest of the register,              Two cycles after the access
                   TRAIN_LEN + 120 and 530, with the         phase
                   TRAIN_LEN of the current attempt
   LANE_DISABLE    The register at the end of a window       At the next window's end
   ==============  ========================================  ===========================

The clamps keep every value from failing a training without errors or
rewinding in every cycle. TRAIN_LEN must be equal on both halves, since each
half times its own pattern and its own window from it. With unequal values
the half with the longer window checks idle lanes after the peer's pattern
has ended, finds every lane failed, and fails every attempt, so the link
goes down. An ERR_THRESHOLD above ERR_WINDOW can never be reached and
leaves only the run of 32.

10.4 Interrupt
--------------

IRQ_STATUS bits are set by their events and cleared by writing one. LINK_DOWN
is set when the half goes down, MAP_CHANGED when a training ends active with
a receive or transmit map that differs from the one in use before, and
COUNTER_SAT when a count of an event takes one of the six CNT counters from
below 0xFFFF to 0xFFFF. A software write of 0xFFFF does not set COUNTER_SAT,
nor do further events at 0xFFFF after the bit is cleared, and TRAIN_CYCLES
is no counter in this sense. An event in the cycle of a clearing write sets
the bit.

Each bit reads set from the cycle after its event. That is the second cycle
of the down state for LINK_DOWN, the second active cycle for MAP_CHANGED,
and the first cycle in which the counter reads 0xFFFF for COUNTER_SAT.
``irq_o`` is a register loaded with the OR of the next IRQ_STATUS bits whose
next IRQ_ENABLE bits are set, so it rises and falls in the same cycle as
the bits themselves, after an event, a clearing write or a write of
IRQ_ENABLE. The C header ``include/sw_hbl_regs.h`` holds the same offsets
and fields.

11 Reset
========

A half is reset with the fabric. In reset and in the first cycle out of
reset it presents no flit and no credit to its node, drives the sideband
substitute values (idle bits zero, temperature maximum zero and the reset
state word of section 7), drives every bond lane low, holds PREADY low, and
holds ``irq_o`` and ``link_active_o`` low. Training starts in the first
cycle out of reset. Node inputs are taken from the first cycle out of reset:
a flit that the node presents then is written into the replay buffer and
sent after training, and a credit is counted.

No input changes any state in reset. Flits, credits, sideband words and APB
accesses presented in reset are dropped, and the bond lanes are not
sampled. A management message is taken only if every one of its bits was on
the lanes in a cycle out of reset, so a copy that straddles the end of reset
is dropped like a corrupted one.

A reset of one half alone is outside the use of the block, since the fabric
reset covers both halves and both nodes of a link. Such a reset would lose
the flits in the half's replay buffer and its running credit counts, so the
flit stream and the credit counts of the two nodes would no longer match.

12 Units
========

The half is split into the units below, each in its own file with the prefix
``sw_hbl_``. The file list is ``rtl/sw_hbl.f``.

.. table:: Units

   ==============  =========================================================
   Unit            Function
   ==============  =========================================================
   pkg             Frame and lane layout, widths, map type, message kinds,
                   link states, configuration
   tx              Replay buffer and pointers, frame multiplexer, running
                   credit counts, CRC-32
   rx              Incoming lane register, CRC and sequence check, delivery
                   register, ack and nak, credit deltas and metering
   lane_map        Map decode into registered selects, transmit shift and
                   receive unshift
   lane_test       Pattern generator, per-lane checker, failed-lane flags and
                   the receive map
   mgmt            Serial messages with CRC-16 on four lanes, transmit and
                   receive
   link_ctrl       Link state machine, time-outs, retries, error window and
                   triggers
   sideband        Copies, compare, partial register and safe substitution
   regs            APB registers, counters and interrupt
   sw_hbl          Top of one half
   ==============  =========================================================

13 Protocol models
==================

The replay, credit and training rules were model-checked before the RTL with
three Murphi models in ``dv/murphi``, run by ``make model``. The message
model (``hbl_link.m``) holds both halves with lost frames, credits and
retrains. The pipeline model (``hbl_pipeline.m``) holds the transmitter's
slot pointers and the receiver's expected number cycle by cycle. The
training model (``hbl_training.m``) holds the handshake over the management
lanes. A message that a state does not expect is an error in all three. The
rules of section 13.4 come from these runs and bind the RTL.

13.1 Message model
------------------

One rule firing is one clock cycle of both halves. Half A sends flits of one
VC to half B, and half B's frames carry the ack, the nak toggle and the
running credit count back. A frame sent in a cycle is in the peer's input
register at its end and is checked in the next cycle, so a flit sent in
cycle t is acknowledged at half A in cycle t+3 at the earliest. Every frame
in either direction can be lost, which stands for a corrupted frame too,
since its CRC drops it whole. A retrain can start in any cycle while both
halves are active. It loses every frame in flight, and each half then leaves
training in a cycle of its own, sending nothing and dropping what it receives
until then. Node A keeps sending into the replay buffer during training.

The VC has three credits, so the replay buffer has three entries. Sequence
numbers count modulo 8 and running credit counts modulo 4, so both wrap
within a run. The replay time-out is 4 cycles. The model checks the
following at every step.

* Every flit is delivered to node B exactly once and in order. Flits carry a
  ghost number modulo 16, so a flit taken under an aliased sequence number is
  seen.
* A frame that the receiver takes as ahead of the expected number is ahead,
  and one it drops as a duplicate is behind, each by at most the buffer size.
* Every ack lies between the oldest unacknowledged flit and the next flit to
  be written.
* The credits of every good frame equal the credits that node B had returned
  when the frame was sent, and the credits held by node A, by flits in
  flight, by node B and on their way back always add up to the VC's three.
* The replay buffer is never full when node A sends, and no more credits
  wait in half A's receiver than the VC holds.
* Progress once errors stop, as a bound. In no run of 8 cycles (the
  time-out plus 4) without a lost frame and without training does a flit
  that node A has sent wait without a delivery, and in no run of 3 such
  cycles does a credit that node B has returned fail to reach node A. The
  runs of exactly 8 and 3 cycles are reached (cover points), and copies with
  either bound one lower fail (section 13.6).

13.2 Pipeline model
-------------------

One rule firing is one clock cycle, and every register of half A's
transmitter and half B's receiver is a state variable. The replay buffer has
three slots and its own oldest, send and write pointers, while sequence
numbers count modulo 8, which is no multiple of three, so slots and numbers
wrap apart. Frames toward B and toward A can be lost in any cycle. Node A
sends only on a credit, and a credit returns at the earliest in the cycle
after the ack that freed its flit. The model has only the plan's bypasses:
a flit from the node that finds nothing waiting is sent in its arrival cycle
and written into the buffer at the same time, one frame can carry an ack and
a nak change, a flit can arrive in the cycle of a rewind, and a time-out can
fall in the cycle of an ack. The model checks that every frame carries the
flit of its sequence number, that every held entry holds the flit of its
number, that the send pointer stays between the oldest and the write pointer
and moves with its number, that the buffer is never full when the node
sends, the order and uniqueness of delivery, and the same delivery bound as
the message model (8 error-free cycles with a time-out of 4). Each bypass is
a cover point that the run reaches.

13.3 Training model
-------------------

Both halves start training together, as after a fabric reset. Other start
states have both halves down with any two attempt numbers and their DOWN
messages on the lanes. They stand for requests on one down half whose
messages were lost, each of which moves that half's number by
TRAIN_RETRIES + 1, and by one with TRAIN_RETRIES written as 0, so any two
numbers can meet. Both rejoin flags are clear in these states, as after an
active pair went down. Each half sends its state on the management lanes as
a stream that repeats its latest message, so a message can be overtaken by
the next one before the peer reads it, which is a lost message, or be read
late. TRAIN goes out once per attempt and is then overtaken by PATTERN. A
copy that fails its CRC-16 is dropped and changes nothing. Messages are
taken as section 8.4 gives, with the rejoin of rule 12. A half joins a newer
attempt only on its TRAIN, another kind of a newer attempt fails the step
after that attempt, and PATTERN of the half's own attempt fails the step of
a half that has not taken the peer's TRAIN. The pattern step of a half that
took it ends with a map of its incoming direction (one of two) or with a
failure, and every training step can time out at any moment. Frames flow
only while both halves are active in one attempt, and a half may then take
a good frame, which clears its retries and opens its error count. An active
half with an open count can start a retrain on errors any number of times,
and an active half that has taken no good frame can time out. Software can
retrain each half once, while it is active or while it is down, and the two
down halves also in one cycle. A request on a down half can fall between
any two steps of the other half. Attempt numbers count modulo 16 and are
compared exactly as section 8.3 gives.

The model has no cycles, so four timing facts are written as ordering
rules. A copy is taken at most three cycles after its sender's message
changed, and copies come at least 39 cycles apart, so a half takes at most
one copy while its own lane still holds its previous message. The single
TRAIN copy lasts 47 cycles, and the copy in flight is abandoned when the sender's message changes (section 8.1). A TRAIN whose
sender takes another message before the copy has ended is therefore
removed from the lanes and never taken. Steps that
end on a timer or a request lie hundreds of cycles apart, and in the runs of
section 13.5 they wait until the peer's lane holds the peer's current
message. The variant ``hbl_training.old_copy`` lets one such step fall while
the peer's old copy can still be taken, except after the peer joined an
attempt on its TRAIN, because that TRAIN was sent in the first 40 cycles of
the attempt and no step of the attempt ends that early.

TRAIN_RETRIES is 1 in ``hbl_training.base`` and 2 in
``hbl_training.retries2``. The run at 2 has no error triggers, and its
requests fall on both down halves in one cycle. The run
``hbl_training.lossless`` checks that requests on two down halves bring the
link up. No message is lost in it (a half keeps its message on the lanes
until the peer has taken it), every pattern step ends with a map, there are
no error triggers, and a training step or an active half times out only in
a state in which no other rule of either half can fire, that is, only while
it waits for something that cannot come. It starts from reset and from both
halves down with any two attempt numbers and either rejoin flag, and gives
each half one request while active and another while down, in either order
and at any distance. The run ``hbl_training.one_loss`` is the same run with
one lost message. A half may overwrite one copy that the peer has not taken,
at any point of the run, whether it is the single TRAIN copy or a copy of a
message that repeats, so any message of the handshake can be the lost one.
It runs at TRAIN_RETRIES = 2 for the reason given in section 13.8. The run
``hbl_training.one_loss_same`` keeps TRAIN_RETRIES = 1 and starts only from
reset and from both halves down in one attempt with both flags clear, as
after an active pair went down. The model checks the following.

* Two active halves use matching maps: each transmitter uses the map that its
  peer's receiver computed.
* An active half holds both maps.
* Two halves in different attempts agree which attempt is newer. The runs
  reach two training halves exactly 8 apart and a newer attempt with the
  smaller number (cover points).
* A half never reads an active message of an attempt newer than its own,
  since its peer can only have become active in an attempt that the half
  was in. An old message that wrapped to look newer would break this.
* Every state from which no rule leads elsewhere has both halves active in
  one attempt or both down (deadlock check), and from every state such a
  state can be reached (liveness). In ``hbl_training.lossless`` and
  the two runs with one lost message only both halves active in one
  attempt count, in both checks.
* Between two retrain requests, error triggers or good frames the two
  halves fail at most 2(TRAIN_RETRIES + 1) steps in all, so the retries
  bound the attempts of a link that carries no frame. The runs reach this
  bound (cover point). The liveness check alone cannot see a loop of
  attempts, because both halves could still settle from every state of it.
* Between two good frames there are at most two error triggers, one of the
  half whose errors reached a limit and one of its peer, which sees no
  frames once the first half trains. So errors cannot keep retraining a
  link that never carries a frame. The run at TRAIN_RETRIES = 1 reaches
  this bound (cover point), and both runs reach an active half's time-out
  without a good frame.
* A down half joins the peer's attempt, and a down half with its rejoin
  flag set fails a step on a newer message other than TRAIN. In
  ``hbl_training.lossless`` both halves become active after requests on
  both, and in ``hbl_training.one_loss`` they do so after a lost message
  (cover points).

13.4 Rules
----------

The models fix the following rules.

1. The replay buffer's slots have pointers of their own (oldest, send and
   write, each modulo 20), and sequence numbers count modulo 64. An ack
   frees (ack - oldest number) modulo 64 entries, and the oldest slot
   pointer advances by the same count modulo 20. Slots are never indexed by
   the sequence number (review finding H4). Pointers of their own were
   chosen over numbers modulo 60, so that every comparison of sequence
   numbers stays a plain 6-bit difference, and the only wrap at a count that
   is no power of two is the slot pointers' add.
2. The receiver compares a frame's number with its expected number as a
   6-bit difference d = (seq - expected) modulo 64. A flit with d = 0 is
   delivered. A good frame with d from 1 to 31 (a flit frame, or an empty
   frame naming a later flit) is ahead and shows a gap, and one with d from
   32 to 63 is behind and is dropped. Frames are at most 20 ahead and 20
   behind, which this split covers. The models check the same split at 3
   entries with numbers modulo 8.
3. An ack always lies in the window, (ack - oldest) modulo 64 being at most
   the number of entries held. The ack needs no range check in the logic.
   The RTL asserts the window as a concurrent assertion.
4. A rewind, on a nak change or on a time-out, sets the send pointer to the
   oldest entry after this cycle's ack has been applied, never to the
   registered oldest pointer.
5. When an ack passes the send pointer (after a time-out rewind whose
   flits had already arrived), the send pointer moves up to the ack.
6. A rewind overrides the advance of the send pointer in its cycle. A flit
   sent in the rewind cycle, from the buffer or in its arrival cycle, is
   sent again after the rewind.
7. The replay timer counts cycles in which sent flits are unacknowledged and
   no ack frees an entry. It restarts on every freeing ack and every rewind,
   and an ack that frees an entry cancels a time-out of the same cycle.
   This rule was chosen and no copy without it was run. The time-out must be
   at least the ack round trip to avoid needless replays, which cost time
   only.
8. The receiver toggles nak once per gap and keeps it until the expected flit
   arrives. A replayed flit that is lost again leaves the receiver in the
   same gap, and only the replay time-out recovers it.
9. Credits cross as running counts per VC, modulo 16, and neither the
   transmitter's count nor the receiver's last seen count is ever reset,
   across training included. The receiver passes the difference to its node
   one credit per cycle.
10. A transmitter rewinds to its oldest entry when it leaves training. This
    was taken for speed. The copy without it (``hbl_link.no_resume_rewind``,
    run by ``make -C dv/murphi hbl-variants``) passes within the same bound,
    because the first empty frame after training names a later flit and
    starts a nak.
11. Every management message carries an attempt number. A half ignores
    messages of an older attempt, and joins a newer attempt at its pattern
    step. A failed step (time-out or unrepairable map) starts the next
    attempt until TRAIN_RETRIES is used up. An active half resets its retry
    count only when it takes its first good frame, and never merely on
    becoming active, because a peer that is still in its ready step can yet
    time out and start an attempt that the active half joins (section
    13.8). A good frame shows that the peer is active. An active half that
    takes no good frame within the step time-out fails a step and keeps its
    count, so a pair whose frames never check good goes down.
12. A half that gives up goes down and announces it, and a half that reads
    the announcement goes down too. While down, a half notes every newer
    attempt number that it reads and announces the newest in its DOWN
    message, so a peer still training in that attempt goes down at once.
    A request on a down half starts the attempt after the newest it has
    seen. Every half keeps a rejoin flag, which is set out of reset and by
    every software request that starts a training. It is cleared when the
    half becomes active and when the half gives up (a failed step with its
    retries used up takes it down), and going down on the peer's DOWN
    leaves it as it is. A down half whose flag is set takes a message of a
    newer attempt other than DOWN exactly as a training half does. It
    joins the attempt on the peer's TRAIN, and any other kind fails a step
    in the message's attempt, which starts the attempt after the message's.
    With TRAIN_RETRIES = 0 the half has no retry to count and only notes
    such a message, so a half that is down never gives up again. A training half whose
    flag is set and that takes a DOWN of a newer attempt starts the
    attempt after that one instead of going down, with no failed step and
    no retry counted, and a DOWN of its own attempt takes it down. A join
    or a failed step from down starts from the retry count that entering
    down cleared. This cannot hand out fresh counts without a request,
    because a half with the flag goes down only on a DOWN of its own
    attempt, sent by a peer that is down itself. That peer sends a newer
    message again only after its own request, since the half, being down,
    sends it nothing newer to take. With these rules requests
    on the two down halves bring the link up in either order and at any
    distance, also when one management message is lost while a retry
    remains for it, and a half that gave up, or whose activation ended
    without a good frame, stays down until its own request. Section 13.8
    gives the runs that fixed
    each part. A half counts errors toward a retrain only from the first
    good frame of its activation, so a retrain trigger needs a peer that
    was active in the same attempt. The announcement was needed for progress before rule 16,
    and is now taken for speed. The copy without it
    (``hbl_training.silent_down``, in ``hbl-variants``) passes, because
    the peer then goes down on its own retries or on its time-out without a
    good frame.
13. A half loads its transmit map from the peer's message of the current
    attempt, is ready when it has both maps, and becomes active when it is
    ready and reads the peer's ready or active message of the same attempt.
    The map travels with the map, ready and active messages, which was taken
    for speed. The copy in which only the map message carries it
    (``hbl_training.map_only``, in ``hbl-variants``) passes, since a half
    that misses the map times out and retries.
14. A management message is taken only from a copy whose CRC-16 checks good.
15. Attempt numbers of the two halves drift more than three apart with
    error triggers, and any distance through requests on one down half
    whose peer cannot hear it. The comparison of section 8.3 makes both
    halves agree on the newer attempt at every distance, the tie at 8
    included, and the training model checks this with numbers modulo 16 at
    TRAIN_RETRIES = 1 and 2 from every pair of numbers. The copy
    ``hbl_training.no_half_tie``, in which neither of two numbers 8 apart
    is newer, fails.
16. Errors count toward the window and the run only from the cycle after
    the first good frame of an activation, and the sideband copies are
    taken only from then on. Without this gate, a half that becomes active
    before its peer sees no frames, retrains after 32 bad checks and
    abandons the peer's active message, and the two halves retrain in turn
    for ever without a failed step. The copy ``hbl_training.ungated_trigger``
    fails on the bound of two triggers between good frames.

13.5 Runs
---------

The runs are listed below with their state counts and the verifier's time
in one run of ``make -C dv/murphi hbl`` with two verifier threads, which
also runs the copies of section 13.6. ``make model`` runs the same models
and copies together with those of the node and the AXI5 network interface,
and was not run for the table. Every run passes and reaches every cover
point of its model. The machine was shared with other jobs, and the times
depend on its load. The target ran at a load average of 2 to 3 on eight
cores and took 494 s in all, compilation and copies included. Each
run is limited to five minutes, and a run that reaches the limit fails.

.. table:: Model runs

   =====================  ======================================  =========  ======
   Run                    Size                                    States     Time
   =====================  ======================================  =========  ======
   hbl_link.base          3 credits and entries, numbers mod 8,     375,168  14 s
                          counts mod 4, time-out 4
   hbl_pipeline.base      3 slots, numbers mod 8, time-out 4        203,808  6 s
   hbl_training.base      2 maps, TRAIN_RETRIES = 1, error        1,506,854  95 s
                          triggers without limit, one request
                          per half, attempts mod 16
   hbl_training.retries2  2 maps, TRAIN_RETRIES = 2, no error       998,977  63 s
                          triggers, one request per half on
                          both down halves in one cycle,
                          attempts mod 16
   hbl_training.lossless  2 maps, TRAIN_RETRIES = 1, no lost        117,540  8 s
                          message, no error triggers, two
                          requests per half, attempts mod 16
   hbl_training.one_loss  2 maps, TRAIN_RETRIES = 2, one lost       484,026  31 s
                          message, no error triggers, two
                          requests per half, attempts mod 16
   hbl_training.          2 maps, TRAIN_RETRIES = 1, one lost       154,972  11 s
   one_loss_same          message, no error triggers, two
                          requests per half, down start states
                          in one attempt with flags clear
   =====================  ======================================  =========  ======

The three copies that leave out a rule taken for speed, and the variant
``hbl_training.old_copy`` of section 13.3, are run by
``make -C dv/murphi hbl-variants``, which is not part of ``make model``.
The three copies pass, and ``hbl_training.old_copy`` fails with the rejoin
of rule 12 (section 13.8). The training variants run at TRAIN_RETRIES = 1.
In ``hbl_training.silent_down`` no half is ever down with its rejoin flag
set, since only the peer's DOWN takes a half down without giving up, so
its covers of a join and of a failed step from down are left out. No TRAIN
is lost in ``hbl_training.lossless``, so it cannot reach a failed step from
down and leaves that cover out. Only the two runs with one lost message
have the cover of a lost message. The table gives the runs of that target at a load
average of 2 to 3. The count of ``hbl_training.old_copy`` is the number of
states explored up to its first error, which varies with thread timing.

.. table:: Variant runs

   ==========================  =========  ======  ==========================
   Run                         States     Time    Result
   ==========================  =========  ======  ==========================
   hbl_link.no_resume_rewind     445,952  15 s    Pass
   hbl_training.map_only       1,405,970  89 s    Pass
   hbl_training.silent_down    1,384,972  93 s    Pass
   hbl_training.old_copy         322,252  9 s     Fails the bound of
                                                  2(TRAIN_RETRIES + 1)
                                                  failed steps
   ==========================  =========  ======  ==========================

13.6 Copies that must fail
--------------------------

Each copy below changes one rule or bound and must fail with the message
given, which ``make model`` checks. The first three show that the progress
bounds are exact. The others are deliberate faults in copies of the models,
never in the product. The copies run with one verifier thread, so that the
first error found does not depend on thread timing. The training copies run
at TRAIN_RETRIES = 1, except ``no_fail_from_down``, which runs at 2 as
``hbl_training.one_loss`` does. Since the training model counts attempts modulo 16,
the copy ``bad_copy`` meets the join check first, where it met the bound on
the attempt distance, which the model no longer has. The copy ``any_attempt``
meets the bound of failed steps first, because a half that goes down on
the peer's DOWN of an older attempt has its retry count cleared and then
fails steps from down afresh. The copy ``no_half_tie`` fails in the start
state with both halves down 8 apart. The copies ``no_rejoin`` and
``down_on_newer`` change ``hbl_training.lossless``, and ``no_rejoin``
starts both halves down in one attempt, as after an active pair went down.
Its deadlock is the fault that the rejoin mends (section 13.8). The copy
``no_fail_from_down`` changes ``hbl_training.one_loss``, and its deadlock
is the fault that the failed step from down mends (section 13.8).

.. table:: Copies that must fail

   ====================================  ===================================  ===================================
   Run                                   Change                               Failure
   ====================================  ===================================  ===================================
   hbl_link.short_flit_bound             Flit bound of 7 cycles               A waiting flit was not delivered in
                                                                              time
   hbl_link.short_credit_bound           Credit bound of 2 cycles             An owed credit did not reach node A
                                                                              in time
   hbl_pipeline.short_bound              Flit bound of 7 cycles               A waiting flit was not delivered in
                                                                              time
   hbl_link.credit_delta                 Frames carry the credits returned    Credits of a good frame differ from
                                         since the last frame                 the credits returned
   hbl_link.no_replay_timer              No replay time-out                   A waiting flit was not delivered in
                                                                              time
   hbl_link.training_resets_counts       A retrain restarts both running      Credits of a good frame differ from
                                         credit counts at zero                the credits returned
   hbl_pipeline.slot_from_seq            Slot taken as the sequence number    Invariant "every held entry holds
                                         modulo the slot count                the flit of its number"
   hbl_pipeline.rewind_before_ack        Rewind to the registered oldest      Invariant "send pointer between the
                                         pointer                              oldest and the write pointer"
   hbl_pipeline.send_behind_ack          Send pointer left behind an ack      Invariant "send pointer between the
                                         that passed it                       oldest and the write pointer"
   hbl_pipeline.send_after_rewind        A flit sent in its arrival cycle     A waiting flit was not delivered in
                                         advances the rewound pointer         time
   hbl_training.bad_copy                 A message is taken from a copy       Peer active in an attempt never
                                         whose CRC-16 failed                  joined
   hbl_training.any_attempt              Messages of older attempts are       Invariant "at most FAIL_BOUND
                                         taken                                failed steps between retrain
                                                                              requests or good frames"
   hbl_training.reset_on_active          An active half resets its retry      Invariant "at most FAIL_BOUND
                                         count on becoming active             failed steps between retrain
                                                                              requests or good frames"
   hbl_training.ungated_trigger          An active half starts a retrain on   Invariant "at most TRIGGER_BOUND
                                         errors before its first good frame   error triggers between good
                                                                              frames"
   hbl_training.no_half_tie              Of two attempt numbers exactly 8     Invariant "halves in different
                                         apart neither is newer               attempts agree which one is
                                                                              newer"
   hbl_training.no_rejoin                No rejoin flag, so a down half       Deadlock
                                         only notes newer attempts
   hbl_training.always_rejoin            A down half joins a newer TRAIN      Invariant "at most FAIL_BOUND
                                         without its rejoin flag              failed steps between retrain
                                                                              requests or good frames"
   hbl_training.rejoin_after_give_up     A half that gives up keeps its       Invariant "at most FAIL_BOUND
                                         rejoin flag                          failed steps between retrain
                                                                              requests or good frames"
   hbl_training.down_on_newer            A half with its rejoin flag goes     Deadlock
                                         down on a DOWN of a newer attempt
   hbl_training.down_on_newer_retries    The same change in the base run      Invariant "at most FAIL_BOUND
                                                                              failed steps between retrain
                                                                              requests or good frames"
   hbl_training.no_fail_from_down        A down half with its rejoin flag     Deadlock
                                         only notes a newer message other
                                         than TRAIN
   ====================================  ===================================  ===================================

13.7 Counterexamples as tests
-----------------------------

Each counterexample below is a case that the pair testbench must run, with
the bond model dropping the named frames.

* Slots indexed by the sequence number (review finding H4). Flits stream
  with acks delayed, so that flits 60 to 63 are unacknowledged when flit 64
  (number 0) is written. Indexed by number, flit 64 lands in flit 60's slot.
  The test then drops flit 60 and checks the replayed data, and repeats the
  case across several wraps of the numbers.
* Ack and nak in one frame. Flit 0 arrives, flit 1 is lost, and the frames
  toward A that carry ack 1 are lost until B has toggled nak. The first good
  frame at A then carries ack 1 and the nak change together, and the replay
  must start at flit 1.
* Ack passing the send pointer. Flits 0 and 1 arrive, every frame toward A is
  lost until the time-out rewinds to flit 0, and ack 2 arrives in the cycle
  after the rewind. The send pointer must move to flit 2 and no freed entry
  may be sent.
* A flit arriving during a rewind. Flit 0 is sent in its arrival cycle and
  lost. B sees the next empty frame and toggles nak, and node A sends flit 1
  in exactly the cycle in which half A takes the nak, with nothing waiting.
  Flit 0 must be sent next, then flit 1, within the bound and with no
  time-out. The test sweeps the arrival of flit 1 over the cycles around the
  nak.
* A replay lost again. Flit 0 is lost, the nak rewinds half A, and the
  replayed flit 0 is lost as well, with no further flit from node A. B stays
  in the same gap and sends no second toggle, and flit 0 must arrive after
  the replay time-out.
* A lost credit frame. Node B returns a credit and the next frame toward A
  is lost. Node A must get the credit from the following frame.
* A credit returned in the cycle a retrain starts. Node B returns a credit
  in the cycle in which training begins. Node A must get the credit after
  training, and its credit count must be full when the link is idle.
* A corrupted management message. A copy that fails its CRC-16 claims that
  the peer is active in a later attempt or names another map. The half must
  ignore it. The test corrupts single management lanes in every training
  step.
* Lost ready messages. One half becomes active, and the management lanes
  toward the other are bad from then on, so the other times out in its
  ready step. The active half takes no frame meanwhile, counts no error,
  and joins every attempt that follows, since the peer's ready step began
  before its own activation and times out first. The link must come up or
  both halves must go down, after at most TRAIN_RETRIES + 1 failed steps
  of each half.
* Frames that never check good. Both halves become active, but the frames
  toward one half always fail. That half fails a step STEP_TIMEOUT cycles
  after it became active, and the other half, which sees no frames from
  then on, starts a retrain on its run of 32. With no retries left the
  first half goes down, notes the other's new attempt and announces it, and
  the other goes down on that DOWN without a failed step of its own.
* A stale map. A half times out in its ready step just as the peer becomes
  active, and its next pattern step gives another map. The peer's active
  message of the previous attempt is still on the lanes. The half must not
  take its map or its ready from that message. It must wait for the peer to
  join the new attempt, and the maps must match once both are active.
* Down on one side. One half uses up its retries while the peer is still
  training (an active peer that sees no frames starts its own training
  within 35 cycles). The peer must go down too, on the DOWN that announces
  its own attempt, and both must raise the interrupt.
* One-sided retrain. A request reaches one half only. The peer starts its
  own training on its run trigger, both halves become active once, and no
  further retrain follows while frames flow.
* Requests on two down halves far apart in time. Both halves are active in
  one attempt and go down (half B sends DOWN, half A goes down on it, and
  half A's DOWN takes half B down). Requests then reach half A and half B
  100 and 1,000 cycles apart, in both orders. Half A goes down on half B's
  DOWN of its attempt and must join half B's attempt on its TRAIN, and both
  halves must become active.
* Requests on two down halves in one cycle with numbers far apart. Both
  halves are down 8 attempts apart (the management lanes toward one half
  are lost while it is requested, then restored), and both halves are
  requested within a few cycles, before either has taken the other's DOWN.
  Each half takes the other's DOWN of a newer attempt and must restart
  after it instead of going down, and both halves must become active.
* A lost TRAIN toward a flagged down half. Both halves are active in one
  attempt and go down, as in the case of requests far apart. A request
  reaches half A, which goes down again on half B's DOWN of its attempt
  with its rejoin flag set. A request reaches half B 340 and 2,360 cycles
  after the first, and half B's single TRAIN copy is lost toward half A,
  with no lane and no voted copy checking good. Half A must fail a step on
  half B's first PATTERN copy and start the attempt after it, half B must
  join that attempt on half A's TRAIN, and both halves must become active
  with matching maps. The test runs both orders. The training model found
  the case with requests in one cycle (copy
  ``hbl_training.no_fail_from_down``).
* A half that gave up. One half uses up its retries while the other is
  still training in a newer attempt. The half that gave up must stay down
  when the other's next TRAIN arrives, and come up only on its own
  request.

13.8 Limits of the models
-------------------------

The models have one VC, so the round robin of returned credits over VCs is
not checked. Flits flow from A to B only, and B's frames carry no flits.
The other direction is the same protocol and shares only the frames, whose
loss the model already chooses freely. The message model holds the replay
buffer as a queue, and the pipeline model has no credits beyond node A's
ghost count, no training and no delivery register. Sizes are 3 entries and
numbers modulo 8 rather than 20 and 64, and the time-out is 4 cycles, so the
bounds of section 13.1 are in the model's cycles. No model has lanes, the
pattern itself, the sideband link or CRC escapes (a corrupted frame that
checks good). A copy is either taken or lost as a whole, so the training
model cannot show a fault that corrupts every lane's copy of a long message
while each bit stays right on three lanes. The pair test of a management
lane corrupted at random found that case, and the voted stream of section
8.1 covers it. The message model shows a map switch only as lost frames,
because no frame flows while a half trains, and the training model checks
the maps. In the training model a lost management message is one that the
next message overtakes, the pattern step ends with any map, and time-outs
fire at any moment.

The training model has no cycle counts. Besides the ordering rules of
section 13.3, two timing facts of the RTL are built in. A half that has left
active while its peer is still active waits, for every step that does not
depend on a message, until the peer has left active too, because a peer
that counts errors triggers within 35 cycles and one that does not yet
count them times out before the half's own later pattern step can. And a
half puts each new message on its lanes before its next step ends, so its
lane never holds a message older than its last step, which the peer can
still miss. Only the single TRAIN copy is cut in the model. A copy of
another kind stays on the lanes after its sender has moved on, also where
the RTL cut it before its end, so the model allows more takes than the RTL
there. Requests on one down half whose messages are lost are not
modelled one by one. Their outcome, both halves down with any two attempt
numbers, is a start state. Each half takes one request in
``hbl_training.base``, while active or while down, and the run at
TRAIN_RETRIES = 2 has only requests on both down halves in one cycle. Only
``hbl_training.lossless`` and ``hbl_training.one_loss`` give a half a
request while active and another while down. These runs have no
unrepairable map and no error trigger, and at most one lost message, in
``hbl_training.one_loss`` at TRAIN_RETRIES = 2. They show that requests on
two down halves bring the link up without a loss and with one lost message,
and not that they do so while more messages are lost, where the other runs
allow both halves to end down. They do not start from an active pair that
goes down, since nothing takes a pair down without a loss, and their down
start states stand for that case. In ``make model`` no step on a timer or a request falls in the
three cycles after the peer's message changed. The variant
``hbl_training.old_copy`` allows it at TRAIN_RETRIES = 1 and fails, as
given below, and no run allows it at 2. The run at TRAIN_RETRIES = 2 has no error triggers. No
run has TRAIN_RETRIES above 2, or values of TRAIN_RETRIES, STEP_TIMEOUT or
TRAIN_LEN that differ between the halves. A race of the run trigger against
the peer's TRAIN is shown only by the testbench.

In its first form rule 11 reset a half's retry count when the half became
active, and the training model found a loop that the retry limit did not
end. When one half becomes active and the other times out in its ready step
before it reads the peer's ready, the next attempt starts and the active
half joins it with its retry count already reset. Under repeated losses of
the ready message this repeats without the link going down. The rule was
changed so that an active half resets its count only on the peer's active
message of the same attempt, and later, with the error gate of rule 16, only
on its first good frame. A peer whose frame checks good is active itself and
can no longer time out, so every failed step between two requests is
counted by one half or the other. The copy ``hbl_training.reset_on_active`` keeps the
first form and fails on the bound of section 13.3 after five failed steps,
one more than the bound of four at TRAIN_RETRIES = 1. The training
testbench loses the ready messages toward each half in turn and checks that
both halves go down within the bound.

When the training model moved to numbers modulo 16, its first form let a
step on a timer fall at any moment after the peer's message changed, and it
found a run in which a half came back to an attempt that it had left while
the peer kept that attempt's map. Two halves down at 0 and 8 are retrained
in one cycle into attempts 1 and 9. Half A joins 9 on B's TRAIN. B times out
into 10 and joins attempt 1 on A's TRAIN, which is still on the lanes
because A has not yet sent its own TRAIN of 9, and 1 is 7 ahead of 10. B
joins 9 again on A's next TRAIN and takes A's map of attempt 9. A then times
out into 10, joins 1 on B's old TRAIN and 9 on B's next one, and its pattern
step gives the other map. Both halves become active in attempt 9, and B
transmits with A's first map. The run needs a time-out within a few cycles
of the peer's join on the half's own TRAIN, which goes out in the first 40
cycles of an attempt, while no step of an attempt can time out before 500
cycles (section 8.3). The ordering rules of section 13.3 exclude it, and
the datasheet was not changed.

Before the rejoin flag, a down half stopped every training that its peer
started, and the run without losses deadlocks without it (copy
``hbl_training.no_rejoin``). From both halves down in attempt n, a request
on half A starts n + 1, half B notes it and announces it in its DOWN, and
half A goes down. A request on half B then starts n + 2 and half A does the
same to it. Only requests close enough together for each half to take the
other's TRAIN brought the link up.

The rejoin was first checked with the flag alone, cleared only on becoming
active. The base run then failed the bound of four failed steps with five. Out of reset, half A
misses half B's TRAIN of attempt 0 and fails on its PATTERN into attempt 1,
and half B misses A's TRAIN of 1 and fails into 2. Half A times out in 1
with its retry used and goes down with its flag set, joins 2 on B's TRAIN
with a fresh count, and fails again, and half B then fails its last step.
Two halves with the flag could hand each other fresh counts in this way, so
a larger bound was not sought. Clearing the flag on giving up, without the
restart on a newer DOWN, fails the same bound (copy
``hbl_training.down_on_newer_retries``). From both halves down in
attempts 0 and 8 and requests in one cycle, each half takes the other's
DOWN of a newer attempt, goes down with its count cleared and takes the
other's next attempt from down afresh. The restart without the clearing
fails it too (copy ``hbl_training.rejoin_after_give_up``), because a half
that gave up takes the peer's next attempt again and fails once more.
Without the flag (copy ``hbl_training.always_rejoin``) a half that gave up
takes the peer's next attempt from down and fails again in the same way.
This is the loop of a half whose
frames never check good in the form in which the peer's next attempt
follows a failed step. In the form in which it follows the peer's run
trigger, every good frame of the peer clears the ghost counts, so neither
bound of section 13.3 sees that loop. A bound on the time-outs of one half
without a good frame would, but it nearly doubled the state count of the base run
and was left out.

The run without losses then found both halves down after requests in one
cycle. From both halves down in attempts 0 and 8, the requests start
attempts 1 and 9. Half A takes B's DOWN of 8 and half B takes A's DOWN of 0,
each newer than the taker's attempt, both go down, and both requests are
spent. Requests in one cycle therefore start one attempt only on halves
that have taken each other's DOWN, with or without the flag. The restart on
a newer DOWN of rule 12 mends it, and the copy without it
(``hbl_training.down_on_newer``) deadlocks in the run without losses.

With the rejoin, the variant ``hbl_training.old_copy`` fails the bound of
four failed steps with five, and it was not run past that first error.
From both halves down in attempts 0 and 2 and requests in one cycle, half
A's pattern step of attempt 1 times out into attempt 2 while half B's DOWN
of 2 can still be taken. Half A takes it as a DOWN of its own attempt,
goes down with its flag set and its count cleared, and takes B's attempt 3
from down with a fresh count. In the first error found, with one verifier
thread as with two, B's TRAIN of 3 is lost, half A fails a step from down
on B's PATTERN into attempt 4, and half B and then half A use up their
retries. With requests in one cycle this cannot happen, because
A's step began in the cycle of the request and times out no earlier than
500 cycles later. With requests apart it needs half A to lose every DOWN
copy of half B for a whole step and to time out within three cycles of B's
request. A trial copy that keeps the retry count on entering down fails
first on matching maps instead, in a run in which a half restarts on an
old DOWN copy, and that run was not analysed further. A timer step or a
request within three cycles of the peer's message change is therefore not
checked with the rejoin, and the pair tests must cover it.

The rejoin on a TRAIN alone left two down halves down after one lost
message, which the copy ``hbl_training.no_fail_from_down`` shows. From
both halves down in attempts 0 and 1, requests in one cycle start attempts
1 and 2. Half A goes down on B's DOWN of 1, its own attempt, with its flag
set. B's TRAIN of 2 is lost, and half A notes 2 from B's PATTERN and
announces it, so half B goes down on a DOWN of its own attempt with its
retries unused, and both requests are spent. With the failed step from
down, half A starts attempt 3 on B's PATTERN instead, and half B joins it
on A's TRAIN. The pair-test case of section 13.7 runs the fault with the
requests apart.

The run with one lost message runs at TRAIN_RETRIES = 2, because at 1 the
requests themselves can use a half's retry, and the lost message then
costs the step that takes the half down. From both halves down in attempts 7 and 15, a request
on half A starts attempt 8, and a later request on half B starts attempt 0.
Half B takes A's PATTERN of 8, which is newer than 0 at the distance of 8,
and fails its step into attempt 9 with no message lost. Half A restarts
after B's DOWN of 15 into attempt 0, A's TRAIN of 0 is lost, and half B
fails on A's PATTERN of 0 with its retry used and gives up, as rule 11
requires. Both halves end down. At TRAIN_RETRIES = 2 the run passes, so
no case that it reaches ends down. Start states with both halves down in
one attempt, as after an active pair went down, leave the retry unused
until the loss, and from them the run at TRAIN_RETRIES = 1 passes
(``hbl_training.one_loss_same``, added after the table's run of ``make -C
dv/murphi hbl`` and timed alone).

Before the model cut a TRAIN copy whose sender moved on (section 13.3),
the run with one lost message failed its liveness check on a loop of
joins. From both halves down in attempts 3 and 11 and requests in one
cycle, the halves restart after each other's DOWN into attempts 12 and 4,
half B's TRAIN of 12 is lost, and half A fails its step into 13. The
halves then join 4, 12 and 13 in turn without end, each newer than the one
before modulo 16, and every join is taken on a TRAIN whose sender had left
that attempt before the copy could have ended. The RTL abandons such a
copy, so it cannot run this loop.

14 Limits and known issues
==========================

The training model's variant in which a step or a request falls within
three cycles of the peer's message change fails its bound of failed steps
between requests by one, which section 8.3 states (section 13.8). No other
known issue of the link controller is open. The framing argument of
section 8.1 covers the streams that a transmitter sends, without bit errors.
In a stream with bit errors a window that does not start a whole copy can
still pass every check. One such case is a copy cut one bit before its
final zero, whose final zero comes from an error in the first bit of the
next message, and the message taken is then the one that was sent. Against
other such windows the CRC-16 is the only protection, and no bound is given
for them.
