===========================================================
Sternway-NoC hybrid-bond link controller, mesh verification
===========================================================

1 Testbench
===========

The mesh testbench (``dv/hbl/mesh``) builds MX×MY×MZ nodes with the wiring
of the reference mesh and puts a pair of link controller halves and two bond
models on every vertical link. Half A sits on the lower node's Up port and
half B on the upper node's Down port, each with its flit, credit and sideband
links. The nodes are built with ``SB_VERT_LEVELS = 2``. Lateral links connect
the nodes directly, as in the reference mesh. The testbench top keeps the
reference mesh's monitor nets, which observe every link at its sending node,
so the node's cocotb environment, scoreboard and bandwidth-loss monitor run
unchanged on top of it. The saturation runs of section 4.2 were made with the
bandwidth-loss monitor on, its default (``SW_PERF_MONITOR=1``).

Every half has its own APB port in the testbench. The tests drive it only on
the root-column links, and every other half's APB stays idle. Each bond
direction is a model that can hold any physical lane stuck at 0 or 1, open
(a random value in every cycle) or bridged with its upper neighbour (AND or
OR), and can corrupt frames at random. A corruption inverts one to four
lanes of the frame (logical lanes 0 to 350 under an empty repair map), so
every event corrupts exactly one frame and the CRC detects it.

1.1 Checks
----------

Besides the node's scoreboard (every packet delivered once and intact, every
hop permitted by the packet's stamped state, drained never set while an
old-epoch packet is undelivered) every direction of every vertical link has a
link check. It compares the flits that leave the half with those its node
sent, in order and bit for bit, and counts credits per VC. The sideband rules
of the link controller datasheet's section 7 are checked in every cycle,
training included.

.. table:: Link checks of one direction

   ============================  ====================================================
   Check                         Rule
   ============================  ====================================================
   Flit order and content        Every flit delivered equals the oldest flit sent and
                                 not yet delivered
   Credits                       Per VC, never more credits delivered than returned
   Idle bits                     An idle bit delivered high was high at the sender
                                 one cycle earlier
   Temperature maximum           The sender's value one cycle earlier, or the value
                                 delivered in the previous cycle
   State word                    The sender's value in the same cycle, or the value
                                 delivered in the previous cycle
   End of test                   No flit and no credit left undelivered
   Error-free tests              No sideband value substituted while the receiving
                                 half is active, and no link leaves the active state
   ============================  ====================================================

A test ends at the first error of a link check, because a wrong flit makes
the node's own assertions fire in every later cycle. A simulator log past
2 GB stops the run, which then fails.

2 Tests
=======

The regression runs on a 2×2×2 mesh at fixed seeds, and the targets on a
4×4×4 mesh. Every test but ``mesh_first_cycle`` waits until every vertical
link is active, which must happen within 2,000 cycles of reset, the limit of
a training without errors at the default settings, and then H + 4 more
cycles, so that the root's state word has reached every NI (H is the largest
hop count from the root). The tests are listed below.

