==========================
Sternway-NoC Design Review
==========================

The node's plan was reviewed before design work by reviewers who had only
the requirements and the plan, and a second time later from the same
documents. Each finding below is a case that broke the plan, the change that
was taken, and the test or run that covers it. Findings 1 to 10 come from the
first review and 11 to 13 from the second.

A proposed change of the switch allocator was reviewed in the same way before
its RTL, from the requirements, the microarchitecture and the change alone.
The change kept a speculative stage A winner without its VC grant out of the
output stage, so that an output is never left idle by a dropped grant. It
raised saturation throughput by 0.014 flits per node per cycle on average over
six seeds, short of the target, and the review found that it puts the VC
allocator in series with the output stage. The change was therefore not taken.
Findings 14 to 19 record that review.

1. Findings
===========

The table lists every finding with its severity and where it is covered.

.. table:: Review findings

   ===  ========================================  ========  ============================================  ==============================
   No.  Failing case                              Severity  Fix                                           Covered by
   ===  ========================================  ========  ============================================  ==============================
   1    Two-flit packets parked back to back in   High      Every head keeps its own header with its      vc_park test, a_no_overwrite
        one VC: a single header register per VC             buffer entry, in the input units and the NI   assertion of the input unit
        loses or overwrites a header                        egress
   2    A head re-selects another output after    High      Selection and VC allocation run only for      vc_contention test, ownership
        its VC grant and wins both, so the first            heads without an output VC, and afterwards    assertions of the router
        output VC is never released                         only the switch request is retried
   3    The hop pipeline and the credit loop did  High      Stages are link and buffer write,             latency and stream tests
        not add up (a two-cycle hop or a six-               allocation, then buffer read and crossbar,
        cycle loop)                                         and the credit leaves through a register at
                                                            the switch grant (five-cycle loop)
   4    Allocation did not fit in 3.125 ns        High      Selection is prepared in stage 1 and          make synth (+408 ps before
                                                            registered, the age order comes from          layout)
                                                            registered counts, and the link wire falls
                                                            in stage 1
   5    The drain bound failed when the old set   Medium    The root's drained bit is the confirmation,   drain_latency test on 2×2×2
        emptied before the flip reached every NI            and the bound runs from the later of the      and 4×4×4
                                                            flip and the last old-epoch ejection
   6    The NI egress credit loop was eight       Medium    The credit returns when a flit enters the     stream test (egress), drain
        cycles long                                         output stage, which counts in the idle flags  tests
   7    The THERMAL_EN = 0 build lost the NI      Medium    The register block is built in every node     ni_errors and apb_registers
        error registers                                                                                   tests in the THERMAL_EN = 0
                                                                                                          build
   8    A drain held open by a paused tile kept   Medium    A sample above T_L while a change is          flip_corners test (paused
        the throttle from engaging                          unconfirmed turns the throttle on with a      source, hot sample)
                                                            drain-stall interrupt
   9    Separate T_L and T_S writes opened a      Low       One register holds both, a write with T_S ≥   apb_registers test, regulation
        window where both conditions hold                   T_L is refused, and max > T_L takes           model tests
                                                            precedence
   10   A cut-through source that waits on        Medium    The interface states the source rule, and     source_pause test
        received packets can hang the fabric                the testbench's sources obey it
   11   The temperature code has no clock, and a  Medium    The code passes a synchronizer and is         temperature test
        code torn in capture can steer the whole            accepted only when two successive samples
        fabric                                              match
   12   A head can starve in VC allocation when   Medium    The VC allocator serves the oldest head       allocator unit test,
        two other inputs always win the two                 first, with round-robin among equal ages      starvation case
        output VCs it may use
   13   An NI dropping the beats of a long over-  Medium    The NI counts as at a packet boundary while   drain_while_dropping test
        long packet holds the drain open long               it drops beats, and adopts the new state
        after its last flit has left                        word then
   14   Keeping unmatched speculative winners     High      Change not taken. A matrix output stage       make synth of the change:
        out of the output stage puts the VC                 whose pairwise order is computed beside the   +33 ps against +408 ps
        allocator's arbiter and fan-in in series            VC allocator would be needed first
        with the output arbiter (about 5 to 8
        more levels in stage 2)
   15   The worst path of that change starts at   Medium    Change not taken. Drive the VC allocator's    make synth worst-path report
        an owned VC's output port, which the VC             port from the selection alone if the change
        allocator never needs                               is taken up again
   16   Registering the selection one-hot, one    Medium    Change not taken. The port changes would be   Route unit and allocator unit
        of the proposed slack fixes, changes the            listed in the microarchitecture               testbenches, make lint
        port types of three units and leaves the
        owner's port decode in place
   17   Deriving an output's released tail from   Low       Change not taken. The release must be kept    Allocator unit testbench,
        the stage A pick gives one release bit              per output VC                                 release case on one output
        per output, not per output VC
   18   A head whose VC waits behind a filtered   Low       Change not taken. The waiting bound of such   Allocator unit testbench,
        pick of its input can still win VC                  a VC is its own VC allocation bound plus one  starvation case
        allocation and send a cycle later, so               cycle
        the stated bound was wrong
   19   The gain was quoted from two seeds only   Low       All six measured seeds are quoted (0.369 to   make test TEST=saturation
                                                            0.426 with the change, 0.377 to 0.407         MESH=4x4x4, seeds 1 and 11 to
                                                            without)                                      15
   ===  ========================================  ========  ============================================  ==============================

