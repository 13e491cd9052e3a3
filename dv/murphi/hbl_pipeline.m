-- ============================================================================
-- hbl_pipeline.m : replay pointers and expected number, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Size and options
-- ----------------------------------------------------------------------------
-- One rule firing is one clock cycle, and every _q variable is a register.
-- Half A's transmitter holds the replay buffer as slots with pointers of
-- their own, and sequence numbers count modulo SEQ_MOD, which is no
-- multiple of the slot count, so the two wrap apart. Half B's receiver
-- registers the incoming frame and checks it in the next cycle, and its
-- frames carry the ack and nak back to half A's input register. Frames
-- can be lost in both directions. Node A sends only on a credit, and a
-- credit comes back at the earliest in the cycle after the ack that freed
-- its flit.

const
  NUM_SLOTS : 3;
  SEQ_MOD   : 8;
  TIMEOUT   : 4;
  BOUND     : TIMEOUT + 4;

  ID_MOD    : 2 * SEQ_MOD;

  -- Bypasses under check. The make target also runs copies with one of
  -- them changed, and each copy must fail.
  SLOT_POINTERS     : true;
  REWIND_AFTER_ACK  : true;
  SEND_FOLLOWS_ACK  : true;
  REWIND_BEATS_SEND : true;

type
  slot_t : 0..NUM_SLOTS-1;
  fill_t : 0..NUM_SLOTS;
  seq_t  : 0..SEQ_MOD-1;
  id_t   : 0..ID_MOD-1;

  -- data is the ghost number of the flit that the entry or frame holds
  data_frame_t : record
    valid : boolean;
    flit  : boolean;
    seq   : seq_t;
    data  : id_t;
  end;

  return_frame_t : record
    valid : boolean;
    ack   : seq_t;
    nak   : boolean;
  end;

var
  -- Half A transmitter
  entry_q       : array [slot_t] of id_t;
  oldest_slot_q : slot_t;
  send_slot_q   : slot_t;
  write_slot_q  : slot_t;
  oldest_seq_q  : seq_t;
  send_seq_q    : seq_t;
  fill_q        : fill_t;
  nak_seen_q    : boolean;
  timer_q       : 0..TIMEOUT;

  -- Half A input register
  in_a_q        : return_frame_t;

  -- Half B input register and receiver
  in_b_q        : data_frame_t;
  expect_q      : seq_t;
  nak_q         : boolean;
  gap_q         : boolean;

  -- Ghost: next flit number of node A, flit number expected at node B,
  -- node A's flits outstanding and those freed but not yet credited, and
  -- error-free cycles without a delivery
  g_next        : id_t;
  g_expect      : id_t;
  g_outstanding : fill_t;
  g_freed       : fill_t;
  g_quiet       : 0..BOUND;

-- ----------------------------------------------------------------------------
-- Numbers
-- ----------------------------------------------------------------------------
function seq_add(a: seq_t; n: 0..SEQ_MOD): seq_t;
begin
  return (a + n) % SEQ_MOD;
end;

function seq_diff(a: seq_t; b: seq_t): seq_t;
begin
  return (a + SEQ_MOD - b) % SEQ_MOD;
end;

function slot_add(a: slot_t; n: 0..SEQ_MOD): slot_t;
begin
  return (a + n) % NUM_SLOTS;
end;

-- The copy without pointers of its own takes the slot from the number
function slot_of(pointer: slot_t; number: seq_t): slot_t;
begin
  if SLOT_POINTERS then
    return pointer;
  end;
  return number % NUM_SLOTS;
end;

function write_seq(): seq_t;
begin
  return seq_add(oldest_seq_q, fill_q);
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  undefine entry_q;
  oldest_slot_q := 0;
  send_slot_q := 0;
  write_slot_q := 0;
  oldest_seq_q := 0;
  send_seq_q := 0;
  fill_q := 0;
  nak_seen_q := false;
  timer_q := 0;
  undefine in_a_q;
  in_a_q.valid := false;
  undefine in_b_q;
  in_b_q.valid := false;
  expect_q := 0;
  nak_q := false;
  gap_q := false;
  g_next := 0;
  g_expect := 0;
  g_outstanding := 0;
  g_freed := 0;
  g_quiet := 0;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------
