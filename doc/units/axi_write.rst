=============================================
AXI5 NI Write Path (``sw_axi_wr_path``)
=============================================

The write path takes AW and W at the subordinate port, cuts every write into
parts of up to five beats, stages the beats of each part and sends it as one
request packet. It collects the response packet of every part by its tag and
returns one B per write, in order per ID, with the worst response of the
parts. Writes that cannot be sent are answered locally.

1. Structure
============

The unit is split into the modules below. ``sw_axi_wr_path`` only connects
them.

.. table:: Modules of the write path

   ===================  ==============================================================
   Module               Function
   ===================  ==============================================================
   sw_axi_wr_path       Top, connections
   sw_axi_wr_req        AW skid buffer, decode, destination and length checks, hazard
                        check, record allocation, part cutter
   sw_axi_wr_stage      W skid buffer, staging buffer, request packet output
   sw_axi_wr_ret        Records, tag pool, response capture, B selection and output
   sw_axi_wr_skid       Two-entry skid buffer with a ready hold (AW and W)
   sw_axi_order_chain   Per-ID order of the records (one instance)
   sw_ram_2p            Beat storage of the staging buffer
   ===================  ==============================================================

Every output of the unit except AWREADY and WREADY comes from a register.
The two readies are decoded from registers only, so no AXI input reaches
them. AWREADY follows the spill entry of the AW skid buffer, the hazard wait
and the record count (section 2.1), and WREADY follows the W skid buffer and
the slot being filled (section 2.2). Each skid buffer also holds its ready
low until a flop of its own, cleared by reset, has been set at the first
clock edge after reset. No transfer is therefore accepted in reset or in the
first cycle out of reset, and the first AW and W can be accepted in the
second. The reset is used only as the asynchronous reset of flops.

2. Pipeline
===========

2.1 AW path
-----------

An accepted AW is held in the AW skid buffer, which has an output entry and a
spill entry. The decode stage reads the output entry and takes the write in
the cycle in which all of the following hold: the cutter is idle or finishes
its current write in that cycle, a record is free, and the write is locally
answered or has no hazard (section 5.2). Taking the write allocates the
lowest free record, enters it into the order chain and loads the cutter with
the first part.

A write that waits for the cutter stays in the output entry, and one more AW
can be accepted into the spill entry. AWREADY is held low in two cases:

* The write in the output entry waits on a hazard, so no AW is accepted
  during the wait (interface datasheet, section 6.3, hazards). AWREADY rises
  in the cycle in which the wait ends.
* No record would be left for the new AW. The write in the output entry has
  no record until it is taken, so AWREADY is low while the records in use
  (``records_used_o``) plus the valid output entry reach WR_RECORDS. An AW is
  therefore accepted only while a record is free for it (interface
  datasheet, sections 6.1 and 11), and a write never waits in the buffer for
  a record.

Both holds are decoded from registers, the hazard hold through the hazard
compare of the output entry with the record table. The record count is a
register, so a record freed by a B handshake in cycle t lets an AW in from
cycle t+1 and BREADY does not reach AWREADY. With every record in use and the
next AW waiting at the port, that write is taken in cycle t+2.

The checks are made on the decoded write in the order below.

.. table:: AW checks

   =====  =================================================  ========  ===========
   Order  Condition                                          Response  Error event
   =====  =================================================  ========  ===========
   1      Node field (NODE_LSB) outside MX × MY × MZ          DECERR    DECODE
   2      AWCACHE[1] = 0 and AWLEN + 1 > 5                   SLVERR    UNSUPPORTED
   =====  =================================================  ========  ===========

``err_req_o`` is a register and is valid for one cycle, in the cycle after
the write was taken, with the ID and the address of the write and
``write`` = 1. AWLOCK is ignored. AWBURST = 3 is carried as INCR.

2.2 W path and request packets
------------------------------

W beats pass a second skid buffer. The beat at its output is taken when the
cutter holds a part and the slot of that part is free, or at once when the
part belongs to a locally answered write. That decision uses registers only,
so WREADY is high while the spill entry is empty or the beat at the output is
taken, and a full buffer takes a new beat in the cycle its output leaves.
When W starts in the cycle of its AW, the first two beats wait in the buffer
while the write is decoded, and W still flows at one beat per cycle.

A taken beat is written into the staging buffer, and its strobes and WTRACE
go into the header of the slot. The part's last beat marks the slot full and
moves the cutter on to the next part in the same cycle.

Beats are counted against AWLEN, so the beats of a write are its AWLEN + 1
beats that follow the previous write's beats in AW order, and WLAST is not
used.

