==============================================
Link Controller and Management Channel
==============================================

The link controller (``sw_hbl_link_ctrl``) runs the training of one half of
the hybrid-bond link controller, its time-outs and retries, and the error
window that starts a retrain. The management channel (``sw_hbl_mgmt``)
carries the training messages to the peer on four management lanes and takes
them from the peer's lanes. The protocol, the message format and the training
time are those of the link controller datasheet, section 8. This section
gives the ports of both units, the interface between them, the link states
and the assertions.

1 Management channel
====================

The transmitter serializes the message on ``msg_i`` from a shift register of
the 207 body bits (kind, form, attempt and map) and a serial CRC-16
register, and drives all four lanes from one output register each. A bit
index runs through the copy. Within the
body a block count inserts a framing zero after every 16 body bits and
after the last one, and the CRC register takes every body bit that is sent,
the framing zeros included. The CRC field and the final zero follow.
``send_i`` starts a copy of ``msg_i`` in the next cycle and abandons the
copy in flight. At the end of every copy the transmitter starts the next
copy of ``msg_i``, which must not change between two ``send_i`` pulses.

Each receiver lane registers its pin and shifts it into a 255-bit register.
A fifth register takes the bitwise vote of the four registered pins (at
least three of four, lane 0 on a tie). Each of the five has two rolling CRC
registers, which hold the CRC over the newest 28 and the newest 236 bits,
the check ranges of the short and long form without the final zero. Every
cycle a bit enters each range and the oldest bit leaves it, and the leaving
bit's share of the CRC is removed with a constant. The checks run in two
stages. In the cycle before a copy's final zero enters the shift register,
the register holds every other bit of the copy, and a window check per
stream and form registers whether the sync word, the form, the framing
zeros of the body, the kind and the rolling CRC are good. In the next cycle
the copy is good when that flag is set and the newest bit, the final zero,
is low. The lowest lane with a good copy is registered on
``msg_o``, or the voted copy when no lane has one. The vote adds no cycle,
so a message is taken in the same cycle from either source, three cycles
after its last bit was on the pins as before.

.. table:: Ports of sw_hbl_mgmt

   ===============  =========  =====  ================================================
   Signal           Direction  Width  Description
   ===============  =========  =====  ================================================
   clk_i, rst_ni    in         1      Fabric clock and reset
   msg_i            in         203    Latest message (``sw_hbl_msg_t``)
   send_i           in         1      Start ``msg_i`` in the next cycle
   copy_end_o       out        1      The last bit of a copy is on the lanes
   bond_mgmt_o      out        4      Management lanes toward the peer, registered
   bond_mgmt_i      in         4      Management lanes from the peer
   msg_valid_o      out        1      A message is taken, three cycles after its
                                      last bit was on ``bond_mgmt_i``
   msg_o            out        203    Message taken, held until the next one. The
                                      map is zero for the short form
   lane_good_o      out        4      Lanes with a good copy, in the cycle of
                                      ``msg_valid_o``. The voted copy has no
                                      bit here
   ===============  =========  =====  ================================================

2 Link controller
=================

2.1 Ports
---------

The link controller has the parameter RX_DONE_LATENCY (default 2), the
lane test's cycles from the last pattern cycle in the lane register to
``rx_done_o``. Its ports are listed below. Every output is driven from a
register, except ``active_o``, which is decoded from the state register.

.. table:: Ports of sw_hbl_link_ctrl

   ===================  =========  =====  ===========================================
   Signal               Direction  Width  Description
   ===================  =========  =====  ===========================================
   clk_i, rst_ni        in         1      Fabric clock and reset
   cfg_i                in         cfg    Configuration (``sw_hbl_cfg_t``)
   retrain_req_i        in         1      Software request, one-cycle pulse
   frame_i              in         1      A frame was checked (error window)
   crc_error_i          in         1      Bad CRC while active
   sb_mismatch_i        in         1      Sideband mismatch while active
   tx_mode_o            out        2      Lane source: idle, pattern or frames
   active_o             out        1      The half is active
   resume_o             out        1      First active cycle of a training
   counting_o           out        1      Active, and a good frame was checked in
                                          an earlier cycle of this activation:
                                          errors count and the sideband copies
                                          are taken
   train_len_o          out        16     TRAIN_LEN taken at the start of the
                                          attempt, zero acting as one
   pattern_tx_start_o   out        1      First pattern cycle on the lanes
   pattern_rx_start_o   out        1      Peer's first pattern cycle in the lane
                                          register
   pattern_rx_done_i    in         1      Lane test's window is over
   rx_map_i             in         196    Lane test's map, read with the done pulse
   rx_map_ok_i          in         1      The map is repairable
   tx_map_o             out        196    Transmit map to load, the peer's
   tx_load_o            out        1      Load ``tx_map_o``
   rx_map_o             out        196    Receive map to load, the lane test's map
                                          kept from the done pulse
   rx_load_o            out        1      Load ``rx_map_o``
   msg_o                out        203    Message to the management channel
   send_o               out        1      ``msg_o`` changed
   copy_end_i           in         1      From the management channel
   msg_valid_i          in         1      From the management channel
   msg_i                in         203    From the management channel
   state_o              out        3      Link state
   attempt_o            out        4      Current attempt number
   train_cycles_o       out        16     TRAIN_CYCLES
   retrain_o            out        1      Event: training started from active
   train_fail_o         out        1      Event: failed step
   link_down_o          out        1      Event: went down
   map_changed_o        out        1      Event: active with changed maps
   ===================  =========  =====  ===========================================

