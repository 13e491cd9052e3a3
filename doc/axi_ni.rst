=====================================
Sternway-NoC AXI5 network interface
=====================================

1 Design
========

The AXI5 network interface (``sw_axi_ni``) carries memory-mapped reads and
writes between tiles over the Sternway-NoC fabric. One instance sits in every
tile, between the tile and the local AXI4-Stream port of its node. The tile's
AXI5 manager issues reads and writes at the subordinate port. Each AXI
transaction is cut into fabric transactions, and each fabric transaction is
exactly one request packet (class 0) and one response packet (class 1). At the
destination tile the interface issues the request to the tile's own memory
through its AXI5 manager port and returns the response.

The fabric delivers packets of one pair of nodes in any order. The interface
restores the ordering that AXI requires with per-ID order chains over
transaction records, holds back same-ID transactions that could overtake each
other at a device or at one address, and remaps IDs on both sides: fabric
transactions carry a tag of the requester, and the manager port carries the
index of a completer tracker entry.

.. code-block:: text

       tile AXI5 manager                               tile memory (AXI5 subordinate)
          |  AW W B AR R                                      ^  AW W B AR R
   +------v---------------------------------------------------+------------+
   |  read requester   write requester          completer                  |
   |  (records, tags,  (records, tags,          (tracker, request staging, |
   |   order chain)     staging, order chain)    R and B capture)          |
   |  read return      write return                                        |
   |  (read data       (B in order)                                        |
   |   buffer, R)                                                          |
   |             injection and ejection                 register block ----+--> APB, irq_o
   +----------------------|------------^-------------------------------------+
                    node ingress   node egress
                    (class space)  (class ready)

Every interface runs on the node's clock ``clk_i`` and in the fabric's reset
domain.

2 Parameters
============

The parameters of ``sw_axi_ni`` are listed below. Pool sizes must be powers
of two within the given range.

.. table:: Parameters

   ============  ========  ==========  ===============================================
   Parameter     Default   Range       Meaning
   ============  ========  ==========  ===============================================
   MX, MY, MZ    8, 8, 4   1 to 8,     Mesh size, used for the destination check
                           8, 4
   NODE_LSB      40        12 to 40    Lowest address bit of the node field
   RD_RECORDS    16        2 to 16     Read transaction records
   WR_RECORDS    16        2 to 16     Write transaction records
   RD_TAGS       32        2 to 32     Read tags (fabric read transactions)
   WR_TAGS       32        2 to 32     Write tags (fabric write transactions)
   CPL_ENTRIES   16        4 to 16     Completer tracker entries
   ============  ========  ==========  ===============================================

Data width is 256 bits, address width 48 bits and the ID width of the
subordinate port 8 bits. The ID width of the manager port is 4 bits.

3 Ports
=======

3.1 Clock, reset and interrupt
------------------------------

.. table:: Clock, reset and interrupt

   ===========  =========  =====  ==================================================
   Signal       Direction  Width  Description
   ===========  =========  =====  ==================================================
   clk_i        in         1      Node clock
   rst_ni       in         1      Active-low reset of the fabric domain, asynchronous
                                  assertion, synchronous deassertion
   irq_o        out        1      Interrupt, level, from the register block
   ===========  =========  =====  ==================================================

3.2 AXI5 subordinate port
-------------------------

The tile's manager issues transactions here. Every signal is prefixed
``s_axi_`` and suffixed ``_i`` or ``_o`` by direction.

.. table:: Subordinate port

   =======  =================================================================
   Channel  Signals (width)
   =======  =================================================================
   AW       awvalid, awready, awid (8), awaddr (48), awlen (8), awsize (3),
            awburst (2), awlock, awcache (4), awprot (3), awqos (4),
            awregion (4), awtrace, awidunq, awakeup
   W        wvalid, wready, wdata (256), wstrb (32), wlast, wtrace
   B        bvalid, bready, bid (8), bresp (2), btrace, bidunq
   AR       arvalid, arready, arid (8), araddr (48), arlen (8), arsize (3),
            arburst (2), arlock, arcache (4), arprot (3), arqos (4),
            arregion (4), artrace, aridunq
   R        rvalid, rready, rid (8), rdata (256), rresp (2), rlast, rtrace,
            ridunq
   =======  =================================================================

3.3 AXI5 manager port
---------------------

The interface reaches the tile's memory here. Every signal is prefixed
``m_axi_``, and the channels carry the same signals as in section 3.2 with the
directions reversed, an ID width of 4, and ``awakeup`` as an output.

3.4 Node ports
--------------

The node ingress is an AXI4-Stream master into the node's ``s_axis`` port, and
the node egress an AXI4-Stream slave of the node's ``m_axis`` port. The space
input connects to the node's ``s_axis_space_o`` (class c in bits 4c+3:4c) and
the class ready output to its ``m_axis_class_ready_i``.

.. table:: Node ports

   =====================  =========  =====  ==============================================
   Signal                 Direction  Width  Description
   =====================  =========  =====  ==============================================
   node_tx_tvalid_o       out        1      Ingress beat valid
   node_tx_tready_i       in         1      Ingress beat accepted
   node_tx_tdata_o        out        256    Packet beat
   node_tx_tlast_o        out        1      Last beat of the packet
   node_tx_tdest_o        out        8      Destination node, coordinate layout of the node
   node_tx_tuser_o        out        1      Message class (0 request, 1 response)
   node_tx_space_i        in         2 × 4  Node ingress space per class, in beats
   node_rx_tvalid_i       in         1      Egress beat valid
   node_rx_tready_o       out        1      Egress beat accepted
   node_rx_tdata_i        in         256    Packet beat
   node_rx_tlast_i        in         1      Last beat of the packet
   node_rx_tid_i          in         8      Source node
   node_rx_tuser_i        in         1      Message class
   node_rx_class_ready_o  out        2      Egress class ready per class
   =====================  =========  =====  ==============================================