A full slot is sent when the packet output is free, a tag is free and, for a
later part of a FIXED write, the previous part has its response. Sending
takes the lowest free tag and loads the header beat into the output register.
The data beats follow in the next cycles, read from the staging buffer. The
slot is free again in the cycle after its last beat is loaded. The output
register is loaded whenever it is empty or its beat is taken, so
``req_valid_o`` stays high from the head to the last beat of a packet, and
``req_len_o`` (beats of the part plus one) is held for the whole packet.

2.3 Response path and B
-----------------------

The head beat of a response packet on ``rsp_valid_i`` is registered with its
source node. In the next cycle its tag is looked up and, if it matches
(section 6), the tag is freed and the record's count of open parts, its worst
response and its BTRACE are updated. The data of further beats is ignored.

The node may deliver the last beat of a response packet some cycles after
its header. When the last beat has not arrived by the lookup cycle, one
register keeps the matched record until it does. One register is enough
because the sink takes one packet at a time. A part counts as answered once its
header is matched and the last beat of its packet has arrived.

A record is ready for B when every part has been sent and answered, or, for
a locally answered write, when its last W beat has been taken, and when it no
longer waits in the order chain. One ready record per cycle is picked
round-robin and loaded into the B register, which holds BVALID and its
fields until the handshake. The record is freed and leaves the order chain at
the B handshake.

2.4 Zero-load cycle counts
--------------------------

The figures below are counted with every ready held high. A transfer "in
cycle c" has valid and ready high in cycle c.

.. table:: Zero-load cycle counts

   ======================================================  =================
   From                                                    To
   ======================================================  =================
   WLAST handshake in cycle c, AW taken earlier            ``req_valid_o``
                                                           with the head
                                                           beat in cycle c+3
   WLAST handshake in cycle c, first W beat in the cycle   ``req_valid_o``
   of its AW and the beats of the part without a gap       with the head
                                                           beat in cycle c+4
   Head beat of a write response on ``rsp_valid_i`` in     BVALID in cycle
   cycle c, last part of a write, its last beat in         c+3
   cycle c+1
   ======================================================  =================

``test_wr_latency`` measures the first and the last row on a one-beat write.
The path from the last beat of any part to its head beat is the same. The
second row is measured on writes of one, five and ten beats by
``test_wrind_zero_load`` and ``test_wrind_zero_load_w_with_aw`` of the second
testbench (``make -C dv/unit test UNIT=axiwrind``), which also check that
WREADY stays high. A response whose last beat arrives later than cycle c+1
delays BVALID to the second cycle after that beat. At full load the unit
takes one W beat per cycle while a slot is free and sends one packet beat per
cycle.

3. Cutting
==========

A write of N = AWLEN + 1 beats with N ≤ 5 is one part with its own address,
length and burst type. A longer modifiable write is cut as below. Address
arithmetic uses the low 12 bits only, because a write never crosses a 4 KB
boundary.

.. table:: Cutting of writes longer than five beats

   =====  ===============================================  ==========  ============================
   Burst  Part boundaries                                  Part burst  Part address
   =====  ===============================================  ==========  ============================
   INCR   Every five beats                                 INCR        AWADDR for the first part,
                                                                       else the size-aligned
                                                                       address of the first beat
   WRAP   After five beats or at the upper wrap boundary   INCR        Address of the first beat
   FIXED  Every five beats                                 FIXED       AWADDR
   =====  ===============================================  ==========  ============================

For WRAP the beats left to the boundary are N minus the beat index of the
part's address within the wrap container, (address >> AWSIZE) mod N. After the
wrap the part addresses restart at the container base. Part headers carry
AWSIZE, AWCACHE, AWPROT, AWQOS, AWREGION and AWTRACE of the write. The strobes
and WTRACE of beats beyond the part's length are zero.

4. Staging buffer
=================

The staging buffer has three slots of five beats. The data sit in one
``sw_ram_2p`` of 16 × 256 bits (4,096 bits), at slot × 5 + beat. Slot state
and the request header of each slot, strobes included, are flops.

Entry 15 is never written or read. It rounds the depth up to a power of two,
so that every value of the four-bit read address selects a defined entry.
With 15 entries the read of address 15 is undefined in the reference that
synthesis writes for the equivalence check, which then had to treat undefined
values as free. The entry costs 256 flops.

Three slots are used where two would hold one part filling and one being
sent. With two, the one-beat last part of a 16-beat write takes a whole slot
and W stops until the part before it has left, so ``test_wrperf_rate``
measured 0.593 W beats per cycle, below the write target of 0.6. With the
third slot W keeps filling and the same test measures 0.621.

5. Records, tags and order
==========================

5.1 Pools
---------

A record is held from the cycle its write is taken to the B handshake. A tag
is held from the cycle its part's head beat is loaded to the cycle its
response is matched. The record holds the fields below.

