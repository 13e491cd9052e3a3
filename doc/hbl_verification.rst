=======================================================
Sternway-NoC Hybrid-Bond Link Controller Verification
=======================================================

The hybrid-bond link controller (``sw_hbl``) is verified as a pair of halves
joined by a bond model, with cocotb, node models on both sides and a
transaction-level reference model. The model, the bond model and the tests
were written from the link controller datasheet, the node's interface
datasheet and the controller's package, without reading the RTL bodies, only
the port lists of the top and of the management unit. Expected values come from the model and the
datasheet. Where the RTL and the datasheet disagree, the datasheet decides,
and a failing test stays in the suite as a known issue until the RTL is
fixed.

1. Testbench
============

1.1 Structure
-------------

The testbench top ``sw_hbl_pair_tb`` holds half A (node A's Up port) and
half B (node B's Down port), and one bond model per direction between them.
The node ports of both halves are flat vectors (``a_node_flit_i`` and so on),
the APB ports carry the prefixes ``a_apb_`` and ``b_apb_`` for the
cocotbext-apb master, and the lanes of each direction are brought out on both
sides of its bond model. Both halves share the fabric reset ``rst_ni``. The
bond models have a reset of their own (``bond_rst_ni``), so that a fabric
reset in mid-test keeps the lane faults. Both halves are built with ``MZ`` = 4,
which sets the node's reset state word of their sideband.

.. table:: Agents of the pair testbench

   =============  ===============================  ==============================================
   Agent          Ports                            Behavior
   =============  ===============================  ==============================================
   Sender         ``node_flit_i``,                 The node's sending rule per VC (section 3.2 of
                  ``node_credit_o``                the interface datasheet), packets of 2 to 8
                                                   flits per VC, VCs interleaved, random load.
                                                   A credit is usable three cycles after it
                                                   arrives, so that a direct link's credit loop
                                                   is five cycles.
   Receiver       ``node_flit_o``,                 Returns one credit per delivered flit after
                  ``node_credit_i``                a random delay of at least two cycles, at
                                                   most one per cycle. Checks that no VC holds
                                                   more than eight flits and no class more than
                                                   ten.
   Sideband       ``node_sb_i``, ``node_sb_o``     Drives random or fixed sideband words and
                                                   checks the received ones against the model.
   APB master     ``a_apb_*``, ``b_apb_*``         cocotbext-apb, with PSLVERR checked on every
                                                   transfer. First-cycle transfers are driven
                                                   by hand.
   Bond control   ``ab_*``, ``ba_*``               Fault table, random flips and directed
                                                   corruption of each direction.
   =============  ===============================  ==============================================

One cycle loop drives the node inputs just after each rising edge and samples
every output at the falling edge, so that the state word, which crosses a
pair without a register, is seen in its own cycle. Frames are decoded from
the transmit side of the bond only where a test drops chosen frames.

1.2 Bond model
--------------

The bond model ``sw_hbl_bond`` carries the 476 data lanes and 4 management
lanes of one direction without delay. Its faults live in a table of 16
slots, written from cocotb one slot per cycle, each with a lane, a kind and
a start cycle of the model's own cycle count.

.. table:: Bond faults

   =================  =========================================================
   Fault              Lane as received
   =================  =========================================================
   Stuck at 0 or 1    Constant
   Open               A fresh random value every cycle
   Bridge, AND or OR  The AND or OR of the lane and its neighbour, on both
                      lanes. The neighbour is the next lane of the bank (data
                      or management), or the one below for the last lane.
   Random flip        With probability 1/N per cycle, one lane of a given set
                      (the physical lanes that carry the frame) is inverted
   Directed           A chosen lane inverted in one chosen cycle, or in the
                      cycle in progress when set at its falling edge
   =================  =========================================================

The bond model reports every flip, so that the model can count the corrupted
frames that the receiving half checks while active. The bond model has its
own tests (section 3.1).

1.3 Reference model
-------------------

The model in ``dv/hbl/model`` holds the following, each from the datasheet:

* Frame encode and decode with the field layout of section 3.1 and the
  CRC-32C with polynomial 0x1EDC6F41, start value all ones, body most
  significant bit first, no reflection and no inversion. The model computes
  the CRC as a remainder of polynomials, and a test checks it against a
  shift register one bit per step, and checks the shift register against the
  catalogue value of CRC-32C when reflected and inverted.
* The logical lane layout of section 3.2, with the second sideband copy
  inverted, and the shift of section 3.3: each logical lane moves up past
  every failed position at or below it, and the receiver undoes the same
  shift. The map encoding per group and in the RX_MAP and TX_MAP registers.
* The expected map of a direction from the injected faults: the failed
  physical positions of each group (a bridge fails both of its lanes, and
  disabled lanes count as failed), lowest first, or link down where a group
  has more than two.
* The sending rule, the receiver's buffer limits and the scoreboard of each
  direction: every flit delivered once, in order and intact; every credit
  that the receiving node returns reaching the sending node once on its VC;
  while the link is active and error-free, every flit and every credit
  arriving exactly two cycles after it entered.
* The receive check of sections 4.2 and 9. In every cycle in which the
  receiving half is active, it checks the frame that was on the receive side
  of the bond in the cycle before, decoded under its receive map. It counts
  from the cycle after its first good check of each activation, and the
  model counts every bad check from then on toward CNT_CRC_ERR. A frame that
  the peer does not send (lanes low or carrying the pattern) is a bad check.
  In the flip tests the model also checks that every counted bad frame is
  one that the bond model corrupted.
* The sideband of section 7, checked in every cycle out of reset: the
  partial one cycle after it was sent and the state word in the same cycle
  while the receiving half counts and the copies agree, and otherwise the
  substitute values (idle bits zero, last good temperature maximum and state
  word). The last good values start at a temperature of zero and the node's
  reset state word for MZ = 4 (0x8BFF40), which the half also drives in
  reset. A mismatch of copies taken while counting is one CNT_SB_MISMATCH
  event.
* Management messages of section 8.1 in their short form of 47 bits and
  long form of 255 bits: the sync word of seventeen ones and a zero, the body
  (kind, a form field of 0000 or 1111, attempt and map) in blocks of 16 bits
  each followed by a framing zero, the CRC-16 over the
  framed body (polynomial 0x1021 from all ones, checked against the
  catalogue value of CRC-16/CCITT-FALSE) and a final zero. The model uses
  them to follow the real stream and to forge copies. A self-test builds
  streams of whole copies and of copies cut at random bits by the next
  message, with maps of all ones, all zeros, random maps and the example map
  of section 2.4, and checks that a window of either length decodes only
  where a whole copy starts.

2. Tests
========

2.1 Running
-----------

``make -C dv/hbl test`` runs the model's self-tests, the bond model's tests
and every pair test on a fixed seed each, under the team's simulator.
``make -C dv/hbl test TEST=name SEED=n`` runs one test, and ``SIM=verilator``
selects Verilator, which coverage will use. Every run's results file is read,
and a missing file, a failed or skipped case, a simulator error or a failed
assertion fails the target. Every pair test has a cycle watchdog and fails at
the first scoreboard error.

2.2 Pair tests
--------------

The pair tests are listed below with what each checks. Latency and
throughput figures are measured by ``make -C dv/hbl test``.

.. table:: Pair tests

   ==========================  ==================================================================
   Test                        Stimulus and checks
   ==========================  ==================================================================
   reset_values                Register reset values, STATUS, zero counters and empty maps after a
                               clean training. In reset and in the first cycle out of it, in
                               every test: no flit or credit, every bond lane low, PREADY low,
                               sideband at idle zero, temperature zero and the reset state word.
   first_cycle                 A flit on both node ports and an APB setup phase on both halves in
                               the first cycle out of reset, at start and after a reset under
                               traffic. The transfers complete without a wait state and the flits
                               are delivered after training.
   registers                   Read and write of every RW register and counter, PSLVERR and no
                               effect on read-only registers, partial strobes and unmapped
                               addresses, which read zero.
   reset_traffic               Fabric reset under traffic on an active link and during training,
                               with first-cycle flits and transfers after each.
   traffic                     3,000 random flits each way on all four VCs with random credit
                               delays and random sideband words: exact latency of two cycles for
                               every flit and credit, zero error, replay and retrain counts.
   zero_load                   64 single flits each way: every flit and every credit exactly two
                               cycles more than a direct link.
   throughput_one_vc           One VC at full load: 800 flits in every 900 cycles.
   throughput_two_vcs          VCs 0 and 1 at full load: 900 flits in 900 cycles.
   flips_1000, flips_100       One corrupted frame in 1,000 and in 100 each way under traffic:
                               every flit delivered once and intact, CNT_CRC_ERR equal to the
                               model's count, no retrain.
   train_under_flips           Random flips at one frame in 100 on every data lane through the
                               reset training and two retrains, with one stuck lane: only that
                               lane is marked, no training fails.
   repair_at_reset             Stuck and open lanes from reset, up to two per group, in three
                               random draws and one draw with two in eight groups: maps in
                               RX_MAP and TX_MAP of both halves, CNT_LANES_REPAIRED, MAP_CHANGED,
                               then traffic with no error.
   repair_bridges_at_reset     AND and OR bridges inside a group and across group boundaries.
   repair_mid_traffic          Stuck, open and bridged lanes appearing under traffic in both
                               directions: a retrain repairs them with no flit lost, and the maps,
                               CNT_RETRAIN and MAP_CHANGED follow.
   third_lane_down             Three failed lanes in one group, at reset and appearing under
                               traffic: both halves down with LINK_DOWN and irq_o, no flit
                               delivered while down, CNT_TRAIN_FAIL after the retries.
   management_lanes            Three of four management lanes bad each way (stuck at 0, stuck at
                               1, open), through the reset training and a retrain requested on
                               both halves in one cycle.
   lane_disable                LANE_DISABLE on both halves, then a software retrain requested on
                               half A: the maps and CNT_LANES_REPAIRED.
   lane_disable_both           The same with the retrain requested on both halves in one cycle.
   retrain_software            Two software retrains under traffic, each requested on one half:
                               no flit lost, CNT_RETRAIN, no MAP_CHANGED, CTRL reads zero. Each
                               half becomes active once per request (the one-sided counterexample),
                               and CNT_CRC_ERR holds the peer's bad checks before its run trigger.
   retrain_during_replay       40 frames lost in a row start a retrain during replays, and a
                               software retrain lands just after three lost flit frames.
   sequence_wrap               640 flits with acks held back and the flits numbered 60 and 61 of
                               each wrap lost on their first sending, over ten wraps: each sent
                               under its own number and delivered once and intact. At least three
                               wraps must reach flit 64 with four flits unacknowledged.
   sideband                    Random sideband words each cycle through the reset training and a
                               retrain requested on A: crossing and substitution as modelled, no
                               mismatch at A, B's CNT_SB_MISMATCH as modelled while A's lanes are
                               low, and neither node sees a reset value again once it has seen
                               a value of its peer.
   sideband_stuck              The first copy of the old set's idle bit stuck at 0 toward B, the
                               second (inverted) copy of the top temperature bit stuck at 0 toward
                               A, where B sends a zero, under traffic: substitution,
                               CNT_SB_MISMATCH, a retrain and the repaired maps, with no mismatch
                               afterwards, and both counters as modelled.
   train_cycles                The cycles from the first cycle out of reset to active and
                               TRAIN_CYCLES of both halves (1,602), TRAIN_CYCLES after requests
                               on both halves in one cycle (1,602) and after a request on A
                               alone (1,862 for A, 1,568 for B), all against the limit of 2,000
                               cycles. For the request on A alone, counted from the cycle after
                               its access phase: A leaves active in cycle 1, B in cycle 36, B is
                               active from cycle 1,603 and A from 1,862, and CNT_CRC_ERR grows by
                               34 at B and by none at A.
   counter_sat                 A write of 0xFFFF to CNT_CRC_ERR sets no COUNTER_SAT. From 0xFFFE
                               one bad frame sets it and irq_o. After a clearing write a further
                               bad frame at 0xFFFF leaves it clear.
   reset_ports                 Fabric resets on an active link under traffic and in the ready
                               step. In every reset cycle each half gets a flit, a credit, a
                               sideband word and an APB write, and a whole management message
                               with a good CRC-16 ends in reset (DOWN toward A, TRAIN of attempt
                               5 toward B, read back from the lanes). None is taken: both halves
                               are active 1,602 cycles after the release in attempt 0, with no
                               failed step, no interrupt bit and the written registers at their
                               reset values. A flit and a credit in the first cycle out of reset
                               each arrive once after the training.
   reset_registers             Every RW register, counter and LANE_DISABLE word away from its
                               reset value, then a fabric reset on an active link, in the map
                               step, in the ready step and just after activation. STATUS reads
                               RESET in the first cycle out, every register reads its reset
                               value in the pattern step (TRAIN_CYCLES and the maps zero),
                               ``irq_o`` and ``link_active_o`` stay low, and the training takes
                               1,602 cycles and marks only the lane with a fault.
   error_window                At half A, with a state word bit stuck on one copy: 12 crossings
                               with a bad frame and a mismatch stay below a threshold of 16, 15
                               errors too, and the 16th leaves active three cycles after its
                               check. With 64-frame windows and a threshold of 4, three errors
                               ending with the frame that completes a window and three at the
                               start of the next start nothing, and four in one window do.
   error_run                   At half A with ERR_THRESHOLD 0: two runs of 31 bad frames split
                               by one good frame start nothing, and 32 in a row leave active
                               three cycles after the last check. The run and the window are
                               cleared outside active. ERR_WINDOW 0 acts as one: a threshold of
                               2 is never reached and a threshold of 1 retrains on one bad frame.
   irq_counters                PPROT and address bits 1:0 ignored, an access phase with no setup
                               phase ignored, PSTRB 0x0, 0x7 and 0xE refused. A count and a
                               write of CNT_CRC_ERR in one cycle give the written value, and a
                               COUNTER_SAT event in the cycle of its clearing write sets the bit
                               (swept over eight cycles). MAP_CHANGED masked by IRQ_ENABLE,
                               ``irq_o`` one cycle after the enabling and the clearing write and
                               in the second active cycle of a retrain with a changed map,
                               writes of zero or of other bits clear nothing, LINK_DOWN cleared
                               on a down link. CNT_SB_MISMATCH, CNT_REPLAY, CNT_RETRAIN,
                               CNT_LANES_REPAIRED and CNT_TRAIN_FAIL stop at 0xFFFF and set
                               COUNTER_SAT, a written 0xFFFF does not wrap.
   ==========================  ==================================================================

2.3 Counterexamples
-------------------

Each case of the datasheet's list of counterexamples is a test. The frames to
drop are chosen by decoding the transmit side of the bond in each cycle, and
flits are told apart by a number in their payload.

.. table:: Counterexample tests

   ===========================  =================================================================
   Test                         Stimulus and checks
   ===========================  =================================================================
   cex_ack_and_nak              Flit 1 lost and the frames toward A with ack 1 lost until B has
                                toggled nak. The first good frame at A must carry both, flit 0
                                is sent once, flit 1 twice, one replay.
   cex_ack_passes_send          With REPLAY_TIMEOUT at 8, frames toward A lost until the
                                time-out rewinds, then let through from three cycles before to
                                one after the cycle in which flit 0 is sent again. An ack taken
                                in the rewind's cycle or earlier cancels it, and a later one
                                finds it done. No freed flit is sent from two cycles after the
                                ack arrives, and the next flit crosses in exactly two cycles.
   cex_flit_during_rewind       Flit 0 lost and flit 1 sent from two cycles before to three after
                                the cycle in which A takes the nak. Flit 0 goes next, then flit 1,
                                both delivered within 12 cycles of the nak, one replay.
   cex_replay_lost_again        Flit 0 lost twice: one nak toggle, the third sending one replay
                                time-out after the second, two replays.
   cex_lost_credit_frame        The frame carrying a returned credit lost (once twice in a row)
                                on every VC: the credit arrives one cycle later per lost frame.
                                Then four credits of different VCs in one good frame leave one
                                per cycle, round robin from the VC after the last one passed.
   cex_credit_at_retrain        Three credits returned from two cycles before to two after the
                                cycle in which a software retrain begins: each arrives once and
                                the sender's count is full when idle.
   cex_bad_management_copy      One management lane at a time corrupted at random in half of its
                                cycles, moving to the next lane every 300 cycles, through the
                                reset training and two retrains requested on both halves in one
                                cycle, with lane faults: correct maps, no failed training.
   cex_forged_management_copy   One management lane per direction overridden with back-to-back
                                forged copies that claim a newer attempt (ACTIVE and READY with
                                another map, MAP, TRAIN) but fail their CRC-16, through three
                                trainings: correct maps, no failed training. The real stream of
                                lane 0 is decoded by the model to learn the attempt numbers, and
                                must yield good messages.
   cex_ready_lost               Every management lane toward A stuck for 100 cycles, placed
                                around the ready step: the link comes up with matching maps or
                                goes down on both halves.
   cex_down_one_side            One half with TRAIN_RETRIES at 0 and an unrepairable group on its
                                incoming lanes, its peer at 3: both go down with the interrupt.
   cex_frames_never_good        STEP_TIMEOUT written zero on both halves (in use TRAIN_LEN + 120,
                                1,144 cycles), every frame toward A corrupted while B is active,
                                then requests on both halves in one cycle. A is active four times
                                for exactly 1,144 cycles each, both halves go down with the
                                interrupt, CNT_TRAIN_FAIL is 4 at A and 0 at B, B's CNT_RETRAIN
                                is 5 (the request and one run trigger after each of A's failed
                                steps), and CNT_CRC_ERR of both halves is as modelled.
   ===========================  =================================================================

The stale-map case of the list (a half that times out in its ready step just
as its peer becomes active, while the peer's ACTIVE message of the previous
attempt is still on the lanes) is not built as such. cex_ready_lost holds the
lanes bad around the ready step instead, and the attempt rules themselves are
left to the training model. The one-sided retrain case is run by
retrain_software and train_cycles, and cex_ready_lost does not count the
failed steps of each half against the bound of TRAIN_RETRIES + 1.

2.4 Training and recovery
-------------------------

The tests below run the training cases of the datasheet's sections 3.4, 8.1,
8.4 and 10.3 that need a chosen map, two requests in chosen cycles or a
register write inside a pattern window. The CTRL.RETRAIN writes and the
LANE_ERR_LIMIT write of these tests are driven by hand, so that their setup
phases fall in the cycles that the test names. A request reaches the link
controller two cycles after its setup phase.

.. table:: Training and recovery tests

   ==========================  ==================================================================
   Test                        Stimulus and checks
   ==========================  ==================================================================
   false_train_retries_0,      Open lanes toward B at group 6 positions 0 and 15, group 5
   false_train_retries_3       positions 26 and 32, group 4 positions 3 and 5 and group 3
                               positions 18 and 19, so that B's receive map is the example map,
                               whose bits hold a TRAIN of attempt 0 with a good CRC-16 when read
                               without framing zeros. Training out of reset, eight pairs of
                               CTRL.RETRAIN writes that reach both link controllers in one cycle,
                               each after both halves are active, then TRAIN_RETRIES written 0
                               (or 3) on both halves and a ninth pair. Every training ends in
                               the attempt of its requests with both halves active exactly
                               1,602 cycles after them, by ``link_active_o`` and TRAIN_CYCLES.
                               After the ninth, CNT_TRAIN_FAIL is unchanged, LINK_DOWN is clear,
                               CNT_RETRAIN is 9, the maps are as expected and 300 flits each way
                               are delivered.
   rejoin_a_first_100,         Both halves down (TRAIN_RETRIES 0 on both and three lanes stuck
   rejoin_a_first_1000,        at one in group 9 toward A, so that A's run trigger starts a
   rejoin_b_first_100,         training whose pattern step fails), the faults removed and
   rejoin_b_first_1000         TRAIN_RETRIES set back to 3. Then CTRL.RETRAIN on the named half
                               and, 100 or 1,000 cycles later, on the other. Both halves must be
                               active within the specification's 2,000 cycles of the second
                               request, in one attempt, with empty maps, and 400 flits each way
                               are delivered. By the datasheet's training table the later half
                               is active 1,862 cycles after its request and the first half
                               1,603 cycles after it, and TRAIN_CYCLES reads 1,862 at the later
                               half and, at the first, 1,552 when it joined from down or the
                               gap plus 1,603 when it joined during its own training.
   lost_train_a_first_340,     Both halves down in one attempt as in the rejoin tests, with
   lost_train_a_first_2360,    both rejoin flags clear. CTRL.RETRAIN on the named half, which
   lost_train_b_first_340,     must be down again in the next attempt with LINK_DOWN set and
   lost_train_b_first_2360     no failed step 40 cycles before the later request, and 340 or
                               2,360 cycles later on the other. The later half's single TRAIN
                               copy is found on its management lanes by its sync word and kind
                               and lost toward the first half by one bit error per lane: lanes
                               0 and 1 in message bit 30, lanes 2 and 3 in bits 35 and 40. A
                               monitor of every lane of both directions before and after the
                               bond checks that exactly these four errors occur, and that no
                               lane and no voted copy checks good. Both halves must be active
                               in the attempt after the later request's, the first 1,960 and
                               the later 1,701 cycles after the later request with
                               TRAIN_CYCLES of 1,862 and 1,701, the first half's
                               CNT_TRAIN_FAIL one higher and the later half's unchanged, with
                               empty maps, and 400 flits each way are delivered with both
                               halves staying active.
   lane_limit_lowered          LANE_ERR_LIMIT 20 at B, a retrain requested on both halves in one
                               cycle, physical lane 75 (group 2, position 7) toward B inverted in
                               pattern cycles 8, 16, 24, 32 and 40, and LANE_ERR_LIMIT 3 written
                               so that it applies from the cycle in which pattern cycle 512 is
                               checked. No assertion of the halves may fire, the lane must be
                               failed and repaired in both maps, CNT_LANES_REPAIRED at B is 1,
                               and the link comes up and carries 300 flits each way.
   ==========================  ==================================================================

2.5 Management channel
----------------------

``make -C dv/unit test UNIT=hblmgmt`` runs the management unit
(``sw_hbl_mgmt``) alone in the wrapper ``sw_hbl_mgmt_tb``, which only
flattens the message ports. The test has its own encoder of the format of
section 8.1 of the datasheet. The receiver cases drive the same bit on all
four lanes, one bit per cycle, and check in every cycle that ``msg_valid_o``
is high exactly three cycles after the last bit of each whole copy and low
in every other cycle, with kind and attempt (and the map of a long copy) on
``msg_o``. Maps are all ones (the 196-bit word, not a legal map), all zeros,
random words and the example map of section 2.4.

.. table:: Management channel tests

   ==========================  ==================================================================
   Test                        Stimulus and checks
   ==========================  ==================================================================
   test_mgmt_rx_back_to_back   Every kind, with each of the four maps for the long kinds, one to
                               three copies back to back per message.
   test_mgmt_rx_cut_short      A short copy cut after each of its bits 1 to 46 by a whole copy of
                               the next message, once followed by a short and once by a long
                               message.
   test_mgmt_rx_cut_long       The same for a long copy, cut after each of its bits 1 to 254.
   test_mgmt_rx_random         300 random messages, half of them whole and half cut at a random
                               bit.
   test_mgmt_tx                60 sends on ``send_i`` with random messages on ``msg_i``, at gaps
                               shorter than a short copy, shorter than a long copy, of one copy
                               and of three copies. The lanes are low before the first send, and
                               from the first bit on all four lanes carry copies of the latest
                               message back to back, bit for bit, the copy in flight abandoned
                               at every send. The cycles from ``send_i`` to the first bit are
                               taken from the first send and must hold for every send.
   ==========================  ==================================================================

``copy_end_o`` and ``lane_good_o`` are not checked, since the datasheet does
not describe them, and no case corrupts a lane, so the vote over the lanes
is exercised only by the pair tests management_lanes and
cex_bad_management_copy.

3. Results
==========

3.1 Model and bond model
------------------------

The model's 26 self-tests run under pytest in ``make -C dv/hbl test`` and
pass. The bond model's five tests check pass-through, stuck and bridged lanes
from reset and from a start cycle on data and management lanes, open lanes,
the flip rate (one in 50 over 10,000 cycles) and directed corruption. They
pass under both simulators.

3.2 Pair
--------

The results below are those of one run of ``make -C dv/hbl test -j3`` under
the team's simulator, on the fixed seed of each test, with the framed
management messages and the rejoin flag of the datasheet's sections 8.1 and
8.4, the failed step of a down half on its flag included. The run passed 83
cases (26 model self-tests, 5 bond model tests and 52 pair tests) and failed
none, in 18.3 min of wall-clock time on a shared machine. The figures were
measured by the same target.

.. table:: Pair test results

   ==========================  ======  =========================================================
   Test                        Result  Figures and notes
   ==========================  ======  =========================================================
   reset_values                Pass    Sideband in reset at the reset state word 0x8BFF40;
                                       CNT_CRC_ERR 0
   first_cycle                 Pass
   registers                   Pass    ERR_THRESHOLD resets to 64
   reset_traffic               Pass
   traffic                     Pass    Every flit and credit exactly two cycles, all counters
                                       zero
   zero_load                   Pass    64 flits and 64 credits each way, all two cycles
   throughput_one_vc           Pass    800 flits in 900 cycles each way
   throughput_two_vcs          Pass    900 flits in 900 cycles each way
   flips_1000                  Pass    19 and 14 frames corrupted, CNT_CRC_ERR equal, longest
                                       flit 7 cycles
   flips_100                   Pass    71 and 79 frames corrupted, CNT_CRC_ERR equal, longest
                                       flit 44 cycles
   train_under_flips           Pass
   repair_at_reset             Pass
   repair_bridges_at_reset     Pass
   repair_mid_traffic          Pass
   third_lane_down             Pass
   management_lanes            Pass
   lane_disable                Pass
   lane_disable_both           Pass
   retrain_software            Pass    Each half active once per request
   retrain_during_replay       Pass
   sequence_wrap               Pass    9 wraps reached flit 64 with four flits unacknowledged
   sideband                    Pass
   sideband_stuck              Pass
   train_cycles                Pass    1,602 out of reset and on requests in one cycle, 1,862
                                       and 1,568 on a request on A, cycles 1, 36, 1,603 and
                                       1,862 of the one-sided table, 34 CRC errors at B
   counter_sat                 Pass
   cex_ack_and_nak             Pass
   cex_ack_passes_send         Pass
   cex_flit_during_rewind      Pass
   cex_replay_lost_again       Pass
   cex_lost_credit_frame       Pass
   cex_credit_at_retrain       Pass
   cex_bad_management_copy     Pass    Stimulus changed, section 3.2
   cex_forged_management_copy  Pass    41 forged copies each way over three trainings
   cex_ready_lost              Pass
   cex_down_one_side           Pass
   cex_frames_never_good       Pass    A active four times for 1,144 cycles each
   reset_ports                 Pass    49 reset cycles with a flit, a credit and a sideband word
                                       on each half per reset, both messages read back whole
                                       from the lanes, active 1,602 cycles after each release
                                       in attempt 0
   reset_registers             Pass    STATUS read ACTIVE, MAP, READY and ACTIVE before the four
                                       resets, active 1,602 cycles after each release
   error_window                Pass    No retrain on 12 crossings with both errors and three
                                       bad frames, A left active three cycles after the 16th
                                       error and after the fourth in one window
   error_run                   Pass    A left active three cycles after the 32nd bad frame and
                                       after one bad frame with ERR_WINDOW 0, threshold 1
   irq_counters                Pass    A bad check is counted in its own cycle: a write whose
                                       access phase falls in that cycle or later reads back
                                       0x100, one a cycle earlier 0x101. COUNTER_SAT reads set
                                       after a clearing write in the cycle of the saturating
                                       check or before it
   false_train_retries_0       Pass    Attempts 1 to 9 each active 1,602 cycles after the
                                       requests on both halves, no failed step
   false_train_retries_3       Pass    As false_train_retries_0
   rejoin_a_first_100          Pass    B active 1,862 cycles after its request (TRAIN_CYCLES
                                       1,862), A 1,603 cycles after it (TRAIN_CYCLES 1,552)
   rejoin_a_first_1000         Pass    As rejoin_a_first_100
   rejoin_b_first_100          Pass    As rejoin_a_first_100 with the halves swapped
   rejoin_b_first_1000         Pass    As rejoin_b_first_100
   lost_train_a_first_340      Pass    A active 1,960 cycles after B's request (TRAIN_CYCLES
                                       1,862, one failed step), B 1,701 (TRAIN_CYCLES 1,701)
   lost_train_a_first_2360     Pass    As lost_train_a_first_340
   lost_train_b_first_340      Pass    As lost_train_a_first_340 with the halves swapped
   lost_train_b_first_2360     Pass    As lost_train_b_first_340
   lane_limit_lowered          Pass    Pattern cycle 0 toward B 56 cycles after the requests,
                                       five errors, lane 75 repaired, no assertion message
   ==========================  ======  =========================================================