``tx_map_o`` and ``rx_map_o`` hold the maps loaded last and are valid in the
cycle of their load pulses and after. Both load pulses fall in the first
cycle of the ready step, at least one cycle before the first active cycle.
``rx_map_o`` is the lane test's map as it was at the done pulse, so the lane
map does not rely on the lane test holding its own output. ``counting_o`` is
decoded from three registers (state, the registered good check and the flag
kept from it), so the top can gate the error events and the sideband select
with it without lengthening the state word's path.

2.2 States
----------

The link states of ``sw_hbl_link_state_e`` are listed below with the message
that the half sends in each.

.. table:: Link states

   =======  ====  =================  ==============================================
   State    Code  Message            Left for
   =======  ====  =================  ==============================================
   RESET    0     none               Pattern, in the first cycle out of reset
   PATTERN  1     TRAIN, PATTERN     Map, ready, pattern (next attempt) or down
   MAP      2     MAP                Ready, pattern or down
   READY    3     READY              Active, pattern or down
   ACTIVE   4     ACTIVE             Pattern (retrain or join) or down
   DOWN     5     DOWN               Pattern, on a software request only
   =======  ====  =================  ==============================================

Within a step, counters run the announcement and the own pattern (from the
start of an attempt), the peer's window (from the peer's TRAIN), the step
timer and the training length. TRAIN_LEN is taken at the start of every
attempt and times both the own pattern and the peer's window. The step
timer's limit is a register loaded every cycle with the largest of
STEP_TIMEOUT, TRAIN_LEN + 120 and 530. In the active state the error window counts
frames and errors per ERR_WINDOW frames and errors in a row. It registers
``frame_i``, a good check (``frame_i`` without ``crc_error_i``) and the OR of
``crc_error_i`` and ``sb_mismatch_i`` first, since the receiver's CRC check
ends late in its cycle, and registers the trigger, which starts the retrain
one cycle later. The window counts only once a good check has been
registered in the activation. Until then the step timer runs, and its
time-out fails a step. The first registered good check clears the retry
count. In the down state a newer attempt number in a message is noted and
announced at once in a new DOWN copy. A flag register holds the rejoin
flag of the datasheet's section 8.4. It is set in reset and by a request
that starts a training, and cleared on entering active and on a failed step
that goes down. With the flag set, a newer TRAIN in the down state starts
and aligns that attempt as in the pattern step, a newer message of another
kind but DOWN fails a step in the message's attempt when TRAIN_RETRIES is
not zero, and a newer DOWN in a training step starts the attempt after it.
A request in the same cycle as such a message wins. The retry count is
cleared on entering down.

2.3 Assertions
--------------

The link controller carries the concurrent assertions below, and the
management channel those of its own after them.

