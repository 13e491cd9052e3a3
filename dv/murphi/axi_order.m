-- ============================================================================
-- axi_order.m : AXI5 NI ordering and flow control, message level
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Size and options
-- ----------------------------------------------------------------------------
-- One requester node and two completer nodes. The fabric holds each class as
-- an unordered set of packets, so any packet in it may be delivered next.
-- Direction 0 is read, direction 1 is write.

const
  NUM_IDS        : 2;
  NUM_RECORDS    : 2;
  NUM_TAGS       : 3;
  NUM_COMPLETERS : 2;
  NUM_ENTRIES    : 2;
  NUM_PAGES      : 2;
  MAX_PARTS      : 2;

  -- Packets of one class that the fabric can hold at once
  NET_SLOTS      : 2;

  -- Directions the manager uses, and the transactions it issues in each
  USE_READS      : true;
  USE_WRITES     : true;
  BUDGET         : 4;

  -- Rules under check. The make target also runs copies with one of them
  -- changed, and each copy must fail.
  CHAIN_BY_NUMBER : false;
  HAZARD_WAIT     : true;
  FIXED_WAIT      : true;
  IN_ORDER_CUT    : true;

  READ  : 0;
  WRITE : 1;

  -- Tags that the records of one direction can hold at once
  TAG_LIMIT : NUM_TAGS < NUM_RECORDS * MAX_PARTS ? NUM_TAGS : NUM_RECORDS * MAX_PARTS;

type
  dir_t   : 0..1;
  id_t    : scalarset(NUM_IDS);
  rec_t   : 0..NUM_RECORDS-1;
  tag_t   : 0..NUM_TAGS-1;
  node_t  : scalarset(NUM_COMPLETERS);
  entry_t : 0..NUM_ENTRIES-1;
  page_t  : scalarset(NUM_PAGES);
  part_t  : 0..MAX_PARTS-1;
  count_t : 0..MAX_PARTS;
  slot_t  : 0..NET_SLOTS-1;
  fill_t  : 0..NET_SLOTS;

  -- Kinds offered by the manager. A non-modifiable transaction is never
  -- split, so it has one part, and its page plays no part in a hazard.
  -- Modifiable ones have two parts.
  kind_t : enum { K_INCR, K_FIXED, K_DEVICE };

  txn_t : record
    id         : id_t;
    node       : node_t;
    page       : page_t;
    modifiable : boolean;
    fixed      : boolean;
    parts      : count_t;
  end;

  -- Ghost fields are marked g_ and feed only the checks
  record_t : record
    live      : boolean;
    txn       : txn_t;
    sent      : count_t;
    answered  : count_t;
    waiting   : boolean;
    tail      : boolean;
    has_succ  : boolean;
    succ      : rec_t;
    has_pred  : boolean;
    pred      : rec_t;
    g_older   : array [rec_t] of boolean;
    g_issued  : array [part_t] of boolean;
    g_done    : array [part_t] of boolean;
  end;

  tag_state_t : enum { TAG_FREE, TAG_OUT, TAG_DATA };

  tag_info_t : record
    state : tag_state_t;
    rec   : rec_t;
    part  : part_t;
  end;

  -- The node is the destination of a request and the source of a response
  packet_t : record
    valid  : boolean;
    dir    : dir_t;
    tag    : tag_t;
    node   : node_t;
    g_rec  : rec_t;
    g_part : part_t;
  end;

  entry_state_t : enum { E_FREE, E_STAGED, E_ISSUED, E_DONE };

  entry_info_t : record
    state : entry_state_t;
    pkt   : packet_t;
  end;

  pending_t : record
    valid : boolean;
    txn   : txn_t;
  end;

  net_t : array [slot_t] of packet_t;

