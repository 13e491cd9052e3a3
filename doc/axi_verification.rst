==================================================
Sternway-NoC AXI5 Network Interface Verification
==================================================

The AXI5 network interface (``sw_axi_ni``) is verified at the top level, on a
mesh of nodes with an interface at every tile, with cocotb and a
transaction-level reference model. The model and the tests were written from
the block datasheet (AXI5 network interface datasheet) without reading the RTL
bodies, only the package and the top's port list. Where the RTL and the
datasheet disagree, the datasheet decides, and a failing test stays in the
regression as a known issue until the RTL is fixed.

1. Testbench
============

1.1 Structure
-------------

The testbench top ``sw_axi_mesh_tb`` instantiates ``sw_mesh`` and one
``sw_axi_ni`` per node in the generate scope ``g_tile[n]``, where
n = x + MX (y + MY z). Each scope holds the subordinate port as
``s_axi_*``, the manager port as ``m_axi_*`` and the register port as
``ni_*``, without the ``_i`` and ``_o`` suffixes. The pool parameters of the
top pass through, so one testbench serves both configurations of section 3.

Every AXI5 channel is driven and sampled by cocotbext-axi stream sources and
sinks, defined with the AXI5 signals of the datasheet (``awtrace``,
``awidunq``, ``awakeup``, ``wtrace``, ``btrace``, ``bidunq``, ``artrace``,
``aridunq``, ``rtrace`` and ``ridunq``), so that every transaction carries its
own trace and unique-ID bits. The registers are read and written with the
cocotbext-apb master. One test (``master_ram``) puts the stock cocotbext-axi
``AxiMaster`` and ``AxiRam`` on every tile instead.

.. table:: Testbench agents per tile

   ==============  ============  ================================================
   Agent           Port          Behavior
   ==============  ============  ================================================
   Manager         ``s_axi``     Queues AW with its W beats, and AR, in issue
                                 order, with random valid gaps on AW, W and AR
                                 and random ready gaps on B and R
   Tile memory     ``m_axi``     Random latency per transaction, B and R out of
                                 order across IDs, R beats of different IDs
                                 interleaved, random ready and valid gaps on all
                                 five channels
   APB master      ``ni``        Register reads and writes
   ==============  ============  ================================================

The testbench can cap the class 0 space that each tile's interface sees
(``tx_space_limit``) and can take over a tile's node egress (``rx_inject``
with the ``rx_*`` signals), holding the node's own egress meanwhile. While it
drives the egress, the interface's matched-response assertions
(``a_rsp_matched`` of the read and write return) are switched off. Concurrent
assertions in every tile check the injection rules of datasheet section 8.1
in every mesh test: space before a start, no gap, TDEST and TUSER equal on
every beat and matching the header, TLAST on the beat the header gives, and
beats held while not accepted.

1.2 Tile memory
---------------

The tile memory is written for this testbench, because the cocotbext-axi
``AxiRam`` answers in order. It takes the local address below the node field,
holds a byte image that starts from a fixed pattern of tile and address, and
applies a write when its last W beat arrives. It answers SLVERR for every beat
in the local page at 0xF000 and drops writes there, so that memory errors
travel back to the requester. Its RTRACE of a beat is ARTRACE XOR bit
AxSIZE of the beat address, and its BTRACE is AWTRACE, so that trace bits are
predictable per beat after cutting. It echoes AxIDUNQ on BIDUNQ and RIDUNQ.

The memory also checks the manager port: no ID is reused while its
transaction is outstanding, IDs stay below CPL_ENTRIES, WLAST falls on the
last beat of AWLEN, ``aridunq`` and ``awidunq`` are high, and ``awakeup`` is
high at every AR and AW handshake.

2. Reference model
==================

The model (``dv/axi/model``) is a Python package with its own unit tests
(section 4.1). It predicts, for every transaction issued at a subordinate
port, the response at that port, the fabric transactions that must reach the
target tile's memory, and the register contents.

.. table:: Model contents

   ==================  ==========================================================
   Module              Contents
   ==================  ==========================================================
   ``axi.py``          Transactions, legality of the stimulus, beat addresses and
                       byte lanes for FIXED, INCR and WRAP with narrow sizes and
                       unaligned starts, decode of the node field, the local
                       errors and the cutting into fabric transactions
   ``memory.py``       Image of every tile memory, the testbench memory's
                       error page and trace rules
   ``reference.py``    Order per ID, response prediction, write commit, matching
                       of requests at the memory and the hazard checks
   ``registers.py``    Error counters, status, first-error capture and interrupt
   ==================  ==========================================================

2.1 Checks at the subordinate port
----------------------------------

Transactions of one tile, direction and ID are kept in issue order. Each R
beat and each B must belong to the oldest outstanding transaction of its ID.
R must not switch to another transaction before RLAST. Every beat is checked
for RRESP, RTRACE, RIDUNQ, RLAST and the data of its active byte lanes, and
every B for BRESP, BTRACE and BIDUNQ. A transaction whose node field is
outside the mesh expects DECERR, and a non-modifiable one longer than 7 read or
5 write beats expects SLVERR, DECERR taking precedence. Either gets zero data
on every beat or one B, with the trace bit of the request. An exclusive
access expects the memory's response, as a normal access.

A byte whose final value depends on an order that AXI leaves free holds the
set of values it may take. A read expects, per byte, the committed value or
the value of any write to that byte that was outstanding during the read.
Writes of one tile and one ID to one address are ordered by the hazard rule,
so only writes of different IDs or tiles leave a set. A write cut short by a
reset leaves each of its bytes with the old value or any value that the write
passed through, since a FIXED write can stop at a part boundary.

2.2 Checks at the manager port
------------------------------

Every AR and every AW with its W beats at a tile memory must match an
outstanding fabric transaction of the model: address, length, size, burst,
CACHE, PROT, QOS, REGION and trace, and for writes the data on strobed bytes,
the strobes and WTRACE of every beat. This checks the cutting of the
datasheet beat by beat. A request that matches none is an error. When a
transaction's first part reaches the memory, every earlier transaction of the
same tile, direction and ID to the same node that is non-modifiable, or lies
in the same 4 KB page, must have been answered by the memory in full (device
and overlap order). A later part of a FIXED write must reach the memory only
after the memory's B of the previous part.