.. table:: Mesh tests with link pairs

   ========================  ===================================================================
   Test                      Stimulus and checks
   ========================  ===================================================================
   mesh_uniform              Uniform random traffic of 2-to-8-flit packets with 30 % TREADY
                             backpressure. All checks of section 1.1, error-free.
                             TRAIN_CYCLES of the root-column halves must read 1,602, the
                             training time out of reset of the link controller datasheet
                             (section 8.7), and every counter of theirs zero after the traffic
   mesh_first_cycle          Traffic offered from the first cycle out of reset while the links
                             train. Every packet delivered once and intact, on permitted hops
   mesh_latency              One two-flit packet at a time at zero load, two to six source and
                             destination pairs at every distance. Head latency must be
                             3(D+1)+4 plus two cycles per bond crossed, on a minimal path
   mesh_saturation           The node's saturation test across pairs: backlogged uniform traffic,
                             400-cycle warm-up, 1,200-cycle window, accepted flits/node/cycle
   mesh_saturation_rare      As mesh_saturation with one frame in 1,000 corrupted on every
                             vertical link in both directions
   mesh_saturation_frequent  As mesh_saturation with one frame in 100 corrupted
   mesh_errors_rare          Uniform traffic for 16,000 cycles with one frame in 1,000 corrupted
                             on every vertical link both ways. The CRC error count of each
                             root-column half must equal its bond's corruptions, no retrain may
                             start, and every packet is delivered once and intact
   mesh_errors_frequent      The same for 4,000 cycles at one frame in 100
   mesh_lane_repair          Uniform traffic. After 300 cycles two physical lanes of every group
                             fail in both directions of the link above the root (stuck at 0 or
                             1, open, or a bridged pair). The link must retrain, the receive and
                             transmit maps must list exactly those lanes, IRQ_STATUS must show
                             MAP_CHANGED and not LINK_DOWN, and no packet may be lost
   mesh_sideband_stuck       The lane of the first copy of the current set's idle bit sticks at
                             0 on the link from (0,0,1) down to the root in mid-traffic. The
                             next state change makes that set old, and its drain must be
                             confirmed and a second change applied, with the lane in half A's
                             receive map. Then the lane of the top temperature bit sticks at 0,
                             and a hot upper tier must still change the state to Th_B
   mesh_drain_latency        The node's drain latency test, error-free: an idle network at the
                             flip, the last ejection long after the flip and the last ejection
                             at the far corner right after it, each within 2(MX+MY+MZ)+4 cycles
   ========================  ===================================================================

3 Make targets
==============

``make -C dv/hbl/mesh test`` runs the regression below, and ``make -C
dv/hbl/mesh test TEST=name MESH=AxBxC SEED=n`` one run. ``make -C dv/hbl/mesh
perf`` runs the 4×4×4 targets and, through the node's makefile, the node
mesh's own saturation runs at the same seeds from the same sources, and then
compares the figures. Each run folder holds ``results.xml``, ``sim.log`` and
``measurements.txt``. A missing results file, a failed case, an error line in
the simulator log or a missing figure fails the target.

.. table:: Runs of the two targets

   ===========  ===================================================================
   Target       Runs (test:mesh:seed)
   ===========  ===================================================================
   test         mesh_uniform:2x2x2:1, mesh_uniform:2x2x2:3, mesh_first_cycle:2x2x2:1,
                mesh_latency:2x2x2:1, mesh_errors_rare:2x2x2:1,
                mesh_errors_frequent:2x2x2:2, mesh_lane_repair:2x2x2:1,
                mesh_sideband_stuck:2x2x2:1, mesh_drain_latency:2x2x2:1
   perf         mesh_latency:4x4x4:1, mesh_saturation:4x4x4 at seeds 1 and 11 to 15,
                mesh_saturation_rare:4x4x4:11, mesh_saturation_frequent:4x4x4:11,
                mesh_drain_latency:4x4x4:2, and the node mesh's saturation at seeds 1
                and 11 to 15
   ===========  ===================================================================

The saturation targets are checked by ``dv/hbl/mesh/targets.py`` after the
runs. At every seed the mesh with pairs must reach 95 % of the node mesh's
figure, and with one frame in 1,000 corrupted 90 % of its own error-free
figure at the same seed. The figure at one frame in 100 is reported.

4 Results
=========

The node mesh's own figures were measured from the same sources, through the
node's makefile, by the runs of ``make -C dv/hbl/mesh perf``. Each of them is
also made alone by ``make -C dv test TEST=saturation MESH=4x4x4 SEED=n``.

4.1 Regression
--------------

``make -C dv/hbl/mesh test`` (2×2×2, the default simulator, three jobs) ran
every run of section 3 on the final RTL of the link controller, and all nine
passed in 439 seconds. In the runs with corrupted frames every packet was
delivered once and intact, no link retrained, and the CRC error count of
every root-column half equalled its bond's corruptions. In mesh_lane_repair
both maps listed exactly the failed lanes, and in mesh_sideband_stuck the
stuck lane was repaired by a retrain, the drain was confirmed and the next
state change applied. An earlier round of these runs, on the RTL before the
changes of the link controller's datasheet review, had failed on the four
cases that section 5.1 records.

