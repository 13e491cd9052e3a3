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

   =====================  ==========================================================
   Test                   Stimulus and purpose
   =====================  ==========================================================
   smoke                  One-beat writes then reads between every pair of tiles
   burst_types            INCR, WRAP and FIXED at every size with unaligned starts
                          and random strobes, written then read back
   long_bursts            4 KB bursts of 32-byte beats and 256-beat bursts of
                          4-byte beats in both directions, more parts than tags
                          (A2). With minimum pools only the 256-beat bursts run
   random_traffic         Random bursts of every kind between all tiles on eight
                          IDs, also with minimum pools
   backpressure           Random bursts with half of all cycles paused on every
                          channel of both ports and slow memories, also with
                          minimum pools
   same_id_streams        One ID streaming to one node and to many nodes
   hazards                Same-ID device reads and writes to one node, same-ID
                          overlapping writes, same-page writes of other IDs
   single_id_reuse        One ID mixing 1-beat and 40-beat bursts to all nodes,
                          so numbers are reused while successors wait (A3), at
                          minimum and default pools
   fixed_writes           FIXED writes of 6 to 16 beats to one address with the
                          memory answering out of order, and the final memory
                          checked (A4)
   local_errors           DECERR and SLVERR between normal transactions of one
                          ID, DECERR over SLVERR, exclusive accesses, counters
                          and first-error capture
   memory_errors          SLVERR from the memory on R per beat and on B
   registers              Unmapped addresses, read-only registers, W1C, re-arming
                          of the capture, interrupt enable, counters
   reset_traffic          Two fabric resets with every tile busy, every port
                          checked quiet in reset and the registers zero after
                          it, then random traffic
   reset_first_cycle      AR, AW with W, and an APB read presented in the first
                          cycle after the interfaces leave reset, on every tile
   wakeup                 AWAKEUP of the manager port against AWVALID and ARVALID,
                          the subordinate's AWAKEUP held low
   hotspot                Every tile reads and writes one slow tile memory that
                          back-pressures every channel, so its tracker and
                          staging fill, at default and minimum pools
   long_backpressure      256-beat and 4 KB bursts between every tile and its
                          farthest tile in both directions, with back-pressure on
                          every channel, also with minimum pools
   master_ram             Stock cocotbext-axi ``AxiMaster`` and ``AxiRam`` on every
                          tile, concurrent writes and read-back on two IDs per tile,
                          compared with the data written
   hazard_hold            Same-ID device reads, same-page reads and writes, and a
                          write after a device write to the same node, with R or B
                          held. The waiting transaction leaves after the last
                          response packet of the earlier one has arrived and before
                          that response leaves on R or B. Later transactions of its
                          channel leave after it, no later AR is taken during a
                          read's wait, and the other channel, other nodes, pages
                          and IDs keep moving (sections 6.3 and 11)
   hazard_aw_hold         Same-page writes and a write after a device write, each
                          followed by three later writes: no AW is taken while a
                          write waits (section 6.3)
   class0_turn            Read and write requests queued behind zero class 0 space
                          out of reset, after a read, and after a fabric reset: the
                          starts alternate from the requester with the turn, and a
                          six-beat write held against four beats of space is passed
                          by exactly the one read with the turn (section 8.1)
   error_collisions       Read and write error reports swept across each other over
                          nine offsets, and a clear swept across a report over
                          seven, then 48 overlapping error transactions of both
                          paths, every one counted (sections 9.3 and 9.4)
   unmatched_response     The testbench offers response packets in place of the
                          node: a free read tag, a free write tag, a request kind,
                          a wrong length and no data beat. Each is dropped, counted
                          and captured, and the genuine responses complete
                          (sections 6.6 and 9.4)
   zero_load              Section 5.2
   read_throughput        Section 5.1, on 4x4x4 only
   write_throughput       Section 5.1, on 4x4x4 only
   =====================  ==========================================================