Two tests were changed after a first run of the suite, and their results are
from that run's successors. cex_frames_never_good failed first on a fault of
the testbench: a corruption set at the falling edge of a cycle was not seen
by the model's frame check, which read the lanes before it. The model now
takes each directed corruption into the next cycle's check. The stimulus of
cex_bad_management_copy moved the corrupted lane every 37 cycles, so every
lane carried corrupted bits within every long message. Because
each lane's copy is checked from that lane's bits alone (section 8.1 of the
datasheet), no MAP message could be taken, and both halves timed out in the
map step of attempt 0. This agrees with the datasheet, so the test was wrong
and not the design. The lane now moves every 300 cycles, which leaves at
least two lanes with every copy whole. Both failures were seen again, in the
same cycle, with a second seed (101 and 129) before these changes.

The suite was not run under Verilator with the framed messages and the
rejoin flag.

3.3 Management channel
----------------------

``make -C dv/unit test UNIT=hblmgmt`` passed its five cases in 29 s on the
same RTL. Every whole copy was reported in its cycle (28 back to back, 92
in the short cuts, 508 in the long cuts and 150 of the random stream) and
no other window. The transmitter put its first bit on the lanes one cycle
after ``send_i``, at every one of the 60 sends.

4. Known issues and open points
===============================