var
  -- Manager
  pending  : array [dir_t] of pending_t;
  issued   : array [dir_t] of 0..BUDGET;

  -- Requester
  records  : array [dir_t] of array [rec_t] of record_t;
  tags     : array [dir_t] of array [tag_t] of tag_info_t;
  r_busy   : boolean;
  r_rec    : rec_t;
  r_next   : count_t;

  -- Fabric, class 0 requests and class 1 responses
  net0     : net_t;
  net1     : net_t;

  -- Completers
  entries  : array [node_t] of array [entry_t] of entry_info_t;

-- ----------------------------------------------------------------------------
-- Fabric
-- ----------------------------------------------------------------------------
function key(p: packet_t): 0..255;
begin
  if !p.valid then
    return 255;
  end;
  return (p.dir * NUM_TAGS + p.tag) * MAX_PARTS + p.g_part;
end;

-- Packets are kept sorted, so that the fabric is a set and its order in the
-- array carries no state
procedure sort_net(var net: net_t);
var
  swap: packet_t;
begin
  for i: slot_t do
    for j: slot_t do
      if j < NET_SLOTS - 1 then
        if key(net[j]) > key(net[j + 1]) then
          swap := net[j];
          net[j] := net[j + 1];
          net[j + 1] := swap;
        end;
      end;
    end;
  end;
end;

function fill(net: net_t): fill_t;
var
  n: fill_t;
begin
  n := 0;
  for i: slot_t do
    if net[i].valid then
      n := n + 1;
    end;
  end;
  return n;
end;

procedure add_packet(var net: net_t; p: packet_t);
begin
  assert !net[NET_SLOTS - 1].valid "packet injected without space";
  net[NET_SLOTS - 1] := p;
  sort_net(net);
end;

procedure remove_packet(var net: net_t; i: slot_t);
begin
  undefine net[i];
  net[i].valid := false;
  sort_net(net);
end;

-- ----------------------------------------------------------------------------
-- Canonical form
-- ----------------------------------------------------------------------------
-- Free records, tags and tracker entries are wholly undefined and alike, and
-- every rule treats the others alike whatever their number, except that the
-- lowest free one is taken. Each rule that changes them therefore ends by
-- renumbering the live records by age, then the held tags by what they
-- hold, and by sorting each completer's entries. States that differ only in
-- these numbers are stored once. The renumbering keeps the order of the free
-- records, so the record taken next is the same one.

function tag_key(s: tag_info_t): 0..255;
begin
  if s.state = TAG_FREE then
    return 255;
  end;
  return ((s.state = TAG_DATA ? 1 : 0) * NUM_RECORDS + s.rec) * MAX_PARTS
         + s.part;
end;

function entry_key(s: entry_info_t): 0..255;
var
  n: 0..2;
begin
  switch s.state
    case E_FREE:   return 255;
    case E_STAGED: n := 0;
    case E_ISSUED: n := 1;
    case E_DONE:   n := 2;
  end;
  return (n * 2 + s.pkt.dir) * NUM_TAGS + s.pkt.tag;
end;

procedure renumber_records(d: dir_t);
var
  number: array [rec_t] of rec_t;
  held:   array [rec_t] of record_t;
  rank:   0..NUM_RECORDS;
  moved:  boolean;
