==============================================
Hybrid-Bond Link Lanes and Sideband
==============================================

Three units of a hybrid-bond link half handle its lanes. The lane map
(``sw_hbl_lane_map``) shifts the 448 logical lanes onto the 476 physical lanes
past the failed ones and undoes the shift on receive. The lane test
(``sw_hbl_lane_test``) drives the training pattern, counts the errors of
every physical lane and computes the receive map. The sideband unit
(``sw_hbl_sideband``) sends the node's sideband link twice and checks the two
received copies. Lane layout, map format, pattern and sideband rules are
those of the hybrid-bond link controller datasheet, sections 3 and 7. This
section adds the ports, the registers and the checks of the three units.

1. Lane map
===========

1.1 Ports
---------

The lane map has the ports below. Types are those of ``sw_hbl_pkg``.

.. table:: sw_hbl_lane_map ports

   =============  ===  ===================  ================================================
   Port           Dir  Type                 Meaning
   =============  ===  ===================  ================================================
   clk_i, rst_ni  in   logic                Clock and active-low reset
   tx_map_i       in   sw_hbl_map_t         Transmit map, taken on tx_load_i
   tx_load_i      in   logic                Load the transmit map
   rx_map_i       in   sw_hbl_map_t         Receive map, taken on rx_load_i
   rx_load_i      in   logic                Load the receive map
   tx_map_o       out  sw_hbl_map_t         Transmit map in use (register)
   rx_map_o       out  sw_hbl_map_t         Receive map in use (register)
   tx_lanes_i     in   [447:0]              Logical lanes to send
   tx_phys_o      out  [475:0]              Physical lanes, combinational
   rx_phys_q_i    in   [475:0]              Incoming lane register of the receiver
   rx_lanes_o     out  [447:0]              Logical lanes from the lane register
   rx_phys_raw_i  in   [475:0]              Incoming physical lanes at the pins
   rx_sb_raw_o    out  [73:0]               Logical lanes 351 to 424 from the pins
   =============  ===  ===================  ================================================

1.2 Selects
-----------

Every lane multiplexer has a select register of two bits, ``SHIFT_0``,
``SHIFT_1`` or ``SHIFT_2``. A load decodes the new map into the select
registers and stores the map itself, so a map is in use from the cycle after
its load, and in the load cycle the lanes still follow the old one. Reset
loads the empty map, which puts logical lane i of every group on position i.

The selects are decoded as listed below, for a group whose map holds
``count`` failed positions ``first`` and ``second``.

.. table:: Select decode

   ==================  ===========================================================
   Select              Rule
   ==================  ===========================================================
   Receive, lane i     1 when first ≤ i, 2 when also second ≤ i + 1, otherwise 0
   Transmit, pos. p    The number of failed positions below p
   Transmit used, p    p is not failed and p minus its select is below 32
   ==================  ===========================================================

1.3 Lane paths
--------------

Physical position p of a group takes logical lane p, p - 1 or p - 2 of the
group by its select, ANDed with its used bit, so failed positions and the
spare positions above the last logical lane are driven low. Logical lane i
takes physical position i, i + 1 or i + 2. Each is one three-input
multiplexer on registered selects. The receive side has the multiplexers
twice for the 74 sideband lanes: once on the lane register for the frame path
and once on the pins for the sideband unit, whose state word crosses the half
without a register. The unit holds 476 + 476 + 448 select and used bits and
two maps of 196 bits.

2. Lane test
============

2.1 Ports
---------

The lane test has the ports below.

.. table:: sw_hbl_lane_test ports

   ================  ===  ============  ======================================================
   Port              Dir  Type          Meaning
   ================  ===  ============  ======================================================
   clk_i, rst_ni     in   logic         Clock and active-low reset
   tx_start_i        in   logic         This cycle is pattern cycle 0 on the outgoing lanes
   rx_start_i        in   logic         Pattern cycle 0 is in the lane register in this cycle
   train_len_i       in   [15:0]        TRAIN_LEN of the attempt, from the link controller
   lane_err_limit_i  in   [7:0]         LANE_ERR_LIMIT, zero acting as one
   lane_disable_i    in   [475:0]       Lanes marked failed whatever their errors
   tx_pattern_o      out  [475:0]       Pattern lanes, zero outside a pattern window
   tx_busy_o         out  logic         High in every pattern cycle, start cycle included
   rx_phys_q_i       in   [475:0]       Incoming lane register
   rx_done_o         out  logic         Pulse: failed lanes, map and map ok are ready
   rx_map_o          out  sw_hbl_map_t  Receive map of the last window
   rx_map_ok_o       out  logic         No group of the last window had more than two failed
   failed_o          out  [475:0]       Failed lanes of the last window
   ================  ===  ============  ======================================================

