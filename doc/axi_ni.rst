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
the node egress an AXI4-Stream slave of the node's ``m_axis`` port.

.. table:: Node ports

   ==================  =========  =====  ==============================================
   Signal              Direction  Width  Description
   ==================  =========  =====  ==============================================
   node_tx_tvalid_o    out        1      Ingress beat valid
   node_tx_tready_i    in         1      Ingress beat accepted
   node_tx_tdata_o     out        256    Packet beat
   node_tx_tlast_o     out        1      Last beat of the packet
   node_tx_tdest_o     out        8      Destination node, coordinate layout of the node
   node_tx_tuser_o     out        1      Message class (0 request, 1 response)
   node_tx_space_i     in         2 × 4  Node ingress space per class, in beats
   node_rx_tvalid_i    in         1      Egress beat valid
   node_rx_tready_o    out        1      Egress beat accepted
   node_rx_tdata_i     in         256    Packet beat
   node_rx_tlast_i     in         1      Last beat of the packet
   node_rx_tid_i       in         8      Source node
   node_rx_tuser_i     in         1      Message class
   node_rx_class_ready_o out      2      Egress class ready per class
   ==================  =========  =====  ==============================================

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

   =========================  =======  ==========================================
   Property                   Value    Notes
   =========================  =======  ==========================================
   Wakeup_Signals             True     AWAKEUP on both ports
   Unique_ID_Support          True     xIDUNQ on both ports
   Trace_Signals              True     Trace bits carried end to end
   Atomic_Transactions        False    No AWATOP
   Exclusive_Accesses         False    AxLOCK completes as a normal access
   Poison                     False
   Loopback_Signals           False
   Read_Interleaving_Disabled True     Read data is never interleaved
   Max_Transaction_Bytes      4096
   =========================  =======  ==========================================

Exclusive accesses complete as normal accesses, and the response is the one the
memory gives (OKAY in a normal memory), which tells the manager that the
exclusive access failed. The subordinate port ignores ``awakeup`` and accepts
transactions whenever its ready is high. On the manager port ``awakeup`` is
high while any tracker entry is in use, from the cycle in which the first beat
of a request packet is accepted, so it rises at least one cycle before AWVALID
or ARVALID.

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

Every accepted AXI transaction takes a record from a pool per direction, and
every part takes a tag from a pool per direction. A read tag owns eight beats
of the read data buffer. A write tag is freed when its response arrives, and a
read tag when the last beat of its data has left on R, so a burst longer than
the tag pool completes by reusing its early tags. A record is freed when its
response has left (the last R beat or the B handshake). AR or AW is accepted
only while a record is free, and a part leaves only while a tag is free.

6.2 Response order
------------------

Responses of one ID and one direction leave in the order in which their
transactions were accepted. Responses of different IDs, and reads against
writes, are in no fixed order. R streams one AXI transaction at a time,
without interleaving, from its first beat to RLAST, and pauses when the data
of its next part has not yet arrived. A transaction may start on R once its
first part's data is in the buffer and every earlier transaction of its ID has
finished on R. B is given for a write once every part has its response and
every earlier write of its ID has had its B, with the worst response of its
parts (DECERR over SLVERR over OKAY).

6.3 Hazards
-----------

A new transaction waits before its first part leaves while an outstanding
transaction of the same ID and direction targets the same node and either of
the two is non-modifiable or both lie in the same 4 KB page. The wait ends
when the earlier transaction's last response packet has arrived. The wait
holds the address handshake of that channel, so later transactions of that
channel also wait behind it. Parts of one INCR or WRAP transaction do not wait
on each other. Section 5.1 gives the FIXED write rule.

6.4 Locally answered transactions
---------------------------------

