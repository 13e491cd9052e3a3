=====================================
AXI5 Completer (``sw_axi_cpl``)
=====================================

The completer serves the fabric transactions that other tiles send to this
tile's memory. It takes each request packet whole from the node egress into a
tracker entry, issues it on the AXI5 manager port with the entry index as the
AXI ID, collects the read data or the write response, and returns one response
packet to injection. The memory may complete entries in any order and may
interleave R beats of different IDs.

1. Structure
============

The unit is split into the modules below.

.. table:: Modules of the completer

   ==================  ===============================================================
   Module              Function
   ==================  ===============================================================
   sw_axi_cpl          Top: request intake, tracker, class 0 ready, manager port ties
   sw_axi_cpl_issue    AR and AW queues, write strobe queue, write data staging, W issue
   sw_axi_cpl_queue    Issue queue whose tail slot is written before it is committed
   sw_axi_cpl_resp     R and B capture, read data buffer, completion queue, response
                       packets
   sw_axi_rf           Read data buffer on the 1R1W register-file macros
   sw_ram_2p           Flop arrays of the queues and of the write data staging
   ==================  ===============================================================

2. Ports
========

The ports are listed below. The manager port carries the signals of the block
datasheet (section 3.3) with an ID width of 4, and is not repeated here.

.. table:: Ports other than the manager port

   ==============  =========  =============  ==============================================
   Signal          Direction  Width          Description
   ==============  =========  =============  ==============================================
   clk_i           in         1              Node clock
   rst_ni          in         1              Active-low asynchronous reset
   req_valid_i     in         1              Class 0 beat from ejection, always taken
   req_beat_i      in         sw_axi_beat_t  Beat, with the source node in ``node``
   class0_ready_o  out        1              Node egress class 0 ready
   rsp_valid_o     out        1              Response beat valid
   rsp_ready_i     in         1              Response beat taken by injection
   rsp_beat_o      out        sw_axi_beat_t  Beat, with the destination node in ``node``
   rsp_len_o       out        4              Beats of the response packet, header included
   entries_used_o  out        5              Tracker entries in use
   ==============  =========  =============  ==============================================

3. Tracker
==========

The tracker has CPL_ENTRIES entries. An entry is allocated when the head beat
of a request packet is taken, always the lowest free one, and is freed when
the last beat of its response packet is taken by injection. Each entry holds
the source node, the tag, the kind and the part length. The entry is marked
in use at the head beat, and its fields are written in the next cycle from
registers loaded at the head. This keeps the late head beat off the write
enables of every entry. No entry is read before its request has left the AR
or AW queue, which is later. The phase of an entry
follows from where it is held, as the table below shows.

.. table:: Entry phases

   ==========  ==================================  =====================================
   Phase       Held in                             Ends when
   ==========  ==================================  =====================================
   Free                                            The head beat of a request is taken
   Request     Intake, then the AR or AW queue     ARVALID or AWVALID handshake
   Issued      Manager port                        Last R beat (by count) or B handshake
   Complete    Completion queue, response output   Last response beat taken
   ==========  ==================================  =====================================

A write entry may still have W beats to send after its AW handshake, and its W
beats may also be sent before it. An R or B beat for an entry that is not
Issued, of the wrong kind, or with an ID of CPL_ENTRIES or more, is an error
caught by an assertion. The RTL keeps a used bit per entry, and the assertions
follow the phases explicitly.

4. Request intake and issue
===========================

4.1 Request packets
-------------------

Every beat on ``req_valid_i`` is taken. The head beat is decoded as a
request header. A read request packet is its header and one zero beat, which
is dropped. A write request packet is its header and len + 1 data beats,
which go to the write data staging. The address-channel fields of the header
and the entry, and the strobes and WTRACE bits, are copied into registers at
the head beat. In the next cycle the copies are written into the open tail
slot of the AR or AW queue and into the open slot of the write strobe queue.
The head beat arrives late from the node, and the copy keeps it off the wide
write enables of the queues. The slots are committed when the tail beat is
taken, which is in the cycle after the head at the earliest, so the slot is
written no later than its commit and the request is visible to the manager
port only once the whole packet is in. A
write packet whose tail comes early still ends on its reserved staging beats,
so the next packet's data is never shifted.

4.2 Manager port requests
-------------------------

ARVALID, AWVALID and WVALID are high while their queue holds a committed
request, and the payload is read from the queue head without a further
register. ARs leave in the arrival order of read request packets, AWs in the
arrival order of write request packets, and W bursts in the same order as the
AWs. W does not wait for AW and AW does not wait for W. The fields are driven
as follows.