2. Class buffers and per-class flow control
============================================

The revision that shares each message class's storage between its two epoch
VCs, and adds the per-class ingress space and egress class ready at the local
port, was reviewed before its RTL by one reviewer who had only the
requirements and the revised plan. The reviewer worked overflow of the shared
slots, progress of each epoch set, the credit loop, the drain bound and the
ingress space at a flip through the plan, and found them sound. The findings
are listed in the table below.

.. table:: Findings of the class buffer review

   ===  ========================================  ========  ============================================  ==============================
   No.  Failing case                              Severity  Fix                                           Covered by
   ===  ========================================  ========  ============================================  ==============================
   N1   Four two-flit packets parked in one VC    High      Every buffer entry holds its own header       vc_park_deep test in the
        overflow a three-entry header queue, so                                                           default and THERMAL_EN = 0
        a packet is misrouted                                                                             builds
   N2   Class ready sampled one cycle before the  High      The interface specification gives the         class_ready_sweep test
        head is presented lets the egress pick              sampling cycle, and a tile holds ready only
        a packet for a full tile                            while it has room for every packet that may
                                                            already be picked
   N3   After a flip the new VC can have only     Medium    None to the rule (five guaranteed slots       flip_transient test on 4×4×4
        two slots while the old VC holds eight              would need thirteen per class). The
                                                            specification states the transient
   N4   Class 0 back-pressure and the throttle    Medium    None needed, since the floor is never zero.   drain_tile_hold test
        hold the drain open                                 The specification states the delay
   N5   Whole-packet admission caps a source      Low       The specification states the rate, and only   space_source test
        below one flit per cycle                            class 0 needs whole-packet admission
   ===  ========================================  ========  ============================================  ==============================

3. AXI5 network interface
=========================

The plan of the AXI5 network interface was reviewed before its RTL by one
reviewer who had only the requirements, the node plan and the interface plan.
The reviewer worked ordering, tags, flow control and the budgets through it,
and found that the write request header fits in one beat (244 of 256 bits)
and that the one-cycle ID compare over 32 entries fits the clock. The
findings are listed in the table below. The cases that the protocol model
found afterwards are given in the interface datasheet (protocol model
section), each with its test.