3.5 APB
-------

The APB port has the node's signal set: psel_i, penable_i, pwrite_i,
paddr_i (12), pwdata_i (32), pstrb_i (4), pprot_i (3), prdata_o (32),
pready_o and pslverr_o. Section 9 gives the registers.

4 AXI5 properties
=================

The interface declares the AXI5 properties below. Properties not listed are
False or take their AXI4 meaning.

.. table:: AXI5 properties

   ==========================  =======  ==========================================
   Property                    Value    Notes
   ==========================  =======  ==========================================
   Wakeup_Signals              True     AWAKEUP on both ports
   Unique_ID_Support           True     xIDUNQ on both ports
   Trace_Signals               True     Trace bits carried end to end
   Atomic_Transactions         False    No AWATOP
   Exclusive_Accesses          False    AxLOCK completes as a normal access
   Poison                      False
   Loopback_Signals            False
   Read_Interleaving_Disabled  True     Read data is never interleaved
   Max_Transaction_Bytes       4096
   ==========================  =======  ==========================================

Exclusive accesses complete as normal accesses, and the response is the one the
memory gives (OKAY in a normal memory), which tells the manager that the
exclusive access failed. The subordinate port ignores ``awakeup`` and accepts
transactions whenever its ready is high. On the manager port ``awakeup`` is
high while any tracker entry is in use, from the cycle after the head beat of
a request packet is taken at the node egress, so it rises at least one cycle
before AWVALID or ARVALID.

The returned ``ridunq`` and ``bidunq`` equal the ``aridunq`` and ``awidunq``
of the transaction. The manager port drives ``aridunq`` and ``awidunq`` high,
since every tracker entry is a distinct ID with one transaction outstanding.

5 Fabric transactions and packets
=================================

5.1 Cutting
-----------

An AXI transaction of N = AxLEN + 1 beats is carried as one or more fabric
transactions (parts) of up to P beats, where P is 7 for reads and 5 for writes.
A transaction of at most P beats is one part with the original address,
length, size and burst type. A longer transaction is cut as follows.

* A non-modifiable transaction (AxCACHE[1] = 0) is not cut. It is answered
  locally with SLVERR (section 6.4).
* INCR: parts of P beats in address order, the last one shorter. Part k
  starts at beat kP. Its address is the original address for k = 0 and the
  size-aligned address of its first beat otherwise, and its burst type is
  INCR.
* WRAP: the beats are taken in the WRAP order of the transaction, and a part
  ends after P beats or at the upper wrap boundary, whichever comes first. Every
  part is sent as INCR with the address of its first beat.
* FIXED: parts of P beats, every one with the original address and burst type
  FIXED. A later part of a FIXED write leaves only after the response of the
  previous part has arrived.

Every part keeps AxSIZE, AxCACHE, AxPROT, AxQOS, AxREGION and AxTRACE of its
transaction. A transaction never crosses a 4 KB boundary, so every part goes
to the same node. The largest transaction (256 beats) is 37 read parts or 52
write parts.

5.2 Packets
-----------

Every packet starts with a header beat. Packets have at least two beats, so a
packet without data carries one zero beat after its header.

.. table:: Packets

   ===============  =====  ==================================  ============
   Packet           Class  Beats                               Length
   ===============  =====  ==================================  ============
   Read request     0      header, one zero beat               2
   Write request    0      header, the part's W data beats     2 to 6
   Read response    1      header, the part's read data beats  2 to 8
   Write response   1      header, one zero beat               2
   ===============  =====  ==================================  ============

The node's TDEST carries the destination node and TUSER the class. The
source node arrives in TID at the destination, so no header holds it.

5.3 Request header
------------------

The request header is laid out as follows (``sw_axi_req_hdr_t``). Reserved
bits are sent as zero and ignored.

.. table:: Request header

   =========  ==========  =============================================================
   Bits       Field       Meaning
   =========  ==========  =============================================================
   1:0        kind        0 read request, 1 write request
   6:2        tag         Requester tag (remapped ID on the fabric)
   54:7       addr        Address of the part's first beat
   57:55      len         Beats of the part less one
   60:58      size        AxSIZE
   62:61      burst       AxBURST of the part
   66:63      cache       AxCACHE
   69:67      prot        AxPROT
   73:70      qos         AxQOS
   77:74      region      AxREGION
   78         trace       AxTRACE
   83:79      wtrace      WTRACE of data beats 0 to 4 (writes)
   243:84     strb        WSTRB of data beats 0 to 4, 32 bits each from bit 84 (writes)
   255:244    reserved
   =========  ==========  =============================================================

5.4 Response header
-------------------

The response header is laid out as follows (``sw_axi_rsp_hdr_t``).

.. table:: Response header

   =========  ==========  =============================================================
   Bits       Field       Meaning
   =========  ==========  =============================================================
   1:0        kind        2 read response, 3 write response
   6:2        tag         Tag of the request
   9:7        len         Read: data beats less one. Write: zero
   23:10      resp        Response of data beats 0 to 6, 2 bits each (BRESP in beat 0)
   30:24      trace       RTRACE of data beats 0 to 6 (BTRACE in bit 24)
   255:31     reserved
   =========  ==========  =============================================================

6 Requester
===========

6.1 Records and tags
--------------------

An accepted transaction takes its record, from a pool per direction, when it
leaves the address buffer (one AR, two AWs), and every part that goes on the
fabric takes a tag from a pool per direction. A read tag owns eight beats of
the read data buffer. A write tag is freed when its response packet arrives,
and a read tag when the last beat of its data has left on R, so a burst longer
than the tag pool completes by reusing its early tags. A record is freed when
its response has left (the last R beat or the B handshake). AR or AW is
accepted only while a record is free for it and for those in the buffer, and a
part leaves only while a tag is free. The read path accepts at most one AR
every two cycles, and sends at most one read request packet every two cycles.