2.3 End of test
---------------

Every test waits for all responses and fails on any transaction left
unanswered. It then compares every byte of every tile memory that the model
has seen written against the image, and reads every register of every tile
over APB against the model. OUTSTANDING and TAGS_IN_USE must read zero, which
finds leaked records, tags and tracker entries.

3. Running the tests
====================

The tests run with ``make -C dv/axi`` on the simulator named in the tool
folder. The variables below select one run.

.. table:: Make variables

   ==========  ==========  ===================================================
   Variable    Default     Meaning
   ==========  ==========  ===================================================
   TEST                    One test by name, or the regression when empty
   MESH        2x2x2       Mesh size
   SEED        1           Seed of the stimulus and of the memory latencies
   POOLS       default     ``default`` or ``min`` (2 records, 2 tags per
                           direction, 4 tracker entries)
   BUILD_DIR   build/axi   Output folder
   ==========  ==========  ===================================================

``make -C dv/axi test`` runs the model's unit tests and the 2x2x2 regression
on fixed seeds, and fails on any failed case, on a run without a results file
and on an assertion message in a simulator log. ``make -C dv/axi perf`` runs
the targets on 4x4x4. Each run writes ``results.xml``, ``sim.log``,
``status`` and ``seconds`` into ``BUILD_DIR/run/SIM/TEST_MESH_SEED_POOLS``.
Every 2x2x2 run is kept short, so that the regression fits a CI budget of about
ten minutes with two simulations at a time. ``SIM=verilator`` selects the open
simulator through cocotb's makefiles, and ``LINE_COVERAGE=1`` adds Verilator's
line and assertion coverage. ``make coverage`` runs the whole regression that
way, one Verilator build for each pool configuration. The tests take the mesh
size from ``MESH``. The tests
local_errors and registers address tiles 2 and 3, and zero_load and the
throughput tests the tile at (1, 1, 0), so they need larger meshes. Of the
other runs of the regression, long_bursts, random_traffic, reset_traffic and
long_backpressure were run on 2x1x1 with the simulator named in the tool
folder and passed.

A 4x4x4 simulation takes close to 4 GB of memory, so the perf runs are best
made one at a time (``make -C dv/axi perf`` without ``-j``).

4. Tests
========

4.1 Model unit tests
--------------------

``test_model_axi.py``, ``test_model_reference.py`` and
``test_model_registers.py`` check the model against hand-worked cases: beat
addresses and lanes of every burst type, the cutting of INCR, WRAP and FIXED
bursts (37 read and 52 write parts for 256 beats of 4 bytes), the decode,
order and interleaving faults, local errors, the memory image with strobes and
free orders, the matching at the memory, the device, overlap and FIXED order
faults, and the registers. ``test_ports.py`` compares the top's port list with
the datasheet's port table and property table (A5).

4.2 Mesh tests
--------------

Every test below runs with the checks of section 2. The regression runs each on
2x2x2.

.. table:: Mesh tests

   =======================  ==========================================================
   Test                     Stimulus and purpose
   =======================  ==========================================================
   smoke                    One-beat writes then reads between every pair of tiles
   burst_types              INCR, WRAP and FIXED at every size with unaligned starts
                            and random strobes, written then read back
   long_bursts              4 KB bursts of 32-byte beats and 256-beat bursts of
                            4-byte beats in both directions, more parts than tags
                            (A2). With minimum pools only the 256-beat bursts run
   random_traffic           Random bursts of every kind between all tiles on eight
                            IDs, also with minimum pools
   backpressure             Random bursts with half of all cycles paused on every
                            channel of both ports and slow memories, also with
                            minimum pools
   same_id_streams          One ID streaming to one node and to many nodes
   hazards                  Same-ID device reads and writes to one node, same-ID
                            overlapping writes, same-page writes of other IDs
   single_id_reuse          One ID mixing 1-beat and 40-beat bursts to all nodes,
                            so numbers are reused while successors wait (A3), at
                            minimum and default pools
   fixed_writes             FIXED writes of 6 to 16 beats to one address with the
                            memory answering out of order, and the final memory
                            checked (A4)
   local_errors             DECERR and SLVERR between normal transactions of one
                            ID, DECERR over SLVERR, exclusive accesses, counters
                            and first-error capture
   memory_errors            SLVERR from the memory on R per beat and on B
   registers                Unmapped addresses, read-only registers, W1C, re-arming
                            of the capture, interrupt enable, counters
   reset_traffic            Two fabric resets with every tile busy, every port
                            checked quiet in reset and the registers zero after
                            it, then random traffic
   reset_first_cycle        AR, AW with W, an APB read and a stray write response at
                            the node egress, offered in the first cycle after the
                            interfaces leave reset on every tile. Every ready of the
                            interface is low in that cycle, each offer is taken in
                            the second cycle and completes, and the stray response is
                            counted as unmatched
   wakeup                   AWAKEUP of the manager port against AWVALID and ARVALID,
                            the subordinate's AWAKEUP held low
   hotspot                  Every tile reads and writes one slow tile memory that
                            back-pressures every channel, so its tracker and
                            staging fill, at default and minimum pools
   long_backpressure        256-beat and 4 KB bursts between every tile and its
                            farthest tile in both directions, with back-pressure on
                            every channel, also with minimum pools
   master_ram               Stock cocotbext-axi ``AxiMaster`` and ``AxiRam`` on every
                            tile, concurrent writes and read-back on two IDs per tile,
                            compared with the data written
   hazard_hold              Same-ID device reads, same-page reads and writes, and a
                            write after a device write to the same node, with R or B
                            held. The waiting transaction leaves after the last
                            response packet of the earlier one has arrived and before
                            that response leaves on R or B. Later transactions of its
                            channel leave after it, no later AR is taken during a
                            read's wait, and the other channel, other nodes, pages
                            and IDs keep moving (sections 6.3 and 11)
   hazard_aw_hold           Same-page writes and a write after a device write, each
                            followed by three later writes: no AW is taken while a
                            write waits (section 6.3)
   hazard_release           Held reads, and held writes with first parts of 1 to 5
                            beats, each behind one earlier transaction of its ID on
                            an idle mesh: the cycle at which the held transaction
                            leaves (section 5.2)
   class0_turn              On every tile at once, read and write requests queued
                            behind zero class 0 space out of reset, after a read, and
                            after a fabric reset: the starts alternate from the
                            requester with the turn, and a six-beat write held
                            against four beats of space is passed by exactly the one
                            read with the turn (section 8.1)
   error_collisions         Read and write error reports swept across each other over
                            nine offsets, and a clear swept across a report over
                            seven, then 48 overlapping error transactions of both
                            paths, every one counted (sections 9.3 and 9.4). The
                            cycle in which each report sets ERR_STATUS and a clear
                            takes effect is found by APB reads every other cycle at
                            both phases, and irq_o must follow it in the same cycle
   unmatched_response       The testbench offers response packets in place of the
                            node: a free read tag, a free write tag, a request kind,
                            a wrong length and no data beat. Each is dropped, counted
                            and captured, and the genuine responses complete
                            (sections 6.6 and 9.4)
   write_response_no_data   The testbench offers a write response packet of one beat,
                            TLAST on its header, for the tag of an outstanding write
                            and for a free tag. Each is dropped and counted, the
                            write keeps its record and tag, no B is given before its
                            own response, and it completes (section 6.6)
   zero_load                Section 5.2
   read_throughput          Section 5.1, on 4x4x4 only
   write_throughput         Section 5.1, on 4x4x4 only
   =======================  ==========================================================

