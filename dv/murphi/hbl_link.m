-- ============================================================================
-- hbl_link.m : link controller pair, replay and credits, frame level
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Size and options
-- ----------------------------------------------------------------------------
-- One rule firing is one clock cycle of both halves. Half A sends flits of
-- one VC to half B. Half B's frames carry the ack, the nak toggle and the
-- running credit count back. A frame sent in one cycle reaches the peer's
-- input register at its end and is checked in the next cycle. A lost frame
-- stands for a corrupted one too, since its CRC drops it whole. The replay
-- buffer is held as a queue from the oldest unacknowledged flit, because
-- its slots and pointers are the pipeline model's subject.

const
  NUM_SLOTS : 3;
  SEQ_MOD   : 8;
  COUNT_MOD : 4;
  TIMEOUT   : 4;

  -- Longest run of error-free cycles without a delivery while a flit waits,
  -- and without a credit reaching node A while one is owed
  FLIT_BOUND   : TIMEOUT + 4;
  CREDIT_BOUND : 3;

  -- Ghost numbers count modulo twice the protocol's modulus, so a flit taken
  -- under an aliased number is seen
  ID_MOD    : 2 * SEQ_MOD;
  TOTAL_MOD : 2 * COUNT_MOD;

  -- Rules under check. The make target also runs copies with one of them
  -- changed. Each copy must fail, except the one without the rewind on
  -- leaving training, a rule taken for speed, which must pass.
  CREDIT_RUNNING   : true;
  REPLAY_TIMER     : true;
  TRAINING_KEEPS   : true;
  REWIND_ON_RESUME : true;

type
  id_t     : 0..ID_MOD-1;
  seq_t    : 0..SEQ_MOD-1;
  fill_t   : 0..NUM_SLOTS;
  count_t  : 0..COUNT_MOD-1;
  total_t  : 0..TOTAL_MOD-1;
  timer_t  : 0..TIMEOUT;

  -- id is the flit's number, or for an empty frame the next flit's number
  data_frame_t : record
    valid : boolean;
    flit  : boolean;
    id    : id_t;
  end;

  -- credits is the running count, or the delta in the copy that sends one.
  -- g_total is the ghost running total of returned credits.
  return_frame_t : record
    valid   : boolean;
    ack     : id_t;
    nak     : boolean;
    credits : count_t;
    g_total : total_t;
  end;

var
  -- Half A transmitter
  a_oldest   : id_t;
  a_fill     : fill_t;
  a_next     : fill_t;
  a_nak      : boolean;
  a_timer    : timer_t;

  -- Half A receiver and node A's output VC
  a_seen     : count_t;
  a_pending  : fill_t;
  a_credits  : fill_t;

  -- Half B receiver, node B's input VC and half B transmitter
  b_expect   : id_t;
  b_nak      : boolean;
  b_gap      : boolean;
  b_held     : fill_t;
  b_count    : count_t;

  -- Bond, one frame each way
  to_b       : data_frame_t;
  to_a       : return_frame_t;

  -- Training, both directions down while either half trains
  a_training : boolean;
  b_training : boolean;

  -- Ghost: credits returned by node B, credits taken by half A's receiver,
  -- credits home at node A, and error-free cycles without progress
  g_returned : total_t;
  g_credited : total_t;
  g_home     : total_t;
  quiet_flit   : 0..FLIT_BOUND;
  quiet_credit : 0..CREDIT_BOUND;

-- ----------------------------------------------------------------------------
-- Numbers
-- ----------------------------------------------------------------------------
function seq(id: id_t): seq_t;
begin
  return id % SEQ_MOD;
end;

function id_add(a: id_t; n: 0..ID_MOD): id_t;
begin
  return (a + n) % ID_MOD;
end;

function id_diff(a: id_t; b: id_t): id_t;
begin
  return (a + ID_MOD - b) % ID_MOD;
end;