Tests that fail are listed in ``KNOWN_ISSUES`` of ``dv/hbl/Makefile``, so
that they do not fail the target, and stay in the suite until the RTL or the
datasheet is fixed. No pair test fails at present, and the list is empty.

The six issues of the first runs were resolved by earlier changes of the
datasheet's training protocol. The count of one CRC error after a clean
training, the state word running back to zero and the alternating retrains
after a one-sided request are gone, and cex_ready_lost ends with the link
active. The failure of cex_bad_management_copy was a fault of the test
(section 3.2).

The following points of the datasheet are open or ambiguous, or are not
checked, and the tests take the reading given.

* In all four rejoin tests the first half had gone down on the other's DOWN
  before the later request's TRAIN reached it, so it joined from down
  (TRAIN_CYCLES 1,552). The check also accepts a join during the first
  half's own training (the gap plus 1,603), but no test reaches that case.
  At a gap of 100 cycles the first half goes down 103 cycles after its
  request and takes the later TRAIN 151 cycles after it.
* No test corrupts management copies so as to check the claim of section
  8.1 that a window of one form over the head of a copy of the other form
  differs from every good copy in at least five bits, nor the windows with
  bit errors that section 14 names.

* A sideband mismatch of the copies taken in the last counting cycle of an
  activation falls as an event in the first cycle in which the half is no
  longer active. The datasheet does not say whether it is counted, and the
  model accepts CNT_SB_MISMATCH with or without these events.
