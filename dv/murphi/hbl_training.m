-- ============================================================================
-- hbl_training.m : training handshake of a controller pair
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Size and options
-- ----------------------------------------------------------------------------
-- Both halves start training together, as after a fabric reset, or both
-- are down with any two attempt numbers, as after requests on one down half
-- whose messages were lost. Each half sends its state on the management
-- lanes as a stream that repeats its latest message, so a message can be
-- overtaken by the next one before the peer reads it (lost) or read late
-- (stale). TRAIN goes out once per attempt and is then overtaken by
-- PATTERN, and a half that moves on before that copy has ended cuts it.
-- A copy that fails its CRC is dropped and changes nothing. The
-- pattern step of a half that took the peer's TRAIN ends with a map of the
-- incoming direction or with a failure, and every training step can time
-- out at any moment. Frames flow only while both halves are active in one
-- attempt, and a half may then take a good frame. An active half counts
-- errors only after its first good frame, so only then can it start a
-- retrain on errors, which it may do any number of times. An active half
-- that takes no good frame can time out. Software can retrain each half
-- once, while it is active or while it is down, a down half alone or in
-- one cycle with the other. A down half that was asked to train, and has
-- neither become active nor given up since, joins the peer's newer attempt
-- on its TRAIN and fails a step on any other newer message but DOWN.

const
  NUM_MAPS : 2;
  RETRIES  : 1;
  TRIGGERS : 1;
  GEN_MOD  : 16;

  -- Error triggers while active. The run at two retries leaves them out to
  -- stay within its time.
  ERROR_TRIGGERS : true;

  -- A step on a timer or a request may fall in the cycles in which the
  -- peer's old copy can still be taken. Left out of make model for speed.
  STEP_ON_OLD_COPY : false;

  -- Run without lost messages and without unrepairable maps, in which a
  -- step or an active half times out only when no other rule of either
  -- half can fire. Every end state must then have both halves active.
  -- A loss budget lets LOST_MESSAGES copies be overwritten before the
  -- peer took them, the single TRAIN copy included.
  LOSSLESS      : false;
  LOST_MESSAGES : 0;

  -- Requests while active, on one down half alone, and a request of its
  -- own for a down half besides the one that an active or down half can
  -- take. The run at two retries requests both down halves in one cycle
  -- only, to stay within its time.
  ACTIVE_REQUEST   : true;
  ONE_DOWN_REQUEST : true;
  DOWN_REQUEST     : false;

  -- Down start states with the rejoin flags in every combination, and not
  -- only clear as after an active pair went down
  START_FLAGS : false;

  -- Failed steps of both halves between two retrain requests, triggers or
  -- good frames: each half fails at most RETRIES + 1 times before it is
  -- down
  FAIL_BOUND : 2 * (RETRIES + 1);

  -- Error triggers between two good frames: the one of a half whose
  -- errors reached the threshold and the one of its peer, which sees no
  -- frame once the first half trains
  TRIGGER_BOUND : 2;

  -- Rules under check. The make target also runs copies with one of them
  -- changed. Each copy must fail, except two that leave out a rule taken
  -- for speed and must pass: the map only in the map message, and a down
  -- half that does not announce it, whose peer then goes down on its own
  -- retries or on the time-out without a good frame. NEWER_AT_HALF is the
  -- larger number winning at a distance of exactly half the modulus.
  -- JOIN_FROM_DOWN and the four rules after it are the rejoin of a down
  -- half: only with its flag, not after giving up, a restart instead of
  -- down on a newer DOWN, and a failed step on another newer kind.
  CHECK_COPIES          : true;
  CHECK_ATTEMPT         : true;
  ANNOUNCE_DOWN         : true;
  MAP_WITH_READY        : true;
  RESET_ON_GOOD_FRAME   : true;
  GATE_ERRORS           : true;
  NEWER_AT_HALF         : true;
  JOIN_FROM_DOWN        : true;
  JOIN_NEEDS_REQUEST    : true;
  GIVE_UP_CLEARS_REJOIN : true;
  RESTART_ON_NEWER_DOWN : true;
  FAIL_FROM_DOWN        : true;

