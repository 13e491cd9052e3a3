==============================================
Sternway-NoC hybrid-bond link controller
==============================================

1 Protocol model
================

The hybrid-bond link controller (``sw_hbl``) carries one vertical link of the
fabric across the hybrid bond between two tiers. A pair of identical halves
does this, one between node A's Up port and the bond and one between node B's
Down port and the bond. Every cycle each half sends one frame with a CRC-32,
holding a flit or none, the sequence number of that flit or of the next one,
the ack and nak toggle of its own receiver, and a running credit count per
VC. The transmitter is go-back-N over the flits of the frames and keeps every
flit in a replay buffer of 20 entries until the peer acknowledges it. The
receiver delivers only the flit it expects from a frame whose CRC checks
good. Each group of 32 logical lanes rides on 34 physical lanes, so that up
to two failed lanes per group are repaired by shifting. The halves find failed
lanes by training with a lane pattern and agree on the maps over four
redundant management lanes. Towards the nodes the pair looks like a direct
link two cycles longer.

The replay, credit and training rules were model-checked before the RTL with
three Murphi models in ``dv/murphi``, run by ``make model``. The message
model (``hbl_link.m``) holds both halves with lost frames, credits and
retrains. The pipeline model (``hbl_pipeline.m``) holds the transmitter's
slot pointers and the receiver's expected number cycle by cycle. The
training model (``hbl_training.m``) holds the handshake over the management
lanes. A message that a state does not expect is an error in all three. The
rules of section 1.4 come from these runs and bind the RTL.

1.1 Message model
-----------------

One rule firing is one clock cycle of both halves. Half A sends flits of one
VC to half B, and half B's frames carry the ack, the nak toggle and the
running credit count back. A frame sent in a cycle is in the peer's input
register at its end and is checked in the next cycle, so a flit sent in
cycle t is acknowledged at half A in cycle t+3 at the earliest. Every frame
in either direction can be lost, which stands for a corrupted frame too,
since its CRC drops it whole. A retrain can start in any cycle while both
halves are active. It loses every frame in flight, and each half then leaves
training in a cycle of its own, sending nothing and dropping what it receives
until then. Node A keeps sending into the replay buffer during training.

The VC has three credits, so the replay buffer has three entries. Sequence
numbers count modulo 8 and running credit counts modulo 4, so both wrap
within a run. The replay time-out is 4 cycles. The model checks the
following at every step.

* Every flit is delivered to node B exactly once and in order. Flits carry a
  ghost number modulo 16, so a flit taken under an aliased sequence number is
  seen.
* A frame that the receiver takes as ahead of the expected number is ahead,
  and one it drops as a duplicate is behind, each by at most the buffer size.
* Every ack lies between the oldest unacknowledged flit and the next flit to
  be written.
* The credits of every good frame equal the credits that node B had returned
  when the frame was sent, and the credits held by node A, by flits in
  flight, by node B and on their way back always add up to the VC's three.
* The replay buffer is never full when node A sends, and no more credits
  wait in half A's receiver than the VC holds.
* Progress once errors stop, as a bound. In no run of 8 cycles (the
  time-out plus 4) without a lost frame and without training does a flit
  that node A has sent wait without a delivery, and in no run of 3 such
  cycles does a credit that node B has returned fail to reach node A. The
  runs of exactly 8 and 3 cycles are reached (cover points), and copies with
  either bound one lower fail (section 1.6).

1.2 Pipeline model
------------------

One rule firing is one clock cycle, and every register of half A's
transmitter and half B's receiver is a state variable. The replay buffer has
three slots and its own oldest, send and write pointers, while sequence
numbers count modulo 8, which is no multiple of three, so slots and numbers
wrap apart. Frames toward B and toward A can be lost in any cycle. Node A
sends only on a credit, and a credit returns at the earliest in the cycle
after the ack that freed its flit. The model has only the plan's bypasses:
a flit from the node that finds nothing waiting is sent in its arrival cycle
and written into the buffer at the same time, one frame can carry an ack and
a nak change, a flit can arrive in the cycle of a rewind, and a time-out can
fall in the cycle of an ack. The model checks that every frame carries the
flit of its sequence number, that every held entry holds the flit of its
number, that the send pointer stays between the oldest and the write pointer
and moves with its number, that the buffer is never full when the node
sends, the order and uniqueness of delivery, and the same delivery bound as
the message model (8 error-free cycles with a time-out of 4). Each bypass is
a cover point that the run reaches.