.. table:: Manager port request fields

   ==============  ===============================================================
   Signal          Value
   ==============  ===============================================================
   AxID            Tracker entry index
   AxADDR          Header addr, and likewise AxSIZE, AxBURST, AxCACHE, AxPROT,
                   AxQOS, AxREGION and AxTRACE
   AxLEN           Header len, zero-extended to 8 bits
   AxLOCK          0
   AxIDUNQ         1
   WSTRB, WTRACE   Header strb and wtrace of the beat
   WLAST           High on beat len
   AWAKEUP         High while any entry is in use, from the cycle after the head
                   beat of the first request
   ==============  ===============================================================

5. R and B capture
==================

RREADY and BREADY come from one flop that reset clears and the first clock
edge after reset sets. They are low in reset and in the first cycle out of
reset, and high in every cycle from the second. An R beat is written into the read data buffer at address
{RID, beat}, where the beat number is a counter per entry, and its RRESP and
RTRACE are kept per entry and beat. The beat whose number equals the entry's
length completes the entry, and RLAST must agree with it. A B handshake
completes its entry and keeps BRESP and BTRACE. Completed entries enter the
completion queue in completion order, an R completion ahead of a B in the
same cycle.

6. Response packets
===================

The response packet of the entry at the head of the completion queue is
loaded into the output register when the output is empty or its last beat is
taken, so packets can follow each other without an idle cycle. The header is
laid out as in the block datasheet (section 5.4), with the response and trace
fields of beats beyond the length set to zero. A read response then carries
its len + 1 data beats from the buffer, and a write response one zero beat.
``rsp_len_o`` is len + 2 for a read and 2 for a write, and is held for the
whole packet.

The buffer has a synchronous read. The read of data beat 0 is issued in the
cycle the header is loaded, and each later read in a cycle in which the
buffer output is empty or moves to the output register. Once the head is
taken, ``rsp_valid_o`` therefore stays high until the last beat, whatever
``rsp_ready_i`` does.

7. Class 0 ready
================

Class 0 ready is a register. Its value in cycle t is computed in cycle t−1
from the state after cycle t−1, that is with the head beats, response packet
ends and W handshakes of cycle t−1 included. It is high exactly when, in that
state,

* at least two tracker entries are free, and
* at least ten write staging beats are free.

A read request uses one entry and no staging. A write request uses one entry
and len + 1 staging beats from its head beat until each beat's W handshake.

The rule covers the node's sampling cycle with one packet to spare. The node
egress picks a packet only in a cycle in which it is not streaming a packet,
samples class ready in that cycle, and presents the head from the next cycle
(interface specification of the node, section 6.6). The earliest pick after a
packet is the cycle in which its tail is taken, and every packet has at least
two beats. In any cycle t there is therefore at most one class 0 packet that
the completer must take and that the state above does not yet hold: either
the packet picked in t−1, whose head arrives in t, or the packet picked in t,
which needs ready high in t. That packet needs one entry and at most five
staging beats, and the rule keeps room for two. The spare packet keeps the
rule safe under the interface specification's own statement for a registered
ready (room for two whole packets beyond those presented), and against a pick
that samples ready one cycle earlier. An assertion checks that every head beat
finds a free entry and enough staging.

8. Zero-load latency
====================

At zero load, with the manager port and injection ready, the completer adds
the cycles below. Cycle t is the cycle of the named event, and the count is
the cycle in which the result is first seen, less t. The unit test
test_cpl_zero_load measures every count and fails on any other value.

.. table:: Zero-load cycle counts

   ==========================================  =====================================  ======
   Event in cycle t                            Result                                 Cycles
   ==========================================  =====================================  ======
   Tail beat of a read request at ``req_*``    ARVALID high                           1
   Tail beat of a write request at ``req_*``   AWVALID and WVALID high                1
   Head beat of a request at ``req_*``         AWAKEUP high (tracker was empty)       1
   Last R beat handshake                       Response head, ``rsp_valid_o`` high    2
   B handshake                                 Response head, ``rsp_valid_o`` high    2
   ==========================================  =====================================  ======

9. Storage
==========

The completer holds the storage below.