* The model takes ``link_active_o`` as the cycles in which the half checks
  frames, and it counts from the cycle after the first good check. The
  cycles of activation themselves are checked against the datasheet only by
  train_cycles and cex_frames_never_good.
  A copy of the testbench that takes the sideband copies from the first
  active cycle, as the datasheet did before, failed the sideband test at
  the start of the first activation, so the check follows the gate. That copy was
  run once and is not kept.
* A directed corruption of a sideband lane is refused by the testbench,
  because the sideband check of its cycle has run before it is set. No test
  needs one.
* Zero values of TRAIN_LEN, LANE_ERR_LIMIT and REPLAY_TIMEOUT (acting as
  one) are not tested. ERR_WINDOW zero is tested by error_run and the clamp
  of STEP_TIMEOUT by cex_frames_never_good. The ERR_THRESHOLD cases of 1 to
  31 with a one-sided request are not simulated, and the cycle from which a
  write of ERR_WINDOW or ERR_THRESHOLD applies is not checked, since
  error_window and error_run restart the activation after each write.
* Register timing of section 10 is checked for the cycle in which
  CTRL.RETRAIN reaches the link controller (train_cycles), for ``irq_o``
  after a write of IRQ_ENABLE or a clearing write and in the second active
  cycle after a map change, and for a count or an event in the cycle of a
  write (irq_counters). The cycles in which LINK_DOWN and COUNTER_SAT read
  set after their events, a read returning the value of its setup cycle and
  CNT_LANES_REPAIRED growing at a retrain with an unchanged map are not
  checked. The datasheet does not give the cycle in which a bad check is
  counted, and irq_counters measures it.
