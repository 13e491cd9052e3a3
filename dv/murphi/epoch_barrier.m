-- ============================================================================
-- epoch_barrier.m : epoch flip and drain barrier, message level
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Size and options
-- ----------------------------------------------------------------------------
-- Three nodes on one chain, node 0 the root and node 2 the leaf. The leaf
-- sends two-flit packets to the root. One message class, so the VC number
-- is the epoch set. Every VC buffer holds one flit.

const
  NUM_NODES : 3;
  SOURCE    : NUM_NODES - 1;
  DEST      : 0;

  -- Rules under check. The make target also runs copies with one of them
  -- cleared, and each copy must fail.
  DROP_IS_BOUNDARY      : true;
  IDLE_HAS_OUTPUT_STAGE : true;
  IDLE_HAS_OPEN_PACKET  : true;
  IDLE_HAS_CREDITS      : true;
  HOLD_PENDING_CHANGE   : true;

  PORT_W    : 0;
  PORT_E    : 1;
  PORT_L    : 2;
  NUM_PORTS : 3;

type
  node_t  : 0..NUM_NODES-1;
  epoch_t : 0..1;
  port_t  : 0..NUM_PORTS-1;

  -- One VC of one port of one node: (node * NUM_PORTS + port) * 2 + epoch
  chan_t  : 0..NUM_NODES*NUM_PORTS*2-1;

  flit_t : record
    tail  : boolean;
    stamp : epoch_t;
  end;

  slot_t : record
    valid : boolean;
    flit  : flit_t;
  end;

  ni_state_t : enum { NI_IDLE, NI_BODY, NI_DROP, NI_DROP_ENDLESS };

var
  -- Router, per (node, port, VC)
  inbuf     : array [chan_t] of slot_t;
  inopen    : array [chan_t] of boolean;
  outcredit : array [chan_t] of boolean;
  owned     : array [chan_t] of boolean;
  owner     : array [chan_t] of port_t;
  returning : array [chan_t] of boolean;

  -- Source NI ingress
  ni_state  : ni_state_t;
  ni_packet : epoch_t;
  ni_hold   : slot_t;
  ni_vc     : epoch_t;
  ni_credit : array [epoch_t] of boolean;
  ni_return : array [epoch_t] of boolean;

  -- Destination NI egress
  eg_fifo   : array [epoch_t] of slot_t;
  eg_open   : array [epoch_t] of boolean;
  eg_stage  : slot_t;
  eg_vc     : epoch_t;
  eg_locked : boolean;
  eg_lock   : epoch_t;

  -- Sideband and controller
  adopted   : array [node_t] of epoch_t;
  word      : array [node_t] of epoch_t;
  epoch     : epoch_t;
  drained   : boolean;
  held      : boolean;
  snap      : boolean;
  snap_idle : array [epoch_t] of boolean;

  -- Flits accepted at the source and not yet delivered
  inflight  : array [epoch_t] of 0..7;

-- ----------------------------------------------------------------------------
-- Topology
-- ----------------------------------------------------------------------------
function chan(n: node_t; p: port_t; v: epoch_t): chan_t;
begin
  return (n * NUM_PORTS + p) * 2 + v;
end;

function port_exists(n: node_t; p: port_t): boolean;
begin
  if p = PORT_W then
    return n > 0;
  elsif p = PORT_E then
    return n < NUM_NODES - 1;
  else
    return n = SOURCE | n = DEST;
  end;
end;

-- Every packet goes from the leaf to the root
function route(n: node_t): port_t;
begin
  if n = DEST then
    return PORT_L;
  else
    return PORT_W;
  end;
end;

-- Wormhole order of one VC: head then tail of one packet
procedure check_order(var open: boolean; f: flit_t);
begin
  if !f.tail then
    assert !open "head arrived inside another packet";
    open := true;
  else
    assert open "tail arrived without its head";
    open := false;
  end;
end;

procedure fill_slot(var slot: slot_t; v: epoch_t; f: flit_t);
begin
  assert !slot.valid "flit arrived without a credit";
  assert f.stamp = v "flit on a VC of the other epoch";
  slot.valid := true;
  slot.flit := f;
end;

procedure empty_slot(var slot: slot_t);
begin
  slot.valid := false;
  undefine slot.flit;
end;

-- ----------------------------------------------------------------------------
-- Idle flags
-- ----------------------------------------------------------------------------
function idle(n: node_t; s: epoch_t): boolean;
begin
  if adopted[n] = s then
    return false;
  end;
  for p: port_t do
    if port_exists(n, p) then
      if inbuf[chan(n, p, s)].valid then
        return false;
      end;
      if IDLE_HAS_CREDITS & !outcredit[chan(n, p, s)] then
        return false;
      end;
    end;
  end;
  if n = SOURCE then
    if IDLE_HAS_OPEN_PACKET & ni_state = NI_BODY then
      if ni_packet = s then
        return false;
      end;
    end;
    if IDLE_HAS_OPEN_PACKET & ni_hold.valid then
      if ni_vc = s then
        return false;
      end;
    end;
    if IDLE_HAS_CREDITS & !ni_credit[s] then
      return false;
    end;
  end;
  if n = DEST & IDLE_HAS_OUTPUT_STAGE & eg_stage.valid then
    if eg_vc = s then
      return false;
    end;
  end;
  return true;