Within one direction, tags are taken in the order in which transactions were
accepted: every part of a transaction takes its tag before any part of the
next transaction takes one. Otherwise R can wait on a transaction whose next
part has no tag while every tag holds data of a later transaction (section
13).

6.2 Response order
------------------

Responses of one ID and one direction leave in the order in which their
transactions were accepted. Responses of different IDs, and reads against
writes, are in no fixed order. R streams one AXI transaction at a time,
without interleaving, from its first beat to RLAST. A transaction may start on
R once the header of its first part has arrived and every earlier transaction
of its ID has finished on R, and R pauses whenever its next beat has not yet
arrived. B is given for a write once every part has its response and every
earlier write of its ID has had its B. BRESP is the worst response of its
parts (DECERR over SLVERR over OKAY, with EXOKAY counted as OKAY), and BTRACE
is the OR of the parts' BTRACE.

6.3 Hazards
-----------

A new transaction waits before its first part leaves while an outstanding
transaction of the same ID and direction targets the same node and either of
the two is non-modifiable or both lie in the same 4 KB page. The wait ends
when the last beat of the earlier transaction's last response packet has
arrived, which can be before its R or B. The wait holds the address handshake
of that channel, so later transactions of that channel, of any ID, also wait
behind it. At zero load the held transaction's first request beat is offered
at the node ingress a fixed number of cycles after that last response beat
(section 10). Parts of one INCR or WRAP transaction do not wait on each other.
Section 5.1 gives the FIXED write rule.

6.4 Locally answered transactions
---------------------------------

A transaction whose node field is outside the mesh gets DECERR, and a
non-modifiable transaction longer than P beats gets SLVERR. DECERR is checked
first. Neither is injected. Such a transaction takes a record but no tag, and
keeps its place in the order of its ID like any other. A read gets all N beats
on R with zero data and the error response, and RTRACE equal to ARTRACE. A
write has all its W beats accepted and dropped, and one B with the error and
BTRACE equal to AWTRACE. Each one is counted when its transaction is taken
into a record, before its response is given (section 9).

6.5 Writes
----------

W beats follow AW order: each write takes the AWLEN + 1 W beats that follow
those of the previous write, and WLAST is not checked. A part leaves only when
all its beats are in the staging buffer, which holds three parts, so that W
keeps flowing while a part is injected and the next fills. Two parts were not
enough, because the short last part of a 16-beat write then stalls W.

6.6 Dropped responses
---------------------

A response packet is dropped and counted as UNMATCHED when its tag is not
outstanding in its direction, when its kind does not match the direction, when
a read response's length differs from the length of the tagged part, when a
write response's length is not zero, or when it has no data beat. A dropped
packet frees no tag and changes no record.

A response is matched by its tag alone. A packet dropped here, or a response
from a node other than its request's, comes only from a fault of the fabric or
of a remote tile. The RTL's assertions report an error in simulation on every
dropped packet and on a matched write response from another node. A read
response from another node that matches its tag is taken as the response.

7 Completer
===========

A tracker of CPL_ENTRIES entries holds the fabric transactions taken from the
node egress. The entry index is the AXI ID on the manager port. Request packets
are taken whole before their AR, or AW and W, are issued. The W data of write
requests waits in a staging store of sixteen beats. ARs are issued in the
order of their request packets' arrival, and so are AWs, with W beats in AW
order. W may be presented before its AW, and neither channel waits for the
other. The memory may complete entries in any order and may interleave R beats
of different IDs. A response packet is offered for injection when its entry's
read data or B is complete, and the entry is freed when the last beat of that
packet is taken by injection. The completer returns RRESP, BRESP, RTRACE and
BTRACE as the memory gives them. AWLOCK and ARLOCK are driven low, because the
request header carries no lock field and exclusive accesses complete as normal
accesses.

Class 0 ready is high only while at least two tracker entries and at least ten
staging beats are free, counted after the beats of the previous cycle. The
node egress can deliver at most one more request packet after it samples
class 0 ready low, so two entries leave one spare.

Integration rule: the tile memory must not make its acceptance of requests
depend on the tile's own outgoing transactions, as usual for an AXI
subordinate.

8 Injection and ejection
========================

8.1 Injection
-------------

Three sources inject: the read requester and the write requester (class 0)
and the completer (class 1). In the cycle in which its first beat is offered
to the node, a packet may start only under the rules below, where S0 and S1
are ``node_tx_space_i[0]`` and ``node_tx_space_i[1]`` of that cycle.

* A class 0 packet may start only when S0 is at least its length in beats.
* A class 1 packet may start on any non-zero S1.
* The two class 0 sources take turns. After a read request packet the write
  requester has the turn, after a write request packet the read requester,
  and out of reset the read requester. While both have a packet, only the one
  with the turn may start, even where the other would fit. A requester that
  is alone may start whichever holds the turn. A write request packet that
  waits for room is therefore passed by at most one read request packet.

Each class has one finalist, chosen from registers and the sources' own
outputs only. The class 0 finalist is the requester with the turn while both
requesters have a packet, and otherwise the requester that has one. The class
1 finalist is the completer when it has a packet. A finalist fits in cycle t
when its start rule holds on S0 or S1 of cycle t. In cycle t the interface
offers (TVALID high) the head of the finalist that fits, and when both fit,
the one that comes first in the round-robin order. That order is read
requester, write requester, completer, and the source after the one last
served comes first. When neither finalist fits, nothing is offered.

Because a class 0 source off its turn may not start, the finalists are
exactly the sources that may start in cycle t, and the choice is a
round-robin among them. Outside a packet the interface is never idle while a
finalist fits. A head waits for the packet in progress, for its own space and
for the round-robin order, and a request head also for its turn. A source
that may start is therefore never held back by one that may not, and a
response never waits for class 0 room. A source that stays able to start is
picked within two packets of the others.

