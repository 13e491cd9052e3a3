-- ============================================================================
-- axi_pipeline.m : AXI5 NI order chain and hazard check, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Size and options
-- ----------------------------------------------------------------------------
-- One direction of the requester. One rule firing is one clock cycle, and
-- every _q variable is a register. The address pipeline has two stages:
-- the hazard check registers its result, and the next stage allocates the
-- record and enters it into the order chain. The return unit (R or B)
-- picks a record that is answered and not waiting, and releases it in a
-- later cycle. A transaction's hazard key stands for its node, page and
-- modifiable bit: two transactions of one ID conflict when their keys match.

const
  NUM_IDS     : 2;
  NUM_RECORDS : 3;
  NUM_KEYS    : 2;

  -- Stalls and bypasses under check. The make target also runs copies with
  -- one of them cleared, and each copy must fail.
  HAZARD_BYPASS : true;
  DONE_BYPASS   : true;

type
  id_t   : 0..NUM_IDS-1;
  key_t  : 0..NUM_KEYS-1;
  rec_t  : 0..NUM_RECORDS-1;
  pick_t : 0..NUM_RECORDS;

  txn_t : record
    id  : id_t;
    key : key_t;
  end;

  stage_t : record
    valid  : boolean;
    txn    : txn_t;
    hazard : boolean;
  end;

var
  -- Address pipeline
  check_q    : stage_t;
  alloc_q    : stage_t;

  -- Record table
  live_q     : array [rec_t] of boolean;
  txn_q      : array [rec_t] of txn_t;
  answered_q : array [rec_t] of boolean;

  -- Order chain
  tail_q     : array [rec_t] of boolean;
  waiting_q  : array [rec_t] of boolean;
  has_succ_q : array [rec_t] of boolean;
  succ_q     : array [rec_t] of rec_t;

  -- Return unit
  busy_q     : boolean;
  current_q  : rec_t;

  -- Ghost: older_q[x][y] when x was allocated before y, both live, and
  -- met_q when the last cycle allocated a record of the ID whose tail it
  -- released
  older_q    : array [rec_t] of array [rec_t] of boolean;
  met_q      : boolean;

-- ----------------------------------------------------------------------------
-- Combinational helpers
-- ----------------------------------------------------------------------------
function conflicts(a: txn_t; b: txn_t): boolean;
begin
  return a.id = b.id & a.key = b.key;
end;

-- Compare against the record table, as a registered check reads it
function table_hazard(t: txn_t): boolean;
begin
  return exists r: rec_t do
    live_q[r] & !answered_q[r] & conflicts(txn_q[r], t)
  end;
end;

function free_record(): pick_t;
begin
  for r: rec_t do
    if !live_q[r] then
      return r;
    end;
  end;
  return NUM_RECORDS;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------
startstate "reset"
begin
  check_q.valid := false;
  undefine check_q.txn;
  check_q.hazard := false;
  alloc_q.valid := false;
  undefine alloc_q.txn;
  alloc_q.hazard := false;
  for r: rec_t do
    live_q[r] := false;
    undefine txn_q[r];
    answered_q[r] := false;
    tail_q[r] := false;
    waiting_q[r] := false;
    has_succ_q[r] := false;
    undefine succ_q[r];
    for x: rec_t do
      older_q[r][x] := false;
    end;
  end;
  busy_q := false;
  undefine current_q;
  met_q := false;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------