An unmatched response packet (a tag not outstanding, or a kind or length that
does not match it) cannot be caused from the AXI5 ports, because every
response packet answers a request of the interface, so unmatched_response
makes such packets by taking over the node egress. The other tests check
that CNT_UNMATCHED and its status bit stay zero.

Every ready output of the interface is driven from a flop that is reset low,
so it is low while rst_ni is low and in the first cycle out of reset, and can
first be high in the second. The rule covers AWREADY, WREADY and ARREADY of
the subordinate port, RREADY and BREADY of the manager port, the egress
TREADY (``node_rx_tready_o``) and PREADY. reset_first_cycle offers a
transfer in the first cycle on every one of these ports that can take one
then. R and B cannot be offered on the manager port in that cycle, because
no request is outstanding, so RREADY and BREADY are only checked low.

4.3 Review findings
-------------------

The findings of the design review of the interface are covered as follows.

.. table:: Review findings and their checks

   =======  ===============================================================
   Finding  Check
   =======  ===============================================================
   A1       read_throughput and write_throughput on 4x4x4 (section 5.1)
   A2       long_bursts at default and minimum pools, 256-beat bursts of
            4-byte beats in both directions (37 read and 52 write parts)
   A3       single_id_reuse at default and minimum pools
   A4       fixed_writes at default and minimum pools, final memory checked
   A5       ``test_ports.py``: no AWATOP, and the port list against the
            datasheet's port and property tables
   A6       Not a test of this plan: synthesis and layout of the block with
            the register-file macros (make synth and make pnr)
   =======  ===============================================================

Findings A7 to A19, from the two reviews of the node port's admission, are
checked by the node port's unit testbench, the port's assertions in every
mesh test and the throughput tests, as the Sternway-NoC Design Review lists
them (section 3).

4.4 Unit testbenches from the datasheet
---------------------------------------

The read path, the write path and the completer have unit testbenches in
``dv/unit`` written with their RTL, which their unit datasheets describe.
Each of the three has a second testbench, and the register block has one,
written from the datasheets alone, without the RTL bodies and without the
first testbenches.

The read path's second testbench (``sw_axi_rd_ind_tb``, cocotb module
``sw_axi_rd_ind_test``) cuts each accepted AR as section 5.1 states and
compares every request packet field by field with section 5.3, in acceptance
order. A fabric stand-in answers each request with a response packet after a
random delay, in any order across tags, with gaps inside packets and a random
response per beat. The model checks every R beat, the order per ID, the
absence of interleaving, the hazard wait, the error reports and the in-use
counts within one cycle. It runs at the default pools and at two records and
two tags on other mesh sizes and node field positions, and its dropped-response
case runs apart with the unmatched-response assertion off (``make -C dv/unit
test UNIT=axirdind``).

.. table:: Read path tests from the datasheet

   ======================  ===============================================================
   Test                    Stimulus and purpose
   ======================  ===============================================================
   test_rdind_zero_load    Read request and read return legs of section 10
   test_rdind_bursts       WRAP of 8 and 16 beats at every start beat, FIXED and INCR
                           around the part size, sizes 0 to 5, unaligned, back-pressure
   test_rdind_long_bursts  256-beat INCR reads with more parts than tags
   test_rdind_id_order     Same-ID streams to four nodes, reordered by the fabric
   test_rdind_hazard       Device and same-page pairs held to the earlier read's last
                           response beat, later ARs held too, conflicting ARs back to back.
                           A read the rule does not hold waits only while the held read
                           owns every tag
   test_rdind_errors       DECERR on each coordinate, SLVERR on long non-modifiable reads,
                           mixed into same-ID streams, no injection
   test_rdind_pools        Responses held until every record, then every tag, is in use
   test_rdind_random       Mixed reads on six IDs and three pages with random timing
   test_rdind_reset        Five resets in mid-traffic, each followed by an AR offered in the
                           first cycle after it and taken in the second
   test_rdind_model_cases  The read counterexamples of datasheet section 13
   test_rdunm_drop         Free tag, request kind, wrong length, no data beat and a second
                           header, each dropped and reported
   ======================  ===============================================================

The write path's second testbench (``sw_axi_wr_ind_tb``, cocotb module
``sw_axi_wr_ind_test``) drives W before, with and after AW, starts a request
packet only when the class 0 space covers it, answers each part after a
random delay and in any order, and stalls B at random. Its model cuts each
write into parts and checks every header field, strobe, data beat and
destination, the tag use, the hazard and FIXED waits, B order and worst
response, the error reports and the in-use counts. It runs with the default
pools, with two records and two tags, and in a dropped-response run with the
unit's assertions off (``make -C dv/unit test UNIT=axiwrind``).