.. table:: Storage

   ===========================  ======================  ===================  ==============
   Store                        Size                    Implementation       Bits
   ===========================  ======================  ===================  ==============
   Read data buffer             16 entries × 8 beats    sw_axi_rf, four      32,768
                                × 256 bits              128 × 64 macros
   Write data staging           16 beats × 256 bits     sw_ram_2p            4,096
   Write strobe queue           CPL_ENTRIES × 168 bits  sw_ram_2p            2,688
   AR queue, AW queue           CPL_ENTRIES × 76 bits   sw_ram_2p, each      1,216 each
   Tracker and completion       CPL_ENTRIES × 46 bits   Flops                736
   ===========================  ======================  ===================  ==============

The read data buffer is sized for 16 entries whatever CPL_ENTRIES is, because
its address is {entry, beat} and one macro row holds 128 words. The write data
staging holds three whole five-beat write packets, one more than the class 0
ready rule needs.

10. Reset
=========

While ``rst_ni`` is low, ``class0_ready_o``, ``rsp_valid_o``, ARVALID,
AWVALID, WVALID, RREADY, BREADY and AWAKEUP are low, and beats on
``req_valid_i`` are ignored. All entries, queues and buffered data are lost.
Class 0 ready, RREADY and BREADY are registers cleared by reset. They are
low in the first cycle out of reset and high from the second, so a request
head can arrive in the third cycle out of reset at the earliest.

11. Assertions
==============

The module assertions are listed below, besides the handshake checks on AR,
AW, W and the response output (valid held and payload stable until taken).

.. table:: Assertions

   ==================  ==========================================================
   Assertion           Property
   ==================  ==========================================================
   a_head_room         Every head beat finds a free entry and enough staging
   a_alloc_unused      An entry is never allocated while in use or in any phase
   a_free_done         Only a Complete entry is freed
   a_count_matches     The entry count equals the used bits
   a_fill_in_use       The entry whose fields are written is marked in use
   a_ar_entry          The AR ID is a read entry in phase Request
   a_aw_entry          The AW ID is a write entry in phase Request
   a_r_entry           R only for an Issued read entry
   a_b_entry           B only for an Issued write entry
   a_rready_reset,     RREADY and BREADY low in reset and in the first cycle out
   a_bready_reset      of reset (checked through reset)
   a_r_id_range        RID below CPL_ENTRIES
   a_b_id_range        BID below CPL_ENTRIES
   a_rlast_matches     RLAST on exactly the beat that completes the entry
   a_ridunq            RIDUNQ returned high
   a_bidunq            BIDUNQ returned high
   a_read_length       A read request packet has two beats
   a_write_length      A write request packet has len + 2 beats
   a_no_runt           No one-beat request packet
   a_head_kind         The head is a read or write request
   a_rsp_no_bubble     No idle cycle inside a response packet
   a_rsp_len_stable    ``rsp_len_o`` constant over a packet
   a_prefetch_ready    A data beat is in the buffer output when it is needed
   ==================  ==========================================================

12. Verification
================

The unit testbench (``sw_axi_cpl_tb`` with the cocotb module
``sw_axi_cpl_test``) drives request packets through a model of the node
egress that follows the pick rule of section 7, picking at the earliest cycle
it allows and dropping TVALID inside packets at random. A memory model on the
manager port checks every AR, AW and W against the request packets in arrival
order, and answers with random data, RRESP, RTRACE, BRESP and BTRACE,
interleaving R beats across IDs and completing entries in random order, with
random ready on AR, AW and W. A response checker compares every response
packet with what the memory returned for its request, and checks the class 0
ready rule of section 7 in every cycle.

.. table:: Unit tests

   ============================  ============================================================
   Test                          Content
   ============================  ============================================================
   test_cpl_zero_load            Cycle counts of section 8 for reads and writes of 1 and 5
                                 beats
   test_cpl_every_length         Reads of 1 to 7 beats and writes of 1 to 5 beats at sizes
                                 0 to 5, with back-pressure
   test_cpl_random_fast          600 random packets, fast memory, ready limited by entries
   test_cpl_random_backpressure  600 random packets, back-pressure on every channel and
                                 bubbles inside request packets
   test_cpl_slow_memory          300 random packets, slow memory, ready at its limits
   test_cpl_stall_and_release    Memory stalled until ready falls, then drained
   test_cpl_reset_mid_traffic    Reset with entries in use, then class 0 ready, RREADY and
                                 BREADY low in the first cycle out of reset and high in the
                                 second, with request packets offered from the first
   ============================  ============================================================

The runs are made by ``make -C dv/unit test UNIT=cpl`` (``SIM=verilator``
for Verilator, ``SEED=n`` for another seed), with CPL_ENTRIES of 16 and 4. All
seven tests of both runs pass on the simulator with seeds 1 to 4 and on
Verilator with seed 1.