.. table:: Assertions

   ================================  ========================================================
   Assertion                         Property
   ================================  ========================================================
   never_back_to_reset               RESET is never entered again
   reset_starts_training             RESET is followed by PATTERN
   pattern_steps, map_steps,         Only the transitions of the state table
   ready_steps, active_steps,
   down_steps
   down_needs_request_or_rejoin      DOWN is left only in the cycle after a request or,
                                     with the rejoin flag, after a newer message that
                                     is no DOWN
   rejoin_without_train_fails        With the flag, a newer kind other than TRAIN in
                                     DOWN is a failed step into the pattern step
   rejoin_clear_while_active         The rejoin flag is clear while active
   giving_up_clears_rejoin           A failed step that goes down clears the flag
   retrain_only_from_active          ``retrain_o`` only for a training started from
                                     active, so never for a join from down
   newer_down_restarts_with_rejoin   With the flag, a newer DOWN in a training step
                                     starts the next attempt instead of going down
   active_with_both_maps             Active only with both maps of the attempt loaded
   ready_holds_maps                  The ready step holds both maps
   maps_loaded_before_frames         No load pulse while active
   frames_only_active                Frames are sent exactly while active
   pattern_only_training             The pattern is sent only in a training step
   pattern_start_sends_pattern       The start pulse falls on a pattern cycle
   resume_on_first_active            ``resume_o`` is the first active cycle exactly
   map_step_sends_map and four more  The message kind matches the state
   message_names_attempt             Outside DOWN the message carries the current attempt
   announcement_is_one_copy          The announcement ends with its single TRAIN copy
   done_on_time_when_waiting         The lane test's done pulse comes in the expected cycle
   done_only_on_time                 No done pulse in any other cycle of a window
   receiving_only_active             The good-frame flag is set only while active
   trigger_needs_good_frame          A trigger acts only after a good frame
   window_idle_before_good_frame     No window count moves before the first good
                                     frame
   down_event_enters_down            ``link_down_o`` only on entering DOWN
   down_event_only_on_entry          ``link_down_o`` never while already DOWN
   map_changed_on_active             ``map_changed_o`` only on entering ACTIVE
   msg_held_between_sends            (mgmt) ``msg_i`` changes only with ``send_i``
   index_in_copy,                    (mgmt) The bit index stays within its form
   short_index_in_copy
   lanes_carry_one_stream            (mgmt) All four lanes carry the same bit
   sync_pattern_only_at_sync         (mgmt) A zero after seventeen ones on the lanes is
                                     the last bit of a sync word
   body_ends_on_zero                 (mgmt) The body ends on its last framing zero
                                     with every body bit sent
   copy_ends_on_zero                 (mgmt) The last bit of a copy is zero
   one_form_per_window               (mgmt) No stream holds a good copy of both forms
   taken_kind_known                  (mgmt) A taken message has a kind
   ================================  ========================================================

3 Tests
=======

The testbench ``dv/unit/tb/sw_hbl_train_tb.sv`` joins two halves, each a link
controller and a management channel, through their management lanes. Every
lane into a half can be corrupted by XOR with a pseudo-random bit. A bench
lane test per half sends the pattern cycle number on a 16-bit bus in place
of the data lanes, checks in its window that the number k is in its lane
register exactly k cycles after ``pattern_rx_start_o``, and pulses done
RX_DONE_LATENCY cycles after the window with a map and a repairable flag
chosen by the test. A misaligned window reports an unrepairable map. A bench
lane map keeps the maps at their load pulses. Unless a test turns it off,
the testbench drives each half's frame checks as the peer's data lanes
would: a check is good in the cycle after the peer sent a frame and a CRC
error otherwise, and the test can force every check of a half bad or add
its own errors.

The cocotb tests of ``dv/unit/sw_hbl_train_test.py`` run with
``make -C dv/unit test UNIT=hbltrain`` on the simulator, or with
``SIM=verilator``. Every cycle they check that two active halves of one
attempt use matching maps and that frames are sent exactly while active, and
every wait has a cycle limit. The expected counts are those of the
datasheet's section 8.7. The tests are listed below.

