-- ----------------------------------------------------------------------------
-- lgh_pair.m
-- Paired SQ departures into the store buffer
-- ----------------------------------------------------------------------------

-- One hart runs four stores, each to one of two words of one of two lines.
-- Store data arrives and stores commit in any cycle. The SQ head leaves alone
-- or, under the pairing conditions, with the entry behind it. The SB has two
-- entries, coalesces into the youngest one while that one has not started to
-- drain, and drains its oldest entry through a one-stage update pipe whose
-- write may come in any later cycle or fail and rewind. A word holds the
-- number of the store that wrote it last, and 0 before any store. Splits,
-- atomics, fences, loads and other harts are left out, since the pair
-- conditions exclude the first three and forwarding is checked through the
-- value that a load would find in the SB or the array.

const
  STORES    : 4;
  LINES     : 2;
  WORDS     : 2;
  SB_DEPTH  : 2;
  PAIRS     : true;

type
  StoreId  : 1..STORES;
  Count    : 0..STORES;
  LineId   : 0..LINES-1;
  WordId   : 0..WORDS-1;
  SbIndex  : 0..SB_DEPTH-1;
  SbCount  : 0..SB_DEPTH;

  SbState  : enum { SB_OPEN, SB_DRAIN };

  SbEntry : record
    line   : LineId;
    mask   : array[WordId] of boolean;
    value  : array[WordId] of Count;
    first  : StoreId;
    last   : StoreId;
    state  : SbState;
  end;

var
  -- program, fixed at start
  store_line : array[StoreId] of LineId;
  store_word : array[StoreId] of WordId;

  -- store queue: stores up to departed have left, up to committed committed
  has_data   : array[StoreId] of boolean;
  committed  : Count;
  departed   : Count;

  -- store buffer, oldest entry at index 0
  sb         : array[SbIndex] of SbEntry;
  sb_count   : SbCount;

  -- drain in the update pipe, a copy of the entry taken at its start
  inflight   : boolean;
  drain      : SbEntry;

  -- array and the ghost count of performed stores
  memory     : array[LineId] of array[WordId] of Count;
  performed  : Count;

  -- events seen, for the cover statements
  paired         : boolean;
  paired_merge   : boolean;
  paired_alloc   : boolean;
  refused_drain  : boolean;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

-- Youngest store of the first n that writes a word, or 0
function youngest(n : Count; l : LineId; w : WordId) : Count;
var found : Count;
begin
  found := 0;
  for s : StoreId do
    if s <= n & store_line[s] = l & store_word[s] = w then
      found := s;
    endif;
  endfor;
  return found;
end;

-- The head and the store behind it may leave together
function pair_ready() : boolean;
begin
  return PAIRS & departed + 2 <= committed
         & has_data[departed + 1] & has_data[departed + 2]
         & store_line[departed + 1] = store_line[departed + 2];
end;

procedure write_word(var entry : SbEntry; s : StoreId);
begin
  entry.mask[store_word[s]]  := true;
  entry.value[store_word[s]] := s;
end;

procedure drop_oldest();
begin
  for i : SbIndex do
    if i + 1 < sb_count then
      sb[i] := sb[i + 1];
    endif;
  endfor;
  undefine sb[sb_count - 1];
  sb_count := sb_count - 1;
end;

-- ----------------------------------------------------------------------------
-- One clock cycle
-- ----------------------------------------------------------------------------

-- Every decision of the cycle reads the state at its start. The inputs are
-- the store that receives data, whether the next store commits, whether the
-- oldest SB entry starts to drain, and what the drain in flight does.
ruleset data_to : 0..STORES; commit : boolean; start : boolean; outcome : 0..2 do
rule "clock"
  (data_to = 0 | !has_data[data_to])
  & (!commit | committed < STORES)
  & (!start | (sb_count > 0 & !inflight & sb[0].state = SB_OPEN))
  & (outcome = 0 | inflight)
==>
var
  head        : StoreId;
  count       : 0..2;
  merge_ok    : boolean;
  accept      : boolean;
  youngest_at : SbIndex;