The node gives a non-zero space only while its TREADY is high (node interface
specification, section 6.5), so an offered head is accepted in the cycle in
which it is offered. From its first beat to its last the node ingress belongs
to that source, and its beats follow one per cycle without a gap. TDEST and
TUSER carry the destination node and the class on every beat.

The rates of the node interface specification (section 6.5) hold at the
interface. A single stream of class 0 packets of L beats starts one packet
every max(L, 2L - 4) cycles at best, and a class 1 stream moves one beat per
cycle while credits last. A space held at zero by the throttle (node
interface specification, section 9) or lowered by an epoch adoption delays a
head only until the first cycle whose own space admits it, and then by the
round-robin order where the other finalist fits as well. Injection adds no
cycle at zero load (section 10).

The read and write throughput targets (AXI5 network interface verification,
section 5.1) are stated and measured for traffic in one direction, in which
one manager reads 16-beat bursts from one memory tile two hops away, or writes
them to it, and no other traffic uses either tile's node port. With the same
traffic in both directions between two tiles, each node port carries the
requests of its own manager and the responses to the other tile's manager.
Sixteen W beats then take 20 request flits (packets of 6, 6, 6 and 2) and 8
response flits at every port, which caps W at 16/28 (0.571) beats per cycle
whatever the injection rule. Sixteen R beats take 19 response flits (8, 8 and
3) and 6 request flits, a cap of 16/25 (0.64) beats per cycle. Both caps are
below the targets, which therefore hold for one-direction traffic only.

The ingress outputs (TVALID, TDATA, TLAST, TDEST and TUSER) follow the space
of their own cycle through the two start compares, the choice between the
finalists and a 2:1 select of their beats. The tile must therefore time the
path from the node's space through the interface and back into the node's
ingress within one cycle. The node's constraints drive the space by 1,250 ps
and take the ingress beat at 1,650 ps, which leaves the interface 400 ps.
The interface's constraints time this path without an exception, with the
port delays below.

.. table:: Delays of the injection ports

   ==================================  =========  =============  =============
   Ports                               Direction  Maximum delay  Minimum delay
   ==================================  =========  =============  =============
   ``node_tx_space_i``                 Input      1,250 ps       40 ps
   TVALID, TDATA, TLAST, TDEST, TUSER  Output     1,375 ps       −40 ps
   ==================================  =========  =============  =============

The maximum output delay is the period less 100 ps of clock uncertainty and
the node's 1,650 ps arrival. ``make synth-axi`` gives the path from the space
to the beat a setup slack of +68.1 ps (``node_tx_space_i[2]`` to
``node_tx_tdata_o[196]``). Synthesis times setup only, so the hold check of
the minimum delays is left to the layout (``make pnr-axi``).

8.2 Ejection
------------

The header beat of each packet arriving at the node egress selects its sink,
which is kept up to the beat with TLAST.

.. table:: Ejection sinks

   =====  ==================================  =================
   Class  Kind in header bits 1:0             Sink
   =====  ==================================  =================
   0      any                                 Completer
   1      3 (write response)                  Write return
   1      0, 1 or 2                           Read return
   =====  ==================================  =================

A beat reaches its sink in the cycle of its handshake at the node egress, with
TID as the source node. The read return drops and counts a packet whose kind
or length does not match its tag (section 6), including a class 1 packet with
a request kind. Every sink takes one beat per cycle, so ``node_rx_tready_o``
is high in every cycle from the second cycle out of reset.

Class 1 ready is high in every cycle from the second cycle out of reset,
because every response was given its space when its request left. Class 0
ready is the completer's room signal and follows the sampling rule of the
node's interface specification (section 6.6, egress class ready). It is a
register, high in cycle t exactly when, after cycle t−1, at least two tracker
entries and at least ten write staging beats are free. A read request packet
takes one entry, and a write request packet one entry and one staging beat per
beat after its header, all in the cycle of its header beat. Both readies are
low in reset and in the first cycle out of reset (section 12).

9 Registers
===========

9.1 Access
----------

The register block is an APB4 completer with the conventions of the node's
register block. PREADY is driven from a register that is reset low, so it is
low in reset and in the first cycle out of reset, and high in every later
cycle. The first cycle out of reset is the cycle that ends with the first
rising edge at which ``rst_ni`` is high. A transfer whose setup phase falls in
the first cycle out of reset or later completes with zero wait states. The
address is decoded in the setup phase, so a read returns the register value of
the setup cycle, and PRDATA and PSLVERR are valid in the access phase. PPROT
and address bits 1:0 are ignored.

An access phase that follows no setup phase is ignored. This is a cycle with
PSEL and PENABLE high in which the cycle before was not a setup phase seen by
the block, for example a setup phase in reset or a further cycle of an access
phase held after it completed. No register is read or written, PRDATA is zero
and PSLVERR is low. It completes like any access phase, in the same cycle when
PREADY is high, or in the second cycle out of reset when it falls in the first.

PSLVERR is raised, and the access has no effect, for an unmapped address, a
write to a read-only register, and a write with any PSTRB bit low. Reads of
unmapped addresses return zero.

9.2 Register map
----------------

The register map is given in the table below. Addresses are byte offsets, and
every register resets to zero.

.. table:: Register map

   =======  =================  ======  ==============================================
   Offset   Name               Access  Fields
   =======  =================  ======  ==============================================
   0x000    ERR_STATUS         W1C     0 DECODE, 1 UNSUPPORTED, 2 UNMATCHED
   0x004    IRQ_ENABLE         RW      Same bits as ERR_STATUS
   0x008    CNT_DECODE         RO      15:0 DECERR transactions, saturating
   0x00C    CNT_UNSUPPORTED    RO      15:0 SLVERR transactions, saturating
   0x010    CNT_UNMATCHED      RO      15:0 dropped response packets, saturating
   0x014    FIRST_ERR_ADDR_LO  RO      31:0 address bits 31:0 of the first error
   0x018    FIRST_ERR_ADDR_HI  RO      15:0 address bits 47:32
   0x01C    FIRST_ERR_INFO     RO      7:0 ID, 9:8 kind (1 DECODE, 2 UNSUPPORTED,
                                       3 UNMATCHED), 16 write, 31 valid
   0x020    OUTSTANDING        RO      4:0 read records, 12:8 write records,
                                       20:16 tracker entries in use
   0x024    TAGS_IN_USE        RO      5:0 read tags, 13:8 write tags in use
   =======  =================  ======  ==============================================