end;

-- ----------------------------------------------------------------------------
-- Contents of one epoch set
-- ----------------------------------------------------------------------------
function set_has_flits(s: epoch_t): boolean;
begin
  if ni_hold.valid then
    if ni_vc = s then
      return true;
    end;
  end;
  if eg_fifo[s].valid then
    return true;
  end;
  if eg_stage.valid then
    if eg_vc = s then
      return true;
    end;
  end;
  for n: node_t do
    for p: port_t do
      if inbuf[chan(n, p, s)].valid then
        return true;
      end;
    end;
  end;
  return false;
end;

-- A flit or credit of set s exists, or an NI can still add one
function set_busy(s: epoch_t): boolean;
begin
  if set_has_flits(s) | ni_return[s] then
    return true;
  end;
  if ni_state = NI_BODY then
    if ni_packet = s then
      return true;
    end;
  end;
  for n: node_t do
    if adopted[n] = s then
      return true;
    end;
    for p: port_t do
      if returning[chan(n, p, s)] then
        return true;
      end;
    end;
  end;
  return false;
end;

-- ----------------------------------------------------------------------------
-- Controller
-- ----------------------------------------------------------------------------
procedure flip();
begin
  assert drained "change applied before the drain was confirmed";
  assert !set_busy(1 - epoch) "new epoch set not empty at the flip";
  epoch := 1 - epoch;
  drained := false;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  for c: chan_t do
    empty_slot(inbuf[c]);
    inopen[c] := false;
    outcredit[c] := true;
    owned[c] := false;
    undefine owner[c];
    returning[c] := false;
  end;
  ni_state := NI_IDLE;
  undefine ni_packet;
  empty_slot(ni_hold);
  undefine ni_vc;
  for v: epoch_t do
    ni_credit[v] := true;
    ni_return[v] := false;
    empty_slot(eg_fifo[v]);
    eg_open[v] := false;
    inflight[v] := 0;
  end;
  empty_slot(eg_stage);
  undefine eg_vc;
  eg_locked := false;
  undefine eg_lock;
  for n: node_t do
    adopted[n] := 0;
    word[n] := 0;
  end;
  epoch := 0;
  drained := true;
  held := false;
  snap := false;
  undefine snap_idle;
end;

-- ----------------------------------------------------------------------------
-- NI ingress
-- ----------------------------------------------------------------------------
-- An accepted beat waits in the hold register until its VC has a credit
procedure accept(v: epoch_t; tail: boolean);
begin
  ni_hold.valid := true;
  ni_hold.flit.tail := tail;
  ni_hold.flit.stamp := v;
  ni_vc := v;
  inflight[v] := inflight[v] + 1;
end;

rule "ni head"
  ni_state = NI_IDLE & !ni_hold.valid
==>
begin
  accept(adopted[SOURCE], false);
  ni_packet := adopted[SOURCE];
  ni_state := NI_BODY;
end;

-- An over-long packet is cut at its tail and its later beats are dropped.
-- An endless one keeps the NI dropping beats from then on.
ruleset long: boolean; endless: boolean do
  rule "ni tail"
    ni_state = NI_BODY & !ni_hold.valid & (long | !endless)
  ==>
  begin
    accept(ni_packet, true);
    undefine ni_packet;
    if !long then
      ni_state := NI_IDLE;
    elsif endless then
      ni_state := NI_DROP_ENDLESS;
    else
      ni_state := NI_DROP;
    end;
  end;
end;

ruleset endless: boolean do
  rule "ni bad destination"
    ni_state = NI_IDLE
  ==>
  begin
    if endless then
      ni_state := NI_DROP_ENDLESS;
    else
      ni_state := NI_DROP;
    end;
  end;
end;

rule "ni last dropped beat"
  ni_state = NI_DROP
==>
begin
  ni_state := NI_IDLE;
end;

rule "ni adopt"
  adopted[SOURCE] != word[SOURCE]
  & (ni_state = NI_IDLE
     | (DROP_IS_BOUNDARY & (ni_state = NI_DROP | ni_state = NI_DROP_ENDLESS)))
==>
begin
  adopted[SOURCE] := word[SOURCE];
end;

rule "ni send"
  ni_hold.valid & ni_credit[ni_vc]
==>
var
  c: chan_t;
begin
  c := chan(SOURCE, PORT_L, ni_vc);
  check_order(inopen[c], ni_hold.flit);
  fill_slot(inbuf[c], ni_vc, ni_hold.flit);
  ni_credit[ni_vc] := false;
  empty_slot(ni_hold);
  undefine ni_vc;
end;