An unmatched response packet (a tag not outstanding, or a kind or length that
does not match it) cannot be caused from the AXI5 ports, because every
response packet answers a request of the interface, so unmatched_response
makes such packets by taking over the node egress. The other tests check
that CNT_UNMATCHED and its status bit stay zero. On the manager port the interface
offers every transfer first, so the first-cycle test covers its subordinate
port and APB.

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
                           response beat, later ARs held too, conflicting ARs back to back
   test_rdind_errors       DECERR on each coordinate, SLVERR on long non-modifiable reads,
                           mixed into same-ID streams, no injection
   test_rdind_pools        Responses held until every record, then every tag, is in use
   test_rdind_random       Mixed reads on six IDs and three pages with random timing
   test_rdind_reset        Five resets in mid-traffic and an AR in the first cycle after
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
   test_wrind_reset                 Six resets in mid-traffic, AW and W in the first
                                    cycle after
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
                                   each followed by a pick in the first cycle after it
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
Access phases without a setup phase run apart as ``axi_regs_lone``, which is a
known issue (section 7).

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
   ``make -C dv/unit test UNIT=axiregs``      12 cases of axi_regs         all pass
                                              passed, axi_regs_lone fails
                                              on the APB assumption
                                              (known issue)
   ``make -C dv/unit test UNIT=axirdind``     21 cases passed on the       all pass
                                              simulator and on Verilator
   ``make -C dv/unit test UNIT=axiwrind``     35 cases passed              all pass
   ``make -C dv/unit test UNIT=axiwr``        21 cases passed, the chain   all pass
                                              sweep of two runs fails
                                              (known issue)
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
   =========================================  ===========================  ==========

Line and branch coverage of the interface is measured by ``make coverage``
over the unit testbenches of the read path, write path, completer and
register block and the one mesh run of section 3, which alone reaches the port
and the top. In the CI run every file of the interface reached 100 % of its
lines, and every file but the write return 100 % of its branches (the write
return 53 of 54). Every reachable cover point of the interface was hit. The
port's ``c_tx_head_waits`` is excluded, because the node drives non-zero
ingress space only while TREADY is high, and a proof in the coverage target
shows that a head of the port never waits.

7. Known issues
===============

The runs below fail and stay in as known issues of their makefiles.

* axi_wr_default and axi_wr_mid, test_wr_chain (``dv/unit``): the write
  path's first unit test sweeps a same-ID AW over the cycles around the B
  handshake of the write before it, to see an allocation meet a release in
  the order chain. Since the write path was changed to hold AWREADY with
  every record in use and to end the hazard wait on the last response beat,
  an AW taken in the cycle of that B moves the B one cycle later, so the
  sweep no longer sees the two meet. The cause of that cycle
  has not been traced. The same-cycle release of the chain is still met in
  the axi_wr_small run and proved by the order chain's proof.
* axi_regs_lone (``dv/unit``): an APB access phase without a setup phase is
  ignored by the register block, as datasheet section 9.1 says, but the
  block's APB assumption (``m_apb_enable_after_setup``) reports it as a
  failure in simulation, as the node's register block does. The datasheet or
  the assumption must change.

The weaknesses below are known.

* Only one seed of each test runs in the regression. A few more seeds of the
  random, back-pressure, hotspot and reset tests were run by hand and passed.
* The class 0 turn is checked on one tile, and only while both requesters
  surely hold a packet, because holding a packet is not visible at the ports.
* The cycle of an error report in error_collisions is inferred from
  ``irq_o``, with latencies measured in the same run.
* The end of a hazard wait is checked as an order, not as a cycle count,
  because the datasheet gives none. Measured: 4 cycles for reads and 5 for
  writes from the last response beat to the waiting request's first beat.
* unmatched_response depends on the instance names of the interface's
  matched-response assertions. It covers request kind 0 on class 1 only, and
  no write response carrying a read tag.
* A response's TDEST is checked only to lie inside the mesh, not against the
  source of its request.
* Coverage runs the whole 2x2x2 mesh regression under Verilator and reports
  the interface's files on it alone as well as merged with the unit
  testbenches (node test plan, coverage section).
* The throughput targets are measured at one seed and one pair of tiles.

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