.. table:: Write path tests from the datasheet

   ===============================  ========================================================
   Test                             Stimulus and purpose
   ===============================  ========================================================
   test_wrind_zero_load             Write request and write return legs of section 10
   test_wrind_zero_load_w_with_aw   W starting in the cycle of its AW (section 10)
   test_wrind_bursts                INCR, WRAP at every start beat, FIXED, narrow and
                                    unaligned, random strobes
   test_wrind_long                  4 KB and 256-beat writes, a 256-beat SLVERR
   test_wrind_fixed                 FIXED writes of 6 to 16 beats, one part at a time
   test_wrind_w_before_aw           AW 10 to 30 cycles behind W
   test_wrind_staging               Injection stalled, then slow, with 16-beat writes
   test_wrind_hazard                Which writes wait and which do not (section 6.3)
   test_wrind_hazard_late_tail      Hazard pairs whose response tail trails its header
   test_wrind_hazard_back_to_back   Conflicting AWs 0 to 4 cycles apart
   test_wrind_chain                 Same-ID AW swept around the B of the one before
   test_wrind_same_id_nodes         30 writes of one ID to four nodes with errors
   test_wrind_errors                DECERR, SLVERR and both, mixed with sent writes
   test_wrind_record_limit          Every record in use, then two more AWs (sections 6.1
                                    and 11)
   test_wrind_wlast_ignored         Random WLAST, beats counted against AWLEN
   test_wrind_random                480 writes in six phases of stalls, errors and gaps
   test_wrind_reset                 Six resets in mid-traffic, each followed by AW and W
                                    offered in the first cycle after it and taken in the
                                    second
   test_wrindrop_unmatched          Free tag, read kind, wrong length, tag beyond the pool
   ===============================  ========================================================

The completer's second testbench (``sw_axi_cpl_ind_tb``, cocotb module
``sw_axi_cpl_ind_test``) has a model that predicts class 0 ready, the tracker
count, AWAKEUP, the address and W valids and the response output in every
cycle from the events of the cycle before, and compares every AR, AW, W and
response beat field by field. Its node egress picks only as the node's
interface specification allows (section 6.6, egress class ready), and in one
mode on the ready of the cycle before. Its memory answers with random latency,
interleaved R beats, any completion order and random SLVERR and DECERR per
beat. It runs with CPL_ENTRIES of 16 and 4 (``make -C dv/unit test
UNIT=cplind``).

.. table:: Completer tests from the datasheet

   ==============================  ==========================================================
   Test                            Stimulus and purpose
   ==============================  ==========================================================
   test_cplind_zero_load           Completer legs of datasheet section 10, from the observed
                                   cycles
   test_cplind_bursts_and_sizes    Reads of 1 to 7 and writes of 1 to 5 beats at sizes 0 to
                                   5, FIXED, INCR and WRAP, aligned and unaligned, random
                                   strobes
   test_cplind_fixed_write         Five-beat FIXED writes at three sizes, then a read of the
                                   address
   test_cplind_w_before_aw         W taken while AW is held, and AW taken while W is held
   test_cplind_tracker_full        Every entry in flight behind a stalled memory, W held at
                                   the staging limit, injection held until every entry
                                   completes
   test_cplind_errors              SLVERR and DECERR on 40 % of R beats and B
   test_cplind_random              720 packets in six phases of back-pressure, latency,
                                   interleaving and early pick
   test_cplind_reset_mid_traffic   Four resets in mid-traffic with request beats in reset,
                                   each followed by a request waiting at the egress from the
                                   first cycle after it, picked in the second
   ==============================  ==========================================================

The register block's testbench (``sw_axi_regs_tb``, cocotb module
``sw_axi_regs_test``) accesses the registers through the cocotbext-apb master,
or through a driver of its own where a case needs exact cycles, and drives the
four error report inputs and the in-use counts directly. A monitor steps a
model of datasheet section 9 in every cycle, which predicts PRDATA and PSLVERR
of every access and irq_o and PREADY in every cycle. The cases cover the reset
values and access types, every unmapped word, each counter from each source
with saturation at 65,535, up to four reports in one cycle, the first error
capture and its re-arming, a write-one-to-clear meeting a report in its access
cycle, the in-use registers, resets in mid-transfer with accesses in the first
cycle after them, and a random mix (``make -C dv/unit test UNIT=axiregs``).
PREADY must be low in the first cycle after every reset, and an access set up
in that cycle completes in the second (test_regs_reset). Access phases
without a setup phase run apart as ``axi_regs_lone``. The block must ignore
such a phase, as its datasheet specifies, so it completes with PRDATA zero and
PSLVERR low and writes nothing.

The readiness rule of section 4.2 holds for the units' own readies as well:
ARREADY of the read path, AWREADY and WREADY of the write path, and class 0
ready, RREADY and BREADY of the completer. In the three second testbenches and
the register testbench, reset is released just after a rising edge, and the
cycle begun at that edge is the first out of reset. A release in the middle of
a cycle would leave the count open by one, so the write path and completer
testbenches no longer release there. Each testbench records its unit's readies
in the first cycle after every reset, and its reset case requires them all
low. That case also offers a transfer in the first cycle and requires it taken
in the second, which nothing else holds back because every pool is empty after
reset, and then checks the transfer in full. For the completer, the offer is a
request waiting at the node egress, so the egress picks on class 0 ready in
the second cycle and the head beat arrives in the third. No R or B can be
offered to the completer in the first cycle, because no request is
outstanding, so RREADY and BREADY are only checked low then and high from the
second cycle. The other cases of each testbench do not check the first cycle.

Every run of the three second testbenches and of the register testbench is
made at seeds 1, 2 and 3. A run whose name ends in ``_s2`` or ``_s3`` takes
that seed whatever SEED is given.

4.5 Gate-level simulation
-------------------------