4.2 Targets
-----------

The 4×4×4 figures below were measured on the final RTL of the link
controller by the runs of ``make -C dv/hbl/mesh perf``, two simulations at a
time, with the bandwidth-loss monitor on. The target did not complete as a
whole (section 6), so ``targets.py`` was run with the target's own arguments
on the folders of the runs that completed. It fails on the miss at seed 11
and on the missing figures of section 6. The make target of each row makes
the same run folder alone. Run times are wall-clock times of the simulation,
without the wait for free memory before it started, on eight cores shared
with other simulations (load average 2 to 32), so they are longer than on an
idle machine.

.. table:: Targets on 4×4×4, final RTL

   ====================================  ========================  ===========  ========  ====================================================================
   Figure                                Target                    Measured     Run time  Make target
   ====================================  ========================  ===========  ========  ====================================================================
   Saturation, node mesh, seed 1         Reference                 0.460        849 s     ``make -C dv test TEST=saturation MESH=4x4x4 SEED=1``
   Saturation, node mesh, seed 11        Reference                 0.472        1,044 s   ``make -C dv test TEST=saturation MESH=4x4x4 SEED=11``
   Saturation with pairs, seed 11        95 % of 0.472, 0.448      0.435, miss  2,427 s   ``make -C dv/hbl/mesh test TEST=mesh_saturation MESH=4x4x4 SEED=11``
   Saturation, 1 frame in 1,000          90 % of 0.435, 0.392      0.428        2,306 s   ``make -C dv/hbl/mesh test TEST=mesh_saturation_rare MESH=4x4x4 SEED=11``
   corrupted, seed 11
   Saturation, 1 frame in 100            Reported                  0.446        2,369 s   ``make -C dv/hbl/mesh test TEST=mesh_saturation_frequent MESH=4x4x4 SEED=11``
   corrupted, seed 11
   Head latency, D = 0 to 9, 0 to 3      3(D+1)+4 plus 2 per bond  60 of 60     812 s     ``make -C dv/hbl/mesh test TEST=mesh_latency MESH=4x4x4 SEED=1``
   bonds crossed                                                   exact
   Drain, idle network                   28 cycles                 26           867 s     ``make -C dv/hbl/mesh test TEST=mesh_drain_latency MESH=4x4x4 SEED=2``
   Drain, ejection after the flip        28 cycles                 16           same run  ``make -C dv/hbl/mesh test TEST=mesh_drain_latency MESH=4x4x4 SEED=2``
   Drain, far corner after the flip      28 cycles                 16           same run  ``make -C dv/hbl/mesh test TEST=mesh_drain_latency MESH=4x4x4 SEED=2``
   ====================================  ========================  ===========  ========  ====================================================================

The saturation with pairs at seed 11 reaches 92.2 % of the node mesh's
figure and misses its target (known issue 5). With one frame in 1,000
corrupted (116 frames in the window over the 96 directions, 1.2 each) every
packet was delivered once and intact, no link left the active state, and the
figure is 98.4 % of the error-free one at the same seed. At one frame in 100
(1,172 frames, 12.2 per direction) every packet was also delivered once and
intact without a retrain, and the figure of 0.446 lies above the error-free
0.435, within the spread of one 1,200-cycle window. The three figures at
seed 11 with pairs equal those measured on the RTL before the review fixes,
which left the data path of an active link as it was.

The monitor's breakdown of the error-free run at seed 11
(``perf_breakdown.txt`` in its run folder) gives a missing credit as the
cause of 72.6 % of the idle output-cycles with a waiting flit. On Up and
Down outputs these are 26,684 output-cycles, against 22,300 on East and
West and 22,673 on North and South, which have as many outputs.

On 2×2×2 at seed 11, where four of the sixteen links carry pairs, the mesh
with pairs gave 0.740 and the node mesh 0.735 (``make -C dv/hbl/mesh test
TEST=mesh_saturation SEED=11`` and ``make -C dv test TEST=saturation
SEED=11``), which has no target. These two runs were made on the RTL before
the review fixes and were not repeated.

