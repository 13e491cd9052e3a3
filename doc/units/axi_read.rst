==========================================
AXI5 NI Read Path (``sw_axi_rd_path``)
==========================================

The read path takes AR transactions from the tile's manager, cuts each into
sub-reads of up to seven beats and sends one request packet per sub-read. The
response packets are written into the read data buffer by tag, and R streams
the data of one transaction at a time, in issue order per ID. A transaction
takes a record for its whole life, and a sub-read takes a tag until its last
beat has left on R. Every port is on ``clk_i`` and is reset by ``rst_ni``.

1. Structure
============

The read path is split into the modules below. ``sw_axi_rd_path`` only
connects them.

.. table:: Modules of the read path

   ===================  =========================================================
   Module               Function
   ===================  =========================================================
   sw_axi_rd_path       Top, per-ID order check in simulation
   sw_axi_rd_req        AR register, checks, hazard check, cutting, request packets
   sw_axi_rd_table      Records and tags, pool occupancy
   sw_axi_rd_ret        Response capture, read data buffer, R streaming
   sw_axi_order_chain   Per-ID order over the records (one instance)
   sw_axi_rf            Read data buffer on the register-file macros
   sw_axi_rd_pkg        Record, AR, sub-read, header event and R beat types
   ===================  =========================================================

2. Pipeline
===========

2.1 Requester
-------------

The requester has three registers in a row, as the table below shows. The AR
register accepts a transaction only while it is empty and a record is free,
and only after a flop cleared by reset has been set at the first clock edge
after reset. ``s_axi_arready_o`` therefore depends on registers alone, is
low in reset and in the first cycle out of reset, and can first be high in
the second.

.. table:: Requester stages

   =============  ==========================================================  ==============================
   Register       Work in the cycle after it is loaded                        Moves on when
   =============  ==========================================================  ==============================
   AR register    Destination and length checks, hazard check, record         Error, or the cutter is empty
                  allocation and order chain entry                            and no hazard holds
   Cutter         Next sub-read, lowest free tag, header fields               Header register empty and a
                                                                              tag free
   Header         Header beat, then the zero beat from a flag of its own      ``req_ready_i``
   =============  ==========================================================  ==============================

Because the zero beat has its own flag, the header register takes the next
sub-read while the zero beat leaves, and one request packet can leave every
two cycles. An error transaction takes its record straight from the AR
register, so it passes a transaction that is still being cut.

2.2 Return
----------

A response beat is registered at the input. In the next cycle a header beat is
matched against its tag (section 6), and a data beat is written into the
buffer at row ``tag * 8 + beat`` and counted in the tag. The R side keeps a
current transaction and one picked in advance. In every cycle the tag of the
current sub-read is found by comparing (record, sub-read number) with all
tags at once, and the next beat is read from the buffer once the tag's count
of written beats passes it. The read data arrives a cycle later and enters a
queue of three beats that drives R. A beat is read only while the queue and
the read in flight leave room for it, so ``s_axi_rready_i`` reaches no
buffer control.

A transaction is picked for R once the header of its first sub-read has
arrived, and each beat is read as soon as it is written, so R does not wait for
whole packets. A beat that has not arrived yet pauses R without handing it to
another transaction.

2.3 Zero-load cycle counts
--------------------------

The counts below hold when the read path is otherwise idle and the sinks are
ready. Cycle n is the cycle in which the named event is seen at the ports.

.. table:: Zero-load cycle counts

   ========================================================  ========
   Path                                                      Cycles
   ========================================================  ========
   AR handshake in cycle n to ``req_valid_o`` of the header  n + 3
   Response header at ``rsp_valid_i`` in cycle n, data beat  n + 5
   in cycle n + 1, to ``s_axi_rvalid_o``
   ========================================================  ========

3. Records and tags
===================

A record holds the fields below. Records and tags are taken at the lowest free
index.

.. table:: Record fields

   ===============  ========================================================
   Field            Meaning
   ===============  ========================================================
   id, idunq        ARID and ARIDUNQ, returned on R
   trace            ARTRACE, returned on R by a locally answered read
   node, page       Destination node and 4 KB page, for the hazard check
   modifiable       ARCACHE[1]
   len              ARLEN, counts the R beats
   local_err, resp  Answered locally, and with which response
   sent, answered   Sub-reads sent and response packets fully arrived
   cut_done         Last sub-read sent
   started          Header of sub-read 0 arrived
   taken            Picked for R
   ===============  ========================================================