``make gls`` synthesizes the interface at the parameters of the 2x2x2 mesh
testbench (MX = MY = MZ = 2, NODE_LSB = 40 and the default pools) and runs the
two checks below against the flat netlist, after the node's own gate-level
checks (Sternway-NoC Node Verification Plan, section 8). The netlist is
written under ``build/gls/axi`` and is never committed. The twelve
register-file macros of the data buffers (``fakeregfile_128x64``) stay cells
of the netlist, and the build fails unless it holds exactly twelve. The
macros are simulated by the project's model ``dv/models/fakeregfile_128x64.sv``
and the standard cells by the PDK's ASAP7 cell models. The netlist runs
without timing, and every register starts unknown.

The netlist module is renamed ``sw_axi_ni_gate``, and ``dv/gls/sw_axi_ni.sv``
stands in for the RTL interface with the same parameters and ports. It
refuses to elaborate at parameters other than those of the build. A
configuration binds the interfaces of the tiles in ``GATE_TILES`` (tiles 0
and 7 by default) to the stand-in, and the other six interfaces and all eight
nodes to the RTL. The testbench and the tests are used unchanged. Tiles 0 and
7 sit at opposite corners of the mesh, so each netlist interface sends
requests to and answers requests from RTL interfaces and the other netlist.

The testbench's switches of the matched-response assertions name instances
inside the RTL interface. For a netlist tile the simulator finds no such
instance and passes over the switch with a warning. Only unmatched_response
sets them, so the mesh test below does not depend on them.

The checks are listed below.

.. table:: Gate-level checks of the interface

   =========================  ==============================================================
   Check                      Passes when
   =========================  ==============================================================
   Mesh test                  random_traffic with seed 4, its regression seed, passes with
                              every check of section 2, and the log shows each netlist
                              interface bound once
   Reset from unknown state   The netlist meets every rule below
                              (``dv/gls/sw_axi_ni_reset_tb.sv``), the simulator exits 0,
                              and the log holds the pass line and the binding line
   =========================  ==============================================================

The test's own timeout allows 50,000 cycles, which would take hours at gate
level, so the mesh run also ends at a cycle limit (``AXI_CYCLE_LIMIT``, 4,000
cycles of 4 ns by default) and then fails.

The reset testbench drives every valid and select low (AWVALID, WVALID and
ARVALID of the subordinate port, BVALID and RVALID of the manager port, the
node egress TVALID, PSEL and PENABLE), every ready high (BREADY and RREADY of
the subordinate port, AWREADY, WREADY and ARREADY of the manager port, the
node ingress TREADY), the subordinate AWAKEUP low and the ingress space at
8 beats per class. Every other input, that is every ID, address, length,
burst, data, strobe, response and packet beat, and the APB write, address,
data, strobe and protection, stays unknown throughout.

The clock stays stopped until reset is asserted, because the macro model
reports an unknown read or write enable at every clock edge and every
register of the netlist is unknown before reset. One clock period after time
zero, at least one output of the first group below must be unknown, so a
known start cannot pass unnoticed. ``rst_ni`` is then asserted between clock
edges, and the outputs are sampled 1/8 period later, then a quarter period
after each of eight rising edges in reset. ``rst_ni`` is released on a falling
edge, and the outputs are sampled a quarter period after each of the next 64
rising edges. The outputs checked and their rules are listed below.

.. table:: Outputs checked from unknown state

   ======================================================  ==============  ===================
   Output                                                  In reset        After release
   ======================================================  ==============  ===================
   ``s_axi_awready_o``, ``s_axi_wready_o``,                Low             Known
   ``s_axi_arready_o``
   ``s_axi_bvalid_o``, ``s_axi_rvalid_o``                  Low             Known
   ``m_axi_awvalid_o``, ``m_axi_wvalid_o``,                Low             Known
   ``m_axi_arvalid_o``
   ``m_axi_bready_o``, ``m_axi_rready_o``                  Low             Known
   ``node_tx_tvalid_o``, ``node_rx_tready_o``,             Low             Known
   ``node_rx_class_ready_o`` (both bits)
   ``pready_o``, ``irq_o``                                 Low             Known
   ``pslverr_o``, ``m_axi_awakeup_o``                      Known           Known
   ======================================================  ==============  ===================

Low in reset is the rule of datasheet section 12. Known means neither X nor Z,
in every one of the 64 samples from the first cycle after the release on
(``KNOWN_AFTER`` = 0 in the testbench).
The check reads only the ports, so it holds for any implementation that meets
the datasheet.

To show that the checks can fail, deliberate test faults were applied to a
copy of the netlist in ``build/gls``, never to a committed file. They are
listed below. The mesh fault was run with smoke at seed 1 and one netlist
interface on tile 0, not with the default selection.

.. table:: Deliberate test faults in the netlist

   =============================================  ================================================
   Fault                                          Result
   =============================================  ================================================
   PREADY driven from ``pwrite_i``                Reset check failed at the reset assertion,
                                                  PREADY unknown
   Asynchronous reset of the two read return      Reset check failed at the reset assertion,
   queue count registers tied off                 RVALID unknown
   RDATA bit 0 of the subordinate port inverted   Mesh test failed with 8 errors, the first a
                                                  read of tile 0 with wrong data in byte lane 0
   =============================================  ================================================

Not covered at gate level: timing, which the layout flow checks (``make
pnr``), the minimum pools and other mesh sizes, every mesh test other than
random_traffic, and the tiles other than 0 and 7.

5. Targets
==========

5.1 Throughput
--------------

The throughput targets are measured on 4x4x4 between the manager of tile
(0,0,0) and the memory of tile (1,1,0), two hops away, with every ready high
and a memory of zero latency. The manager queues 48 bursts of 16 beats of 32
bytes on four IDs, each burst in a 4 KB page of its own so that the hazard
rule holds none back. The rate is the number of beats less one divided by the
cycles from the first beat to the last, at R for reads and at W for writes,
and is the figure judged against the target. The rate without the first and
the last 32 beats is printed beside it. It runs higher for reads, because R
drains data that waited in the read data buffer for its turn. A census of
waiting handshakes at both tiles is printed with the result, to tell a slow
memory from a slow interface.