begin
  moved := false;
  for r: rec_t do
    rank := 0;
    for x: rec_t do
      if records[d][r].live then
        if records[d][x].live then
          if records[d][x].g_older[r] then
            rank := rank + 1;
          end;
        end;
      elsif records[d][x].live | x < r then
        rank := rank + 1;
      end;
    end;
    number[r] := rank;
    moved := moved | rank != r;
  end;
  if !moved then
    return;
  end;

  held := records[d];
  for r: rec_t do
    records[d][number[r]] := held[r];
    if held[r].live then
      for x: rec_t do
        records[d][number[r]].g_older[number[x]] :=
          held[x].live & held[r].g_older[x];
      end;
      if held[r].has_succ then
        records[d][number[r]].succ := number[held[r].succ];
      end;
      if held[r].has_pred then
        records[d][number[r]].pred := number[held[r].pred];
      end;
    end;
  end;

  for t: tag_t do
    if tags[d][t].state != TAG_FREE then
      tags[d][t].rec := number[tags[d][t].rec];
    end;
  end;
  for i: slot_t do
    if net0[i].valid then
      if net0[i].dir = d then
        net0[i].g_rec := number[net0[i].g_rec];
      end;
    end;
    if net1[i].valid then
      if net1[i].dir = d then
        net1[i].g_rec := number[net1[i].g_rec];
      end;
    end;
  end;
  for c: node_t do
    for e: entry_t do
      if entries[c][e].state != E_FREE then
        if entries[c][e].pkt.dir = d then
          entries[c][e].pkt.g_rec := number[entries[c][e].pkt.g_rec];
        end;
      end;
    end;
  end;
  if d = READ & r_busy then
    r_rec := number[r_rec];
  end;
end;

procedure renumber_tags(d: dir_t);
var
  keys:   array [tag_t] of 0..255;
  number: array [tag_t] of tag_t;
  held:   array [tag_t] of tag_info_t;
  rank:   0..NUM_TAGS;
  moved:  boolean;
begin
  for t: tag_t do
    keys[t] := tag_key(tags[d][t]);
  end;
  moved := false;
  for t: tag_t do
    rank := 0;
    for u: tag_t do
      if keys[u] < keys[t] | (keys[u] = keys[t] & u < t) then
        rank := rank + 1;
      end;
    end;
    number[t] := rank;
    moved := moved | rank != t;
  end;
  if !moved then
    return;
  end;

  held := tags[d];
  for t: tag_t do
    tags[d][number[t]] := held[t];
  end;

  for i: slot_t do
    if net0[i].valid then
      if net0[i].dir = d then
        net0[i].tag := number[net0[i].tag];
      end;
    end;
    if net1[i].valid then
      if net1[i].dir = d then
        net1[i].tag := number[net1[i].tag];
      end;
    end;
  end;
  for c: node_t do
    for e: entry_t do
      if entries[c][e].state != E_FREE then
        if entries[c][e].pkt.dir = d then
          entries[c][e].pkt.tag := number[entries[c][e].pkt.tag];
        end;
      end;
    end;
  end;
  sort_net(net0);
  sort_net(net1);
end;

procedure sort_entries(c: node_t);
var
  swap: entry_info_t;
begin
  for i: entry_t do
    for j: entry_t do
      if j < NUM_ENTRIES - 1 then
        if entry_key(entries[c][j]) > entry_key(entries[c][j + 1]) then
          swap := entries[c][j];
          entries[c][j] := entries[c][j + 1];
          entries[c][j + 1] := swap;
        end;
      end;
    end;
  end;
end;

procedure canonicalize();
begin
  for d: dir_t do
    renumber_records(d);
    renumber_tags(d);
  end;
  for c: node_t do
    sort_entries(c);
  end;
end;

-- ----------------------------------------------------------------------------
-- Records
-- ----------------------------------------------------------------------------
function is_waiting(d: dir_t; r: rec_t): boolean;
begin
  if CHAIN_BY_NUMBER then
    return records[d][r].has_pred & records[d][records[d][r].pred].live;
  else
    return records[d][r].waiting;
  end;
end;

function conflicts(a: txn_t; b: txn_t): boolean;
begin
  return a.id = b.id & a.node = b.node
         & (!a.modifiable | !b.modifiable | a.page = b.page);
end;

-- The earlier transaction's last response has not arrived
function hazard(d: dir_t; t: txn_t): boolean;
begin
  for x: rec_t do
    if records[d][x].live then
      if conflicts(records[d][x].txn, t)
         & records[d][x].answered < records[d][x].txn.parts then
        return true;
      end;
    end;
  end;
  return false;
end;