The C header ``include/sw_axi_ni_regs.h`` holds the same offsets and fields.

9.3 Status, counters and interrupt
----------------------------------

Every locally answered transaction (section 6.4) and every dropped response
packet is one error report. A report sets its ERR_STATUS bit and adds one to
its counter. Reports from the read and write paths in the same cycle each
count, and counters stop at 0xFFFF. Writing one to an ERR_STATUS bit clears
it, and a report in the cycle of that write leaves the bit set. irq_o is high
while any bit of ERR_STATUS AND IRQ_ENABLE is set.

OUTSTANDING and TAGS_IN_USE show the records, tags and tracker entries in use
in the setup cycle of the read. OUTSTANDING counts records, so up to one read
and two writes waiting in the address buffers are not yet in it.

9.4 First error capture
-----------------------

The capture registers hold the first error report after the capture is armed,
and FIRST_ERR_INFO bit 31 is then set. The capture is armed out of reset and
again by a write to ERR_STATUS that leaves all its bits clear, after which the
three registers read zero until the next report. A report in the cycle of that
write keeps its bit set, so that write does not re-arm the capture. When
several reports arrive in the cycle in which the capture is armed, it takes the
first in this order: read request, write request, read response, write
response.

For an unmatched response the ID field holds the tag, and the address fields
hold the source node in bits 7:0 of FIRST_ERR_ADDR_LO, in the coordinate
layout of TID. FIRST_ERR_INFO bit 16 is set when the write return drops the
packet (kind 3) and clear when the read return drops it (section 8.2).

10 Zero-load latency
====================

At zero load the interface adds the cycle counts below on each path. Cycle t
is the cycle of the named event, and the count is the cycle in which the
result is first seen, less t. Every ready of both AXI5 ports is high and the
fabric carries no other traffic. Injection and ejection add no cycle, so a
packet offered by a unit is accepted at the node ingress in the same cycle,
and a beat taken at the node egress reaches its unit in that cycle.

.. table:: Zero-load cycle counts

   ================  =============================================  ==========================  ======
   Path              Event in cycle t                               Result                      Cycles
   ================  =============================================  ==========================  ======
   Read request      AR handshake                                   First request beat taken    3
                                                                    at the node ingress
   Write request     WLAST handshake, AW taken before the first W   First request beat taken    3
                     beat                                           at the node ingress
   Completer read    Tail of a read request taken at the node       ARVALID                     1
                     egress
   Completer write   Tail of a write request taken at the node      AWVALID and WVALID          1
                     egress
   Completer wakeup  Head of a request taken at the node egress,    AWAKEUP                     1
                     tracker empty
   Read response     Last R handshake at the manager port           First response beat taken   2
                                                                    at the node ingress
   Write response    B handshake at the manager port                First response beat taken   2
                                                                    at the node ingress
   Read return       Header of a read response taken at the node    RVALID                      5
                     egress, its data beats following at once
   Write return      Header of the response to the last part of a   BVALID                      3
                     write taken at the node egress
   Held read         Last beat (TLAST) of the last response packet  First request beat of the   4
                     of the earlier read taken at the node egress   held read offered at the
                                                                    node ingress (TVALID)
   Held write        Last beat (TLAST) of the last response packet  First request beat of the   3 + B
                     of the earlier write taken at the node egress  held write offered at the
                                                                    node ingress (TVALID)
   ================  =============================================  ==========================  ======

A W beat taken in the same cycle as its AW, with the later beats of the part
following without a gap, delays the write request packet by one more cycle.

The held rows apply to a transaction that waits on a same-ID hazard (section
6.3) behind one earlier transaction, with its AR or AW taken by cycle t. A
held write must have the W beats of its first part offered from cycle t on
without a gap, and B is the number of beats in that part (1 to 5). The write
takes an extra stage because W beats enter the staging buffer only after the
AW has left its wait, and the part is sent once all B beats are staged
(section 6.5). Its wait ends one cycle earlier than that of a read, because a
write response is matched on its header beat, so a held write of one beat
leaves after 4 cycles like a read.

Between the two interfaces the fabric adds F = 3(D+1) + 4 cycles from the
first beat taken at the source node's ingress to the first beat offered at the
destination node's egress, D hops apart (node interface specification,
section 5.1, zero-load latency), and the beats of a packet follow one per
cycle. End to end at zero load, for one part:

* A read whose memory takes M cycles from ARVALID to its last R handshake
  shows its first RVALID 2F + M + 12 cycles after the AR handshake.
* A write of B beats whose memory takes M cycles from AWVALID to the B
  handshake shows BVALID 2F + B + M + 9 cycles after WLAST.

At D = 2 and M = 4, for example, a read shows RVALID 42 cycles after its AR
handshake. The zero-load test of the interface's verification (make -C dv/axi
test TEST=zero_load) measures every other leg of the table and both sums. The
two held rows are measured by the hazard release test (make -C dv/axi test
TEST=hazard_release).

11 Concurrent events
====================

The table below gives the outcome wherever requests meet on one address or one
resource, or states that their order is free. Tile A and tile B are two
requesters, and a "memory" is the tile memory behind one manager port.