.. table:: Throughput targets

   ================  ==========================  =========
   Test              Measured at                 Target
   ================  ==========================  =========
   read_throughput   R of the manager's tile     0.75 beats per cycle
   write_throughput  W of the manager's tile     0.6 beats per cycle
   ================  ==========================  =========

5.2 Zero-load cycle counts
--------------------------

The zero-load test sends one-beat and three-beat reads and writes, one at a
time, between tiles two hops apart on an idle mesh, with every ready high. For
a write, W is offered only after AW has been taken, as the datasheet's figure
assumes. A probe samples both tiles in the middle of every cycle, so that a
handshake counts in the cycle whose closing edge takes it, and records the
first cycle of each event. Every leg of the datasheet's zero-load table is
compared exactly, and so are the fabric legs F = 3(D+1) + 4 and the end-to-end
counts 2F + M + 12 for reads and 2F + B + M + 9 for writes, with M measured at
the memory.

The held rows of the table are measured by hazard_release between tile 0
and tile 7, three hops apart, with only these two tiles active and every
ready high. Each case issues one earlier transaction and one transaction of
the same ID that the hazard rule holds behind it, and drains both before the
next case. The cases are listed below, with the expected cycles from the
earlier transaction's last response beat to the held one's first request
beat.

.. table:: Cases of hazard_release

   =================================  ====================================  ===  ========
   Earlier transaction                Held transaction                      B    Expected
   =================================  ====================================  ===  ========
   Device read of 1 beat              Device read of 2 beats, other page    -    4
   Read of 21 beats (three parts)     Read of 1 beat, same page             -    4
   Device read of 4 beats             Read of 12 beats (two parts)          -    4
   Write of 2 beats                   Write of 1 beat, same page            1    4
   Device write of 3 beats            Write of 2 beats, other page          2    5
   Write of 2 beats                   Write of 3 beats, same page           3    6
   Device write of 3 beats            Write of 4 beats, other page          4    7
   Write of 2 beats                   Write of 5 beats, same page           5    8
   Write of 2 beats                   Write of 12 beats (three parts),      5    8
                                      same page
   Write of 12 beats (three parts)    Write of 1 beat, same page            1    4
   =================================  ====================================  ===  ========

The held address is taken long before the end of the wait. A watch samples
the requester's node egress in the middle of every cycle and finds cycle t,
in which the TLAST of the earlier transaction's last response packet is
taken. For a held write it drives the first W beat from the middle of cycle t
and the later beats back to back, as the datasheet's held write row
requires, so the W channel of the held write is idle before cycle t. The
test checks that the watch and the probe agree on t, that the held address
was taken by cycle t and that every W beat was taken. The first request beat
of the held transaction must then be offered at the node ingress (TVALID)
exactly 4 cycles after t for a read, and 3 + B cycles after t for a write
whose first part has B beats.

6. Results
==========

The results below were measured with the make targets named, on the simulator
named in the tool folder.

.. table:: Results

   =========================================  ===========================  ==========
   Make target                                Result                       Target
   =========================================  ===========================  ==========
   ``make -j3 -C dv/axi test``                51 model and port cases and  all pass
                                              31 mesh runs, all passed
   ``make -C dv/unit test UNIT=cplind``       16 cases passed on the       all pass
                                              simulator and on Verilator
   ``make -C dv/unit test UNIT=axiregs``      test_regs_reset and          all pass
                                              axi_regs_lone pass (second
                                              table below)
   ``make -C dv/unit test UNIT=axirdind``     21 cases passed on the       all pass
                                              simulator and on Verilator
   ``make -C dv/unit test UNIT=axiwrind``     35 cases passed              all pass
   ``make -C dv/unit test UNIT=axiwr``        Every case passes,           all pass
                                              test_wr_chain and
                                              test_wr_reset included
   ``make -C dv/axi perf``, read_throughput   0.833 beats per cycle at R   0.75
                                              (0.875 without the first
                                              and last 32 beats)
   ``make -C dv/axi perf``, write_throughput  0.622 beats per cycle at W   0.6
                                              (0.615 without the first
                                              and last 32 beats)
   ``make -C dv/axi perf``, zero_load         every leg of the zero-load   datasheet
                                              table equal to the           section 10
                                              datasheet, fabric legs 13,
                                              end to end 41 and 43 (read,
                                              1 and 3 beats) and 39 and
                                              43 (write)
   ``make gls``, synthesis of the interface   83,037 cells, 21,977         12 macros
                                              registers, 12 macros, 16 s
   ``make gls``, interface reset from         pass, 18 outputs, 73         pass
   unknown state                              samples, 1 s
   ``make gls``, random_traffic seed 4,       pass, 117 reads and 75       pass
   netlist interfaces on tiles 0 and 7        writes answered in 797
                                              cycles, 655 s
   ``make synth-axi``, setup slack            +67.4 ps worst, TNS 0, from  0 ps or
   (before the last completer change)         ``node_tx_space_i`` to       more
                                              ``node_tx_tdata_o``. The
                                              ten worst endpoints are all
                                              injection outputs. 84,571
                                              cells, 22,461 registers,
                                              12 macros
   =========================================  ===========================  ==========

The perf rows were measured on the final admission rule of the node port.
The synthesis row was measured after the timing work and before the last
change of the completer, which writes a tracker entry's fields in the cycle
after its head. The figure on the final RTL is given in the README's results.

The gate-level figures come from one run of the whole ``make gls`` target,
which passed in 15 min 26 s under a load average of 35 to 50 on the shared
machine, before the node port's finalist admission and the timing work. The
mesh run answered the same 117 reads and 75 writes with 344 memory requests,
and ended in the same cycle, as the all-RTL run of the same test and seed
(``make -C dv/axi TEST=random_traffic SEED=4``, 86 s). In an earlier run
under less load, the same gate-level mesh run took 283 s. A later run of
``make gls`` passed both checks of the interface as well. The interface's
gate-level checks on the final RTL, with their figures, are given in the
README's results.