function free_record(d: dir_t): boolean;
begin
  return exists r: rec_t do !records[d][r].live end;
end;

function held_tags(d: dir_t): 0..NUM_TAGS;
var
  n: 0..NUM_TAGS;
begin
  n := 0;
  for t: tag_t do
    if tags[d][t].state != TAG_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Oldest record with parts still to send
function first_to_send(d: dir_t; r: rec_t): boolean;
begin
  for x: rec_t do
    if x != r & records[d][x].live then
      if records[d][x].g_older[r]
         & records[d][x].sent < records[d][x].txn.parts then
        return false;
      end;
    end;
  end;
  return true;
end;

procedure clear_record(var rec: record_t);
begin
  undefine rec;
  rec.live := false;
end;

-- Response handed to the manager: every part reached memory once and no
-- earlier transaction of the ID is still owed
procedure finish(d: dir_t; r: rec_t);
begin
  assert !is_waiting(d, r) "response of a waiting record";
  for x: rec_t do
    if x != r & records[d][x].live then
      assert !(records[d][x].g_older[r]
               & records[d][x].txn.id = records[d][r].txn.id)
        "response order of one ID broken";
    end;
  end;
  for p: part_t do
    if p < records[d][r].txn.parts then
      assert records[d][r].g_issued[p] & records[d][r].g_done[p]
        "response given for a part that never reached memory";
    end;
  end;

  -- Release of the successor
  if !CHAIN_BY_NUMBER & records[d][r].has_succ then
    assert records[d][records[d][r].succ].live
           & records[d][records[d][r].succ].waiting
      "successor released twice";
    records[d][records[d][r].succ].waiting := false;
  end;

  for x: rec_t do
    if records[d][x].live then
      records[d][x].g_older[r] := false;
    end;
  end;
  clear_record(records[d][r]);
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  for d: dir_t do
    pending[d].valid := false;
    undefine pending[d].txn;
    issued[d] := 0;
    for r: rec_t do
      undefine records[d][r];
      records[d][r].live := false;
    end;
    for t: tag_t do
      tags[d][t].state := TAG_FREE;
      undefine tags[d][t].rec;
      undefine tags[d][t].part;
    end;
  end;
  r_busy := false;
  undefine r_rec;
  undefine r_next;
  for i: slot_t do
    undefine net0[i];
    net0[i].valid := false;
    undefine net1[i];
    net1[i].valid := false;
  end;
  for c: node_t do
    for e: entry_t do
      entries[c][e].state := E_FREE;
      undefine entries[c][e].pkt;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Manager
-- ----------------------------------------------------------------------------
-- A presented address stays valid until it is accepted
ruleset d: dir_t; i: id_t; c: node_t; g: page_t; k: kind_t do
  rule "manager presents"
    !pending[d].valid & !(d = READ & k = K_FIXED)
    & (d = READ ? USE_READS : USE_WRITES) & issued[d] < BUDGET
  ==>
  begin
    issued[d] := issued[d] + 1;
    pending[d].valid := true;
    pending[d].txn.id := i;
    pending[d].txn.node := c;
    if k = K_DEVICE then
      undefine pending[d].txn.page;
    else
      pending[d].txn.page := g;
    end;
    pending[d].txn.modifiable := k != K_DEVICE;
    pending[d].txn.fixed := k = K_FIXED;
    pending[d].txn.parts := k = K_DEVICE ? 1 : 2;
  end;
end;

