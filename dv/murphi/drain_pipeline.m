-- ============================================================================
-- drain_pipeline.m : sideband reduction and broadcast, cycle by cycle
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Size and options
-- ----------------------------------------------------------------------------
-- One rule firing is one clock cycle. Cycle 0 is the flip, the first cycle
-- in which the controller drives the new word. Only the old epoch set is
-- modelled, because the reduction of the two sets is the same logic.

const
  MX : 2;
  MY : 2;
  MZ : 1;

  NUM_NODES : MX * MY * MZ;
  DEPTH     : (MX - 1) + (MY - 1) + (MZ - 1);
  BOUND     : 2 * (MX + MY + MZ) + 4;
  ALL       : (1 << NUM_NODES) - 1;

  -- Each node delays its own flag by DEPTH - d. The make target also runs a
  -- copy without it, which must fail.
  EQUALIZE : true;

-- Masks use plain ranges, because a named range type is refused as an
-- operand of the bit operators
type
  node_t    : 0..NUM_NODES-1;
  tap_t     : 0..DEPTH;
  cycle_t   : 0..BOUND;

-- Node k is bit k of a mask, with k = x + MX * (y + MY * z)
var
  cycle      : cycle_t;

  -- Environment inputs of the current cycle
  adopted    : 0..ALL;
  raw        : 0..ALL;
  gone       : boolean;
  since_gone : cycle_t;

  -- Node register of the idle flag, and the sideband registers
  idle_q     : 0..ALL;
  delay_q    : array [node_t] of 0..(1 << DEPTH) - 1;
  partial_q  : 0..ALL;
  word_q     : 0..ALL;

  -- Controller
  drained    : boolean;

  -- Bit i is the AND of every idle_q in cycle - 1 - i
  history    : 0..(1 << (DEPTH + 1)) - 1;

-- ----------------------------------------------------------------------------
-- Tree
-- ----------------------------------------------------------------------------
function x_of(k: node_t): 0..MX-1;
begin
  return k % MX;
end;

function y_of(k: node_t): 0..MY-1;
begin
  return (k / MX) % MY;
end;

function z_of(k: node_t): 0..MZ-1;
begin
  return k / (MX * MY);
end;

function depth(k: node_t): tap_t;
begin
  return x_of(k) + y_of(k) + z_of(k);
end;

function parent(k: node_t): node_t;
begin
  if x_of(k) > 0 then
    return k - 1;
  elsif y_of(k) > 0 then
    return k - MX;
  else
    return k - MX * MY;
  end;
end;

function delay(k: node_t): tap_t;
begin
  if EQUALIZE then
    return DEPTH - depth(k);
  else
    return 0;
  end;
end;

function bit(m: 0..ALL; k: node_t): boolean;
begin
  return ((m >> k) & 1) = 1;
end;

-- Own flag after its delay line
function own_delayed(k: node_t): boolean;
begin
  if delay(k) = 0 then
    return bit(idle_q, k);
  else
    return ((delay_q[k] >> (delay(k) - 1)) & 1) = 1;
  end;
end;

function children_idle(k: node_t): boolean;
begin
  for c: node_t do
    if c != 0 then
      if parent(c) = k & !bit(partial_q, c) then
        return false;
      end;
    end;
  end;
  return true;
end;

function inc(c: cycle_t): cycle_t;
begin
  if c = BOUND then
    return BOUND;
  else
    return c + 1;
  end;
end;

-- ----------------------------------------------------------------------------
-- Reset to the flip
-- ----------------------------------------------------------------------------
-- The previous confirmation saw every NI adopt the current epoch, so every
-- flag of this set has been low for longer than the pipeline is deep.
ruleset g: boolean do
  startstate "flip"
  begin
    cycle := 0;
    gone := g;
    since_gone := 0;
    adopted := 0;
    raw := 0;
    idle_q := 0;
    partial_q := 0;
    word_q := 0;
    for k: node_t do
      delay_q[k] := 0;
    end;
    history := 0;
    drained := false;
  end;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------
-- An NI adopts at the earliest in the cycle after its word arrives, and later
-- only while an old packet is part-way, which means old flits remain. A flag
-- is low until its NI adopts. Once no old flit remains every adopted flag is
-- high. Before that the flags rise and fall freely, but never all together.
ruleset a: 0..ALL; r: 0..ALL; g: boolean do
  rule "cycle"
    ((a & ~(word_q & ~adopted)) = 0)
    & !(gone & g)
    & (!(gone | g) | (a = (word_q & ~adopted)))
    & ((r & ~(adopted | a)) = 0)
    & ((gone | g) -> (r = (adopted | a)))
    & (!(gone | g) -> (r != ALL))
  ==>
  var
    next_partial : 0..ALL;
    next_word    : 0..ALL;
  begin
    -- Registers
    history := ((history << 1) | (idle_q = ALL ? 1 : 0)) & ((1 << (DEPTH + 1)) - 1);
    drained := drained | bit(partial_q, 0);

    next_partial := 0;
    next_word := 1;
    for k: node_t do
      if own_delayed(k) & children_idle(k) then
        next_partial := next_partial | (1 << k);
      end;
      if k != 0 then
        if bit(word_q, parent(k)) then
          next_word := next_word | (1 << k);
        end;
      end;
    end;

    for k: node_t do
      if delay(k) > 0 then
        delay_q[k] := ((delay_q[k] << 1) | ((idle_q >> k) & 1)) & ((1 << delay(k)) - 1);
      end;
    end;
    idle_q := raw;
    partial_q := next_partial;
    word_q := next_word;

    -- Inputs of the next cycle
    cycle := inc(cycle);
    if gone then
      since_gone := inc(since_gone);
    end;
    gone := gone | g;
    adopted := adopted | a;
    raw := r;
  end;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------
-- The root's result is the AND of every node's registered flag DEPTH + 1
-- cycles earlier
invariant "root result is one snapshot"
  (bit(partial_q, 0) = (((history >> DEPTH) & 1) = 1));

invariant "word reaches depth d in cycle d + 1"
  forall k: node_t do
    bit(word_q, k) = (cycle >= depth(k) + 1)
  end;

invariant "drained only after the old set is empty"
  drained -> (gone & since_gone >= DEPTH + 3);

-- The budget of the specification, from the later of the flip and the last
-- ejection, which is one cycle before the old set is gone
invariant "drained within the budget"
  (gone & cycle >= BOUND & since_gone + 1 >= BOUND) -> drained;

-- The two paths of the plan: 2D + 5 cycles from the flip and D + 4 from the
-- last ejection
invariant "drained within the plan's paths"
  (gone & cycle >= 2 * DEPTH + 5 & since_gone + 1 >= DEPTH + 4) -> drained;

cover "flip path needs all its cycles"
  !drained & gone & cycle = 2 * DEPTH + 4 & since_gone = cycle;

cover "ejection path needs all its cycles"
  !drained & gone & since_gone + 1 = DEPTH + 3 & cycle >= 2 * DEPTH + 5;