The layout flow (``make pnr``, whose ``make pnr-axi`` step lays out the
interface) was run on every unit of the final RTL, on a clean clone. Every
net was routed without a DRC violation, and every routed netlist was proved
equivalent to its RTL. The results are listed below.

.. table:: Layout of the interface units (``make pnr``), slack in ps

   ============  ======  ========  =======  ========  =======
   Unit          Cells   Setup WC  Hold WC  Setup BC  Hold BC
   ============  ======  ========  =======  ========  =======
   axi_rd_path   23,871  +121.3    +44.9    +302.6    +10.1
   axi_wr_path   33,797  +136.2    +54.6    +309.0    +14.0
   axi_cpl       54,059  +16.8     +21.3    +249.2    +14.3
   axi_port      1,956   +52.6     +0.6     +103.8    +0.6
   axi_regs      1,218   +1194.5   +22.4    +1609.7   +14.6
   ============  ======  ========  =======  ========  =======

The units are laid out against the 25 fF load that the assembled timing
puts on every wire between units. The interface assembled from these units
meets setup with +62.5 ps at WC and +230.2 ps at BC, and hold with +21.0 ps
and +10.1 ps. The synthesis tool reports no unknown value, undriven net or
case directive in the reference of any of the five units, so every check
runs with unknown values as values of their own.

The regression row of the first table was measured before the first-cycle
rule of section 4.2, before write_response_no_data and before the timing
work. The changed and new mesh tests were run one at a time on 2x2x2 at
their regression seeds (``make -C dv/axi test TEST=name SEED=n``), and the
unit runs with ``make -C dv/unit test UNIT=name ONLY=runs``. Their results
are listed below. The whole regression runs again in ``make ci``, and its
result on the final RTL is given in the README's results. The second
testbenches of the read path, write path and completer were run on the
simulator named in the tool folder only, after the first-cycle checks were
added and the release moved to just after a clock edge. The Verilator rows
of the first table predate that change.

.. table:: Runs of the changed and new tests

   ======================================  ========  ========================================
   Run                                     Seeds     Result
   ======================================  ========  ========================================
   reset_first_cycle                       15        Passes. Every ready is low in the first
                                                     cycle out of reset, and every offer is
                                                     taken in the second
   write_response_no_data                  27        Passes. Both one-beat responses are
                                                     dropped and counted, and the write
                                                     keeps its record and tag until its
                                                     own response
   class0_turn                             24        Passes
   hazard_release                          29, 1, 2  Passes. Every case at the datasheet's
                                                     figure, 4 for reads and 3 + B for
                                                     writes
   hazard_hold, hazard_aw_hold             23, 28    Pass, after the change to the
                                                     testbench shared with hazard_release
   error_collisions                        25        Passes. A report is in ERR_STATUS
                                                     3 cycles after the address
                                                     handshake, a clear 1 cycle after
                                                     its access phase
   cplind_e16, cplind_e4                   1, 2, 3   All 6 runs pass, with the first-cycle
                                                     checks of test_cplind_reset_mid_traffic
   axirdind_default, axirdind_small        1, 2, 3   All 6 runs pass, test_rdind_reset
                                                     included
   axirdind_unmatched                      1, 2, 3   All 3 runs pass
   axiwrind_default, axiwrind_min          1, 2, 3   All 6 runs pass, test_wrind_reset
                                                     included
   axiwrind_drop                           1, 2, 3   All 3 runs pass
   axi_regs                                1, 2, 3   All 3 runs pass, test_regs_reset
                                                     included
   axi_regs_lone                           1, 2, 3   All 3 runs pass
   axird, axiwr, cpl (first unit           1         Pass. test_rd_reset, test_wr_reset and
   testbenches)                                      test_cpl_reset_mid_traffic follow the
                                                     first-cycle rule, and test_wr_chain
                                                     passes with the testbench's random
                                                     response draw fixed
   ======================================  ========  ========================================

Line and branch coverage of the interface is measured by ``make coverage``
over every unit testbench of the interface and the whole 2x2x2 mesh
regression of section 3 with both pool settings, which alone reaches the top.
The figures of this run set are given in the README's results. In the
earlier run set, which held one mesh run on 2x1x1 in place of the
regression, every file of the interface reached 100 % of its lines, every
file but the write return 100 % of its branches (the write return 53 of 54),
and every reachable cover point of the interface was hit. The port's
``c_tx_head_waits`` is excluded, because the node drives non-zero ingress
space only while TREADY is high, and a proof in the coverage target shows
that a head of the port never waits.

6.1 Planted faults
------------------

The interface holds 15 rows of the planted-fault table (Sternway-NoC Node
Verification Plan, section 7), 8 in control logic and 7 in the datapath.
They are deliberate test bugs, each applied to a copy of the RTL and run
against the test named in its row. The rows of each unit are listed below.

.. table:: Planted faults of the interface

   =============  ==========  ==============  ==========================================
   Unit           Control     Data            Test
   =============  ==========  ==============  ==========================================
   axi_read       48, 50      59, 65, 67, 68  ``make -C dv/unit test UNIT=axird``
   axi_write      53, 63      56, 60          ``make -C dv/unit test UNIT=axiwr``
   axi_completer  64                          ``make -C dv/unit test UNIT=cpl``
   axi_port       51, 52, 54  62              Mesh test registers at seed 13 (51, 54,
                                              62), random_traffic at seed 4 (52)
   =============  ==========  ==============  ==========================================

Fault 48 sets the reset value of the read return's keep flag, which no packet
reads before its head writes it. It was proved equivalent to the design and
is the one interface row outside CI, so 14 rows run in ``make mutants-ci``.

The timing work removed the lines of faults 47, 49, 55, 57 and 61, and those
rows left the table. Faults 63 to 68 were drawn from the changed files in
their place. Fault 66 widened a part-select past its vector, did not build
and left the table as well. Each removal and the draw commands are given in
the Sternway-NoC Node Verification Plan, section 7.1.

The five new rows that build and the eight older interface rows whose line
moved were each caught by the test in its row. In a run of all 53 CI rows of
both blocks with the command of ``make mutants-ci``, the 14 interface rows
were caught as well. The result of each row and the run time are given in
the same plan, section 7.3.