-- Inputs of the cycle: a new address (offered with id i and key k), the
-- record whose last response arrives (a), whether the return unit sends the
-- last beat of its current record (f), and the record it picks next (p).
-- NUM_RECORDS means none.
ruleset v: boolean; i: id_t; k: key_t; a: pick_t; f: boolean; p: pick_t do
  rule "cycle"
    (v | (i = 0 & k = 0))
    & (a = NUM_RECORDS | (live_q[a] & !answered_q[a]))
    & (!f | busy_q)
    & (p = NUM_RECORDS
       | ((!busy_q | f) & live_q[p] & answered_q[p] & !waiting_q[p]
          & !(busy_q & current_q = p)))
  ==>
  var
    alloc      : boolean;
    new_rec    : rec_t;
    done       : boolean;
    done_rec   : rec_t;
    found      : boolean;
    pred       : rec_t;
    check_next : stage_t;
    alloc_next : stage_t;
    live_d     : array [rec_t] of boolean;
    tail_d     : array [rec_t] of boolean;
    waiting_d  : array [rec_t] of boolean;
    has_succ_d : array [rec_t] of boolean;
    succ_d     : array [rec_t] of rec_t;
  begin
    live_d := live_q;
    tail_d := tail_q;
    waiting_d := waiting_q;
    has_succ_d := has_succ_q;
    succ_d := succ_q;

    -- Return unit: release of the current record
    done := f;
    if done then
      done_rec := current_q;
      assert live_q[done_rec] & !waiting_q[done_rec]
        "record released while waiting";
      for x: rec_t do
        assert !(older_q[x][done_rec] & txn_q[x].id = txn_q[done_rec].id)
          "responses of one ID released out of order";
      end;
    end;

    -- Allocation stage
    alloc := alloc_q.valid & !alloc_q.hazard & free_record() != NUM_RECORDS;
    if alloc then
      new_rec := free_record();
      for x: rec_t do
        assert !(live_q[x] & !answered_q[x] & conflicts(txn_q[x], alloc_q.txn))
          "request may leave before a conflicting one is answered";
      end;

      -- Tail lookup. The record released in this cycle no longer counts.
      found := false;
      for x: rec_t do
        if live_q[x] & tail_q[x] & txn_q[x].id = alloc_q.txn.id
           & !(DONE_BYPASS & done & done_rec = x) then
          assert !found "two tails of one ID";
          found := true;
          pred := x;
        end;
      end;
    end;

    -- Chain registers: release first, then the allocation
    if done then
      live_d[done_rec] := false;
      tail_d[done_rec] := false;
      if has_succ_q[done_rec] then
        assert waiting_q[succ_q[done_rec]] "successor released twice";
        waiting_d[succ_q[done_rec]] := false;
      end;
      has_succ_d[done_rec] := false;
      undefine succ_d[done_rec];
    end;
    if alloc then
      live_d[new_rec] := true;
      tail_d[new_rec] := true;
      waiting_d[new_rec] := found;
      has_succ_d[new_rec] := false;
      undefine succ_d[new_rec];
      if found then
        tail_d[pred] := false;
        has_succ_d[pred] := true;
        succ_d[pred] := new_rec;
      end;
    end;

    -- Hazard check stage. A transaction taken into the allocation stage is
    -- checked against the table and, through the bypass, against the record
    -- allocated in this cycle, which the table shows only from the next.
    alloc_next := alloc_q;
    if alloc then
      alloc_next.valid := false;
    end;
    if alloc_next.valid then
      alloc_next.hazard := table_hazard(alloc_next.txn);
      check_next := check_q;
    else
      alloc_next := check_q;
      if check_q.valid then
        alloc_next.hazard := table_hazard(check_q.txn)
          | (HAZARD_BYPASS & alloc & conflicts(alloc_q.txn, check_q.txn));
      end;
      check_next.valid := false;
    end;
    if !check_next.valid & v then
      check_next.valid := true;
      check_next.txn.id := i;
      check_next.txn.key := k;
    end;
    if !check_next.valid then
      undefine check_next.txn;
      check_next.hazard := false;
    end;
    if !alloc_next.valid then
      undefine alloc_next.txn;
      alloc_next.hazard := false;
    end;

    -- Registers
    if alloc then
      txn_q[new_rec] := alloc_q.txn;
      answered_q[new_rec] := false;
      for x: rec_t do
        older_q[new_rec][x] := false;
        older_q[x][new_rec] := live_d[x] & x != new_rec;
      end;
    end;
    if a != NUM_RECORDS then
      answered_q[a] := true;
    end;
    met_q := alloc & done;
    if met_q then
      met_q := tail_q[done_rec] & txn_q[done_rec].id = alloc_q.txn.id;
    end;
    if done then
      for x: rec_t do
        older_q[x][done_rec] := false;
        older_q[done_rec][x] := false;
      end;
      answered_q[done_rec] := false;
      undefine txn_q[done_rec];
    end;
    live_q := live_d;
    tail_q := tail_d;
    waiting_q := waiting_d;
    has_succ_q := has_succ_d;
    succ_q := succ_d;
    check_q := check_next;
    alloc_q := alloc_next;

    if p != NUM_RECORDS then
      busy_q := true;
      current_q := p;
    elsif done then
      busy_q := false;
      undefine current_q;
    end;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
invariant "at most one tail per ID"
  forall x: rec_t do forall y: rec_t do
    (x != y & live_q[x] & live_q[y] & tail_q[x] & tail_q[y])
    -> txn_q[x].id != txn_q[y].id
  end end;

invariant "a record waits exactly while an earlier record of its ID lives"
  forall r: rec_t do
    live_q[r]
    -> (waiting_q[r]
        = exists x: rec_t do older_q[x][r] & txn_q[x].id = txn_q[r].id end)
  end;

invariant "a free record holds no chain state"
  forall r: rec_t do
    !live_q[r] -> (!waiting_q[r] & !tail_q[r] & !has_succ_q[r])
  end;

liveness "every record is released"
  forall r: rec_t do !live_q[r] end & !check_q.valid & !alloc_q.valid;

cover "allocation meets the release of its predecessor"
  met_q;

cover "a held address waits on the record allocated just before it"
  alloc_q.valid & alloc_q.hazard & check_q.valid;