type
  half_t  : scalarset(2);
  map_t   : 0..NUM_MAPS-1;
  gen_t   : 0..GEN_MOD-1;

  -- PATTERN until the pattern step ends, MAPPED while waiting for the peer's
  -- map, READY while waiting for the peer's ready
  state_t : enum { PATTERN, MAPPED, READY, ACTIVE, DOWN };

  -- TRAIN announces the pattern, and the other kinds name the state
  kind_t  : enum { TRAIN, PATTERN_MSG, MAP_MSG, READY_MSG, ACTIVE_MSG, DOWN_MSG };

  -- What last changed a half's message while its lane still holds the one
  -- before
  change_t : enum { BY_TIME, BY_MESSAGE, BY_JOIN };

  message_t : record
    valid : boolean;
    kind  : kind_t;
    gen   : gen_t;
    map   : map_t;
  end;

  -- A down half holds in gen the newest attempt it has noted. Trigger
  -- counts the requests left, and down_request the separate one left for
  -- the down state.
  half_rec_t : record
    state        : state_t;
    gen          : gen_t;
    announced    : boolean;
    aligned      : boolean;
    retries      : 0..RETRIES;
    rx_map       : map_t;
    has_tx       : boolean;
    tx_map       : map_t;
    rejoin       : boolean;
    trigger      : 0..TRIGGERS;
    down_request : boolean;
    good         : boolean;
    change       : change_t;
    crossed      : boolean;
  end;

var
  halves   : array [half_t] of half_rec_t;
  lane     : array [half_t] of message_t;
  settled  : boolean;
  -- Ghost counts of failed steps and of error triggers since the last
  -- retrain request or good frame
  fails    : 0..FAIL_BOUND+1;
  triggers : 0..TRIGGER_BOUND+1;
  -- Ghost flags for covers, held only until the next message is sent
  no_frame_fail : boolean;
  down_join     : boolean;
  down_fail     : boolean;
  -- The peer took the copy on the lane, and the copies overwritten
  -- before it took them, in the run without losses
  taken    : array [half_t] of boolean;
  lost     : 0..LOST_MESSAGES;

-- ----------------------------------------------------------------------------
-- Messages
-- ----------------------------------------------------------------------------
-- The map goes with every message from the map step on
function message(h: half_t): message_t;
var
  m: message_t;
begin
  undefine m;
  m.valid := true;
  m.gen := halves[h].gen;
  switch halves[h].state
  case PATTERN:
    m.kind := halves[h].announced ? PATTERN_MSG : TRAIN;
  case MAPPED:
    m.kind := MAP_MSG;
  case READY:
    m.kind := READY_MSG;
  case ACTIVE:
    m.kind := ACTIVE_MSG;
  case DOWN:
    m.kind := DOWN_MSG;
  end;
  if (m.kind = MAP_MSG | m.kind = READY_MSG | m.kind = ACTIVE_MSG)
     & (MAP_WITH_READY | m.kind = MAP_MSG) then
    m.map := halves[h].rx_map;
  end;
  return m;
end;

function same(a: message_t; b: message_t): boolean;
begin
  if a.valid != b.valid then
    return false;
  end;
  if !a.valid then
    return true;
  end;
  if a.kind != b.kind | a.gen != b.gen then
    return false;
  end;
  if isundefined(a.map) | isundefined(b.map) then
    return isundefined(a.map) & isundefined(b.map);
  end;
  return a.map = b.map;
end;

-- Attempt numbers wrap. One is newer than another when it is 1 to 7 ahead
-- modulo 16, or exactly 8 ahead and larger, and older otherwise.
function newer(a: gen_t; b: gen_t): boolean;
var
  ahead: gen_t;
begin
  ahead := (a + GEN_MOD - b) % GEN_MOD;
  return (ahead >= 1 & ahead < GEN_MOD / 2)
         | (NEWER_AT_HALF & ahead = GEN_MOD / 2 & a > b);
end;

function older(a: gen_t; b: gen_t): boolean;
begin
  return a != b & !newer(a, b);
end;

function next_gen(a: gen_t): gen_t;
begin
  return (a + 1) % GEN_MOD;