7. Known issues
===============

Every run of the interface's regression and unit testbenches passes under
the team's simulator. The readiness rule of section 4.2, the lone access
phase of the register block, the chain sweep of the write path's first
testbench and the one-beat write response, listed here before, now pass. The
items below are known issues of ``make coverage``, which runs the same mesh
regression under Verilator.

* backpressure (seed 6), random_traffic (seed 4), reset_traffic (seed 14)
  and long_backpressure (seeds 21 and 22, the second with the minimum pools)
  stop under Verilator on the harness's injection hold check ``a_tx_hold``
  (TVALID high and TREADY low must be followed by TVALID high and a stable
  beat). The same runs pass under the team's simulator. In backpressure, a
  trace of tile 2 and a clocked probe beside the assertion show TREADY high at
  every edge around the failure, both as values and as sampled values, and
  the team's simulator gives the same beats in the same cycles, so no stall
  takes place and no beat is lost or changed. The check fails on values that
  the simulation never settles on, which points at Verilator's evaluation of
  the handshake macro over the combinational paths that cross the mesh. The
  other four runs fail with the same signature and were not traced. The runs
  stay in the coverage regression, listed in ``dv/coverage/Makefile``, and
  their coverage up to the stop is counted. A form of the check with the
  previous cycle's values held in registers was not tried.
* The node port's unit testbench (axi_port) stops at time zero under
  Verilator alone, on ``a_tx_no_bubble`` over the random start state before
  the reset is seen, and passes under the team's simulator. It is listed in
  ``dv/coverage/Makefile``, and the port's coverage comes from the mesh
  regression.
* On the mesh regression alone, ``sw_axi_pkg.sv`` reaches 13 of 15 lines
  and 2 of 3 branches, below 90 %, because the DECERR arm of the
  worst-response merge is reached only by the unit testbenches. Every other
  file of the interface reaches 90 % on the mesh regression alone, and every
  file reaches it on all runs together.

The weaknesses below are known.

* Only one seed of each mesh test runs in the regression. A few more seeds of
  the random, back-pressure, hotspot and reset tests were run by hand and
  passed. The second unit testbenches and the register testbench run at three
  seeds each.
* The class 0 turn is checked on every tile at once, but only while both
  requesters surely hold a packet, because holding a packet is not visible
  at the ports.
* error_collisions places its sweeps by the cycles in which a report and a
  clear reach ERR_STATUS, read over APB in the same run, because the
  datasheet gives no cycle count from an address handshake to ERR_STATUS
  (section 8). Only the meeting of two reports, or of a report and a clear,
  is checked against the datasheet.
* The cycle at which a held transaction leaves is checked exactly by
  hazard_release, but only under the datasheet's zero-load conditions, on one
  pair of tiles, and with the held address taken at least 40 cycles before
  the end of its wait. An address taken in the last cycles before the end
  of the wait, and W beats offered before cycle t, are not tried. hazard_hold
  and hazard_aw_hold hold R or B at the manager, which is outside those
  conditions, so they check the end of the wait as an order only.
* unmatched_response depends on the instance names of the interface's
  matched-response assertions. It covers request kind 0 on class 1 only, and
  no write response carrying a read tag. The one-beat write response is
  covered by write_response_no_data, with the same takeover of the egress.
* RREADY and BREADY of the manager port are only checked low in the first
  cycle out of reset, because no R or B can be offered then.
* ``make synth-axi`` times with ideal clocks and wires by fan-out, before
  any repair, and times no hold. Its margin on the injection outputs rests
  on the kept hierarchy of the node port's per-slice select. The synthesis
  figure of section 6 predates the last completer change.
* The node port's layout has 0.6 ps of hold slack at both corners
  (``make pnr``), so it meets hold with almost no margin.
* The completer's layout meets setup with 16.8 ps at the worst corner, the
  least of the interface's units, on the path from its response valid
  register to its output.
* The gate-level figures of section 6 come from a run before the finalist
  admission and the timing work, so they do not describe the final RTL.
* The throughput targets are measured in one direction only, at one seed and
  on one pair of tiles. Traffic in both directions between two tiles is
  capped below both targets (interface datasheet, section 8.1) and is not
  run.
* The second unit testbenches check their unit's readies in the first cycle
  after reset only in their reset case, so a later change that breaks the
  rule after the reset at the start of another case is not seen there.
* test_cplind_reset_mid_traffic passes on the current completer, whose class
  0 ready, RREADY and BREADY are low in the first cycle and high in the
  second. With reset released in the middle of a cycle, as the completer
  testbench did before, the three are already high in the cycle after the
  release, as flops reset low would be. This was seen in one run of a copy of
  the testbench with the old release (CPL_ENTRIES of 4, seed 1), where the
  reset case fails its first-cycle checks, so those checks can fail.
* A response's TDEST is checked only to lie inside the mesh, not against the
  source of its request.
* The gate-level reset check runs no clock edge before reset is asserted
  (section 4.5), so the netlist is not clocked while its state is unknown.
* The gate-level mesh test relies on the simulator passing over the
  testbench's assertion switches that name instances inside the RTL
  interface. A simulator that refuses such names would need those switches
  left out for netlist tiles.

8. Open questions on the datasheet
==================================

The datasheet is read literally where it leaves a point open, and the
questions below are open.

* The B of a write cut into several parts carries the worst response of its
  parts, but the datasheet does not say which part's BTRACE it carries. The
  testbench memory gives BTRACE equal to AWTRACE on every part, so the point is
  not exercised.
* WLAST is taken from the manager and not checked against AWLEN. What happens
  when the two disagree is not stated, and the tests keep them consistent.
* An error report is counted when the transaction is accepted or when it is
  answered; the datasheet does not say which. The tests read the counters only
  after the response.
* A fabric reset in the middle of a FIXED write can leave the value of any
  earlier part in memory. The datasheet does not say so; the model allows it.
* The datasheet gives no cycle count from the address handshake of a locally
  answered transaction to its ERR_STATUS bit, nor from a clear to the bit
  reading zero. Measured: 3 cycles and 1 cycle.