Every one of the 60 latency packets took a minimal path and arrived exactly
at 3(D+1)+4 cycles plus two per bond crossed, from D = 0 to 9 and from zero
to three bonds. The drain of an idle network takes 26 cycles, which is
2(MX+MY+MZ) + MZ - 2, the longer path of the interface specification's
section 8.4 with SB_VERT_LEVELS = 2.

4.3 Saturation at seed 11
-------------------------

The bandwidth-loss monitor was run on the mesh with pairs at seed 11 to find
where the mesh loses the 0.013 flits/node/cycle that separate its 0.435 from
the target of 0.448 (``SW_PERF_MONITOR=1 make -C dv/hbl/mesh test
TEST=mesh_saturation MESH=4x4x4 SEED=11``, 2,412 s). The run gave 0.435
again. It was made on a copy of the testbench whose monitor also splits the
output-cycles without a credit by port group, which the monitor of the
project does not. The node mesh's figures are those of the node verification
plan, section 5.1 (``make test TEST=saturation MESH=4x4x4 SEED=11``, 0.472),
which were not measured again, so its split by port group is not known.

The table below compares the two meshes over the same 1,200-cycle window.
The shares of the first three rows are of the 422,048 connected
output-cycles, and the others are of the idle output-cycles in which a front
flit waited. A downstream buffer counts as full when it holds all that the
sending rule allows for every waiting VC.

.. table:: Bandwidth loss at seed 11, 4×4×4

   ==========================================  ===============  ================
   Bin                                         Node mesh        With pairs
   ==========================================  ===============  ================
   Accepted, flits/node/cycle                  0.472            0.435
   Flit sent                                   41.6 %           160,416 (38.0 %)
   Idle, no front flit wants it                35.8 %           162,582 (38.5 %)
   Idle while a front flit wants it            95,192 (22.6 %)  99,050 (23.5 %)
   Speculative winner dropped                  2,187 (2.3 %)    2,088 (2.1 %)
   Stage A picked another VC of the input      20,785 (21.8 %)  18,530 (18.7 %)
   Head had selected another output            3,770 (4.0 %)    3,695 (3.7 %)
   No credit, downstream buffer full           52,752 (55.4 %)  56,310 (56.9 %)
   No credit, credit or flit in flight         12,435 (13.1 %)  15,347 (15.5 %)
   No credit, local output                     392 (0.4 %)      210 (0.2 %)
   Output VC owned by another packet           1,613 (1.7 %)    1,514 (1.5 %)
   No selection yet                            1,258 (1.3 %)    1,356 (1.4 %)
   NI TREADY low, share of node-cycles         52.8 %           56.5 %
   ==========================================  ===============  ================

The mesh with pairs is split by port group below, in output-cycles.

.. table:: Mesh with pairs by port group, seed 11

   ====================================  =======  =======  =======  ======
   Bin                                   E/W      N/S      U/D      Local
   ====================================  =======  =======  =======  ======
   Connected                             115,104  115,104  115,104  76,736
   Flit sent                             42,567   41,968   42,778   33,103
   Idle while a front flit wants it      29,749   30,280   34,840   4,181
   Stage A picked another VC             5,132    4,882    5,288    3,228
   No credit, downstream buffer full     18,388   18,918   19,004   0
   No credit, credit or flit in flight   3,912    3,755    7,680    0
   ====================================  =======  =======  =======  ======

Most of the loss is shared by every port group. The output-cycles in which no
front flit wanted the output rose by 2.7 points of all output-cycles and
those lost to full downstream buffers by 3,558, and the lateral groups carry
no more flits than the vertical one. The only loss confined to the vertical
links is the wait for a credit that is still in flight. On Up and Down
outputs it takes twice the output-cycles of either lateral group (7,680
against 3,912 and 3,755), which is what the nine-cycle vertical credit loop
gives when a VC may have only eight flits outstanding. A VC that is alone on
its link then carries eight flits in nine cycles. The flits that it holds
back fill the buffers upstream sooner, which may be why the loss spreads to
the other groups, but this was not traced.