* A reset of one half alone is not tested, because the pair testbench ties
  both halves to one reset. The datasheet places it outside the use of the
  block and states that it loses the flits of the replay buffer and the
  running credit counts (section 11).
* reset_ports checks that no input is taken in reset, the management lanes
  included, and reset_registers that ``irq_o`` and ``link_active_o`` are low
  in reset (datasheet section 11). A management message that straddles the
  end of reset, which the datasheet drops, is not tested.
* cex_ready_lost does not count each half's failed steps against the bound
  of TRAIN_RETRIES + 1.
* The lane disable mask is taken as marking lanes of the half's own incoming
  direction, since its receive window samples it.
* CNT_TRAIN_FAIL is expected to reach four (one training and three retries)
  on the half whose incoming direction has an unrepairable group. The count
  of its peer is not checked.
* The receiver's action on a good empty frame whose number is behind the
  expected one is not in the table of section 4.2. The model takes it as no
  action.
* A node holds no flit in the first cycle out of reset and has no credit to
  return. reset_ports returns one all the same, and its models take it as
  the credit of a flit held before the reset.
* The flit delivery bound is proved at REPLAY_TIMEOUT = 3 only, and the
  default of 32 is checked only by the pair tests of section 6.3. Both
  delivery bounds are upper bounds that are not shown to be reached, and
  the longest waits measured stay below them (23 of 26 cycles for a flit
  and 27 of 33 for a credit).