1.3 Training model
------------------

Both halves start training together, as after a fabric reset. Each half
sends its state on the management lanes as a stream that repeats its latest
message, so a message can be overtaken by the next one before the peer reads
it, which is a lost message, or be read late. A copy that fails its CRC-16
is dropped and changes nothing. The pattern step of a half ends with a map
of its incoming direction (one of two) or with a failure, and every training
step can time out at any moment. TRAIN_RETRIES is 1, and each half can be
retrained once, by an error trigger while active (a retrain during replay)
or by software while down, so both halves can also start a retrain at once.
Attempt numbers count modulo 8. The model checks the following.

* Two active halves use matching maps: each transmitter uses the map that its
  peer's receiver computed.
* An active half holds both maps.
* The attempt numbers of the two halves are never more than three apart, so
  modulo 8 tells newer from older.
* Every state from which no rule leads elsewhere has both halves active in
  one attempt or both down (deadlock check), and from every state such a
  state can be reached (liveness).

1.4 Rules
---------

The models fix the following rules.

1. The replay buffer's slots have pointers of their own (oldest, send and
   write, each modulo 20), and sequence numbers count modulo 64. An ack
   frees (ack - oldest number) modulo 64 entries, and the oldest slot
   pointer advances by the same count modulo 20. Slots are never indexed by
   the sequence number (review finding H4). Pointers of their own were
   chosen over numbers modulo 60, so that every comparison of sequence
   numbers stays a plain 6-bit difference, and the only wrap at a count that
   is no power of two is the slot pointers' add.
2. The receiver compares a frame's number with its expected number as a
   6-bit difference d = (seq - expected) modulo 64. A flit with d = 0 is
   delivered. A good frame with d from 1 to 31 (a flit frame, or an empty
   frame naming a later flit) is ahead and shows a gap, and one with d from
   32 to 63 is behind and is dropped. Frames are at most 20 ahead and 20
   behind, which this split covers. The models check the same split at 3
   entries with numbers modulo 8.
3. An ack always lies in the window, (ack - oldest) modulo 64 being at most
   the number of entries held. The ack needs no range check in the logic.
   The RTL asserts the window as a concurrent assertion.
4. A rewind, on a nak change or on a time-out, sets the send pointer to the
   oldest entry after this cycle's ack has been applied, never to the
   registered oldest pointer.
5. When an ack passes the send pointer (after a time-out rewind whose
   flits had already arrived), the send pointer moves up to the ack.
6. A rewind overrides the advance of the send pointer in its cycle. A flit
   sent in the rewind cycle, from the buffer or in its arrival cycle, is
   sent again after the rewind.
7. The replay timer counts cycles in which sent flits are unacknowledged and
   no ack frees an entry. It restarts on every freeing ack and every rewind,
   and an ack that frees an entry cancels a time-out of the same cycle.
   This rule was chosen and no copy without it was run. The time-out must be
   at least the ack round trip to avoid needless replays, which cost time
   only.
8. The receiver toggles nak once per gap and keeps it until the expected flit
   arrives. A replayed flit that is lost again leaves the receiver in the
   same gap, and only the replay time-out recovers it.
9. Credits cross as running counts per VC, modulo 16, and neither the
   transmitter's count nor the receiver's last seen count is ever reset,
   across training included. The receiver passes the difference to its node
   one credit per cycle.
10. A transmitter rewinds to its oldest entry when it leaves training. This
    was taken for speed. The copy without it (``hbl_link.no_resume_rewind``,
    run by ``make -C dv/murphi hbl-variants``) passes within the same bound,
    because the first empty frame after training names a later flit and
    starts a nak.
11. Every management message carries an attempt number. A half ignores
    messages of an older attempt, and joins a newer attempt at its pattern
    step. A failed step (time-out or unrepairable map) starts the next
    attempt until TRAIN_RETRIES is used up, and a half resets its retry
    count when it becomes active.