.. table:: Concurrent events

   ==========================================  =================================================
   Case                                        Outcome
   ==========================================  =================================================
   One manager, one ID, one direction, two     The second waits before its first part leaves
   transactions to one 4 KB page of one node   until the last response of the first has arrived
   or with either one non-modifiable           (section 6.3). The memory sees them in issue
                                               order, and the responses leave in issue order.
   One manager, one ID, one direction, two     Both are in flight at once and the memory may see
   transactions to different pages or nodes,   them in either order. The responses leave in
   both modifiable                             issue order (section 6.2).
   One manager, two IDs, one address           Order free at the memory and on the responses.
                                               A later write may land before an earlier one,
                                               and a read may return data from before or after
                                               a write of the other ID.
   One manager, a read and a write of one      Order free. The read returns the data from
   address                                     before or after the write, whatever the IDs. A
                                               manager that needs the new data waits for B.
   Tiles A and B write one address             Order free. Every part is one AW with its W
                                               beats at the memory, so the final value of each
                                               byte comes whole from one part of one write.
                                               Parts of the two writes may interleave at part
                                               boundaries (five beats).
   Tiles A and B read and write one address    Order free. A read part returns what the
                                               memory holds when it serves that part's AR.
   Parts of one INCR or WRAP transaction       They leave without waiting on each other and may
                                               reach the memory in any order, since they never
                                               overlap.
   Parts of one FIXED write                    Each part leaves only after the response of the
                                               previous part, so the memory sees them in order.
   A response and a request ready to inject    Round-robin among the finalists that fit
   in one cycle                                (section 8.1). The response needs only a
                                               non-zero class 1 space and never waits for
                                               class 0 room. Each source that stays able to
                                               start is picked within two packets of the
                                               others.
   A read and a write request ready to inject  The one with the class 0 turn starts first and
                                               the other waits behind it, even where it would
                                               fit (section 8.1).
   A request and a response arriving at the    Each goes to its own sink (section 8.2). A
   node egress                                 class 0 packet waits in the node egress only
                                               while class 0 ready is low, and class 1 is
                                               never held.
   Read or write records all in use            AR (or AW) is not accepted until a record is
                                               freed. Other channels continue.
   Read or write tags all in use               The next part waits for a tag. A read tag is
                                               freed when its data has left on R, a write tag
                                               when its response arrives, so a burst longer
                                               than the pool completes.
   Tracker entries or staging used up          Class 0 ready goes low (section 8.2). Request
                                               packets wait in the node egress, and responses
                                               keep flowing.
   Class 0 ingress space short of a packet     The request waits at the injection. Responses
                                               inject on any class 1 space.
   A locally answered error and a normal       It keeps its place in the order of its ID
   transaction of the same ID                  (section 6.4).
   Error reports of both paths in one cycle    Both count. The first error capture takes the
                                               first in the order of section 9.4.
   A write-one-to-clear meeting a report of    The bit stays set (section 9.3).
   the same bit
   ==========================================  =================================================

Note that the interface never stalls a packet mid-way toward the node or
from it, so neither port holds a packet of one class behind the other.

12 Reset
========

The interface is reset with the fabric and never alone, because a completer
reset alone would lose responses that other tiles wait for. While rst_ni is
low no port accepts a transfer: every ready and valid output is low, PREADY is
low and irq_o is low. All records, tags, tracker entries, buffered data and
register contents are lost. After reset every pool is free and every register
holds its reset value of zero. PREADY stays low in the first cycle out of
reset (section 9.1).

Cycles out of reset are counted from the release of ``rst_ni``. The first
cycle out of reset ends at the first rising edge of ``clk_i`` at which
``rst_ni`` is high. The ready outputs in the table below are driven from
flops that reset clears, so each is low in the first cycle out of reset and
can first be high in the second. The table gives the first cycle in which
each of them accepts a transfer when one is offered from the first cycle.

.. table:: First transfer after reset

   ==================  ===========  =====================
   Port                Signal       First accepting cycle
   ==================  ===========  =====================
   Subordinate AW      awready      2
   Subordinate W       wready       2
   Subordinate AR      arready      2
   Manager R           rready       2
   Manager B           bready       2
   ==================  ===========  =====================

Cycles out of reset are counted from the release of ``rst_ni`` seen by the
interface, so cycle 1 is the cycle that ends with the first rising edge of
``clk_i`` after the release. In the reference mesh this is the release at the
output of the reset synchronizer. Every ready and valid of the node port is
gated by the register ``out_of_reset_q``, which is reset low and set at the
end of cycle 1. ``node_rx_tready_o`` and class 1 ready are that register
alone. Class 0 ready is the completer's room register ANDed with it (section
8.2), and TVALID toward the node also depends on the space of its cycle
(section 8.1). The node port therefore accepts and offers nothing in cycle 1
(``node_rx_tready_o``, both bits of ``node_rx_class_ready_o`` and
``node_tx_tvalid_o`` are low), and it first accepts a beat at the node egress,
or offers one at the node ingress, in cycle 2. The reset net reaches only the
asynchronous reset of registers and is never part of the logic of an output.

A reset in mid-traffic can leave part of a write in the tile memory: the
parts that reached it before the reset stay written, and no B is given for
them. The same holds at every completer for parts that other tiles sent.

13 Protocol model
=================

The ordering and flow-control rules of sections 6 to 8 were model-checked
before the RTL with two Murphi models in ``dv/murphi``, run by ``make model``.
The message model (``axi_order.m``) holds the transactions, records, tags,
packets and tracker entries. The pipeline model (``axi_pipeline.m``) holds
the order chain and the registered hazard check of one direction, cycle by
cycle. A message that a state does not expect is an error in both. The
rules of section 13.3 come from these runs and bind the RTL.

13.1 Message model
------------------