A tag holds its record, its sub-read number within the record (0 to 36), the
sub-read length, whether its header arrived, the count of data beats written,
and the response and trace bits of each beat from the header.

The table below gives the events that allocate and free them.

.. table:: Allocation and release

   ======  ==========================================  ===============================================
   Item    Allocated                                   Freed
   ======  ==========================================  ===============================================
   Record  AR register moves on                        R handshake of RLAST
   Tag     Sub-read loaded into the header register    R handshake of the sub-read's last beat
   ======  ==========================================  ===============================================

A locally answered transaction takes a record and no tag. Since tags are freed
as data leaves, a burst longer than the tag pool reuses its early tags for its
later sub-reads. The cutter serves one transaction at a time, so every
transaction that holds tags ahead of it has been cut completely and can drain.

``records_used_o`` and ``tags_used_o`` count the records and tags in use.

4. Cutting
==========

The cutter keeps the address of the next sub-read, the beats left and the
beats up to the next jump in address (``run``). A sub-read has the smaller of
seven beats and ``run``. The table below gives the start values and the step
after each sub-read.

.. table:: Cutting by burst type

   =========================  ==========================  ================================================
   Burst                      Start of run                After a sub-read of k beats
   =========================  ==========================  ================================================
   At most seven beats        N                           One sub-read, original address and burst type
   INCR                       N                           Address aligned to the size, plus k × 2^size
   WRAP                       Beats up to the upper wrap  Address plus k × 2^size, or the lower wrap
                              boundary                    boundary with run set to the beats left, when
                                                          run reaches zero
   FIXED                      N                           Address unchanged
   =========================  ==========================  ================================================

Sub-reads of a cut WRAP transaction are sent as INCR, those of a FIXED one as
FIXED. Only the low twelve address bits change. A non-modifiable transaction
of more than seven beats is not cut (section 8).

5. Hazard check
===============

The transaction in the AR register is compared with every record in one cycle.
It waits while a record is open, has the same ID and node, and either of the
two is non-modifiable or both lie in the same 4 KB page. A record is open from
its allocation until it has sent its last sub-read and the last beat of every
response packet has arrived. The wait holds the AR register, so later
transactions wait behind it. An error transaction never waits, because it is
not sent.

6. Response capture
===================

A response header is taken when all the conditions below hold. Otherwise the
whole packet is dropped, ``err_rsp_o`` reports UNMATCHED with the tag as ID
and the source node as address, and the assertion ``a_rsp_matched`` fails in
simulation.

* The tag is below RD_TAGS, allocated and has not had its header yet.
* The kind is read response.
* The length field equals the tag's sub-read length.
* The header beat is not the last beat of the packet.

Data beats beyond the header's length are not written. A packet whose data
beats do not match its length field is reported by the assertion
``a_rsp_length``.

7. R streaming
==============

A record is ready for R when it is allocated, not yet picked, no longer
waiting in the order chain, and either its first sub-read's header has arrived
or it is answered locally. Ready records are picked round-robin into the
advance slot, and from there into the current slot when the current
transaction issues its last beat, so transactions follow each other without a
gap. RRESP and RTRACE of each beat come from the tag's header, RID and RIDUNQ
from the record. RLAST is driven when the beats issued reach ARLEN + 1.

The order chain takes the record at allocation and releases its successor at
the RLAST handshake, so the next transaction of an ID is picked only after the
earlier one has left R completely.

8. Locally answered transactions
================================

A destination outside MX × MY × MZ gives DECERR, and a non-modifiable
transaction of more than seven beats SLVERR, with DECERR checked first.
``err_req_o`` reports the event one cycle after the record is taken, with the
ID and address of the transaction. The record goes through the order chain
like any other, and R gives ARLEN + 1 beats of zero data with the error and
RTRACE equal to ARTRACE. ARLOCK is ignored, so an exclusive read completes as
a normal read.

9. Ports
========

The ports of ``sw_axi_rd_path`` are listed below. The AR and R signals are
those of the block's subordinate port.