12. A half that gives up goes down and announces it, and a half that reads
    the announcement goes down too. A down half ignores the peer's messages
    and leaves down only on its own software request, so software requests
    a retrain on both halves.
13. A half loads its transmit map from the peer's message of the current
    attempt, is ready when it has both maps, and becomes active when it is
    ready and reads the peer's ready or active message of the same attempt.
    The map travels with the map, ready and active messages, which was taken
    for speed. The copy in which only the map message carries it
    (``hbl_training.map_only``, in ``hbl-variants``) passes, since a half
    that misses the map times out and retries.
14. A management message is taken only from a copy whose CRC-16 checks good.
15. At TRAIN_RETRIES = 1 with one retrain per half, attempt numbers of the
    two halves stay within three of each other, so three bits suffice at
    that size. The width the RTL needs for larger TRAIN_RETRIES was not
    model-checked (section 1.8).

1.5 Runs
--------

The runs are listed below with their state counts and the verifier's time
in one run of ``make model`` with two verifier threads, which also runs the
copies of section 1.6. ``make -C dv/murphi hbl`` runs the same models and
copies alone. Every run passes and reaches every cover point of its model.
The machine was shared with other jobs, and the times depend on its load.
In a run of ``make -C dv/murphi hbl`` at a load average of 40 to 50 on
eight cores the three models took 31, 12 and 51 s and the whole target
167 s. Each run is limited to five minutes, and a run that reaches the
limit fails.

.. table:: Model runs

   ====================  ======================================  =========  ======
   Run                   Size                                    States     Time
   ====================  ======================================  =========  ======
   hbl_link.base         3 credits and entries, numbers mod 8,     375,168  15 s
                         counts mod 4, time-out 4
   hbl_pipeline.base     3 slots, numbers mod 8, time-out 4        203,808  7 s
   hbl_training.base     2 maps, TRAIN_RETRIES = 1, one retrain    848,182  34 s
                         per half, attempts mod 8
   ====================  ======================================  =========  ======

The two copies that leave out a rule taken for speed are run by
``make -C dv/murphi hbl-variants``, which is not part of ``make model``, and
both pass. Their times are from the loaded machine.

.. table:: Variant runs

   ==========================  =========  ======
   Run                         States     Time
   ==========================  =========  ======
   hbl_link.no_resume_rewind     445,952  25 s
   hbl_training.map_only         665,639  141 s
   ==========================  =========  ======

1.6 Copies that must fail
-------------------------

Each copy below changes one rule or bound and must fail with the message
given, which ``make model`` checks. The first three show that the progress
bounds are exact. The others are deliberate faults in copies of the models,
never in the product. The copies run with one verifier thread, so that the
first error found does not depend on thread timing.

.. table:: Copies that must fail

   ====================================  ===================================  ===================================
   Run                                   Change                               Failure
   ====================================  ===================================  ===================================
   hbl_link.short_flit_bound             Flit bound of 7 cycles               A waiting flit was not delivered in
                                                                              time
   hbl_link.short_credit_bound           Credit bound of 2 cycles             An owed credit did not reach node A
                                                                              in time
   hbl_pipeline.short_bound              Flit bound of 7 cycles               A waiting flit was not delivered in
                                                                              time
   hbl_link.credit_delta                 Frames carry the credits returned    Credits of a good frame differ from
                                         since the last frame                 the credits returned
   hbl_link.no_replay_timer              No replay time-out                   A waiting flit was not delivered in
                                                                              time
   hbl_link.training_resets_counts       A retrain restarts both running      Credits of a good frame differ from
                                         credit counts at zero                the credits returned
   hbl_pipeline.slot_from_seq            Slot taken as the sequence number    Invariant "every held entry holds
                                         modulo the slot count                the flit of its number"
   hbl_pipeline.rewind_before_ack        Rewind to the registered oldest      Invariant "send pointer between the
                                         pointer                              oldest and the write pointer"
   hbl_pipeline.send_behind_ack          Send pointer left behind an ack      Invariant "send pointer between the
                                         that passed it                       oldest and the write pointer"
   hbl_pipeline.send_after_rewind        A flit sent in its arrival cycle     A waiting flit was not delivered in
                                         advances the rewound pointer         time
   hbl_training.bad_copy                 A message is taken from a copy       Peer active in an attempt never
                                         whose CRC-16 failed                  joined
   hbl_training.any_attempt              Messages of older attempts are       Invariant "both active only with
                                         taken                                matching maps"
   hbl_training.silent_down              A half goes down without             Deadlock
                                         announcing it
   ====================================  ===================================  ===================================