A later change of the injection rule at the node port, which moved the
source pick onto registered bounds of the node's space so that the path from
the space to the offered beat would leave the critical path, was reviewed in
the same way from the requirements, the specifications and the change, with
cases worked through a cycle model. Findings A7 to A12 record that review. The
rule was then revised: each class has one finalist chosen without the space,
and only the choice between the two finalists looks at the space of the
cycle, so the port behaves in every cycle as it did before the change. A
second review of the revised rule's documentation, with cases worked through
a cycle model of the datasheet's rule, gave findings A13 to A19. None of them
showed a fault of the RTL, which already behaved as the corrected text says.

.. table:: Findings of the AXI5 network interface review

   ===  ========================================  ========  ============================================  ==============================
   No.  Failing case                              Severity  Fix                                           Covered by
   ===  ========================================  ========  ============================================  ==============================
   A1   Whole-packet admission of responses       High      Class 1 packets start on any non-zero         read_throughput and
        limits reads of 16-beat bursts to 0.59              ingress space. Class 0 keeps whole-packet     write_throughput tests on
        beats per cycle                                     admission, and the write target is 0.6        4×4×4 (make -C dv/axi perf)
   A2   Write tags held until B hang a 256-beat   High      One record per AXI transaction, and part      long_bursts test with the
        burst of 52 parts against 32 tags                   tags freed at their response (writes) or      default and minimum pools
                                                            when their data has left on R (reads)
   A3   Chaining on a recycled record number      Medium    A waiting bit per record, cleared by its      single_id_reuse test, message
        deadlocks one ID                                    predecessor's release through a successor     model with two records
                                                            pointer
   A4   A FIXED write cut into parts at one       Medium    Each later part of a FIXED write leaves       fixed_writes test, message
        address can reach memory out of order               only after the previous part's response       model
   A5   A refused atomic transaction owes R       Medium    The port has no AWATOP, and the property      Port list check of the
        beats that never come                               Atomic_Transactions is False                  interface's verification
   A6   The data buffers would be twice the       Budget    Both buffers sit behind the RAM wrapper on    make synth-axi (twelve macros,
        node's flops                                        the PDK's 1R1W register-file macros           21,957 flops, 22,461 after the
                                                                                                          timing work); make pnr-axi,
                                                                                                          the macros placed in the read
                                                                                                          path and completer layouts
   A7   A pick on a stale space bound takes a     Medium    No bounds. One finalist per class is chosen   axi_port unit test (review
        source that cannot start while another              from registers and the sources, and the       cases); a_tx_no_idle assertion
        fits (6-beat writes every 9 cycles                  space of the cycle chooses between the two,   in the mesh tests;
        instead of 8, 16-beat writes at 0.55 W              so a source that may start is never held by   read_throughput and
        beats per cycle)                                    one that may not                              write_throughput on 4×4×4
                                                                                                          (0.833 R and 0.622 W beats
                                                                                                          per cycle on the final rule)
   A8   A bound stale after a packet passes a     Medium    As A7                                         As A7
        write that fits by a whole response
        packet (5-beat writes at 0.50 W beats
        per cycle)
   A9   The throttle release and the raise of a   Low       Bounds removed. A head is offered in the      axi_port unit test (throttle
        bound were stated one cycle early                   first cycle whose own space admits it         release); the mesh tests do
                                                                                                          not engage the throttle
   A10  Rule 8 of the protocol model claimed a    Low       Claim removed. A response never waits for     a_tx_no_idle assertion
        wait behind class 0 room that no model              class 0 room (interface datasheet, section
        checks                                              8.1)
   A11  The reset section said every valid of     Low       Every ready and valid is gated by the         reset_first_cycle test,
        the node port comes from a register,                out-of-reset register, and TVALID also        a_tx_ready_after_reset
        while TVALID follows the space                      follows the space of its cycle                assertion
   A12  A head offered while TREADY is low would  Low       The lock is set on the first offer. The       head_waits proof (make -C
        be withdrawn, the lock being set only               node's rule of space only with TREADY is      dv/coverage proofs),
        on acceptance                                       checked at the port                           a_tx_head_taken assertion
   A13  A write alone out of reset, with the      Medium    Datasheet text corrected. The finalist is     axi_port unit test (lone
        turn at the read requester, had no class            the requester with the turn while both have   requester case, which a copy
        0 finalist by the wording of the                    a packet, and otherwise the one that has a    without the lone term fails);
        datasheet, which named only the                     packet, as the RTL already chose              datasheet text
        requester with the turn
   A14  A write and a response both fit with the  Low       Datasheet text corrected. The port is never   a_tx_no_idle assertion in the
        pointer at the write, and the response              idle while a finalist fits, and a head waits  unit and mesh tests; axi_port
        goes after the write, against "offered              for the packet in progress, its own space,    unit test (throttle release,
        in the first cycle whose own space                  the round-robin order and, for a request,     random space)
        admits it"                                          the turn
   A15  One tracker entry free with the           Low       Datasheet text corrected. Class 0 ready is    cplind unit test (tracker
        out-of-reset register set gives class 0             the completer's room register ANDed with the  full); a_rx_ready_after_reset
        ready low, while the reset section                  out-of-reset register                         assertion; datasheet text
        called the egress readies that register
        alone
   A16  A ready taken from the stored owner       Low       Unit datasheet text corrected. The ready      axi_port unit test (every
        would miss the head cycle, so the head              follows the chosen source in the head cycle   source ready checked in every
        would be presented again as the second              and the owner while locked, as the RTL does.  cycle); mesh scoreboard
        beat                                                a_tx_no_idle is in the assertion table
   A17  The timing figures of the change          Low       The datasheet gives the maximum and minimum   make synth-axi; make pnr-axi,
        disagreed on a path it does not touch,              delays of the space and the injection         not run on this rule at the
        and no minimum delay was given for the              outputs and the synthesis slack of the        review. On the final RTL every
        injection outputs                                   injection path (+1.4 ps). The worst path of   unit meets setup and hold
                                                            the interface, -5.1 ps in the ejection into   (node port +52.6 ps setup WC,
                                                            the completer, is a known weakness. After     0.6 ps hold at both corners)
                                                            the later timing work, make synth-axi gave
                                                            +67.4 ps and TNS 0 before the last
                                                            completer change, and the injection path
                                                            is timed by port delays without an
                                                            exception
   A18  The unit datasheet called PREADY the      Low       Answered in the merged change. PREADY is a    axiregs unit test
        reset net, against the reset rule that              flag register reset low, in the RTL and in    (a_pready_first_cycle,
        the reset net drives no output                      the unit datasheet                            a_pready_after_first)
   A19  Writes and reads in both directions       Low       None to the rule. The datasheet names the     read_throughput and
        between two tiles are capped at 16/28               one-direction traffic of both targets and     write_throughput tests on
        and 16/25 beats per cycle, below the                gives the two-direction caps                  4×4×4 (make -C dv/axi perf);
        targets, and the traffic of the targets                                                           two directions not run
        was not stated
   ===  ========================================  ========  ============================================  ==============================

4. Hybrid-bond link controller
==============================

4.1 Plan
--------

The plan of the hybrid-bond link controller was reviewed before its design
by reviewers who had only the requirements and the plan. Findings H1 to H5
record that review. Each fix is part of the plan that the design follows.

.. table:: Findings of the link controller plan review

   ===  ========================================  ========  ============================================  ==============================
   No.  Failing case                              Severity  Fix                                           Covered by
   ===  ========================================  ========  ============================================  ==============================
   H1   The partial from (0,0,1) crossed two      High      The partial is checked and registered in the  make synth-hbl-pair (state
        halves, the bond and the root's maximum             receiving half. SB_VERT_LEVELS = 2 counts     word from node A's register to
        in one cycle, about 3.7 to 4.1 ns                   every vertical tree hop as two levels. The    node B's sideband logic
                                                            state word crosses unregistered with a        +1,061.7 ps); drain bound with
                                                            compare of two copies                         pairs: 26 cycles worst against
                                                                                                          28 on 4×4×4 (make -C
                                                                                                          dv/hbl/mesh test
                                                                                                          TEST=mesh_drain_latency
                                                                                                          MESH=4x4x4 SEED=2, before the
                                                                                                          review fixes) and within the
                                                                                                          bound on 2×2×2 in make -C
                                                                                                          dv/hbl/mesh test
   H2   A sideband lane stuck at 0 in             High      Sideband mismatches count toward the error    test_sideband_stuck (make -C
        mid-traffic hid every drain, and no                 window and the run of 32 like CRC errors      dv/hbl test);
        retrain repaired it                                                                               mesh_sideband_stuck (make -C
                                                                                                          dv/hbl/mesh test): lane
                                                                                                          repaired by a retrain, drain
                                                                                                          confirmed and the next change
                                                                                                          applied
   H3   Training at one bad frame in a hundred    High      A lane fails only at LANE_ERR_LIMIT errors    test_hbllane flips at 1/100 and
        marked random flips as failed lanes and             (8) in the window                             1/1000 mark no lane (make test
        used up the spares                                                                                UNIT=hbllane); pair test
                                                                                                          train_under_flips (make -C
                                                                                                          dv/hbl test)
   H4   Slots indexed by the sequence number      Medium    Slot pointers of their own modulo 20 and      hbl_pipeline.slot_from_seq
        modulo 64 let flit 0 overwrite the                  numbers modulo 64 (datasheet section 13.4)    fails as it must (make model);
        unacknowledged flit 60                                                                            proof hbl_replay with its
                                                                                                          planted slot fault (make
                                                                                                          formal); test_sequence_wrap
   H5   The CRC check in the node's first stage   Medium    A delivery register after the check. A        test_zero_load (+2 cycles),
        left about 1 ns for the buffer write                crossing adds two cycles and the vertical     test_throughput_one_vc (8 in
                                                            credit loop is nine cycles                    9), test_throughput_two_vcs
                                                                                                          (make -C dv/hbl test); make
                                                                                                          synth-hbl-pair (delivery to
                                                                                                          input unit +2,242.4 ps)
   ===  ========================================  ========  ============================================  ==============================

4.2 Datasheet
-------------

The datasheet of the hybrid-bond link controller was reviewed from the
requirements and the datasheet alone, with cases worked cycle by
cycle in the datasheet's own counting. Findings R1 to R11 record that
review. The change of the training protocol for R1 was reviewed in the same
way before its RTL, from the requirements, the datasheet and the change, and
gave findings R12 to R15.

A later change of the training protocol mends R5 and a down state in which
each down half's DOWN message stopped the training that a request started on
its peer, so that only two requests within about 80 cycles brought the link
back. It frames the management messages so that a copy is found only where a
whole message starts, and gives each half a rejoin flag with which a down
half that was asked to train joins the peer's newer attempt (datasheet,
sections 8.1 and 8.4). The change was reviewed before its RTL from the
requirements, the datasheet and the change, which gave findings R16 to R19.
The training model then amended the down-state rules: the flag is cleared
when a half gives up, and a training half with the flag answers a newer DOWN
with the next attempt instead of going down (datasheet, section 13). The amended rules
were reviewed from the requirements, the datasheet with the change and the
amendment after their RTL had been written, which gave findings R20 to R23.