5. Planted faults and coverage
==============================

The link controller's planted faults are rows 69 to 80 of the table of
planted faults in the node verification plan (section 7), drawn by the
script over the files of the half, six in control logic and six in data,
and committed before they ran. Each is a deliberate fault in a copy of the
RTL, never in the product. Ten are caught by the unit testbenches (hbl,
hbllane, hbltrain and hblregs) and run in ``make mutants-ci``, and two
(rows 73 and 79) were proved equivalent to the design and stay outside CI.
The faults were run against the unit testbenches that the table names, not
against the pair tests.

Line and branch coverage of the half is measured by ``make coverage`` over
its four unit testbenches and the pair tests under Verilator, at 90 % of
lines and branches per file, as for the other blocks (node verification
plan, section 10).
6. Formal proofs
================

The replay and credit rules are proved on the transmitter and the receiver
of the link controller by SymbiYosys in ``make formal``. The safety proofs
hbl_replay and hbl_credit, their harnesses and their planted faults are
described in the node verification plan (section 9.4 to 9.6). The proofs
hbl_flit_bound and hbl_credit_bound add the delivery bounds of the link
controller datasheet (sections 4.3 and 5) on the same harnesses, and this
section describes them.

6.1 Properties
--------------

A cycle is clean when both halves are active, no frame is lost in either
direction and the sending half does not resume (for credits, when both
halves are active and no frame toward the half that passes the credits is
lost). The harness counts, for one flit or one credit that the solver picks,
the clean cycles from the cycle in which it was handed over, or from the
first clean cycle after it, to the cycle before it reaches the peer's node.
A cycle that is not clean restarts the count, so the property needs no
assumption that errors stop. The proofs assert the following.