end;

function peer(h: half_t): half_t;
begin
  for p: half_t do
    if p != h then
      return p;
    end;
  end;
end;

function active(h: half_t): boolean;
begin
  return halves[h].state = ACTIVE;
end;

function down(h: half_t): boolean;
begin
  return halves[h].state = DOWN;
end;

-- A half that has left active while its peer is still active waits, for
-- every step that does not depend on a message, until the peer has left
-- active too. A peer that counts errors sees no frames and starts a retrain
-- within about 35 cycles. A peer that does not yet count them times out
-- STEP_TIMEOUT cycles after it became active, which is before the half's
-- own pattern step, begun later, can time out, and that step cannot end
-- with a map while the peer sends no pattern.
-- A half puts every new message on its lanes in the cycle after the step
-- that selects it, long before its next step can end, so its lane never
-- holds a message older than its last step. The peer can still miss it.
function sent(h: half_t): boolean;
begin
  return same(lane[h], message(h)) | (!ANNOUNCE_DOWN & halves[h].state = DOWN);
end;

function peer_must_react(h: half_t): boolean;
begin
  return !active(h) & active(peer(h))
         & (halves[h].state = PATTERN | halves[peer(h)].good);
end;

-- A copy is taken at most three cycles after the sender's message changed,
-- and the steps that end on a timer or a request lie hundreds of cycles
-- apart, so at most one of them falls while the peer's lane still holds an
-- old message. None falls after the peer joined an attempt on its TRAIN,
-- because that TRAIN was sent in the first 40 cycles of the attempt.
-- Without STEP_ON_OLD_COPY no such step falls there at all.
function timed(h: half_t): boolean;
var
  p: half_t;
begin
  p := peer(h);
  if !sent(h) then
    return false;
  end;
  if sent(p) then
    return true;
  end;
  return STEP_ON_OLD_COPY & halves[p].change != BY_JOIN & !halves[p].crossed;
end;

-- A step ends or times out only after the announcement of the attempt
function stepping(h: half_t): boolean;
begin
  if halves[h].state = PATTERN then
    if !halves[h].announced then
      return false;
    end;
  end;
  return timed(h) & !peer_must_react(h);
end;

procedure changed(h: half_t; c: change_t);
begin
  if sent(h) then
    undefine halves[h].change;
    undefine halves[h].crossed;
  else
    if isundefined(halves[h].change) then
      halves[h].crossed := false;
    end;
    halves[h].change := c;
  end;
end;

-- A step on a timer or a request while the peer's lane is old
procedure cross(h: half_t);
begin
  if !sent(peer(h)) then
    halves[peer(h)].crossed := true;
  end;
end;

-- ----------------------------------------------------------------------------
-- Half state machine
-- ----------------------------------------------------------------------------
-- The steps work on a copy of a half, so that a guard can ask what a
-- message would change
procedure start(var r: half_rec_t; g: gen_t);
begin
  r.state := PATTERN;
  r.gen := g;
  r.announced := false;
  r.aligned := false;
  undefine r.rx_map;
  r.has_tx := false;
  undefine r.tx_map;
  r.good := false;
end;

procedure go_down(var r: half_rec_t; g: gen_t);
begin
  r.state := DOWN;
  r.gen := g;
  undefine r.announced;
  undefine r.aligned;
  r.retries := 0;
  undefine r.rx_map;
  r.has_tx := false;
  undefine r.tx_map;
  r.good := false;
end;

-- A failed step starts the attempt after g until the retries are used up,
-- and then takes the half down in attempt g. A step fails in attempt g of
-- a newer message, or in the half's own.
procedure fail_after(var r: half_rec_t; g: gen_t);
begin
  if r.retries = RETRIES then
    if GIVE_UP_CLEARS_REJOIN then
      r.rejoin := false;
    end;
    go_down(r, g);
  else
    r.retries := r.retries + 1;
    start(r, next_gen(g));
  end;
end;

procedure count_fail();
begin
  if fails <= FAIL_BOUND then
    fails := fails + 1;
  end;
end;

procedure fail(h: half_t);
begin
  count_fail();
  fail_after(halves[h], halves[h].gen);