.. table:: Record fields

   ==============  ==================================================================
   Field           Meaning
   ==============  ==================================================================
   valid           Record in use
   id, idunq       AWID and AWIDUNQ, returned on B
   node, page      Destination node and address bits 47:12, for the hazard check
   modifiable      AWCACHE[1]
   fabric          The write is sent (not locally answered)
   resp            Worst response so far; DECERR or SLVERR from the start when local
   trace           OR of the parts' BTRACE, or AWTRACE when local
   pending         Parts sent and not yet answered (0 to 32)
   issued          Last part sent, or last W beat dropped when local
   b_sent          Loaded into the B register
   ==============  ==================================================================

A tag names its record. ``records_used_o`` and ``tags_used_o`` count the
records and tags in use, updated in the cycle after each allocation and
release.

5.2 Hazards
-----------

The decode stage compares the write with every record in one cycle, and
again in every cycle while it waits. It waits while some record of a sent
write is not yet answered in full and has the same ID and node, and either of
the two writes is non-modifiable or both lie in the same 4 KB page. A record
is answered in full when it is issued, its pending count is zero and the last
beat of its last response packet has arrived (section 2.3). The wait ends in
the cycle after that last beat. The B of the earlier write is held to the
same point, which keeps its record valid for the compare. Locally answered
writes neither wait nor make others wait, since they send nothing.

Parts of one write leave in order, since there is one cutter. A later part
of a FIXED write waits in its slot until the record's pending count is zero,
which is the response of the part before it. Slots behind it keep filling.

5.3 Order chain
---------------

The order chain is told of every record at allocation, with its ID, and of
every record at its B handshake. The ``waiting_o`` bit of a record is valid
from the cycle after its allocation and is cleared in the cycle after its
same-ID predecessor's B handshake. A record allocated in the cycle of its
predecessor's B handshake does not wait. B selection skips records that wait,
and never sees a record in its allocation cycle, because the record table is
written at the end of that cycle.

6. Response matching
====================

A response head beat is matched when all of the following hold, and is
otherwise dropped.

.. table:: Response match conditions

   ===========================  ============================================
   Field                        Condition
   ===========================  ============================================
   kind                         3 (write response)
   tag                          below WR_TAGS and held by a part
   len                          0
   last                         Low on the head beat (the packet has its data
                                beat)
   ===========================  ============================================

A dropped response is reported on ``err_rsp_o`` in the cycle after the
lookup, with kind UNMATCHED, ``write`` = 1, the tag in the ID field and the
source node in the address field. It frees no tag and changes no record, so
a part whose tag a dropped packet named still waits for its own response. The
assertion ``a_rsp_matched`` fires on it in simulation. Only the response and trace of beat 0 are used. EXOKAY is
counted as OKAY, and the order of severity is DECERR over SLVERR over OKAY.

7. Locally answered writes
==========================

A write answered with DECERR or SLVERR takes a record and its place in the
order chain, and no tag. Its AWLEN + 1 W beats are taken one per cycle and
dropped without a slot. After the last beat the record is ready for B, with
the error response and BTRACE equal to AWTRACE.

8. Assertions
=============

The unit carries the concurrent assertions below, besides those of the skid
buffers and the RAM wrapper.

.. table:: Assertions

   =========================  ===================================================================
   Assertion                  Property
   =========================  ===================================================================
   a_aw_hold, a_w_hold        AW and W stay valid and stable until accepted (manager rule)
   a_b_hold                   BVALID and the B fields stay until the handshake
   a_req_hold                 Packet beat and length stay until accepted
   a_req_no_bubble            ``req_valid_o`` stays high from the head to the last beat
   a_req_len                  Packet length is 2 to 6
   a_tag_alloc_free           A tag is taken only while free
   a_record_alloc_free        A record is taken only while free
   a_b_in_order               At the B handshake no older record of the same ID is valid
   a_b_not_waiting            The record in the B register does not wait in the chain
   a_b_settled                The record in the B register has every part answered
   a_rsp_matched              No response is dropped
   a_runt_dropped             A response of one beat is reported and matches no part
   a_ready_reset              AWREADY and WREADY low in reset and in the first cycle out of
                              reset (in each skid buffer, checked through reset)
   a_rsp_node                 A matched response comes from the node of its part
   a_hazard_holds_aw          A write with a hazard is not taken
   a_hazard_holds_awready     No AW handshake while the write in the output entry waits on a
                              hazard
   a_records_hold_awready     No AW handshake while every record is in use
   a_buffered_aw_record       A write in the AW skid buffer always finds a free record
   a_tail_one_packet,         One response packet is in progress at a time, and the record of
   a_tail_in_packet,          a matched packet whose last beat is still to come holds later
   a_tail_holds_record        writes in the hazard compare
   a_counts                   Pool counts equal the records and tags in use
   a_issue_live_record,       Sending, answering and dropping touch a valid record of the
   a_answer_live_record,      right kind, and a response never meets a pending count of zero
   a_local_live_record
   a_fill_free_slot,          Beats go into a free slot, and a slot is sent only when full
   a_head_full_slot,
   a_send_full_slot
   =========================  ===================================================================