-- Inputs of the cycle: node A sends a flit (v), node A takes back a credit
-- (c), and the frame toward B or toward A is lost (lb, la).
ruleset v: boolean; c: boolean; lb: boolean; la: boolean do
  rule "cycle"
    (!v | g_outstanding < NUM_SLOTS)
    & (!c | g_freed > 0)
  ==>
  var
    out_b       : data_frame_t;
    out_a       : return_frame_t;
    waiting     : boolean;
    cut         : boolean;
    sent        : boolean;
    freed       : fill_t;
    sent_ahead  : 0..NUM_SLOTS+1;
    rewind      : boolean;
    base_seq    : seq_t;
    base_slot   : slot_t;
    delivered   : boolean;
    slot        : slot_t;
    oldest_slot : slot_t;
    send_seq_d  : seq_t;
    send_slot_d : slot_t;
  begin
    -- Frame toward B from the registers. With nothing waiting, a flit
    -- from the node goes out in its arrival cycle.
    waiting := send_seq_q != write_seq();
    cut := !waiting & v;
    sent := waiting | cut;
    undefine out_b;
    out_b.valid := true;
    out_b.flit := sent;
    out_b.seq := send_seq_q;
    if waiting then
      out_b.data := entry_q[slot_of(send_slot_q, send_seq_q)];
    elsif cut then
      out_b.data := g_next;
    end;
    if sent then
      assert out_b.data % SEQ_MOD = out_b.seq
        "frame carries another flit's data";
    end;

    -- Frame toward A from the receiver's registers
    undefine out_a;
    out_a.valid := true;
    out_a.ack := expect_q;
    out_a.nak := nak_q;

    -- Half B checks its input register
    delivered := false;
    if in_b_q.valid then
      if in_b_q.seq = expect_q then
        if in_b_q.flit then
          assert in_b_q.data = g_expect "flit delivered twice or out of order";
          g_expect := (g_expect + 1) % ID_MOD;
          expect_q := seq_add(expect_q, 1);
          gap_q := false;
          delivered := true;
        end;
      elsif seq_diff(in_b_q.seq, expect_q) < SEQ_MOD / 2 then
        if !gap_q then
          nak_q := !nak_q;
          gap_q := true;
        end;
      end;
    end;

    -- Half A checks its input register. The ack is converted to a slot
    -- count from the oldest entry's number.
    freed := 0;
    rewind := false;
    if in_a_q.valid then
      assert seq_diff(in_a_q.ack, oldest_seq_q) <= fill_q
        "ack outside the replay window";
      freed := seq_diff(in_a_q.ack, oldest_seq_q);
      rewind := in_a_q.nak != nak_seen_q;
      nak_seen_q := in_a_q.nak;
    end;

    -- Replay timer. An ack that makes progress cancels a time-out of the
    -- same cycle.
    if freed > 0 | rewind then
      timer_q := 0;
    elsif timer_q = TIMEOUT then
      rewind := true;
      timer_q := 0;
    elsif send_seq_q = oldest_seq_q & !sent then
      timer_q := 0;
    else
      timer_q := timer_q + 1;
    end;

    -- Rewind point
    oldest_slot := slot_add(oldest_slot_q, freed);
    if REWIND_AFTER_ACK then
      base_seq := seq_add(oldest_seq_q, freed);
      base_slot := oldest_slot;
    else
      base_seq := oldest_seq_q;
      base_slot := oldest_slot_q;
    end;

    -- Send pointer: advance, follow an ack that passed it, rewind
    send_seq_d := send_seq_q;
    send_slot_d := send_slot_q;
    if sent then
      send_seq_d := seq_add(send_seq_d, 1);
      send_slot_d := slot_add(send_slot_d, 1);
    end;
    sent_ahead := seq_diff(send_seq_d, oldest_seq_q);
    if SEND_FOLLOWS_ACK & sent_ahead < freed then
      send_seq_d := seq_add(oldest_seq_q, freed);
      send_slot_d := oldest_slot;
    end;
    if rewind then
      send_seq_d := base_seq;
      send_slot_d := base_slot;
      if !REWIND_BEATS_SEND & cut then
        send_seq_d := seq_add(send_seq_d, 1);
        send_slot_d := slot_add(send_slot_d, 1);
      end;
    end;

    -- Free, then write
    for k: fill_t do
      if k < freed then
        undefine entry_q[slot_of(slot_add(oldest_slot_q, k),
                                 seq_add(oldest_seq_q, k))];
      end;
    end;
    oldest_slot_q := oldest_slot;
    oldest_seq_q := seq_add(oldest_seq_q, freed);
    fill_q := fill_q - freed;
    if v then
      assert fill_q < NUM_SLOTS "replay buffer full when the node sends";
      slot := slot_of(write_slot_q, write_seq());
      entry_q[slot] := g_next;
      write_slot_q := slot_add(write_slot_q, 1);
      fill_q := fill_q + 1;
      g_next := (g_next + 1) % ID_MOD;
    end;
    send_seq_q := send_seq_d;
    send_slot_q := send_slot_d;

    -- Node A credits
    if c then
      g_freed := g_freed - 1;
      g_outstanding := g_outstanding - 1;
    end;
    if v then
      g_outstanding := g_outstanding + 1;
    end;
    g_freed := g_freed + freed;

    -- Bond
    in_b_q := out_b;
    if lb then
      undefine in_b_q;
      in_b_q.valid := false;
    end;
    in_a_q := out_a;
    if la then
      undefine in_a_q;
      in_a_q.valid := false;
    end;

    -- Progress once frames stop being lost
    if lb | la | delivered | g_next = g_expect then
      g_quiet := 0;
    else
      assert g_quiet < BOUND "a waiting flit was not delivered in time";
      g_quiet := g_quiet + 1;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "send pointer between the oldest and the write pointer"
  seq_diff(send_seq_q, oldest_seq_q) <= fill_q;