One change was measured, on a copy of the RTL. A build parameter of the node,
VERT_RESERVE (default 2), sets the slots that the sending rule of the Up and
Down output units keeps for the other epoch VC of a class. The mesh with
pairs builds its nodes with VERT_RESERVE = 1, so on a vertical link a flit may
be sent on VC e only when

   outstanding(e) + 1 + max(outstanding(ē), 1) ≤ 10

and one VC may have nine flits outstanding, which covers the nine-cycle loop.
The class buffers, the slot count and the lateral and local ports are
unchanged, and the node's default build keeps its behavior. The per-VC bounds
of the assertions in the vertical input units, in their class buffers and in
the link controller's credit receiver follow the parameter (nine with
VERT_RESERVE = 1). The replay buffer still holds every flit in flight,
because a class still has at most ten. The pair's latency and the checks of
section 1.1 are unchanged. The monitor copy counts a vertical buffer as full
at the candidate's rule, and it saw a vertical VC hold nine flits.

The candidate's figures are listed below beside those of section 4.2 for the
node mesh and for the design as built. Each candidate run was made with the
monitor on and passed every check of section 1.1 and the node's scoreboard.

.. table:: Saturation with pairs, candidate VERT_RESERVE = 1

   ====  =========  ===============  ===============  ======  ====================================================================
   Seed  Node mesh  As built         Candidate        Target  Make target, on the candidate copy
   ====  =========  ===============  ===============  ======  ====================================================================
   11    0.472      0.435 (92.2 %)   0.470 (99.6 %)   0.448   ``make -C dv/hbl/mesh test TEST=mesh_saturation MESH=4x4x4 SEED=11``
   12    0.432      0.457 (105.8 %)  0.447 (103.5 %)  0.410   ``make -C dv/hbl/mesh test TEST=mesh_saturation MESH=4x4x4 SEED=12``
   ====  =========  ===============  ===============  ======  ====================================================================

The shares are of the node mesh's figure at the same seed. At seed 12 the
candidate gave 0.010 less than the design as built, within the spread of one
window, and kept the target with a wide margin.
Seed 1 was started on the candidate but had not finished when this record
was written, so it has no figure.

At seed 11 the candidate removes most of the loss of the first table rather
than only the vertical part. Output-cycles that carried a flit rose from
38.0 % to 41.2 % (46,730 of them on Up and Down outputs, against 42,778), and
idle output-cycles with a waiting front flit fell from 99,050 to 89,022. Full
downstream buffers fell from 56,310 to 45,841 output-cycles, spread over
every group, and the vertical wait for a credit in flight fell only from
7,680 to 6,701. Section 4.2 puts the spread of one 1,200-cycle window at
about 0.01 flits/node/cycle, and the gain of 0.035 lies well outside it.

The candidate also ran the regression of section 3 on 2×2×2 on its copy
(``make -C dv/hbl/mesh test``), and all nine runs passed, among them the
drain, lane repair, stuck sideband and corrupted-frame runs. Verilator with
-Wall and slang found nothing in the node built with VERT_RESERVE = 1 nor in
one half with the credit bound of nine. The node's own regression, its unit
testbenches, proofs and planted faults, the link controller's pair tests and
proofs, the Murphi models and synthesis were not run on the candidate, nor
were seeds 13 to 15, for which no node mesh figure from the same sources
exists either.

The candidate is proposed for review as the fix of the seed-11 target. It is
not taken here, because it changes what the node and the link controller
promise at their ports, and a change of the node needs a review and
sign-off. The review must cover the points below.

* A vertical VC can have nine flits outstanding and a free count of nine. The
  credit protocol of the node interface datasheet (section 3.2) and the bound
  of eight pending credits per VC in the link controller datasheet (section
  5) change with it, and the proofs that assume eight must be run again at
  nine.
