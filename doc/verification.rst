====================================
Sternway-NoC Node Verification Plan
====================================

The node is verified at the top level on the reference mesh (``sw_mesh``)
with cocotb, against a transaction-level reference model written from the
interface datasheet. The model and the tests were written without reading the
RTL bodies. Where the RTL and the datasheet disagree, the datasheet decides,
and the failing test stays in the regression as a known issue until the RTL
is fixed.

1. Testbench
============

1.1 Structure
-------------

The testbench top ``sw_mesh_tb`` (``dv/tb``) instantiates ``sw_mesh`` and
splits its packed port arrays into one generate scope per node,
``g_tb[k]``, with plain AXI4-Stream and APB names. The cocotbext-axi
``AxiStreamSource`` and ``AxiStreamSink`` bind to ``s_axis_*`` and ``m_axis_*``
of each scope, and the cocotbext-apb master binds to ``psel``, ``paddr`` and the
rest. The clock and ``rst_ni`` are driven from Python.

The top also gathers the observable mesh nets (interface datasheet, section
12) into the monitor nets listed below, so that the Python monitor reads a few
vectors per cycle and the elements of only those links that carry a flit.

.. table:: Monitor nets of the testbench top

   ========================  =============================================================
   Net                       Content
   ========================  =============================================================
   ``mon_link_valid``        Valid bit of every ``link_flit[k][p]``, bit 6k + p
   ``mon_link_head``         Valid and head of every link
   ``mon_link_tail``         Valid and tail of every link
   ``mon_credit_valid``      Valid bit of every ``link_credit[k][p]``
   ``mon_link_header[l]``    Header of link l
   ``mon_link_vc[l]``        VC of link l
   ``mon_link_tag[l]``       Low 64 payload bits of link l
   ``mon_in_fire``           Ingress handshake of every node
   ``mon_out_fire``          Egress handshake of every node
   ``mon_out_valid``         Egress TVALID of every node
   ``mon_out_last``          Egress handshake of a tail beat of every node
   ``mon_in_tag[k]``         Low 64 bits of ingress TDATA of node k
   ``mon_out_tag[k]``        Low 64 bits of egress TDATA of node k
   ``mon_ctrl_state``        State word driven by the root's controller
   ``mon_cycle``             Cycles since ``rst_ni`` was last released
   ========================  =============================================================

1.2 Payload tag
---------------

Every beat that a test offers carries a tag in its low 64 bits, so that a
head seen on a link and a delivered packet can be matched to the packet
offered. The other 192 bits are random.

.. table:: Payload tag

   =====  ==============================
   Bits   Field
   =====  ==============================
   31:0   Packet number, unique per run
   39:32  Beat number within the packet
   47:40  Beats offered
   55:48  Source node index k
   =====  ==============================

1.3 Sources and sinks
---------------------

Sources obey the ingress rule of the interface datasheet (section 6.2). They
never wait on received packets, and they may pause inside a packet where a
test asks for it. Sinks accept every delivered packet, with TREADY held high
or dropped at random with a given probability per cycle.

2. Reference model
==================

The model is the Python package ``sw_model`` (``dv/model``).

.. table:: Model modules

   ================  ============================================================================
   Module            Content
   ================  ============================================================================
   ``routing``       Routing function of the interface datasheet, sections 4.2 and 4.3, with both
                     modes, every L_th and the non-minimal moves on or off
   ``cdg``           Channel dependency graph per routing state, path walks and cycle search
   ``regulation``    State word packing and the regulation machine of section 9, per sample,
                     with held changes, drain stall and throttle
   ``thermal``       Thermal plant of Eq. (1) and (2) of the ArR-DTM paper (section 2) with a
                     first-order time constant, fed by each node's forwarded flits
   ``packets``       Header, tag and packet formats, and packet numbering
   ``scoreboard``    Delivery, hop, path and drain checks
   ================  ============================================================================

2.1 Scoreboard checks
---------------------

The scoreboard checks the following, each against the interface datasheet.

* Every packet is delivered exactly once, at the node its TDEST names, with its
  beats intact and in order. An over-long packet is delivered as its first
  eight beats, and runts and packets with a bad destination are never
  delivered (section 6.3).
* TID equals the source coordinates and TUSER the class on every delivered
  beat (section 6.1).
* Every head seen on ``link_flit[k][p]`` carries the packet's source,
  destination and class, a stamp that stays the same on every hop, VC
  {epoch, class}, and L_th = MZ whenever the mode is Tr_B. Without thermal
  regulation the mode is Tr_B and the epoch 0.