invariant "slot pointers move with the sequence numbers"
  !SLOT_POINTERS
  | (slot_add(oldest_slot_q, seq_diff(send_seq_q, oldest_seq_q)) = send_slot_q
     & slot_add(oldest_slot_q, fill_q) = write_slot_q);

invariant "every held entry holds the flit of its number"
  forall k: fill_t do
    k < fill_q
    -> entry_q[slot_of(slot_add(oldest_slot_q, k), seq_add(oldest_seq_q, k))]
       % SEQ_MOD = seq_add(oldest_seq_q, k)
  end;

invariant "receiver never ahead of the transmitter"
  seq_diff(expect_q, oldest_seq_q) <= fill_q;

cover "sequence number and slot wrap with the buffer full"
  fill_q = NUM_SLOTS & oldest_seq_q + NUM_SLOTS > SEQ_MOD;

cover "ack and nak in one frame"
  in_a_q.valid & in_a_q.nak != nak_seen_q
  & seq_diff(in_a_q.ack, oldest_seq_q) > 0;

cover "time-out in the cycle of an ack"
  timer_q = TIMEOUT & in_a_q.valid & seq_diff(in_a_q.ack, oldest_seq_q) > 0;

cover "rewind with a flit arriving and nothing waiting"
  in_a_q.valid & in_a_q.nak != nak_seen_q & send_seq_q = write_seq()
  & g_outstanding < NUM_SLOTS;

cover "ack passes the send pointer"
  in_a_q.valid
  & seq_diff(in_a_q.ack, oldest_seq_q) > seq_diff(send_seq_q, oldest_seq_q);

cover "delivery waits the longest allowed"
  g_quiet = BOUND;