-- ----------------------------------------------------------------------------
-- Requester: acceptance and the order chain
-- ----------------------------------------------------------------------------
-- The lowest free record is taken. A hazard holds the address handshake.
ruleset d: dir_t; n: rec_t do
  rule "requester accepts"
    pending[d].valid & !records[d][n].live
    & (forall x: rec_t do x < n -> records[d][x].live end)
    & !(HAZARD_WAIT & hazard(d, pending[d].txn))
  ==>
  var
    found: boolean;
    pred: rec_t;
  begin
    found := false;
    for x: rec_t do
      if records[d][x].live then
        if records[d][x].tail & records[d][x].txn.id = pending[d].txn.id then
          assert !found "two tails of one ID";
          found := true;
          pred := x;
        end;
      end;
    end;

    records[d][n].live := true;
    records[d][n].txn := pending[d].txn;
    records[d][n].sent := 0;
    records[d][n].answered := 0;
    records[d][n].tail := true;
    records[d][n].has_succ := false;
    undefine records[d][n].succ;
    for x: rec_t do
      records[d][n].g_older[x] := false;
      if x != n & records[d][x].live then
        records[d][x].g_older[n] := true;
      end;
    end;
    for p: part_t do
      records[d][n].g_issued[p] := false;
      records[d][n].g_done[p] := false;
    end;

    records[d][n].waiting := found;
    if found then
      records[d][pred].tail := false;
      records[d][pred].has_succ := true;
      records[d][pred].succ := n;
    end;

    -- Only the copy that chains on the number keeps it
    records[d][n].has_pred := CHAIN_BY_NUMBER & found;
    if CHAIN_BY_NUMBER & found then
      records[d][n].pred := pred;
    else
      undefine records[d][n].pred;
    end;

    pending[d].valid := false;
    undefine pending[d].txn;

    canonicalize();
  end;
end;

-- ----------------------------------------------------------------------------
-- Requester: cutting and injection
-- ----------------------------------------------------------------------------
-- A class 0 packet enters only where the fabric has room for it. The lowest
-- free tag is taken.
ruleset d: dir_t; r: rec_t; t: tag_t do
  rule "requester sends a part"
    records[d][r].live & records[d][r].sent < records[d][r].txn.parts
    & tags[d][t].state = TAG_FREE
    & (forall x: tag_t do x < t -> tags[d][x].state != TAG_FREE end)
    & fill(net0) < NET_SLOTS
    & !(IN_ORDER_CUT & !first_to_send(d, r))
    & !(FIXED_WAIT & records[d][r].txn.fixed
        & records[d][r].answered < records[d][r].sent)
  ==>
  var
    p: packet_t;
  begin
    tags[d][t].state := TAG_OUT;
    tags[d][t].rec := r;
    tags[d][t].part := records[d][r].sent;

    p.valid := true;
    p.dir := d;
    p.tag := t;
    p.node := records[d][r].txn.node;
    p.g_rec := r;
    p.g_part := records[d][r].sent;
    add_packet(net0, p);

    records[d][r].sent := records[d][r].sent + 1;

    canonicalize();
  end;
end;

-- ----------------------------------------------------------------------------
-- Completer
-- ----------------------------------------------------------------------------
-- Class 0 ready needs a free entry and the empty staging slot. The lowest
-- free entry is taken.
ruleset i: slot_t; e: entry_t do
  rule "completer takes a request"
    net0[i].valid
    & entries[net0[i].node][e].state = E_FREE
    & (forall x: entry_t do
         x < e -> entries[net0[i].node][x].state != E_FREE end)
    & (forall x: entry_t do
         entries[net0[i].node][x].state != E_STAGED end)
  ==>
  begin
    entries[net0[i].node][e].state := E_STAGED;
    entries[net0[i].node][e].pkt := net0[i];
    remove_packet(net0, i);

    canonicalize();
  end;
end;