end;

procedure take(var r: half_rec_t; m: message_t;
               var joined: boolean; var failed: boolean; var rejoined: boolean);
begin
  joined := false;
  failed := false;
  rejoined := false;

  -- A down half waits for its own software request. It notes newer attempt
  -- numbers and announces the newest in its DOWN message, and its next
  -- attempt follows the newest, so that a stale message of the peer cannot
  -- stop it. A half that was asked to train, and has neither been active
  -- nor given up since, takes a newer attempt as a training half does
  -- instead, except a DOWN, and with no retry to spend joins only on a
  -- TRAIN.
  if r.state = DOWN then
    if newer(m.gen, r.gen) then
      if JOIN_FROM_DOWN & (r.rejoin | !JOIN_NEEDS_REQUEST) & m.kind = TRAIN then
        start(r, m.gen);
        r.aligned := true;
        joined := true;
        rejoined := true;
      elsif FAIL_FROM_DOWN & (r.rejoin | !JOIN_NEEDS_REQUEST)
            & m.kind != DOWN_MSG & r.retries < RETRIES then
        assert m.kind != ACTIVE_MSG "peer active in an attempt never joined";
        failed := true;
        fail_after(r, m.gen);
      else
        r.gen := m.gen;
      end;
    end;
    return;
  end;

  -- Older attempts are ignored
  if CHECK_ATTEMPT & older(m.gen, r.gen) then
    return;
  end;

  -- The peer went down. A half that was asked to train and takes a DOWN of
  -- a newer attempt starts the attempt after it instead, without a retry.
  if m.kind = DOWN_MSG then
    if RESTART_ON_NEWER_DOWN & r.rejoin & newer(m.gen, r.gen) then
      start(r, next_gen(m.gen));
    else
      go_down(r, m.gen);
    end;
    return;
  end;

  -- A newer attempt is joined on its TRAIN. Without it the peer's pattern
  -- cannot be checked, so the step fails after the newer attempt.
  if newer(m.gen, r.gen) then
    if m.kind = TRAIN then
      start(r, m.gen);
      r.aligned := true;
      joined := true;
    else
      assert m.kind != ACTIVE_MSG "peer active in an attempt never joined";
      failed := true;
      fail_after(r, m.gen);
    end;
    return;
  end;

  -- Messages of the half's own attempt
  if r.state = ACTIVE then
    return;
  end;

  -- Announcement and pattern
  if m.kind = TRAIN | m.kind = PATTERN_MSG then
    if r.state = PATTERN then
      if !r.aligned then
        if m.kind = TRAIN then
          r.aligned := true;
        else
          failed := true;
          fail_after(r, r.gen);
        end;
      end;
    end;
    return;
  end;

  -- The peer's map, and its ready
  if !isundefined(m.map) & (r.state = PATTERN | r.state = MAPPED) then
    r.has_tx := true;
    r.tx_map := m.map;
  end;
  if r.state = MAPPED & r.has_tx then
    r.state := READY;
  end;
  if r.state = READY & (m.kind = READY_MSG | m.kind = ACTIVE_MSG) then
    r.state := ACTIVE;
    r.rejoin := false;
    if !RESET_ON_GOOD_FRAME then
      r.retries := 0;
    end;
  end;
end;

-- A half takes one copy at most while its own lane still holds an old
-- message, since copies come at least 39 cycles apart
function may_take(h: half_t): boolean;
begin
  return lane[peer(h)].valid & (sent(h) | halves[h].change = BY_TIME);
end;

procedure receive(h: half_t; m: message_t);
var
  before: message_t;
  joined: boolean;
  failed: boolean;
  rejoined: boolean;
begin
  before := message(h);
  take(halves[h], m, joined, failed, rejoined);
  if failed then
    count_fail();
  end;
  if rejoined then
    down_join := true;
  end;
  if failed & before.kind = DOWN_MSG then
    down_fail := true;
  end;
  if LOSSLESS & same(m, lane[peer(h)]) then
    taken[peer(h)] := true;
  end;
  if !same(before, message(h)) then
    -- The copy in flight is abandoned, so a TRAIN left before its single
    -- copy ended never arrives
    if before.kind = TRAIN & same(lane[h], before) then
      undefine lane[h];
      lane[h].valid := false;
    end;
    changed(h, joined & STEP_ON_OLD_COPY ? BY_JOIN : BY_MESSAGE);
  end;