One requester node sends to two completer nodes. The manager uses two IDs,
two completers, two 4 KB pages and three kinds of transaction: a
non-modifiable transaction of one part, a modifiable INCR transaction of two
parts and, for writes, a modifiable FIXED write of two parts. Each direction
has two records and three tags, so that record and tag numbers are reused
while transactions of the same ID are outstanding. Each class of the fabric
is an unordered set with room for two packets, so any packet in it can be
delivered next and a request blocked at a full completer holds room that
other requests need. A class 0 packet is injected only into free room, and
class 1 packets are always taken at the requester. Each completer has two
tracker entries and one staging slot, takes a request only while both have
room, issues it to its memory, and frees the entry when the response packet
is injected. The memory completes issued entries in any order.

The model checks the following at every step.

* Responses of one ID and direction reach the manager in acceptance order.
* A part reaches memory exactly once, at its own node, and only while its
  transaction is outstanding. A response is given only after every part has
  completed at memory.
* A same-ID transaction to the same node that is non-modifiable, or shares a
  4 KB page with an earlier one, reaches memory only after every part of the
  earlier transaction has completed there. This is stronger than issue order,
  and it is needed because the manager port gives every tracker entry its
  own ID.
* A later part of a FIXED write reaches memory only after the earlier part
  has completed there.
* A response packet matches an outstanding tag, its record and its part.
* The order chain has at most one tail per ID, and a record waits only while
  an earlier record of its ID is outstanding.
* No state is stuck. The manager issues a fixed budget of transactions, and
  every rule other than the final one moves a transaction forward, so a state
  from which no rule leads on is a deadlock.

IDs, completers and pages are declared as scalarsets, because every rule and
property treats them alike, and the checker stores one state for all their
permutations. Free records, tags and tracker entries are wholly undefined,
and the rules tell them apart only in taking the lowest free one. Every step
therefore ends by renumbering the live records by age and the held tags by
their record and part, and by sorting each completer's entries. The free
records keep their order, so the record taken next holds the same place, and
any free tag or entry is as good as another. Only states that behave alike
are merged. This cut the reads run from 1,221,710 to 160,200 states and the
writes run from 3,902,487 to 517,141. That the renumbering merges only such
states is argued here, not proved; every copy of section 13.4 still fails.

13.2 Pipeline model
-------------------

The pipeline model holds one direction with three records and two IDs. An
accepted address is checked for hazards in one stage, whose result is
registered, and allocated in the next, where the record enters the order
chain. The chain registers (live, tail, waiting and successor per record)
are written at the end of the cycle, and the return unit picks a record that
is answered and not waiting and releases it in a later cycle. In each cycle
any record may have its last response arrive and an allocation and a release
may meet. A transaction's hazard key stands for its node, page and
modifiable bit. The model has the bypasses of section 13.3 and no other
stall. It checks release order per ID, that a record waits exactly while an
earlier record of its ID is live, that a request never leaves before a
conflicting earlier one is answered, and that from every state all records
can be released.

13.3 Rules
----------

The models fix the following rules.

1. A record's successor stops waiting when the record's response has fully
   left, in the cycle of the last R beat handshake (RLAST) or of the B
   handshake, and its waiting bit is low from the next cycle. The chain keeps
   a successor pointer per record, written when the successor is allocated,
   and never looks up a predecessor's record number later.
2. When a record is allocated in the cycle in which the tail record of its ID
   is released, the new record does not wait and becomes the tail. The tail
   lookup leaves out the record being released.
3. The waiting bit of a record allocated in cycle c is valid from cycle c+1.
   A return unit considers a record no earlier than cycle c+1, which holds
   for locally answered transactions too.
4. The hazard check compares a new address with the live records of its
   direction whose last response has not yet arrived. The wait ends when the
   earlier transaction's last response packet has arrived at the requester,
   not when its R or B has left, and it does not depend on the order chain.
   A registered check also compares the transaction allocated in the same
   cycle, because the record table shows it only from the next cycle. A held
   address is checked again in every cycle.
5. A write tag is freed when its response packet arrives. A read tag is freed
   when the last beat of its part has left on R.
6. Each direction takes tags in record acceptance order. Every part of one
   AXI transaction takes its tag before any part of the next transaction of
   that direction. A waiting transaction cannot start on R, and R streams one
   transaction to RLAST, so if a later transaction could take tags first,
   every read tag could hold data that cannot leave while an earlier
   transaction has no tag.
7. A later part of a FIXED write is injected only after the response packet
   of the previous part has arrived. Because of rule 6, later writes wait
   behind it.
8. The interface is free of protocol deadlock with the node's class ready and
   ingress space. Class 1 packets are always taken at the requester, because
   a read tag owns its buffer region and a write response only updates its
   record. Class 1 injection therefore waits only for ingress space, which
   the fabric drains. A tracker entry is freed when its response is injected,
   so class 0 ready returns in bounded time, and class 0 drains. The model
   holds a request at a full completer in the shared fabric room and finds no
   stuck state.
9. The completer needs no ordering of its own. The requester's hazard wait
   alone keeps same-ID device and overlapping accesses in order at memory.

13.4 Runs
---------

The runs of ``make model`` are listed below with their state counts and the
times of one run of their make targets, with two verifier threads. Every run
passes and reaches every cover point of its model. The cover of a FIXED
write is written to hold in the runs without writes. Reads and writes are
checked in separate runs at the full size, and a mixed run at a reduced size
checks reads and writes sharing one completer and the fabric.

.. table:: Model runs

   ==========================  ========================================  =========  ======
   Run                         Size                                      States     Time
   ==========================  ========================================  =========  ======
   axi_order.reads             Reads only, full size                       160,200  10 s
   axi_order.writes            Writes only, full size                      517,141  30 s
   axi_order.mixed             Both directions, one completer, one ID,     649,746  28 s
                               one page, two tags per direction
   axi_order.few_tags          Reads only, two tags, one tracker entry      29,966  1 s
                               per completer
   axi_pipeline.base           Three records, two IDs                      256,545  75 s
   ==========================  ========================================  =========  ======

The times depend on the load of the machine.