``tx_pattern_o`` and ``tx_busy_o`` follow ``tx_start_i`` in the same cycle,
because the start cycle is the first pattern cycle. ``rx_map_o``,
``rx_map_ok_o`` and ``failed_o`` hold until the next window ends. Reset
clears the failed lanes and the map and sets ``rx_map_ok_o``.

2.2 Pattern and checker
-----------------------

The transmitter and the receiver each hold a PRBS-31 register, a busy flag
and a 16-bit cycle count. The receiver adds an error count of eight bits per
physical lane, 3,808 flops, which stops at LANE_ERR_LIMIT. The pattern, the
counting rule and the window timing are given in section 3.4 of the link
controller datasheet.

2.3 Map pipeline
----------------

The map comes out of two register stages after the window, as listed below,
so ``rx_done_o`` is high in cycle R + TRAIN_LEN + 2, three cycles after the
last pattern cycle is in the lane register.

.. table:: Map pipeline

   ==============  ===============================================================
   Cycle           Work
   ==============  ===============================================================
   R+TRAIN_LEN     Failed lanes = count at the limit, OR lane disable, registered
   R+TRAIN_LEN+1   Per group of 34 failed bits f: rest = f & (f - 1) and
                   beyond = rest & (rest - 1). The lowest failed position is the
                   one-hot f & ~rest, the second rest & ~beyond, and a non-zero
                   beyond in any group clears the map ok. Map registered.
   R+TRAIN_LEN+2   rx_done_o
   ==============  ===============================================================

No stage holds more than two 34-bit decrements, their AND terms and a one-hot
encoder of 34 inputs, so the pipeline was not cut further.

3. Sideband unit
================

The sideband unit has the ports below.

.. table:: sw_hbl_sideband ports

   =============  ===  ============  ==========================================================
   Port           Dir  Type          Meaning
   =============  ===  ============  ==========================================================
   clk_i, rst_ni  in   logic         Clock and active-low reset
   node_sb_i      in   sw_sb_link_t  Sideband link from the node
   tx_sb_o        out  [73:0]        Both copies, the second inverted in the high half,
                                     combinational
   rx_sb_i        in   [73:0]        Both received copies, from the lane map's pin unshift
   active_i       in   logic         The copies may be taken: the link controller's
                                     ``counting_o`` (active and a good frame checked)
   node_sb_o      out  sw_sb_link_t  Partial registered, state word combinational
   mismatch_o     out  logic         Registered event: a field's copies differed while
                                     ``active_i`` was high
   =============  ===  ============  ==========================================================

The sideband unit has the parameter MZ (default ``MAX_MZ``). The partial
register doubles as the last good temperature maximum, since a bad partial
reloads its own maximum with zero idle bits. The last good state word is a
register of the word driven in the previous cycle. The partial resets to
zero and the state word to the node's reset state word for MZ layers.

4. Assertions
=============

The units carry the concurrent assertions below. Those marked simulation are
left out of synthesis and lint builds that define SYNTHESIS.

.. table:: Assertions

   ========================  ==========  ===============================================================
   Assertion                 Unit        Property
   ========================  ==========  ===============================================================
   a_tx_map_well_formed      lane_map    On a load the transmit map has count ≤ 2, first < second and
                                         positions below 34 when used, and zero in unused fields
   a_rx_map_well_formed      lane_map    The same for the receive map
   a_tx_load_known           lane_map    tx_load_i known
   a_rx_load_known           lane_map    rx_load_i known
   a_tx_group_lanes          lane_map    Exactly 32 positions of every group are used (simulation)
   a_rx_inverts_tx           lane_map    With equal maps in use, every logical lane's receive position
                                         is a used transmit position with the same shift (simulation)
   a_rx_skips_failed         lane_map    No logical lane is read from a failed position (simulation)
   a_starts_known            lane_test   tx_start_i and rx_start_i known
   a_pattern_only_when_busy  lane_test   Pattern lanes low outside a window
   a_count_held_at_limit     lane_test   In a window, a count at or above the limit in use stays
                                         the same in the next cycle (one per lane)
   a_done_after_count        lane_test   rx_done_o two cycles after the failed lanes were registered
   a_unrepairable_not_ok     lane_test   A group with more than two failed lanes clears map ok
                                         (simulation)
   a_map_counts_failed       lane_test   With map ok, every group's count equals its failed lanes
                                         (simulation)
   a_map_lists_failed        lane_test   Listed positions are failed lanes (simulation)
   a_map_ordered             lane_test   first < second when count is two (simulation)
   a_active_known            sideband    active_i known
   a_state_known             sideband    State word toward the node known
   a_partial_known           sideband    Partial toward the node known
   a_idle_only_when_good     sideband    Idle bits set only after equal copies while active
   a_temp_only_when_good     sideband    Temperature maximum changes only after equal copies
   a_state_only_when_good    sideband    State word changes only with equal copies while active
   a_good_passes             sideband    Equal copies while active reach the partial one cycle later
   a_mismatch_only_active    sideband    No mismatch event for a cycle in which the half was inactive
   ========================  ==========  ===============================================================