* Port p is in the routing function's set at node k for the packet's stamped
  mode and L_th, and the header's route mask equals the set at the receiving
  node (section 4.1).
* The hops of one packet form a path from its source to its destination, no
  longer than the minimal hop count plus 2(MZ - 1).
* When the root's drained bit rises, no packet of the old epoch that has been
  accepted at an AXI slave is still undelivered. A packet never seen on a link
  counts as old when its first beat was accepted before the flip.

2.2 Deadlock check
------------------

For every routing state the model walks every path of every source and
destination pair over 8×8×4 and records a dependency from each channel into
a node to each channel out of it that the same packet may take. The check
fails on a cycle, an empty port set, a port leaving the mesh, a packet that
revisits a node or a path longer than the bound. A cycle is reported as its
channels with the source and destination of a packet that creates each
dependency. The same check runs on 2×2×2, 4×4×4 and 3×5×3, and a planted
fully adaptive function shows that the cycle search finds a cycle.

The result is below (``make -C dv model``). Tr_B does not depend on the
non-minimal option and is analyzed once.

.. table:: Channel dependency graphs over 8×8×4

   ==========================  ========  ============  ==========  ================
   State                       Channels  Dependencies  Result      Longest path
   ==========================  ========  ============  ==========  ================
   Tr_B                        1280      4216          Acyclic     Within the bound
   Th_B, L_th 0 to 4, non-min  1280      4216 each     Acyclic     Within the bound
   Th_B, L_th 0 to 4, minimal  1280      4216 each     Acyclic     Within the bound
   ==========================  ========  ============  ==========  ================

No turn restriction beyond those of the routing function is needed.

3. Running the tests
====================

``make test`` runs the model tests and the top-level regression. One test runs
as follows, and the variables of a run are listed after it.

.. code-block:: sh

   make test TEST=mesh_uniform MESH=4x4x4 SEED=11 THERMAL_EN=1 NONMINIMAL_EN=1

.. table:: Run variables

   ==============  ========  ====================================================
   Variable        Default   Meaning
   ==============  ========  ====================================================
   TEST            (none)    Test name; without it the whole regression runs
   MESH            2x2x2     Mesh size MXxMYxMZ
   SEED            1         Seed of the stimulus and of a random start state
   SIM             (tools)   ``verilator``, or empty for the simulator of tools/
   THERMAL_EN      1         Build parameter of the mesh
   NONMINIMAL_EN   1         Build parameter of the mesh
   RANDOM_INIT     0         1 starts every register from a random value
   ==============  ========  ====================================================

Each run has its own folder under ``build/dv/run``. A cocotb test that fails
still lets the simulator exit with 0, so a run passes only when its results
file exists, holds at least one test case and no failure or error, the
simulator exited with 0, and its log holds no assertion failure. The
regression ends with the line ``N passed, N failed``, which counts model test
cases and top-level runs, and exits non-zero on any failure that is not a
listed known issue.

The simulator commands are in the make include of the tool folder. The
default simulator compiles a 4×4×4 mesh in about six seconds and is the one
the regression uses. Verilator runs the same tests through cocotb's own
makefiles and is kept for coverage. Its build of the 2×2×2 mesh takes about
five minutes on three cores, and a 4×4×4 build had not finished Verilator's
own conversion step after eight minutes, so 4×4×4 runs use the default
simulator only. The 2×2×2 runs of mesh_uniform, ni_errors, reset_first_cycle,
reset_traffic, random_init, apb_registers, temperature, drain_latency,
flip_corners, throttle, vc_park, source_pause and stream were also run with
``SIM=verilator`` and gave the same results as with the default simulator. The whole regression took under seven minutes with three
parallel jobs on a shared machine (``make -j3 test``).

4. Tests
========

Every test is self-checking, runs on a fixed seed with the RTL assertions
enabled, and ends with the scoreboard's final check. A cycle watchdog fails a
test whose traffic is not delivered in time.

The top-level tests are listed below.