A further change mends R20. A down half with its rejoin flag takes a newer
message other than DOWN as a training half does, so that a PATTERN taken in
place of a lost TRAIN fails a step and starts the next attempt (datasheet,
section 8.4). The change was reviewed before its RTL from the requirements,
the datasheet and the change, with cases worked message by message and in
the datasheet's cycles, and with a small state search of the reviewer's own
that is not the project's model. That review gave findings R24 to R31.

.. table:: Findings of the link controller review

   ===  ========================================  ========  ============================================  ==============================
   No.  Failing case                              Severity  Fix                                           Covered by
   ===  ========================================  ========  ============================================  ==============================
   R1   After a one-sided retrain the half that   High      Errors count only from the first good frame   test_train_one_sided_gate and
        becomes active first sees no frames,                of an activation. An active half without a    test_train_peer_frames_dead
        retrains on its run of 32 and abandons              good frame in the step time-out fails a       (make -C dv/unit test
        the peer's ACTIVE, for ever                         step. The first good frame clears the         UNIT=hbltrain); copy
                                                            retries                                       hbl_training.ungated_trigger
   R2   ERR_THRESHOLD 32 in 1,024 frames          Medium    Default 64                                    Register reset test; datasheet
        retrains a healthy link at one bad                                                                figures computed, not measured
        frame in a hundred every 96 s
   R3   State word zero above a link until its    Medium    Reset to the node's reset state word for MZ   test_hbllane_sideband; no
        first training ends                                 layers (parameter of the half)                mesh test run
   R4   Attempt numbers exactly 8 apart make      Medium    At a distance of 8 the larger number is       test_train_attempts_half_apart
        each half ignore the other                          newer
   R5   The sync word occurs inside 1,334 map     High      An 18-bit sync word of seventeen ones and a   Pair tests false_train_retries_0
        sequences as a false TRAIN 0, and a                 zero, and a zero after every 16 body bits     and false_train_retries_3 (make
        joined half then missed the real TRAIN              and after the CRC, so a copy is found only    -C dv/hbl test); hblmgmt unit
        and took the link down                              where a whole message starts                  test (make -C dv/unit test
                                                                                                          UNIT=hblmgmt);
                                                                                                          test_train_no_copy_inside_map
   R6   Whether a joining half restarts its       Low       Datasheet states the restart                  Existing training tests
        pattern was open
   R7   Error window kind, clearing and the       Low       Tumbling windows, cleared outside active,     test_train_clean,
        first active check were open                        nothing counted before the first good frame   test_train_one_sided_gate
   R8   Zero and unequal configuration values     Low       Zero acts as one, the step time-out is        test_hbllane_limit_and_length
        were undefined                                      clamped, TRAIN_LEN taken per attempt and      (LANE_ERR_LIMIT 0); others not
                                                            required equal                                tested
   R9   Replay timer restart after its own        Low       Datasheet states the restart                  Existing replay tests
        time-out was open
   R10  Credit cycle worded two ways              Low       One wording, two cycles                       Existing replay tests
   R11  COUNTER_SAT, irq_o cycle, request         Low       Datasheet states each, with a state code      Existing register tests
        latency and state codes were open                   table
   R12  A gated half takes all-low sideband       High      Copies taken only after a good frame, second  test_hbllane_sideband (silent
        lanes as good values for up to a                    copy sent inverted                            peer); top wiring by lint only
        step time-out
   R13  The peer's run trigger beats the DOWN     Medium    A down half announces the newest attempt it   test_train_peer_frames_dead,
        message, so the peer goes down only on              has noted                                     test_train_down_one_side
        its own retries
   R14  The one-sided figures and the trigger     Low       Trigger cycle counted from the check, so      test_train_one_sided_gate
        latency disagreed                                   1,520 and 34. ERR_THRESHOLD 1 worked by hand
   R15  Sections not updated for the gate         Low       Sections 7 to 10 and 13 edited                Datasheet text
   R16  A down half that gave up rejoins the      Medium    The rejoin flag is cleared when a half gives  Training model, copies
        peer's next attempt with fresh retries,             up and kept when it goes down on the peer's   rejoin_after_give_up and
        so failed steps have no bound                       DOWN                                          always_rejoin;
                                                                                                          test_train_down_one_side (make
                                                                                                          -C dv/unit test UNIT=hbltrain)
   R17  With STEP_TIMEOUT clamped, joined and     Medium    Floors of TRAIN_LEN + 120 and 530             test_train_step_floors (make -C
        one-sided steps outlast the floors of                                                             dv/unit test UNIT=hbltrain)
        TRAIN_LEN + 100 and 500
   R18  A 3-bit error on one lane turns an        Medium    A 4-bit form field under the CRC, 0000 in     test_train_message_format (make
        ACTIVE copy into a good DOWN, and the               the short form and 1111 in the long form      -C dv/unit test UNIT=hbltrain);
        link goes down                                                                                    cex_forged_management_copy
   R19  The rejoin case's training time was       Low       1,552 and 1,862 cycles in section 8.7         test_train_requests_apart (make
        given as about 1,635 cycles                                                                       -C dv/unit test UNIT=hbltrain);
                                                                                                          pair tests rejoin_*
   R20  One lost TRAIN toward a down half with    Medium    With the flag, a newer message other than     Pair tests lost_train_a_first_340,
        the flag leaves both halves down with               TRAIN or DOWN fails a step and starts the     _2360, lost_train_b_first_340,
        both requests spent                                 attempt after it while TRAIN_RETRIES is not   _2360 (make -C dv/hbl test);
                                                            zero                                          training model runs one_loss
                                                                                                          and one_loss_same, copy
                                                                                                          no_fail_from_down
   R21  Whether a join from down keeps the        Low       Section 8.3 states that entering down         Training model (runs of make
        retry count read two ways                           clears the count, as the model checks         model)
   R22  Section 13 still stated the old down      Medium    Section 13 rewritten for the rejoin flag      Datasheet text
        rules and lacked the new copies                     and the requests apart
   R23  With the peer down and flagged, the       Low       Section 8.4 states it; software reads         test_train_requests_apart (make
        first request brings the link up and                STATUS before the second request              -C dv/unit test UNIT=hbltrain)
        the second retrains it once more
   R24  The failed step from down and progress    Medium    Rule in the training model, a run with one    Runs one_loss and one_loss_same,
        with one lost message were not                      lost message, and a copy without the rule     copy no_fail_from_down (make
        model-checked                                       that must deadlock                            model)
   R25  At TRAIN_RETRIES = 1 two down halves      Low       None. Sections 13.8 and 14 state it. The      Runs one_loss (TRAIN_RETRIES 2)
        whose numbers drifted 8 or 9 apart                  run with one loss uses TRAIN_RETRIES = 2,     and one_loss_same (make model)
        spend the retry without a loss, so one              and at 1 starts from one attempt
        lost copy then leaves both down
   R26  With TRAIN_RETRIES = 0 a down half gave   Medium    At 0 the half only notes the message and      test_train_down_rejoin_no_retries
        up again: a second LINK_DOWN, a failed              keeps its flag, with no event                 (make -C dv/unit test
        step while not training, the flag lost                                                            UNIT=hbltrain); assertion
                                                                                                          down_event_only_on_entry
   R27  The events, the retry count and the       Low       Sections 8.3, 8.6 and 8.7 state them, and     test_train_down_rejoin_other_kind;
        first counted cycle of a failed step                CNT_TRAIN_FAIL counts failed steps            pair tests lost_train_*
        from down were not stated                                                                         (CNT_TRAIN_FAIL, TRAIN_CYCLES)
   R28  No loop of failed steps without a         Note      Rule 12 of section 13.4 gives the argument,   Training model bound (make
        request was found; the bound's                      and section 8.3 states the exception in the   model); a pair test with an old
        exception kept its extent                           words of section 13.8                         copy was not written
   R29  A newer MAP, READY or ACTIVE cannot       Low       Section 8.4 states that only PATTERN occurs.  test_train_down_rejoin_other_kind
        reach a down half                                   One RTL branch serves every kind              drives each kind at the ports
   R30  A request in the cycle of a newer         Low       Section 8.4: the message's number counts,     test_train_down_rejoin_request_wins
        message was ambiguous                               and the request takes no other action on it   (make -C dv/unit test
                                                                                                          UNIT=hbltrain)
   R31  Sections 8, 10, 13 and 14, the review     Low       Edited                                        Datasheet text
        record and the README still stated the
        rejoin on TRAIN alone
   ===  ========================================  ========  ============================================  ==============================