-- Same-ID transactions to one node that are non-modifiable or share a page
-- must reach memory in issue order, and only after every part of the
-- earlier one has completed there, because the manager port gives every
-- entry its own ID. Later parts of a FIXED write follow the earlier part's
-- completion.
ruleset c: node_t; e: entry_t do
  rule "completer issues to memory"
    entries[c][e].state = E_STAGED
  ==>
  var
    d: dir_t;
    r: rec_t;
    p: part_t;
  begin
    d := entries[c][e].pkt.dir;
    r := entries[c][e].pkt.g_rec;
    p := entries[c][e].pkt.g_part;
    assert records[d][r].live & records[d][r].sent > p
      "request of a finished transaction reached memory";
    assert !records[d][r].g_issued[p] "part reached memory twice";
    assert records[d][r].txn.node = c "part reached the wrong node";

    for x: rec_t do
      if x != r & records[d][x].live then
        if records[d][x].g_older[r]
           & conflicts(records[d][x].txn, records[d][r].txn) then
          for q: part_t do
            if q < records[d][x].txn.parts then
              assert records[d][x].g_done[q]
                "same-ID device or overlapping access overtook an earlier one";
            end;
          end;
        end;
      end;
    end;
    if records[d][r].txn.fixed & p > 0 then
      assert records[d][r].g_done[p - 1]
        "FIXED write part overtook the earlier part";
    end;

    records[d][r].g_issued[p] := true;
    entries[c][e].state := E_ISSUED;

    canonicalize();
  end;
end;

-- Memory completes issued entries in any order
ruleset c: node_t; e: entry_t do
  rule "memory responds"
    entries[c][e].state = E_ISSUED
  ==>
  begin
    records[entries[c][e].pkt.dir][entries[c][e].pkt.g_rec]
      .g_done[entries[c][e].pkt.g_part] := true;
    entries[c][e].state := E_DONE;

    canonicalize();
  end;
end;

-- The entry is freed when its response packet is injected
ruleset c: node_t; e: entry_t do
  rule "completer injects a response"
    entries[c][e].state = E_DONE & fill(net1) < NET_SLOTS
  ==>
  var
    p: packet_t;
  begin
    p := entries[c][e].pkt;
    p.node := c;
    add_packet(net1, p);
    entries[c][e].state := E_FREE;
    undefine entries[c][e].pkt;

    canonicalize();
  end;
end;

-- ----------------------------------------------------------------------------
-- Requester: responses
-- ----------------------------------------------------------------------------
-- Class 1 is always sunk. A read response lands in its tag's buffer region.
ruleset i: slot_t do
  rule "requester takes a response"
    net1[i].valid
  ==>
  var
    d: dir_t;
    t: tag_t;
    r: rec_t;
  begin
    d := net1[i].dir;
    t := net1[i].tag;
    assert tags[d][t].state = TAG_OUT "response for a tag not outstanding";
    r := tags[d][t].rec;
    assert r = net1[i].g_rec & tags[d][t].part = net1[i].g_part
      "response matched to the wrong transaction";
    assert records[d][r].live & records[d][r].answered < records[d][r].sent
      "response for a record with nothing outstanding";
    assert net1[i].node = records[d][r].txn.node
      "response from the wrong node";

    records[d][r].answered := records[d][r].answered + 1;
    if d = WRITE then
      tags[d][t].state := TAG_FREE;
      undefine tags[d][t].rec;
      undefine tags[d][t].part;
    else
      tags[d][t].state := TAG_DATA;
    end;
    remove_packet(net1, i);

    canonicalize();
  end;
end;

-- R streams one transaction from its first sub-read to RLAST, pausing for a
-- sub-read that has not arrived. A tag is freed as its data leaves.
function read_ready(r: rec_t; p: count_t): boolean;
begin
  return exists t: tag_t do
    tags[READ][t].state = TAG_DATA & tags[READ][t].rec = r
    & tags[READ][t].part = p
  end;
end;

procedure stream(r: rec_t; p: count_t);
begin
  for t: tag_t do
    if tags[READ][t].state = TAG_DATA then
      if tags[READ][t].rec = r & tags[READ][t].part = p then
        tags[READ][t].state := TAG_FREE;
        undefine tags[READ][t].rec;
        undefine tags[READ][t].part;
      end;
    end;
  end;
  if p + 1 = records[READ][r].txn.parts then
    r_busy := false;
    undefine r_rec;
    undefine r_next;
    finish(READ, r);
  else
    r_busy := true;
    r_rec := r;
    r_next := p + 1;
  end;