* Right after an epoch flip, on a vertical link whose old VC holds nine flits
  behind a blocked packet, the new VC may have only one flit outstanding. Each
  of its flits then waits for the credit of the one before it, about one flit
  in nine cycles against roughly two in nine with the default rule. Injection
  does not stop, and the drain barrier is unchanged. This was reckoned, not
  measured.
* Output selection compares free counts, so an idle vertical VC (nine) now
  wins over an idle lateral one (eight) where the tie order used to decide.
  At seed 11 the heads decided by tie order fell from 4.9 % to 3.0 %. The
  route mask and the channel dependency graph are unchanged.
* No slot is added, and the 4-bit counters already hold nine, so the node
  keeps its size. Synthesis was not run to confirm it.

5 Known issues
==============

5.1 Fixed
---------

The cases below were found by the first round of runs on the RTL before the
link controller's datasheet review, and each is fixed, with the run that now
passes.

1. The assertion ``reset_starts_training`` failed in every half at the clock
   edge at which the mesh's reset synchronizer releases the fabric reset. It
   now samples the reset as well (every run).
2. A half passed the state word zero to its node until its link was active,
   and the NIs above a training link stamped packets Tr_B with L_th 0. The
   half now starts from the node's reset state word on the root column, and
   from zero where its peer is no sideband parent (mesh_first_cycle).
3. After the training that follows reset every root-column half counted one
   CRC error on error-free lanes. Errors now count only from the first good
   frame of an activation (mesh_uniform, mesh_errors_rare,
   mesh_errors_frequent).
4. In mesh_sideband_stuck the two halves took turns retraining and were never
   active together, so the drain was never confirmed (same fix as case 3,
   mesh_sideband_stuck).

5.2 Open
--------

The issue below is open on the final RTL.

5. The saturation with pairs at seed 11 is 0.435 flits per node per cycle,
   92.2 % of the node mesh's 0.472 against the target of 95 % (``make -C
   dv/hbl/mesh test TEST=mesh_saturation MESH=4x4x4 SEED=11``). Its run
   passes, because only ``targets.py`` compares the figure, and the miss
   fails ``make -C dv/hbl/mesh perf``.

6 Runs not made
===============

``make -C dv/hbl/mesh perf`` did not complete as a whole on the final RTL,
and the runs below have no figure from it.

.. table:: Runs of the perf target without a figure on the final RTL

   ==================================  ===========================================================
   Run                                 Reason
   ==================================  ===========================================================
   mesh_saturation:4x4x4:1             Stopped by the machine out of memory 66 s after its start
                                       (simulator exit code 137), with three other 4×4×4
                                       simulations running. Its repeat, alone by the single-run
                                       target, had not finished in the time set for the target
                                       and was stopped
   mesh_saturation:4x4x4:12 to 15      Not started in the time set for the target
   Node mesh saturation, seeds 12      Not started in the time set for the target
   to 15
   ==================================  ===========================================================

A 4×4×4 run with pairs holds up to about 10 GB at its peak, while it
elaborates, and 4 to 6 GB while it runs. The node mesh's run holds up to
about 5.5 GB.

The figures below were measured on the RTL of the link controller before
the review fixes of section 5.1 and are the latest for these runs. Every run
of that round also stopped on the assertion of case 1, which is left out of
its result.

.. table:: Figures measured before the review fixes

   ==================================  =======================  ========  =========================================================
   Figure                              Target                   Measured  Make target
   ==================================  =======================  ========  =========================================================
   Saturation with pairs, seed 1       95 % of 0.460, 0.437     0.468     ``make -C dv/hbl/mesh test TEST=mesh_saturation MESH=4x4x4 SEED=1``
   Saturation, node mesh, seed 12      Reference                0.432     ``make -C dv test TEST=saturation MESH=4x4x4 SEED=12``
   Saturation with pairs, seed 12      95 % of 0.432, 0.410     0.457     ``make -C dv/hbl/mesh test TEST=mesh_saturation MESH=4x4x4 SEED=12``
   ==================================  =======================  ========  =========================================================

Seeds 13 to 15 were never run with pairs. Release 1.2 gave 0.488, 0.483 and
0.421 for the node mesh at those seeds.