function seq_diff(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function total_diff(a: total_t; b: total_t): total_t;
begin
  return (a + TOTAL_MOD - b) % TOTAL_MOD;
end;

-- Flits that node A sent and node B has not yet received
function undelivered(): id_t;
begin
  return id_diff(id_add(a_oldest, a_fill), b_expect);
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------
-- The link starts active with trained maps, since training is the handshake
-- model's subject
startstate "reset"
begin
  a_oldest := 0;
  a_fill := 0;
  a_next := 0;
  a_nak := false;
  a_timer := 0;
  a_seen := 0;
  a_pending := 0;
  a_credits := NUM_SLOTS;
  b_expect := 0;
  b_nak := false;
  b_gap := false;
  b_held := 0;
  b_count := 0;
  undefine to_b;
  to_b.valid := false;
  undefine to_a;
  to_a.valid := false;
  a_training := false;
  b_training := false;
  g_returned := 0;
  g_credited := 0;
  g_home := 0;
  quiet_flit := 0;
  quiet_credit := 0;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------
-- Inputs of the cycle: node A sends a flit (s), node B returns a credit (r),
-- the frame toward B or toward A is lost (lb, la), a retrain starts (t), and
-- half A or half B leaves training (xa, xb). Choices that change nothing are
-- left out.
ruleset s: boolean; r: boolean; lb: boolean; la: boolean; t: boolean;
        xa: boolean; xb: boolean do
  rule "cycle"
    (!s | a_credits > 0)
    & (!r | b_held > 0)
    & (!lb | !a_training)
    & (!la | !b_training)
    & (!t | (!a_training & !b_training))
    & (!xa | a_training)
    & (!xb | b_training)
    & !(t & (lb | la | xa | xb))
  ==>
  var
    out_b      : data_frame_t;
    out_a      : return_frame_t;
    sent       : boolean;
    delivered  : boolean;
    freed      : fill_t;
    progress   : boolean;
    rewind     : boolean;
    arrived    : boolean;
    delta      : count_t;
    fill_d     : 0..NUM_SLOTS+1;
    next_d     : 0..NUM_SLOTS+1;
    pending_d  : 0..2*NUM_SLOTS;
    faulty     : boolean;
  begin
    -- Frame toward B. A flit that arrives with nothing waiting goes out at
    -- once and is written into the buffer as well.
    undefine out_b;
    out_b.valid := !a_training;
    sent := false;
    if !a_training then
      if a_next < a_fill then
        out_b.flit := true;
        out_b.id := id_add(a_oldest, a_next);
        sent := true;
      elsif s then
        out_b.flit := true;
        out_b.id := id_add(a_oldest, a_fill);
        sent := true;
      else
        out_b.flit := false;
        out_b.id := id_add(a_oldest, a_fill);
      end;
    end;

    -- Frame toward A
    undefine out_a;
    out_a.valid := !b_training;
    if !b_training then
      out_a.ack := b_expect;
      out_a.nak := b_nak;
      out_a.credits := b_count;
      out_a.g_total := g_returned;
    end;

    -- Node B returns a credit
    if r then
      b_held := b_held - 1;
      g_returned := (g_returned + 1) % TOTAL_MOD;
      b_count := (b_count + 1) % COUNT_MOD;
    end;
    if !CREDIT_RUNNING & out_a.valid then
      b_count := r ? 1 : 0;
    end;

    -- Half B checks the frame in its input register
    delivered := false;
    if to_b.valid & !b_training then
      if seq(to_b.id) = seq(b_expect) then
        if to_b.flit then
          assert to_b.id = b_expect "flit delivered twice or out of order";
          assert b_held < NUM_SLOTS "node B input VC overflow";
          b_held := b_held + 1;
          b_expect := id_add(b_expect, 1);
          b_gap := false;
          delivered := true;
        end;
      elsif seq_diff(seq(to_b.id), seq(b_expect)) < SEQ_MOD / 2 then
        assert id_diff(to_b.id, b_expect) <= NUM_SLOTS
          "frame taken as ahead is not ahead";
        if !b_gap then
          b_nak := !b_nak;
          b_gap := true;
        end;
      else
        assert id_diff(b_expect, to_b.id) <= NUM_SLOTS
          "frame taken as a duplicate is not behind";
      end;
    end;

    -- Half A checks the frame in its input register: ack, nak, credits
    freed := 0;
    delta := 0;
    rewind := false;
    arrived := false;
    if to_a.valid & !a_training then
      assert seq_diff(seq(to_a.ack), seq(a_oldest)) <= a_fill
             & id_diff(to_a.ack, a_oldest) <= a_fill
        "ack outside the replay window";
      freed := seq_diff(seq(to_a.ack), seq(a_oldest));
      rewind := to_a.nak != a_nak;
      a_nak := to_a.nak;

      if CREDIT_RUNNING then
        delta := (to_a.credits + COUNT_MOD - a_seen) % COUNT_MOD;
      else
        delta := to_a.credits;
      end;
      a_seen := to_a.credits;
      g_credited := (g_credited + delta) % TOTAL_MOD;
      assert g_credited = to_a.g_total
        "credits of a good frame differ from the credits returned";
    end;

    -- Credits to node A, one a cycle
    pending_d := a_pending + delta * (to_a.valid & !a_training ? 1 : 0);
    if a_pending > 0 then
      pending_d := pending_d - 1;
      a_credits := a_credits + 1;
      g_home := (g_home + 1) % TOTAL_MOD;
      arrived := true;
    end;
    assert pending_d <= NUM_SLOTS "more credits pending than the VC holds";
    a_pending := pending_d;

    -- Node A sends
    fill_d := a_fill;
    if s then
      assert a_fill < NUM_SLOTS "replay buffer full when the node sends";
      a_credits := a_credits - 1;
      fill_d := fill_d + 1;
    end;
    next_d := a_next + (sent ? 1 : 0);

    -- Free up to the ack. The send pointer never falls behind the oldest.
    a_oldest := id_add(a_oldest, freed);
    fill_d := fill_d - freed;
    next_d := next_d > freed ? next_d - freed : 0;
    progress := freed > 0;

    -- Replay timer, cleared by progress and by every rewind
    if a_training then
      a_timer := 0;
    elsif progress | rewind then
      a_timer := 0;
    elsif REPLAY_TIMER & a_timer = TIMEOUT then
      rewind := true;
      a_timer := 0;
    elsif next_d = 0 then
      a_timer := 0;
    elsif a_timer < TIMEOUT then
      a_timer := a_timer + 1;
    end;
    if rewind then
      next_d := 0;
    end;
    a_fill := fill_d;
    a_next := next_d;

    -- Bond
    to_b := out_b;
    if lb | !out_b.valid then
      undefine to_b;
      to_b.valid := false;
    end;
    to_a := out_a;
    if la | !out_a.valid then
      undefine to_a;
      to_a.valid := false;
    end;

    -- Training. A retrain loses every frame in flight.
    if t then
      a_training := true;
      b_training := true;
      undefine to_b;
      to_b.valid := false;
      undefine to_a;
      to_a.valid := false;
      if !TRAINING_KEEPS then
        b_count := 0;
        a_seen := 0;
      end;
    end;
    if xa then
      a_training := false;
      if REWIND_ON_RESUME then
        a_next := 0;
      end;
    end;
    if xb then
      b_training := false;
    end;

    -- Progress counters
    faulty := lb | la | t | a_training | b_training | xa | xb;
    if faulty | delivered | undelivered() = 0 then
      quiet_flit := 0;
    else
      assert quiet_flit < FLIT_BOUND "a waiting flit was not delivered in time";
      quiet_flit := quiet_flit + 1;
    end;
    if faulty | arrived | total_diff(g_returned, g_home) = 0 then
      quiet_credit := 0;
    else
      assert quiet_credit < CREDIT_BOUND "an owed credit did not reach node A in time";
      quiet_credit := quiet_credit + 1;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "credits conserved"
  a_credits + undelivered() + b_held + total_diff(g_returned, g_home)
  = NUM_SLOTS;

invariant "replay buffer holds at most the flits in flight"
  a_fill <= NUM_SLOTS - a_credits & a_next <= a_fill;

invariant "receiver never ahead of the transmitter"
  id_diff(b_expect, a_oldest) <= a_fill;

cover "sequence numbers wrap with the buffer full"
  a_fill = NUM_SLOTS & seq(a_oldest) + NUM_SLOTS > SEQ_MOD;

cover "flit delivery waits the longest allowed"
  quiet_flit = FLIT_BOUND;

cover "credit waits the longest allowed"
  quiet_credit = CREDIT_BOUND;

cover "retrain with flits unacknowledged"
  a_training & b_training & a_fill = NUM_SLOTS;
