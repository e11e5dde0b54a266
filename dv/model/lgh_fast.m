-- ----------------------------------------------------------------------------
-- lgh_fast.m
-- Commit window of a load on the fast path
-- ----------------------------------------------------------------------------

-- One load L is issued in cycle 0 and reads the array in LT (cycle 1). Its
-- result leaves in cycle 3 on the fast path or in cycle 4 on the slow path,
-- and its writeback reaches the LQ in LE (cycle 4). An older store S of the
-- same hart, to L's bytes, has its address in SM in one chosen cycle, and an
-- update-pipe broadcast of L's line comes in one chosen cycle or never. The
-- core commits S no earlier than the second cycle after its SM (its
-- completion report comes in SW), commits L only after S, no earlier than
-- COMMIT_WAIT cycles after L's result and never in a cycle in which L's
-- squash is reported, and flushes L in any cycle of the report. Marks follow
-- the LQ rules: a broadcast met in LM, LW or LE travels with the writeback
-- and is reported from the cycle after LE, and a broadcast that finds L in
-- the LQ is reported two cycles later. A broadcast or an SM store in L's LT
-- cycle replays L (the same-row rule and the SM bypass). Other harts, data
-- values and the exempt oldest load are left out, because the two rules
-- checked here only need the cycle of each event.

const
  HORIZON       : 10;
  COMMIT_WAIT   : 2;
  FAST_UNMARKED : true;

type
  Cycle     : 0..HORIZON;
  LoadState : enum { L_FLIGHT, L_RESULT, L_COMMITTED, L_SQUASHED, L_REPLAYED };
  Path      : enum { P_NONE, P_FAST, P_SLOW };

var
  -- events, fixed at start (0: the store's address was known before LT, or
  -- no broadcast)
  store_sm   : Cycle;
  inv_at     : Cycle;

  -- load and core
  now        : Cycle;
  load       : LoadState;
  path       : Path;
  result_at  : Cycle;
  commit_at  : Cycle;
  pipe_mark  : boolean;
  held_mark  : Cycle;
  store_done : boolean;

  -- cover flags
  fast_committed : boolean;
  slow_committed : boolean;
  fast_squashed  : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function reporting() : boolean;
begin
  return (pipe_mark & now >= 5) | (held_mark != 0 & now >= held_mark + 2);
end;

-- A store address or a broadcast that meets L in the given cycle
procedure meet(at : Cycle);
begin
  if at = 1 then
    load := L_REPLAYED;
  elsif at <= 4 then
    pipe_mark := true;
  elsif held_mark = 0 then
    held_mark := at;
  endif;
end;

-- ----------------------------------------------------------------------------
-- One cycle
-- ----------------------------------------------------------------------------

ruleset fast : boolean; commit_store : boolean; commit_load : boolean; flush : boolean do
rule "clock"
  now < HORIZON
  & (load = L_FLIGHT | load = L_RESULT)
  & (!fast | now = 2)
==>
begin
  -- Events of the cycle
  if store_sm = now & now > 0 then
    meet(now);
  endif;
  if inv_at = now & now > 0 & load != L_REPLAYED then
    meet(now);
  endif;

  if load != L_REPLAYED then
    -- Path chosen in LM; a load marked by then stays on the slow path
    if now = 2 then
      if fast & !(FAST_UNMARKED & pipe_mark) then
        path := P_FAST;
      else
        path := P_SLOW;
      endif;
    endif;

    -- Result on the port
    if (path = P_FAST & now = 3) | (path = P_SLOW & now = 4) then
      load := L_RESULT;
      result_at := now;
    endif;

    -- Commit, the store first, and flush
    if commit_store & !store_done & (store_sm = 0 | now >= store_sm + 2) then
      store_done := true;
    endif;
    if commit_load & store_done & load = L_RESULT & now >= result_at + COMMIT_WAIT
       & !reporting() then
      load := L_COMMITTED;
      commit_at := now;
      if path = P_FAST then fast_committed := true; else slow_committed := true; endif;
    elsif flush & reporting() & load != L_COMMITTED then
      if path = P_FAST then fast_squashed := true; endif;
      load := L_SQUASHED;
    endif;
  endif;

  now := now + 1;
endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- Start and restart
-- ----------------------------------------------------------------------------

procedure reset();
begin
  now        := 0;
  load       := L_FLIGHT;
  path       := P_NONE;
  result_at  := 0;
  commit_at  := 0;
  pipe_mark  := false;
  held_mark  := 0;
  store_done := false;
end;

ruleset store_cycle : Cycle; inv_cycle : Cycle do
startstate "events"
  store_sm := store_cycle;
  inv_at   := inv_cycle;
  reset();
  fast_committed := false;
  slow_committed := false;
  fast_squashed  := false;
endstartstate;
endruleset;

rule "run again"
  now = HORIZON | !(load = L_FLIGHT | load = L_RESULT)
==>
begin
  reset();
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

-- Rule 5: a store address that reaches SM after L read the array finds L and
-- squashes it, so L never commits with the value from before the store
invariant "a load never commits past an older store whose address came after its read"
  load = L_COMMITTED -> store_sm < 2;

-- Rules 1 and 4: L commits no later than the cycle in which the answer to
-- the broadcast leaves (U5, the cycle after U4), or it is squashed
invariant "a load commits no later than the cycle after a broadcast of its line"
  (load = L_COMMITTED & inv_at >= 2) -> commit_at <= inv_at + 1;

cover "a fast result commits"
  fast_committed;

cover "a slow result commits"
  slow_committed;

cover "a fast result is squashed"
  fast_squashed;