end;

-- ----------------------------------------------------------------------------
-- Progress without a time-out
-- ----------------------------------------------------------------------------
function same_flag(a: boolean; b: boolean): boolean;
begin
  if isundefined(a) | isundefined(b) then
    return isundefined(a) & isundefined(b);
  end;
  return a = b;
end;

function same_map(a: map_t; b: map_t): boolean;
begin
  if isundefined(a) | isundefined(b) then
    return isundefined(a) & isundefined(b);
  end;
  return a = b;
end;

function same_half(a: half_rec_t; b: half_rec_t): boolean;
begin
  return a.state = b.state & a.gen = b.gen & a.retries = b.retries
         & same_flag(a.announced, b.announced) & same_flag(a.aligned, b.aligned)
         & same_map(a.rx_map, b.rx_map) & a.has_tx = b.has_tx
         & same_map(a.tx_map, b.tx_map) & a.rejoin = b.rejoin
         & a.good = b.good;
end;

-- Taking the copy on the peer's lane changes the half
function take_moves(h: half_t): boolean;
var
  r: half_rec_t;
  joined: boolean;
  failed: boolean;
  rejoined: boolean;
begin
  r := halves[h];
  take(r, lane[peer(h)], joined, failed, rejoined);
  return failed | !same_half(r, halves[h]);
end;

function may_send(h: half_t): boolean;
begin
  return !same(lane[h], message(h))
         & !(!ANNOUNCE_DOWN & halves[h].state = DOWN)
         & (!LOSSLESS | taken[h] | !lane[h].valid | lost < LOST_MESSAGES);
end;

-- A rule of either half other than a time-out, an error trigger or a
-- request can fire
function can_move(): boolean;
begin
  return exists h: half_t do
    may_send(h)
    | (halves[h].state = PATTERN & !halves[h].announced & sent(h))
    | (may_take(h) & (!taken[peer(h)] | take_moves(h)))
    | (halves[h].state = PATTERN & stepping(h) & halves[h].aligned)
    | (active(h) & active(peer(h)) & halves[h].gen = halves[peer(h)].gen
       & !halves[h].good)
  end;
end;

-- A time-out falls at any moment, and in the run without losses only
-- where nothing else can happen
function may_time_out(): boolean;
begin
  return !LOSSLESS | !can_move();
end;

-- ----------------------------------------------------------------------------
-- Start states
-- ----------------------------------------------------------------------------
procedure clear_ghosts();
begin
  settled := false;
  fails := 0;
  triggers := 0;
  for h: half_t do
    taken[h] := false;
  end;
  no_frame_fail := false;
  down_join := false;
  down_fail := false;
  lost := 0;
end;

startstate "reset"
begin
  for h: half_t do
    undefine halves[h];
    halves[h].retries := 0;
    halves[h].trigger := TRIGGERS;
    halves[h].down_request := DOWN_REQUEST;
    halves[h].rejoin := true;
    start(halves[h], 0);
    undefine lane[h];
    lane[h].valid := false;
    changed(h, BY_TIME);
  end;
  clear_ghosts();
end;

-- Both halves down in any two attempts, each with or without its rejoin
-- flag. Requests on one down half whose messages are lost move its number
-- by TRAIN_RETRIES + 1 each, and with TRAIN_RETRIES written as 0 by one,
-- so any two numbers can meet. A pair that was active and went down has
-- both flags clear.
ruleset first: gen_t; second: gen_t; first_rejoin: boolean;
        second_rejoin: boolean do
  startstate "both down"
  var
    placed: boolean;
  begin
    placed := false;
    for h: half_t do
      undefine halves[h];
      halves[h].trigger := TRIGGERS;
      halves[h].down_request := DOWN_REQUEST;
      halves[h].rejoin := START_FLAGS & (placed ? second_rejoin : first_rejoin);
      halves[h].retries := 0;
      go_down(halves[h], placed ? second : first);
      placed := true;
      undefine lane[h];
      lane[h].valid := false;
      if ANNOUNCE_DOWN then
        lane[h] := message(h);
      end;
    end;
    clear_ghosts();
  end;