.. table:: Top-level tests

   ====================  ==============  =========================================================  ===============================
   Test                  Regression      Checks                                                     Covers
   ====================  ==============  =========================================================  ===============================
   mesh_uniform          2×2×2, 4×4×4;   Uniform random 2 to 8-flit packets of both classes,        Delivery and hop invariants,
                         also without    random TREADY backpressure                                 the THERMAL_EN = 0 and
                         thermal and                                                                NONMINIMAL_EN = 0 builds
                         non-minimal
   latency               4×4×4           Zero-load head latency of four pairs at every distance     Zero-load latency target,
                                         D, equal to 3(D+1)+4 (section 5.1)                         review finding 3
   stream                2×2×2           One flit per cycle on one VC at ingress, on a link and     Review findings 3 and 6
                                         at egress, from one source, from two merging sources and
                                         with alternating classes
   saturation            4×4×4           Accepted flits per node per cycle in Tr_B under uniform    Throughput target
                                         random 2 to 8-flit packets at saturation, at least 0.45
   transpose             4×4×4           Transpose and layer-mirror permutation                     Delivery under permutation
   hotspot               4×4×4           30 % of packets to one top-layer node                      Delivery under congestion
   ni_errors             2×2×2, also     Runts, over-long packets and bad destinations mixed with   Ingress errors, review
                         without         legal packets; counters, IRQ_STATUS, IRQ_ENABLE, irq_o     finding 7
                         thermal         and W1C over APB; the cut packet's first eight beats
   vc_park               2×2×2           Two-flit packets from three sources parked in one blocked  Review finding 1
                                         input VC and egress, then released
   vc_contention         2×2×2           Seven nodes send mostly to one node whose TREADY toggles   Review finding 2 (top level,
                                                                                                    best effort)
   source_pause          2×2×2           Sources pause inside packets, one for 400 cycles           Review finding 10
   reset_traffic         2×2×2           Reset in mid-traffic, ports quiet in reset, then traffic   Reset requirements
   reset_first_cycle     2×2×2           A beat accepted exactly at the third edge after rst_ni     Reset requirements,
                                         rises and an APB read started in the first cycle out of    section 11
                                         reset, twice
   random_init           2×2×2           Random start state of every register, then reset and       Random initial state
                                         traffic
   apb_registers         2×2×2, also     Reset values, read and write, field masks, W1C, refused    Register map, section 10,
                         without         writes, read-only and partial-strobe writes with PSLVERR,  review finding 9
                         thermal         unmapped addresses, inactive controller registers
   ====================  ==============  =========================================================  ===============================

The header test (pytest, ``dv/tests/test_reg_header.py``) compiles the C
register header and checks every register offset, the interrupt bits, the
reset values and the fields used by the tests against the testbench's map.

The model tests (pytest, ``dv/tests/test_model_*.py``) check the routing
function against worked cases of each rotation and vertical rule, the
deadlock check of section 2.2, the regulation table with held changes and the
throttle, the thermal plant against Eq. (1) and (2), and that the scoreboard
flags each kind of fault it is meant to find.

The tests of the thermal regulation are listed below.

.. table:: Thermal regulation tests

   ====================  ==============  =========================================================  ===============================
   Test                  Mesh            Checks                                                     Covers
   ====================  ==============  =========================================================  ===============================
   drain_latency         2×2×2, 4×4×4    Drain confirmed within 2(MX+MY+MZ)+4 cycles of the later   Drain bound, review finding 5
                                         of the flip and the last old-epoch tail, with an idle
                                         network, with the last ejection long after the flip, and
                                         with the last ejection at the far corner after the flip
   flip_corners          2×2×2, also     A tail upstream at the flip, a hot sample while the drain  Corner cases of the
                         minimal only    is pending (throttle, DRAIN_STALL), T_L then T_S crossed   requirements, review
                                         in one barrier round (held change applied in the cycle     findings 8 and 9
                                         after confirmation), hot-region traffic to layer 0 at
                                         L_th 0
   throttle              2×2×2           At Th_B with L_th 0 a hot sample sets the throttle; a hot  Throttle, section 9
                                         node injects at most 4·floor + 16 flits in 1024 cycles
                                         and is never stopped, a cool node is not limited, and
                                         THROTTLE status and the local throttle bit are set
   temperature           2×2×2           Stable codes appear in STATE within eight cycles as read   Sensor filter, section 8.1
                                         over APB, a code that changes every cycle is never taken,
                                         TEMP_MAX is the maximum of all codes
   thermal_loop          2×2×2, also     Thermal plant driven by the link traffic, thresholds       Regulation loop
                         minimal only    between its idle and loaded codes; the mesh leaves Tr_B
                                         under load and returns after cooling, and every change
                                         follows a sample beyond a threshold
   thermal_throttle\_    2×2×2           Thermal plant driven by the traffic with T_L just above    Throttle and escalation in
   loop                                  the idle code: the loop reaches L_th 0 and throttles,      the closed loop
                                         THROTTLE is raised, the hottest node keeps injecting
                                         within the floor, and the loop returns to Tr_B with the
                                         throttle off once the load stops
   drain_while_dropping  2×2×2, 4×4×4    A flip while the NI drops the beats of a 240-beat          Review finding 13
                                         over-long packet after its tail, and while a source is
                                         paused inside a packet with a bad destination; the drain
                                         is confirmed within the bound while the beats are still
                                         being dropped
   drain_backpressure    2×2×2, 4×4×4    Old-epoch flits held at a destination with TREADY low      Counterexamples of the
                                         across a flip, in the egress output stage and back to the  Murphi models
                                         far NI; drained stays low until delivery, then follows
                                         within the bound; no old-epoch flit or credit on any link
                                         when drained rises (checked in every test)
   flip_no_stall         2×2×2           A source streaming back-to-back packets keeps TREADY high  No injection stall on a
                                         in every cycle around three routing changes                state change
   reset_thermal         2×2×2           Reset in mid-traffic while a drain is pending and again    Reset requirements with
                                         while the throttle is engaged; controller, registers and   thermal regulation
                                         state word return to reset values, traffic resumes
   ====================  ==============  =========================================================  ===============================