.. table:: Bound proofs

   ================  =============================================  ==========  ===========  ========
   Proof             Property                                       Bound       Result       Time
   ================  =============================================  ==========  ===========  ========
   hbl_flit_bound    Every flit that node A hands to half A         26 cycles   Full, k = 3  203 s
                     reaches node B within REPLAY_TIMEOUT + 23
                     clean cycles (REPLAY_TIMEOUT = 3)
   hbl_credit_bound  Every credit that node B returns reaches       33 cycles   Full, k = 3  124 s
                     node A within 33 clean cycles
   ================  =============================================  ==========  ===========  ========

Both close by k-induction with smtbmc and bitwuzla, and run in ``make
formal`` beside the safety proofs. The times are wall-clock seconds of one
run of ``make formal`` (section 6.5), on one core of a shared machine.

6.2 Harnesses
-------------

A count alone is not inductive, because the solver may start the induction
from a count that the state cannot explain. Each proof therefore also
asserts that the count plus the cycles the watched flit or credit still has
left stays within the bound, where the cycles left are computed from the
state of the units.

For a flit, the receiver is either fed in order (the send pointer at or
behind its next expected number) or stuck until the transmitter rewinds. A
rewind comes from a nak change on its way, which rewinds within three
cycles, or from the replay timer, which the last ack that frees an entry
restarts. After the last rewind the flit arrives three cycles plus one
cycle for each flit between the restart point and it. For a credit, the
cycles left are the round-robin distance of its VC (four while its count
has not reached the receiver), four for each credit of the same VC ahead of
it, and one for the credit register. Both are upper bounds, so the proved
bounds are upper bounds and are not shown to be reached.

The flit bound proof differs from the safety harness in three points. Every
flit has the same value, because no delivery depends on a flit's contents,
and the replay buffer's data then costs the solver little. The resume of
half A falls in its first active cycle and in no other, as the link
controller asserts of its own resume (``resume_on_first_active``). The
harness asserts that every held entry and the frame on the lanes check good,
so that no state the induction starts from drops a frame by itself. The
credit bound proof asserts the same of its frame on the lanes, and that the
credits of each VC that node B returned and node A has not received are
exactly those the harness counts as owed.