end;

-- ----------------------------------------------------------------------------
-- Rules
-- ----------------------------------------------------------------------------
-- A half that goes down without announcing it leaves its last message. In
-- the run without losses a message stays until the peer has taken it, or
-- is lost within the budget.
ruleset h: half_t do
  rule "send"
    may_send(h)
  ==>
  begin
    if LOSSLESS & lane[h].valid & !taken[h] then
      lost := lost + 1;
    end;
    lane[h] := message(h);
    taken[h] := false;
    undefine halves[h].change;
    undefine halves[h].crossed;
    no_frame_fail := false;
    down_join := false;
    down_fail := false;
  end;
end;

-- TRAIN goes out once and PATTERN follows it
ruleset h: half_t do
  rule "announcement sent"
    halves[h].state = PATTERN & !halves[h].announced & sent(h)
  ==>
  begin
    halves[h].announced := true;
    changed(h, BY_TIME);
  end;
end;

ruleset h: half_t do
  rule "receive"
    may_take(h)
  ==>
  begin
    receive(h, lane[peer(h)]);
  end;
end;

-- Only the copy that skips the CRC takes a corrupted message
ruleset h: half_t; k: kind_t; g: gen_t; m: map_t do
  rule "receive a bad copy"
    !CHECK_COPIES & may_take(h)
  ==>
  var
    bad: message_t;
  begin
    bad.valid := true;
    bad.kind := k;
    bad.gen := g;
    bad.map := m;
    receive(h, bad);
  end;
end;

-- The lane test reports only to a half that took the peer's TRAIN. The run
-- without losses has only repairable maps.
ruleset h: half_t; m: map_t; ok: boolean do
  rule "pattern step ends"
    halves[h].state = PATTERN & stepping(h) & halves[h].aligned
    & (ok | !LOSSLESS)
  ==>
  begin
    cross(h);
    if ok then
      halves[h].rx_map := m;
      halves[h].state := halves[h].has_tx ? READY : MAPPED;
      undefine halves[h].announced;
      undefine halves[h].aligned;
    else
      fail(h);
    end;
    changed(h, BY_TIME);
  end;
end;

ruleset h: half_t do
  rule "step time-out"
    (halves[h].state = PATTERN | halves[h].state = MAPPED
     | halves[h].state = READY)
    & stepping(h) & may_time_out()
  ==>
  begin
    cross(h);
    fail(h);
    changed(h, BY_TIME);
  end;
end;

-- Software retrains each half once while it is active and once while it
-- is down, alone or in one cycle with the other down half. Every request
-- sets the half's rejoin flag.
procedure request(h: half_t);
begin
  halves[h].rejoin := true;
  halves[h].retries := 0;
  fails := 0;
  triggers := 0;
  start(halves[h], next_gen(halves[h].gen));
  changed(h, BY_TIME);
end;

ruleset h: half_t do
  rule "software retrain"
    ACTIVE_REQUEST & active(h) & halves[h].trigger > 0 & timed(h)
  ==>
  begin
    cross(h);
    halves[h].trigger := halves[h].trigger - 1;
    request(h);
  end;
end;

function may_request_down(h: half_t): boolean;
begin
  return down(h)
         & (DOWN_REQUEST ? halves[h].down_request : halves[h].trigger > 0)
         & timed(h);
end;

procedure use_down_request(h: half_t);
begin
  if DOWN_REQUEST then
    halves[h].down_request := false;
  else
    halves[h].trigger := halves[h].trigger - 1;
  end;
end;

ruleset h: half_t do
  rule "software retrain of a down half"
    ONE_DOWN_REQUEST & may_request_down(h)
  ==>
  begin
    cross(h);
    use_down_request(h);
    request(h);
  end;
end;

rule "software retrain of both down halves"
  forall h: half_t do may_request_down(h) end