Longer mixed runs stay out of ``make model`` and have their own targets in
``dv/murphi``, with three verifier threads and a memory limit of 10 GiB.
The two runs of ``make -C dv/murphi mixed-large`` keep one completer and one
page. One has one ID, three tags and four transactions per direction, the
other two IDs, two tags and three transactions per direction. Both pass and
reach every cover point. The run of ``make -C dv/murphi mixed-full`` has the
full size of section 13.1 in both directions and does not complete on the
project's machine. The table below gives their results.

.. table:: Long mixed runs

   ==========================  ========================================  =============  ======
   Run                         Size                                      States         Time
   ==========================  ========================================  =============  ======
   axi_order.mixed_tags        Both directions, one completer, one ID,       2,702,989  146 s
                               one page, three tags per direction
   axi_order.mixed_ids         Both directions, one completer, two IDs,     36,207,772  1333 s
                               one page, two tags and three
                               transactions per direction
   axi_order.mixed_full        Both directions, full size                Not complete
   ==========================  ========================================  =============  ======

A run with two IDs, two pages and three tags at one completer and three
transactions per direction had stored 69.6 million states, with 13 million
waiting and the waiting set still growing, when it was stopped after 47
minutes. Two completers multiplied the states of the reduced mixed run by
more than 8.8 in a run that did not finish, and a fourth transaction per
direction by 2.5. If these factors multiply, the full-size mixed run has more
than 1.5 billion states, which at about 65 bytes a state and 25,000 states a
second is more than 90 GiB and 16 hours.

Each copy below changes one rule and must fail with the message given, which
``make model`` checks. These are deliberate faults in copies of the models,
never in the product.

.. table:: Copies that must fail

   ===============================  ========================================  ==========================================
   Run                              Change                                    Failure
   ===============================  ========================================  ==========================================
   axi_order.chain_by_number        A record waits while the record number    Invariant "a waiting record has an
                                    of its predecessor is in use              earlier record of its ID"
   axi_order.no_hazard_wait         No hazard wait                            Same-ID device or overlapping access
                                                                              overtook an earlier one
   axi_order.no_fixed_wait          FIXED parts leave without waiting         FIXED write part overtook the earlier
                                                                              part
   axi_order.any_order_cut          Any record with parts left takes a tag    Deadlock
                                    (few_tags size)
   axi_pipeline.no_hazard_bypass    Registered hazard check without the       Request may leave before a conflicting
                                    same-cycle compare                        one is answered
   axi_pipeline.no_done_bypass      Tail lookup includes the record being     Invariant "a record waits exactly while
                                    released                                  an earlier record of its ID lives"
   ===============================  ========================================  ==========================================

Each counterexample is a test of the block.

* Chain on the predecessor's number (review finding A3). With two read
  records, a two-part read T1 of ID 1 is followed by a two-part read T2 of
  ID 1 to another node, which waits on T1. T1 completes on R and its record
  goes at once to a third two-part read T3 of ID 1, which waits on T2. T2
  then finds its predecessor's number in use and waits on T3. The stimulus is
  a single ID mixing short and long reads with the record pool at its
  minimum, and expects every transaction to complete in order.
* Cutting out of acceptance order. With two read tags, a one-part
  non-modifiable read T2 of ID 1 waits in the chain, and a later two-part
  read T3 of ID 1 takes both tags first. T3's data wait in the buffer behind
  T2, and T2 has no tag. A second form needs two IDs: reads A and B send
  their first parts, R starts A, and B takes the tag that A's first part
  freed, so A's second part has no tag while R waits for it. The stimulus is
  a short read followed by long reads, of one ID and of two IDs, whose parts
  exceed the tag pool, with the first read's memory responses delayed.
* No hazard wait. A non-modifiable write of ID 1 and a following modifiable
  write of ID 1 to the same node, or two modifiable writes of one ID to one
  page, with the memory completing the second first. The stimulus expects
  the memory to see them in issue order.
* No FIXED wait (review finding A4). A FIXED write of more than five beats to
  one address with the fabric and memory reordering parts. The stimulus
  expects the last beat's data at the address.
* No bypass in the registered hazard check. Two conflicting same-ID
  addresses on consecutive cycles, the first one's response delayed. The
  second request must not leave before the first response arrives.
* No bypass of the release in the tail lookup. A same-ID transaction whose
  record is allocated in exactly the cycle of the previous one's RLAST or B
  handshake. The stimulus sweeps the second address over a few cycles around
  that handshake and expects both to complete in order.

13.5 Limits of the models
-------------------------

The models leave out the W channel and its staging, data values, error
responses and locally answered transactions, exclusive accesses, the class 0
turn between the read and write requesters, the epoch and the throttle, R
beat interleaving at the memory, and reset. The node's ingress space is the
shared room of the fabric. Records, tags and tracker entries are taken lowest
number first. Non-modifiable transactions have one part and modifiable ones
two. The manager issues at most four transactions per direction in a run
(three in the reduced mixed run), which reaches record reuse while a
successor waits. Because records are renumbered by age, the cover point of a
reused number asks only that a record waits after more transactions were
accepted than there are records. The case in which a waiting record took the
number that its predecessor's predecessor freed is the counterexample of the
``chain_by_number`` copy. No completed run checks both directions with two
IDs and two pages, or with two completers. The pipeline model abstracts the
parts, tags and fabric into one answered bit per record.

13.6 Order chain proof
----------------------

A SymbiYosys proof (``fv_axi_order_chain``, run by ``make formal``) checks
``sw_axi_order_chain`` with four records and 2-bit IDs, against an
environment that allocates free records and releases only live records that
do not wait. It proves that a record waits exactly while an earlier record of
its ID is live, so it stops waiting in the cycle after its last predecessor
is released, that records of one ID are released in allocation order, and
that a released record never waits again until it is freed. The proof is
unbounded (PDR) and took 69 s.