begin
  -- The drain carries the oldest entry as it was at the start of the cycle
  if start then
    drain := sb[0];
  endif;

  -- SQ hand-off, with the merge decided from the state that the drain start
  -- also reads
  if departed < committed & has_data[departed + 1] then
    head := departed + 1;
    count := pair_ready() ? 2 : 1;
    merge_ok := sb_count > 0;
    if merge_ok then
      youngest_at := sb_count - 1;
      merge_ok := sb[youngest_at].line = store_line[head]
                  & sb[youngest_at].state = SB_OPEN
                  & !(start & youngest_at = 0);
      if sb[youngest_at].line = store_line[head] & sb[youngest_at].state = SB_OPEN
         & start & youngest_at = 0 then
        refused_drain := true;
      endif;
    endif;
    accept := merge_ok | sb_count < SB_DEPTH;
    if accept then
      if count = 2 then
        assert store_line[head] = store_line[head + 1] & head + 1 <= committed
               & has_data[head + 1] "a pair leaves only under its conditions";
        paired := true;
        if merge_ok then paired_merge := true; else paired_alloc := true; endif;
      endif;
      if !merge_ok then
        youngest_at := sb_count;
        undefine sb[youngest_at];
        sb[youngest_at].line  := store_line[head];
        sb[youngest_at].state := SB_OPEN;
        sb[youngest_at].first := head;
        for w : WordId do
          sb[youngest_at].mask[w]  := false;
          sb[youngest_at].value[w] := 0;
        endfor;
        sb_count := sb_count + 1;
      endif;
      write_word(sb[youngest_at], head);
      if count = 2 then
        write_word(sb[youngest_at], head + 1);
      endif;
      sb[youngest_at].last := head + count - 1;
      departed := departed + count;
    endif;
  endif;

  -- Drain start
  if start then
    sb[0].state := SB_DRAIN;
    inflight := true;
  endif;

  -- Drain write or cancel
  if outcome = 1 then
    assert drain.first = performed + 1 "stores are performed in program order";
    assert sb[0].state = SB_DRAIN & sb[0].first = drain.first
           & sb[0].last = drain.last "the drained entry holds exactly the drained stores";
    for w : WordId do
      if drain.mask[w] then
        memory[drain.line][w] := drain.value[w];
      endif;
    endfor;
    performed := drain.last;
    drop_oldest();
    inflight := false;
    undefine drain;
  elsif outcome = 2 then
    sb[0].state := SB_OPEN;
    inflight := false;
    undefine drain;
  endif;

  -- Data and commit arrive for the next cycle
  if data_to != 0 then
    has_data[data_to] := true;
  endif;
  if commit then
    committed := committed + 1;
  endif;
endrule;
endruleset;

-- ----------------------------------------------------------------------------
-- Start and restart
-- ----------------------------------------------------------------------------

procedure reset();
begin
  for s : StoreId do has_data[s] := false; endfor;
  committed := 0;
  departed  := 0;
  undefine sb;
  sb_count  := 0;
  inflight  := false;
  undefine drain;
  for l : LineId do
    for w : WordId do
      memory[l][w] := 0;
    endfor;
  endfor;
  performed := 0;
  paired        := false;
  paired_merge  := false;
  paired_alloc  := false;
  refused_drain := false;
end;

ruleset l1 : LineId; w1 : WordId; l2 : LineId; w2 : WordId;
        l3 : LineId; w3 : WordId; l4 : LineId; w4 : WordId do
startstate "program"
  store_line[1] := l1; store_word[1] := w1;
  store_line[2] := l2; store_word[2] := w2;
  store_line[3] := l3; store_word[3] := w3;
  store_line[4] := l4; store_word[4] := w4;
  reset();
endstartstate;
endruleset;

rule "run again"
  performed = STORES
==>
begin
  reset();
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

-- Every store that left the SQ is performed or in exactly one SB entry, and
-- the entries hold consecutive stores in program order
invariant "no store is lost or duplicated"
  (sb_count = 0 -> departed = performed)
  & (sb_count > 0 -> (sb[0].first = performed + 1 & sb[sb_count - 1].last = departed
                      & forall i : SbIndex do
                          (i + 1 < sb_count -> sb[i + 1].first = sb[i].last + 1)
                        endforall));

-- The array holds the stores performed so far, in program order
invariant "the array holds a prefix of the stores"
  forall l : LineId do forall w : WordId do
    memory[l][w] = youngest(performed, l, w)
  endforall endforall;

-- A load that misses the SQ finds the youngest departed store of each word
-- in the youngest SB entry holding the word, or else in the array
invariant "the SB or the array holds the youngest departed store"
  forall l : LineId do forall w : WordId do
    (exists i : SbIndex do i < sb_count & sb[i].line = l & sb[i].mask[w] endexists
       -> exists i : SbIndex do
            i < sb_count & sb[i].line = l & sb[i].mask[w]
            & sb[i].value[w] = youngest(departed, l, w)
            & forall j : SbIndex do
                (j > i & j < sb_count -> !(sb[j].line = l & sb[j].mask[w]))
              endforall
          endexists)
    & (!(exists i : SbIndex do i < sb_count & sb[i].line = l & sb[i].mask[w] endexists)
       -> memory[l][w] = youngest(departed, l, w))
  endforall endforall;

liveness "every store is performed"
  performed = STORES;

cover "a pair leaves the SQ"
  paired;

cover "a pair coalesces into the youngest entry"
  paired_merge;

cover "a pair takes a new entry"
  paired_alloc;

cover "a store meets the youngest entry starting to drain"
  refused_drain;