==>
begin
  for h: half_t do
    use_down_request(h);
    request(h);
  end;
end;

-- Frames flow only between two halves active in one attempt. The first good
-- frame opens the error count and, being proof that the peer is active and
-- can no longer time out in its ready step, clears the retries.
ruleset h: half_t do
  rule "good frame"
    active(h) & active(peer(h)) & halves[h].gen = halves[peer(h)].gen
    & !halves[h].good
  ==>
  begin
    halves[h].good := true;
    if RESET_ON_GOOD_FRAME then
      halves[h].retries := 0;
    end;
    fails := 0;
    triggers := 0;
  end;
end;

-- Errors start a retrain, as often as they come, but count only after the
-- first good frame. A peer that stops sending looks like errors too.
ruleset h: half_t do
  rule "error trigger"
    ERROR_TRIGGERS & active(h) & (halves[h].good | !GATE_ERRORS) & timed(h)
  ==>
  begin
    cross(h);
    if triggers <= TRIGGER_BOUND then
      triggers := triggers + 1;
    end;
    halves[h].retries := 0;
    fails := 0;
    start(halves[h], next_gen(halves[h].gen));
    changed(h, BY_TIME);
  end;
end;

-- An active half that takes no good frame in time fails a step
ruleset h: half_t do
  rule "no good frame"
    active(h) & !halves[h].good & timed(h) & may_time_out()
  ==>
  begin
    cross(h);
    no_frame_fail := true;
    fail(h);
    changed(h, BY_TIME);
  end;
end;

-- Settled states step here, so that the deadlock check reports only a pair
-- that stopped anywhere else. Without losses only an active pair settles.
function both_active(): boolean;
begin
  return forall h: half_t do
    active(h) & halves[h].gen = halves[peer(h)].gen
  end;
end;

function both_down(): boolean;
begin
  return forall h: half_t do down(h) end;
end;

rule "settled"
  both_active() | (!LOSSLESS & both_down())
==>
begin
  settled := !settled;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "both active only with matching maps"
  forall h: half_t do
    (active(h) & active(peer(h))) -> halves[h].tx_map = halves[peer(h)].rx_map
  end;

invariant "halves in different attempts agree which one is newer"
  forall h: half_t do
    halves[h].gen != halves[peer(h)].gen
    -> newer(halves[h].gen, halves[peer(h)].gen)
       != newer(halves[peer(h)].gen, halves[h].gen)
  end;

invariant "an active half has both maps"
  forall h: half_t do
    halves[h].state = ACTIVE
    -> (halves[h].has_tx & !isundefined(halves[h].rx_map))
  end;

invariant "at most FAIL_BOUND failed steps between retrain requests or good frames"
  fails <= FAIL_BOUND;

invariant "at most TRIGGER_BOUND error triggers between good frames"
  triggers <= TRIGGER_BOUND;

liveness "settled"
  both_active() | (!LOSSLESS & both_down());

cover "both active after a retrain"
  forall h: half_t do active(h) & halves[h].gen != 0 end;

cover "both down"
  forall h: half_t do down(h) end;

cover "both active after both were retrained"
  forall h: half_t do
    active(h) & halves[h].trigger = 0 & !halves[h].down_request
  end;

cover "a down half joined the peer's attempt"
  down_join;

cover "a down half failed a step on a newer message"
  down_fail;

cover "both active after a lost message"
  lost > 0 & both_active();

cover "failed steps reach FAIL_BOUND"
  fails = FAIL_BOUND;

cover "error triggers reach TRIGGER_BOUND"
  triggers = TRIGGER_BOUND;

cover "an active half timed out without a good frame"
  no_frame_fail;

cover "both training with attempts exactly half the modulus apart"
  exists h: half_t do
    !down(h) & !down(peer(h))
    & (halves[h].gen + GEN_MOD - halves[peer(h)].gen) % GEN_MOD = GEN_MOD / 2
  end;

cover "the newer of two training halves has the smaller number"
  exists h: half_t do
    !down(h) & !down(peer(h))
    & newer(halves[h].gen, halves[peer(h)].gen)
    & halves[h].gen < halves[peer(h)].gen
  end;