end;

ruleset r: rec_t do
  rule "R starts"
    !r_busy & records[READ][r].live & !is_waiting(READ, r) & read_ready(r, 0)
  ==>
  begin
    for x: rec_t do
      if x != r & records[READ][x].live then
        assert !(records[READ][x].g_older[r]
                 & records[READ][x].txn.id = records[READ][r].txn.id)
          "R started ahead of an earlier read of its ID";
      end;
    end;
    stream(r, 0);

    canonicalize();
  end;
end;

rule "R continues"
  r_busy & read_ready(r_rec, r_next)
==>
begin
  stream(r_rec, r_next);
  canonicalize();
end;

-- B waits for every part's response and for its predecessor
ruleset r: rec_t do
  rule "B"
    records[WRITE][r].live & !is_waiting(WRITE, r)
    & records[WRITE][r].sent = records[WRITE][r].txn.parts
    & records[WRITE][r].answered = records[WRITE][r].txn.parts
  ==>
  begin
    finish(WRITE, r);

    canonicalize();
  end;
end;

-- ----------------------------------------------------------------------------
-- Completion
-- ----------------------------------------------------------------------------
-- Every other rule moves a transaction forward and the manager stops after
-- its budget, so a state from which no rule leads on is a deadlock. This rule
-- is the only one enabled once every transaction has completed.
rule "all transactions complete"
  forall d: dir_t do
    !pending[d].valid & issued[d] = ((d = READ ? USE_READS : USE_WRITES) ? BUDGET : 0)
    & forall r: rec_t do !records[d][r].live end
  end
==>
begin
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "at most one tail per ID"
  forall d: dir_t do forall a: rec_t do forall b: rec_t do
    (a != b & records[d][a].live & records[d][b].live
     & records[d][a].tail & records[d][b].tail)
    -> records[d][a].txn.id != records[d][b].txn.id
  end end end;

invariant "a waiting record has an earlier record of its ID"
  forall d: dir_t do forall r: rec_t do
    (records[d][r].live & is_waiting(d, r))
    -> exists x: rec_t do
         records[d][x].live & records[d][x].g_older[r]
         & records[d][x].txn.id = records[d][r].txn.id
       end
  end end;

invariant "the oldest record of an ID never waits"
  forall d: dir_t do forall r: rec_t do
    (records[d][r].live
     & !exists x: rec_t do
          records[d][x].live & records[d][x].g_older[r]
          & records[d][x].txn.id = records[d][r].txn.id
        end)
    -> !is_waiting(d, r)
  end end;

-- Records are renumbered by age, so the order of their numbers says
-- nothing. Once more transactions were accepted than there are records, a
-- number has been freed and taken again.
cover "a record waits after a record number was reused"
  exists d: dir_t do exists s: rec_t do
    records[d][s].live & records[d][s].waiting
    & issued[d] - (pending[d].valid ? 1 : 0) > NUM_RECORDS
  end end;

-- A run without writes has no FIXED write
cover "a later FIXED part waits for the earlier response"
  !USE_WRITES
  | exists r: rec_t do
      records[WRITE][r].live & records[WRITE][r].txn.fixed
      & records[WRITE][r].sent = 1 & records[WRITE][r].answered = 0
    end;

cover "a hazard holds the address handshake"
  exists d: dir_t do
    pending[d].valid & hazard(d, pending[d].txn) & free_record(d)
  end;

cover "a request waits for a completer whose entries are all held"
  exists c: node_t do
    (forall e: entry_t do entries[c][e].state != E_FREE end)
    & exists i: slot_t do net0[i].valid & net0[i].node = c end
  end;

cover "every tag that a direction can hold is held"
  exists d: dir_t do held_tags(d) = TAG_LIMIT end;