REPLAY_TIMEOUT is 3 in the proof, the ack round trip and the smallest value
for which the datasheet gives a bound. The bound for other values is not
proved. A run with REPLAY_TIMEOUT = 5 and the bound of 28 was started once
outside ``make formal`` and stopped after six minutes in its induction step,
without a result. The default of 32 is checked only in simulation (section
6.3).

6.3 Simulation
--------------

The harnesses hold the same properties as concurrent assertions for every
flit number and every credit of every VC, which the harness testbench of
``make formal`` runs (node verification plan, section 9.5). In its run at
seed 1 the longest error-free wait was 23 cycles for a flit (bound 26) and
27 for a credit (bound 33).

The checker ``sw_hbl_progress_check`` is bound into the pair testbench, once
per direction, and asserts both bounds on every flit and credit of the pair
tests, with the bound taken from the half's own REPLAY_TIMEOUT register. Its
clean cycles are those in which both halves are active, neither receiver
reports a CRC error and the sending half is not in its first active cycle.
A frame of a peer that is not yet active counts as a CRC error there, so the
pair check restarts its count in a few cycles that the proof counts as
clean. Flits are not checked while REPLAY_TIMEOUT is below 3. The checker
looks inside the halves and is left out of runs on a netlist of the half.
The pair tests below were run with it under the team's simulator.

All ten runs passed. The table gives the longest error-free wait that the
checker measured in each direction, with REPLAY_TIMEOUT at its default of
32 (flit bound 55), except in cex_ack_passes_send, which sets it to 8 on
half A (flit bound 31).

.. table:: Pair tests with the bound checker

   ======================  ======  ====================  ====================  =======
   Test                    Result  Longest flit wait     Longest credit wait   Time
                                   (A to B, B to A)      (A to B, B to A)
   ======================  ======  ====================  ====================  =======
   flips_1000              Pass    7, 7                  5, 6                  1,155 s
   flips_100               Pass    40, 39                6, 6                  786 s
   retrain_software        Pass    17, 17                8, 9                  813 s
   retrain_during_replay   Pass    23, 12                2, 20                 376 s
   cex_replay_lost_again   Pass    33, 0                 2, 0                  44 s
   cex_lost_credit_frame   Pass    2, 0                  4, 0                  47 s
   cex_ack_and_nak         Pass    3, 0                  2, 0                  48 s
   cex_ack_passes_send     Pass    2, 0                  2, 0                  187 s
   cex_flit_during_rewind  Pass    5, 0                  2, 0                  190 s
   cex_credit_at_retrain   Pass    2, 0                  3, 0                  195 s
   ======================  ======  ====================  ====================  =======

A credit wait is listed under the direction of its flits, so the credits
that node B returns to node A stand under A to B. The other pair tests were
not run with the checker.

6.4 Planted faults
------------------

The faults below are deliberate test bugs. ``make -C dv/formal faults``
plants each in a copy of the RTL, never in the product sources, and checks
the copy from reset with the bound proof's harness to the depth given, by
abc bmc3. A fault counts as caught only when the check ends with a
counterexample. The flit faults need a long error-free tail, so their runs
define ``EARLY_ERRORS``, which allows lost frames, inactive halves and new
flits only in the first 12 cycles. The harness simulation then runs on a
copy of the RTL with the same fault.

Every fault was caught by its proof and by the harness simulation. The
flit faults and empty_frame_ignored were caught by the assertion on the
count plus the cycles left, before the count itself passed its bound. The
other two credit faults were caught by the round-robin assertions that the
credit proofs share, which the bound proof also holds.

.. table:: Planted faults of the bound proofs

   ========================  ========================================  ================  =====  ====  ===============================  ======
   Fault                     Change                                    Proof             Depth  Step  Failing property                 Time
   ========================  ========================================  ================  =====  ====  ===============================  ======
   no_timeout                Replay timer never expires                hbl_flit_bound    44     26    Wait plus cycles left within     977 s
                                                                                                      the bound
   slow_timeout              Replay time-out eight times the           hbl_flit_bound    44     26    Wait plus cycles left within     993 s
                             programmed value                                                         the bound
   rewind_on_resume_only     Nak changes and time-outs do not rewind   hbl_flit_bound    44     23    Wait plus cycles left within     683 s
                                                                                                      the bound
   credit_fixed_priority     Credits passed by fixed priority instead  hbl_credit_bound  40     8     Round-robin position of a        28 s
                             of round robin                                                           waiting VC
   credit_every_other_cycle  At most one credit passed every other     hbl_credit_bound  40     6     One credit per cycle while any   26 s
                             cycle                                                                    is pending
   empty_frame_ignored       Frames without a flit are dropped with    hbl_credit_bound  45     13    Wait plus cycles left within     35 s
                             their ack and credits                                                    the bound
   ========================  ========================================  ================  =====  ====  ===============================  ======

6.5 Runs
--------

``make -C dv/formal`` ran all 26 proofs and the harness simulation once on
the final harnesses, one proof at a time, in 25 min 12 s at a load average
of 20 to 31 on eight cores. Every proof passed in full, and the simulation
passed. The six faults of section 6.4 were run by ``faults.py``, named one
by one, the three flit faults at the same time with a limit of 1,500 s per
fault instead of the default 900 s. The eight faults of the safety proofs
were not run again. The pair tests were run by ``make -C dv/hbl test -j3``
with the ten tests named, in two calls.