A transaction whose node field is outside the mesh gets DECERR, and a
non-modifiable transaction longer than P beats gets SLVERR. DECERR is checked
first. Neither is injected. Such a transaction takes a record and keeps its
place in the order of its ID like any other. A read gets all N beats on R with
zero data and the error response, and RTRACE equal to ARTRACE. A write has all
its W beats accepted and dropped, and one B with the error and BTRACE equal to
AWTRACE. Each one is counted (section 9).

6.5 Writes
----------

W beats follow AW order. A part leaves only when all its beats are in the
staging buffer, which holds two parts, so one fills while the other is
injected. WLAST is taken from the manager and not checked against AWLEN.

7 Completer
===========

A tracker of CPL_ENTRIES entries holds the fabric transactions taken from the
node egress. The entry index is the AXI ID on the manager port. Request packets
are taken whole before their AR, or AW and W, are issued. ARs are issued in the
order of their request packets' arrival, and so are AWs, with W beats in AW
order. The memory may complete entries in any order and may interleave R beats
of different IDs. A response packet is offered for injection when its entry's
read data or B is complete, and the entry is freed when that packet has been
injected. The completer returns RRESP, BRESP, RTRACE and BTRACE as the memory
gives them.

Integration rule: the tile memory must not make its acceptance of requests
depend on the tile's own outgoing transactions, as usual for an AXI
subordinate.

8 Injection and ejection
========================

Three sources inject: the read requester and the write requester (class 0)
and the completer (class 1). A class 0 packet is presented to the node only
when the node's ingress space for class 0 covers the whole packet. A class 1
packet may start on any non-zero class 1 space. Among the sources whose
packets may start, the interface picks round-robin, and a packet's beats then
follow one per cycle until its last.

The egress ready ``node_rx_tready_o`` is high in every cycle outside reset.
Class 1 ready is high in every cycle outside reset, because every response was
given its space when its request left. Class 0 ready is high only while the
completer has room for every request packet that the node egress may already
have picked, plus one more.

9 Registers
===========

The register map is given in the table below. Addresses are byte offsets.
Reads of unmapped addresses return zero with PSLVERR, and writes to them are
ignored with PSLVERR.

.. table:: Register map

   =======  ================  ======  ==============================================
   Offset   Name              Access  Fields
   =======  ================  ======  ==============================================
   0x000    ERR_STATUS        W1C     0 DECODE, 1 UNSUPPORTED, 2 UNMATCHED
   0x004    IRQ_ENABLE        RW      Same bits as ERR_STATUS
   0x008    CNT_DECODE        RO      15:0 DECERR transactions, saturating
   0x00C    CNT_UNSUPPORTED   RO      15:0 SLVERR transactions, saturating
   0x010    CNT_UNMATCHED     RO      15:0 dropped response packets, saturating
   0x014    FIRST_ERR_ADDR_LO RO      31:0 address bits 31:0 of the first error
   0x018    FIRST_ERR_ADDR_HI RO      15:0 address bits 47:32
   0x01C    FIRST_ERR_INFO    RO      7:0 ID, 9:8 kind (1 DECODE, 2 UNSUPPORTED,
                                      3 UNMATCHED), 16 write, 31 valid
   0x020    OUTSTANDING       RO      4:0 read records, 12:8 write records,
                                      20:16 tracker entries in use
   0x024    TAGS_IN_USE       RO      5:0 read tags, 13:8 write tags in use
   =======  ================  ======  ==============================================

For an unmatched response, the ID field holds the tag and the address the
source node. The first-error capture is armed out of reset and again when a
write clears the last set bit of ERR_STATUS. irq_o is high while any bit of
ERR_STATUS AND IRQ_ENABLE is set. An event in the cycle of a write-one-to-clear
of the same bit leaves the bit set.

10 Reset
========

The interface is reset with the fabric and never alone, because a completer
reset alone would lose responses that other tiles wait for. While rst_ni is
low no port accepts a transfer: every ready and valid output is low, PREADY is
low and irq_o is low. All records, tags, tracker entries, buffered data and
register contents are lost. After reset every pool is free and every register
holds its reset value of zero.