.. table:: Read path ports

   ===================  ===  =============================  ==========================================
   Port                 Dir  Type                           Meaning
   ===================  ===  =============================  ==========================================
   clk_i, rst_ni        in   logic                          Clock, active-low reset
   s_axi_ar*            in   AR channel                     Read address, ``s_axi_arready_o`` out
   s_axi_r*             out  R channel                      Read data, ``s_axi_rready_i`` in
   req_valid_o          out  logic                          Request beat valid, high through the packet
   req_ready_i          in   logic                          Request beat accepted
   req_beat_o           out  sw_axi_beat_t                  Request beat, node is the destination
   req_len_o            out  [PKT_LEN_W-1:0]                Packet length, always 2
   rsp_valid_i          in   logic                          Response beat, taken in every cycle
   rsp_beat_i           in   sw_axi_beat_t                  Response beat, node is the source
   err_req_o            out  sw_axi_err_t                   DECODE or UNSUPPORTED, write 0
   err_rsp_o            out  sw_axi_err_t                   UNMATCHED, write 0
   records_used_o       out  [4:0]                          Read records in use
   tags_used_o          out  [5:0]                          Read tags in use
   ===================  ===  =============================  ==========================================

10. Assertions
==============

The modules carry the concurrent assertions below, besides the known-value
checks of their control outputs.

.. table:: Assertions

   ==========================  =============================================================
   Assertion                   Checks
   ==========================  =============================================================
   a_ar_handshake              ARVALID held and AR payload stable until ARREADY
   a_arready_reset             ARREADY low in reset and in the first cycle out of reset
                               (checked through reset)
   a_r_handshake               RVALID held and R payload stable until RREADY
   a_req_handshake             Request beat held until accepted
   a_req_no_bubble             Valid stays high from the header to the last request beat
   a_rec_alloc_free            No record allocated twice
   a_tag_alloc_free            No tag allocated twice
   a_tag_free_complete         A tag is freed only after all its data arrived
   a_free_after_answer         A record is freed only after every response arrived
   a_id_order                  RLAST of an ID in the order of acceptance (issue counter per ID)
   a_rsp_matched               No unmatched response (off with SW_AXI_ALLOW_UNMATCHED)
   a_rsp_length                Data beats of a response match its length field
   a_one_hit                   At most one tag holds a (record, sub-read) pair
   a_cur_not_waiting           R never streams a waiting record
   ==========================  =============================================================

11. Unit tests
==============

The cocotb testbench drives AR and R, answers every request packet as a
completer would, with data and responses computed from the beat address, and
checks every R beat against AXI beat addresses computed independently of the
RTL. It runs with ``make -f sw_axi_rd.mk`` in ``dv/unit`` (``SIM=verilator``
selects Verilator). The tests are listed below.

.. table:: Unit tests

   ============================  ==============================================================
   Test                          Case
   ============================  ==============================================================
   test_rd_latency               Zero-load cycle counts of section 2.3
   test_rd_cut                   INCR, WRAP and FIXED at every size and several lengths and
                                 start offsets, sub-reads compared with the cutting rule one by
                                 one
   test_rd_out_of_order          300 random reads on five IDs, responses returned in random
                                 order with gaps, back-pressure on requests and R
   test_rd_long_bursts           Bursts of 101 to 256 beats, longer than the tag pool
   test_rd_errors                DECERR and SLVERR between normal reads of the same ID
   test_rd_hazard                Device and same-page reads wait, other pages, IDs and nodes do
                                 not
   test_rd_throughput            64 bursts of 16 beats on four IDs, responses sent at once and
                                 60 cycles after their request
   test_rd_unmatched             Unknown tag, wrong length, wrong kind and a duplicate response
   test_rd_reset                 Reset in mid-traffic with every port closed, then an AR
                                 offered in the first cycle out of reset, not taken there and
                                 taken in the second
   test_rd_chain_reuse           A record number reused at once by the same ID while its
                                 successor waits
   test_rd_tag_order             Two bursts longer than the tag pool, the later one answered
                                 first
   test_rd_hazard_back_to_back   Conflicting same-ID reads accepted back to back, each request
                                 after the earlier response
   test_rd_alloc_at_rlast        A same-ID record allocated from four cycles before to four
                                 cycles after the RLAST handshake of the previous one
   ============================  ==============================================================

Three runs use them: ``rd_default`` (16 records, 32 tags), ``rd_small`` (2
records, 2 tags, all tests but the throughput) and ``rd_unmatched``. In
``test_rd_throughput`` R reaches 0.843 beats per cycle with either response
delay, the rate at which back-to-back responses of 7, 7 and 2 data beats
bring data (16 data beats in 19).