5. Testbench
============

The testbench top ``sw_hbl_lanes_tb`` holds the three units side by side.
The lane map's physical lanes loop back through a lane register, with junk
on chosen lanes, and the lane test's lanes come from a bond model in Python
through a second lane register. The expected values come from a Python model
written from the datasheet: the shift rule of section 3.3, the pattern,
counting and map rule of section 3.4 and the substitution table of section 7.
The tests are listed below and run with ``make -C dv/unit test UNIT=hbllane``.

.. table:: Lane and sideband tests

   ==============================  =================================================================
   Test                            Checks
   ==============================  =================================================================
   test_hbllane_map_round_trip     40 random map loads with up to two failed positions per group,
                                   equal maps or one side alone. Each cycle tx_phys_o matches the
                                   shift model with failed and spare positions low, failed positions
                                   carry junk back, rx_lanes_o and rx_sb_raw_o match the unshift
                                   model, and with equal maps the logical lanes come back unchanged.
                                   The old map stays in use in the load cycle. Reset restores the
                                   empty map.
   test_hbllane_faults             1,024-cycle windows: clean lanes, one stuck-0, stuck-1, open,
                                   AND and OR bridge each (one bridge across a group edge), and four
                                   windows with up to two random faults per group. Every cycle the
                                   pattern matches the PRBS model. Exactly the faulted lanes are
                                   marked, and failed_o, the map and map ok match the model's counts.
                                   rx_done_o comes in exactly cycle R + TRAIN_LEN + 2.
   test_hbllane_random_flips       Three windows each with random flips of one frame in 100 and in
                                   1,000 (one lane per frame, two in one case of five): no lane
                                   marked. One window at 1 in 100 with a stuck lane: that lane alone.
   test_hbllane_disable            A random disable mask alone, and disabled lanes beside stuck ones
   test_hbllane_unrepairable       Three, four and five stuck lanes in one group, and three disabled
                                   lanes in one group, clear map ok. A clean window sets it again.
   test_hbllane_limit_and_length   Lanes with exactly the limit, one more or one fewer errors, at
                                   windows of 64, 200, 37, 2, 1 and 16 cycles and limits of 8, 1, 3,
                                   1, 1, 255 and 0, which acts as one
   test_hbllane_limit_lowered      LANE_ERR_LIMIT of 20 lowered to 3 at pattern cycle 512: a lane
                                   with five errors before the write is failed, a lane with three
                                   errors before it and three after stays at three and is failed,
                                   and a lane with two errors passes. No assertion fails.
   test_hbllane_reset_mid_window   Reset half way through a window clears the pattern, failed lanes
                                   and map. A window started in the first cycle out of reset is whole.
   test_hbllane_sideband           3,000 cycles of random links with copies differing in the partial,
                                   the state word or both, all-low lanes as a silent peer leaves
                                   them, the half active or not, and a reset in mid-traffic.
                                   tx_sb_o, node_sb_o and mismatch_o match the model every cycle.
   ==============================  =================================================================

6. Results
==========

The runs below were made by ``make -C dv/unit test UNIT=hbllane`` on the
default simulator and with ``SIM=verilator``, on a machine shared with other
jobs. Times are wall-clock seconds per run, and the Verilator times include
the C++ build.

.. table:: Results

   ==========  =====  ================  ================
   Run         Cases  Default           Verilator
   ==========  =====  ================  ================
   hbllane     9      pass, 44 s        not run
   hbllane_s2  9      pass, 47 s        not run
   ==========  =====  ================  ================

The Verilator runs (124 s and 121 s) were made before test_hbllane_limit_lowered
was added, with the eight other cases, and were not repeated.

In both runs the fewest errors on a stuck, open or bridged lane in a window
of 1,024 cycles were 259 (bridges about 260, stuck and open lanes about 500),
and no lane had more than one error under random flips. Nine planted faults,
each applied to a copy of one unit and never to the product, were all caught
by these tests: a wrong pattern tap, a wrong map ok rule, a wrong receive
select, a temperature maximum taken from a bad copy, a count that passes the
limit, a failed position left in use, a mismatch event while inactive, a
receiver generator that ignores its start, and a done pulse one cycle early.

7. Limits and known issues
==========================

* The lane test is checked against the half's own lane register only, not
  across a pair of halves, so the alignment of rx_start_i with the peer's
  tx_start_i is left to the link controller's tests.
* The unit testbench drives junk only on failed positions of the lane map.
  The faults of a real bond on the frame lanes are checked at the pair level.
* The testbench and its Python model were written by the designer of the
  three units, from the datasheet but with the RTL at hand, so they are not
  an independent check of the datasheet's reading.
* No make target synthesizes these units on their own, so the timing of the
  map pipeline and of the pin unshift of the sideband lanes is only checked
  by synthesis of a whole half.