.. table:: Training tests

   ===================================  ===============================================================
   Test                                 Checks
   ===================================  ===============================================================
   test_train_clean                     Out of reset, both halves active in cycle 1,601, TRAIN_CYCLES,
                                        one window each without misalignment, loaded maps, one resume
                                        and one map change, then 3,000 quiet cycles
   test_train_message_format            The lanes decoded by the test's own framing and CRC-16 check:
                                        four equal lanes, TRAIN in cycles 2 to 48, back-to-back
                                        copies, the order TRAIN, PATTERN, MAP, READY, ACTIVE, the first
                                        bits in cycles 49, 1,084, 1,343 and 1,602, and the maps carried
   test_train_pattern_alignment         Pattern start in cycle 56 and the peer's window in cycle 57
   test_train_three_lanes_bad           Four sets of three bad lanes per direction: exact counts
   test_train_single_lane_every_step    One bad lane per direction, moved at every state change, out
                                        of reset and in a one-sided retrain: exact counts, no failure
   test_train_moving_bad_lane           One bad lane per direction, moved every 37 cycles, so that no
                                        lane holds a whole long copy: exact counts out of reset and on
                                        requests on both halves, no failure, and messages taken from
                                        the voted stream alone on both halves
   test_train_lost_ready_loop           The loop of section 13.8: the half whose turn it is reaches
                                        its ready step on the other's map and loses the other's ready,
                                        sides changing each round. Both go down with at most
                                        2(TRAIN_RETRIES + 1) failed steps and stay down, and requests
                                        on both bring the link up in 1,601 cycles
   test_train_lost_ready_once           Lanes into one half bad in its ready step once: active in
                                        attempt 1, one failed step
   test_train_both_start_at_once        Requests on both halves in one cycle: 1,601 cycles, attempt 1
   test_train_software_retrain          One-sided requests from each side: 1,861 cycles for the
                                        requester, 1,567 from the peer's run trigger 35 cycles after
                                        the request, retrain events on both, map changes only when a
                                        map changed
   test_train_one_sided_gate            One-sided request with frames as the peer sends them: both
                                        active once at 1,861 and 1,602 after the request, the peer's
                                        training from cycle 35, one retrain and no failure each, 34
                                        counted errors on the peer and none on the requester, then
                                        100,000 cycles with no further event
   test_train_ready_lost_briefly        Lanes into A bad from 220 to 120 cycles before the end of the
                                        reset training: B active in cycle 1,601 on A's READY, A one
                                        ACTIVE copy later (1,860) in the same attempt, with frames as
                                        the peer sends them. No retrain, failure or counted error, then
                                        20,000 quiet cycles
   test_train_peer_frames_dead          Frames toward one half never good, TRAIN_RETRIES = 0: that
                                        half fails STEP_TIMEOUT cycles after it became active and
                                        goes down, its peer triggers and goes down on the announced
                                        DOWN within 200 cycles, with no failed step of its own
   test_train_attempts_half_apart       Attempt numbers eight apart after requests on one down half
                                        that the other could not hear: a request on both brings both
                                        active in the larger attempt
   test_train_error_trigger             Threshold within a window with a CRC error and a mismatch in
                                        one cycle counted once, errors spread over windows, 31 and 32
                                        in a row, retrain three cycles after the deciding error
   test_train_retries_exhausted         An unrepairable direction: TRAIN_RETRIES + 1 failures, both
                                        down with their events. A request on the other half goes down
                                        again on the peer's DOWN without a failed step, because the
                                        peer went down on its own retries and cleared its rejoin flag.
                                        Requests on both train in 1,601 cycles, TRAIN_RETRIES = 0
   test_train_down_one_side             A half uses up its retries while its peer, which cannot hear
                                        it, trains on its own run trigger, and the peer goes down on
                                        the announced DOWN once the lanes recover. The half that gave
                                        up never joins the peer's later attempts
   test_train_requests_apart            Both halves down, then requests on the two halves 100 and
                                        1,000 cycles apart in either order: the first half goes down
                                        again and joins the second request's attempt from down, active
                                        1,602 cycles after the second request (TRAIN_CYCLES 1,551),
                                        the second half after 1,861, with no retrain or failed step
   test_train_step_floors               STEP_TIMEOUT written 0 with TRAIN_LEN = 256 before requests on
                                        two down halves 1,000 cycles apart: the joined pattern step and
                                        the map and ready steps end within the floors of TRAIN_LEN + 120
                                        and 530, with no failed step
   test_train_requests_on_down_copies   Both halves down eight apart, requests on both in the cycle of
                                        the last bit of a DOWN copy of half B: half A takes that DOWN
                                        in its training and starts the attempt after it instead of
                                        going down, and both become active in that attempt
   test_train_no_copy_inside_map        Half B's receive map holds the groups that formed a false
                                        TRAIN inside long messages in the earlier message format:
                                        requests on both halves into attempts 1 to 9, the last with
                                        TRAIN_RETRIES = 0, each active in 1,601 cycles
   test_train_down_rejoin_other_kind    The lanes into half A driven by the test: a down half with its
                                        rejoin flag takes a newer PATTERN, MAP, READY or ACTIVE three
                                        cycles after its last bit, fails one step, sends TRAIN of the
                                        next attempt with no retrain, and either becomes active with
                                        the peer (TRAIN_CYCLES from the take) or, with the peer deaf
                                        and TRAIN_RETRIES = 1, goes down on its next failed step
   test_train_down_rejoin_no_retries    As above with TRAIN_RETRIES = 0: the message is only noted and
                                        announced in DOWN, no event, and a later newer TRAIN is joined
   test_train_down_without_rejoin       A half that gave up notes newer messages of every kind,
                                        TRAIN included, announces each in DOWN and raises no event
   test_train_down_rejoin_newer_down    A newer DOWN into a flagged down half is noted and announced,
                                        and a later newer TRAIN is joined
   test_train_down_rejoin_request_wins  A request in the cycle of a newer PATTERN starts the attempt
                                        after the PATTERN's with the retries cleared
   test_train_one_sided_threshold       One-sided requests with ERR_THRESHOLD 1 to 32 on the peer:
                                        from 2 up the cycles of the default case (peer 1,602 and
                                        requester 1,861 after the request), and at 1 the peer at 1,601
                                        and the requester at 1,605
   test_train_stale_map                 The counterexample of section 13.7: the new map is used
   test_train_random_disturbance        Ten rounds of random bad lanes, maps, failed windows and
                                        requests, then clean lanes: the pair settles both active or
                                        both down within the retry bound and stays so
   ===================================  ===============================================================

A copy of the link controller that clears the retry count on becoming active
(the first form of rule 11 of the datasheet's section 13.4) was run by hand
against test_train_lost_ready_loop on the simulator, in a folder outside the
project, and the test's cycle limit stopped it with both halves never down.
This copy is not part of ``make mutants``.