9. Unit tests
=============

9.1 Tests
---------

The cocotb testbench ``dv/unit/sw_axi_wr_test.py`` drives the unit through
``dv/unit/tb/sw_axi_wr_tb.sv``. It acts as the manager and as the fabric: it
takes request packets, answers each part after a random delay and in a random
order among the waiting ones, with a random response and BTRACE, and checks
every packet and B against a Python model of the cutting rules of the
interface datasheet. The model lists the AXI address of every beat and cuts
that list into parts, a different formulation from the RTL's part-by-part
arithmetic, but it was written with the RTL and is no independent reference
(the interface's verification plan, section 4.4, lists a second testbench
written from the datasheet). Every channel is stalled at random unless a test says
otherwise.

.. table:: Unit tests of the write path

   =====================  ======================================================================
   Test                   Checks
   =====================  ======================================================================
   test_wr_cutting        31 writes: INCR of 1 to 256 beats, unaligned and narrow; WRAP of 2,
                          4, 8 and 16 beats at every kind of start offset and size; FIXED of
                          1 to 16 beats; non-modifiable writes of up to five beats. Every
                          header field, strobe, WTRACE and data beat, the node, the tag, the
                          FIXED part order and B
   test_wr_errors         DECERR, SLVERR and DECERR over SLVERR, mixed with sent writes of
                          the same ID; W beats dropped (256 beats for one write); error
                          events; B order
   test_wr_hazard         Same page, other page, non-modifiable, other node and other ID;
                          every later write's first part must leave after the earlier
                          write's last response
   test_wr_random         300 random writes on three IDs, with local errors, full pools,
                          FIXED and WRAP, responses up to 80 cycles late and eight-way
                          reordering
   test_wr_chain          A same-ID write taken 0 to 23 cycles after an earlier one, so that
                          one allocation falls in the cycle of the earlier write's B handshake;
                          B order and completion, and the earlier write's B at the same
                          distance from its AW in every step. Responses start without a
                          random gap here, so that the sweep keeps exact timing
   test_wr_latency        The zero-load counts of section 2.4
   test_wr_reset          Reset after 150 cycles of traffic, readies and valids low in reset,
                          then AW and W offered in the first cycle out of reset, where both
                          readies must be low, and taken in the second; then a clean write
   test_wrdrop_unmatched  Responses with a free tag, a read kind, a non-zero length, a tag
                          beyond the pool and no data beat (a DECERR of a live tag) are
                          dropped and reported; the write still completes with OKAY
   test_wrperf_rate       64 writes of 16 beats through a whole-packet admission model of
                          eight slots with a five-cycle credit loop; W rate at least 0.6
   =====================  ======================================================================

9.2 Runs and results
--------------------

The runs below are made by ``make -C dv/unit test UNIT=axiwr`` (SEED = 1),
on the simulator of the tool folder and with ``SIM=verilator``, which builds
with assertions on and starts from a random state.

.. table:: Runs of the write path

   ===============  ======================  ========================================
   Run              Tests                   Parameters
   ===============  ======================  ========================================
   axi_wr_default   test_wr_* (7)           MX, MY, MZ = 2, 2, 2
   axi_wr_small     test_wr_* (7)           WR_RECORDS = 2, WR_TAGS = 2
   axi_wr_mid       test_wr_* (7)           WR_RECORDS = 4, WR_TAGS = 8,
                                            MX, MY, MZ = 3, 2, 1, NODE_LSB = 24
   axi_wr_drop      test_wrdrop_unmatched   UNMATCHED_TEST = 1
   axi_wr_perf      test_wrperf_rate        Default pools
   ===============  ======================  ========================================

On both simulators all 23 test cases passed at SEED = 1. The rate test
measured 1,024 W beats in 1,650 cycles, 0.621 beats per cycle, and each
chain run saw one allocation in the cycle of a B handshake.

The drop test turns ``a_rsp_matched`` off through a testbench parameter,
because it sends unmatched responses on purpose.

10. Limits
==========

* WLAST is not compared with AWLEN. A manager that ends a write early or late
  shifts the beats of every later write.
* A write with a hazard holds the AW channel, so writes of other IDs behind
  it wait too.
* Locally answered writes use no tag, and writes that cross a 4 KB boundary
  (an AXI violation) wrap within the page.