ruleset v: epoch_t do
  rule "ni credit"
    ni_return[v]
  ==>
  begin
    assert !ni_credit[v] "NI credit overflow";
    ni_credit[v] := true;
    ni_return[v] := false;
  end;
end;

-- ----------------------------------------------------------------------------
-- Router
-- ----------------------------------------------------------------------------
-- VC allocation, switch, link and the downstream buffer write in one step.
-- The upstream credit is sent when the flit leaves its buffer.
ruleset n: node_t; p: port_t; v: epoch_t do
  rule "switch"
    port_exists(n, p) & inbuf[chan(n, p, v)].valid
    & outcredit[chan(n, route(n), v)]
    & (inbuf[chan(n, p, v)].flit.tail | !owned[chan(n, route(n), v)])
  ==>
  var
    f: flit_t;
    i: chan_t;
    o: chan_t;
  begin
    i := chan(n, p, v);
    o := chan(n, route(n), v);
    f := inbuf[i].flit;
    if f.tail then
      assert owned[o] & owner[o] = p "tail without its output VC";
      owned[o] := false;
      undefine owner[o];
    else
      owned[o] := true;
      owner[o] := p;
    end;
    outcredit[o] := false;
    if n = DEST then
      check_order(eg_open[v], f);
      fill_slot(eg_fifo[v], v, f);
    else
      check_order(inopen[chan(n - 1, PORT_E, v)], f);
      fill_slot(inbuf[chan(n - 1, PORT_E, v)], v, f);
    end;
    empty_slot(inbuf[i]);
    if p = PORT_E then
      assert !returning[chan(n + 1, PORT_W, v)] "two credits in flight";
      returning[chan(n + 1, PORT_W, v)] := true;
    else
      assert !ni_return[v] "two credits in flight";
      ni_return[v] := true;
    end;
  end;
end;

ruleset c: chan_t do
  rule "credit"
    returning[c]
  ==>
  begin
    assert !outcredit[c] "output credit overflow";
    outcredit[c] := true;
    returning[c] := false;
  end;
end;

-- ----------------------------------------------------------------------------
-- NI egress
-- ----------------------------------------------------------------------------
-- The packet arbiter starts at a head and follows its VC to the tail. The
-- credit returns when a flit enters the output stage.
ruleset v: epoch_t do
  rule "egress stage"
    !eg_stage.valid & eg_fifo[v].valid
    & (eg_locked ? eg_lock = v : !eg_fifo[v].flit.tail)
  ==>
  var
    c: chan_t;
  begin
    c := chan(DEST, PORT_L, v);
    eg_locked := !eg_fifo[v].flit.tail;
    if eg_locked then
      eg_lock := v;
    else
      undefine eg_lock;
    end;
    eg_stage := eg_fifo[v];
    eg_vc := v;
    empty_slot(eg_fifo[v]);
    assert !returning[c] "two credits in flight";
    returning[c] := true;
  end;
end;

rule "egress accept"
  eg_stage.valid
==>
begin
  assert inflight[eg_vc] > 0 "flit delivered twice";
  inflight[eg_vc] := inflight[eg_vc] - 1;
  empty_slot(eg_stage);
  undefine eg_vc;
end;

-- ----------------------------------------------------------------------------
-- Sideband
-- ----------------------------------------------------------------------------
-- One register per hop down the tree. An NI without a packet in progress
-- adopts the word as it arrives.
ruleset n: node_t do
  rule "word hop"
    (n = 0 & word[n] != epoch) | (n > 0 & word[n] != word[n - 1])
  ==>
  begin
    if n = 0 then
      word[n] := epoch;
    else
      word[n] := word[n - 1];
    end;
    if n != SOURCE then
      adopted[n] := word[n];
    end;
  end;
end;

-- Delay equalization makes the root's result the AND of every node's flags
-- at one instant. The result reaches the controller later.
rule "reduce"
  !snap
==>
begin
  snap := true;
  for s: epoch_t do
    snap_idle[s] := forall n: node_t do idle(n, s) end;
  end;
end;

rule "confirm"
  snap
==>
begin
  if !drained & snap_idle[1 - epoch] then
    drained := true;
  end;
  snap := false;
  undefine snap_idle;
end;

-- A change requested while a drain is pending is held and applied after the
-- confirmation. Later requests replace the held one.
rule "request change"
  !held
==>
begin
  if drained | !HOLD_PENDING_CHANGE then
    flip();
  else
    held := true;
  end;
end;

rule "apply held change"
  drained & held
==>
begin
  flip();
  held := false;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "drained only when the old set is empty"
  drained -> !set_busy(1 - epoch);

invariant "no flit lost"
  forall e: epoch_t do
    !set_has_flits(e) -> inflight[e] = 0
  end;

liveness "drain confirmed"
  drained;

cover "change held while a drain is pending"
  !drained & held;

cover "drained while the NI drops beats without end"
  drained & epoch = 1 & ni_state = NI_DROP_ENDLESS;

cover "flip while an old packet is part-way"
  !drained & ni_state = NI_BODY & ni_packet != epoch;