Every test also checks each change of the root's state word as it happens: a
routing change must be a move of the regulation table, flip the epoch, follow
a confirmed drain and clear the drained bit, and the word after reset must be
the reset word.

5. Measured results
===================

The figures below were measured on the complete mesh with the default
simulator, by the make target given with each.

.. table:: Measured results

   ================================  ==================  ==================  =====================================================
   Figure                            Target              Measured            Make target
   ================================  ==================  ==================  =====================================================
   Zero-load head latency, D = 0     7 cycles            7                   ``make test TEST=latency MESH=4x4x4``
   Zero-load head latency, D = 9     34 cycles           34                  ``make test TEST=latency MESH=4x4x4``
   Saturation throughput, Tr_B       0.45 flits/node/c   0.404 (not met)     ``make test TEST=saturation MESH=4x4x4``
   One VC, one class, per link       1 flit/cycle        1.000               ``make test TEST=stream``
   Two VCs, two classes, per link    1 flit/cycle        1.000               ``make test TEST=stream``
   Drain, idle network, 2×2×2        16 cycles           11                  ``make test TEST=drain_latency``
   Drain, after last ejection        16 cycles           7                   ``make test TEST=drain_latency``
   Drain, idle network, 4×4×4        28 cycles           23                  ``make test TEST=drain_latency MESH=4x4x4 SEED=2``
   Drain, after last ejection        28 cycles           13                  ``make test TEST=drain_latency MESH=4x4x4 SEED=2``
   Throttled node, floor 16          80 flits/1024 c     72                  ``make test TEST=throttle``
   ================================  ==================  ==================  =====================================================

Every distance from 0 to 9 on 4×4×4 gives exactly 3(D+1)+4 cycles. Each run
writes its figures to ``measurements.txt`` in its run folder.

6. Known issues
===============

The runs below fail against the datasheet and stay in the regression as
known issues. They are listed in ``KNOWN_ISSUES`` of the test makefile, so
they are reported but do not fail the regression.

.. table:: Known issues

   =============================  ===================================================================
   Run                            Issue
   =============================  ===================================================================
   saturation_4x4x4_1_1_1_0       0.404 accepted flits per node per cycle against the target of 0.45.
   =============================  ===================================================================

The following are not covered yet: the simultaneous events of section 10.1,
saturation of the error counters at 0xFFFF, and line and branch coverage.

7. Planted faults
=================

The faults below are deliberate test bugs, used only to show that the tests
catch real faults. Each is a one-line change of the RTL, applied by
``dv/mutants/mutants.py`` to a copy of the repository under ``build``, never to
the product sources. The script drew the 30 lines once with shuf across the
units, half of them in control logic, and gave each the first operator of a
fixed list that applies to it. The table was committed before any run.

``make mutants`` runs every row and ``make mutants-ci`` the rows marked for
CI. A fault counts as caught when the named test fails, by a check, an
assertion or the cycle watchdog. A fault that does not build leaves the
table: fault 25 cut a part-select out of range, so it left, and fault 31 was
drawn in its place. Of the 30 faults, 28 are caught by the test named in
their row. Fault 20 widens a slice that is then truncated to the same bits,
and was proved equivalent to the design with eqy (``mutants.py prove``).
Fault 26 removes the reset value of the register that drives TUSER and is
waived, with the reason in its row.

The table holds 20 faults in control logic and 10 in the datapath, not the
intended half of each. The first draw classified lines by their target and
counted the fields of the state word as datapath. The labels were corrected
afterwards, and rows cannot leave the table for that reason.

The table is the CSV file ``dv/mutants/mutants.csv``, with one row per fault:
its unit, file and line, control or data, the operator, the old and new text,
the make arguments of the test that catches it, whether CI runs it, and a
note for a fault that is proved equivalent or waived.