1.7 Counterexamples as tests
----------------------------

Each counterexample below is a case that the pair testbench must run, with
the bond model dropping the named frames.

* Slots indexed by the sequence number (review finding H4). Flits stream
  with acks delayed, so that flits 60 to 63 are unacknowledged when flit 64
  (number 0) is written. Indexed by number, flit 64 lands in flit 60's slot.
  The test then drops flit 60 and checks the replayed data, and repeats the
  case across several wraps of the numbers.
* Ack and nak in one frame. Flit 0 arrives, flit 1 is lost, and the frames
  toward A that carry ack 1 are lost until B has toggled nak. The first good
  frame at A then carries ack 1 and the nak change together, and the replay
  must start at flit 1.
* Ack passing the send pointer. Flits 0 and 1 arrive, every frame toward A is
  lost until the time-out rewinds to flit 0, and ack 2 arrives in the cycle
  after the rewind. The send pointer must move to flit 2 and no freed entry
  may be sent.
* A flit arriving during a rewind. Flit 0 is sent in its arrival cycle and
  lost. B sees the next empty frame and toggles nak, and node A sends flit 1
  in exactly the cycle in which half A takes the nak, with nothing waiting.
  Flit 0 must be sent next, then flit 1, within the bound and with no
  time-out. The test sweeps the arrival of flit 1 over the cycles around the
  nak.
* A replay lost again. Flit 0 is lost, the nak rewinds half A, and the
  replayed flit 0 is lost as well, with no further flit from node A. B stays
  in the same gap and sends no second toggle, and flit 0 must arrive after
  the replay time-out.
* A lost credit frame. Node B returns a credit and the next frame toward A
  is lost. Node A must get the credit from the following frame.
* A credit returned in the cycle a retrain starts. Node B returns a credit
  in the cycle in which training begins. Node A must get the credit after
  training, and its credit count must be full when the link is idle.
* A corrupted management message. A copy that fails its CRC-16 claims that
  the peer is active in a later attempt or names another map. The half must
  ignore it. The test corrupts single management lanes in every training
  step.
* A stale map. A half times out in its ready step just as the peer becomes
  active, and its next pattern step gives another map. The peer's active
  message of the previous attempt is still on the lanes. The half must not
  take its map or its ready from that message. It must wait for the peer to
  join the new attempt, and the maps must match once both are active.
* Down on one side. One half uses up its retries while the peer is active
  or still training. The peer must go down too, and both must raise the
  interrupt.

1.8 Limits of the models
------------------------

The models have one VC, so the round robin of returned credits over VCs is
not checked. Flits flow from A to B only, and B's frames carry no flits.
The other direction is the same protocol and shares only the frames, whose
loss the model already chooses freely. The message model holds the replay
buffer as a queue, and the pipeline model has no credits beyond node A's
ghost count, no training and no delivery register. Sizes are 3 entries and
numbers modulo 8 rather than 20 and 64, and the time-out is 4 cycles, so the
bounds of section 1.1 are in the model's cycles. No model has lanes, the
pattern itself, the sideband link or CRC escapes (a corrupted frame that
checks good). The message model shows a map switch only as lost frames,
because no frame flows while a half trains, and the training model checks
the maps. In the training model a lost management message is one that the
next message overtakes, the pattern step ends with any map, and time-outs
fire at any moment.

The training model found a loop that the retry limit does not end. When one
half becomes active and the other times out in its ready step before it
reads the peer's ready, the next attempt starts and the active half joins
it, with its retry count already reset. Under repeated losses of the ready
message this can repeat without the link going down. It is a known issue of
the plan, and a test must hold the management lanes of one direction bad
around the ready step and check that the link either comes up or goes down.
The attempt numbers also grow without limit there, so the model counts them
modulo 8.
