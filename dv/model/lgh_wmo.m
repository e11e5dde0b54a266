-- ----------------------------------------------------------------------------
-- lgh_wmo.m
-- Load squash decision of RVWMO and TSO modes
-- ----------------------------------------------------------------------------

-- The reader hart runs three loads, each to line X, to line Y or split
-- across both, with a FENCE r,r or an acquire (the older load made LR.aq)
-- in either gap. The writer hart stores X=1, Y=1, X=2 in order. Every
-- access to a line touches the same bytes, so a line holds one version.

const
  LINE_X      : 0;
  LINE_Y      : 1;
  STORE_COUNT : 3;
  NO_LOAD     : 3;

type
  Line    : 0..1;
  LoadId  : 0..2;
  GapId   : 0..1;
  Half    : 0..1;
  Version : 0..2;
  Slot    : 0..STORE_COUNT;

  Kind      : enum { LD_X, LD_Y, SPLIT_XY, SPLIT_YX };
  Order     : enum { GAP_NONE, GAP_FENCE, GAP_ACQUIRE };
  HalfState : enum { H_IDLE, H_KNOWN, H_PARKED, H_FILLED, H_READ };

var
  -- program, fixed at start
  rvwmo      : boolean;
  kind       : array[LoadId] of Kind;
  gap        : array[GapId] of Order;

  -- reader load queue
  half       : array[LoadId] of array[Half] of HalfState;
  value      : array[LoadId] of array[Half] of Version;
  committed  : array[LoadId] of boolean;
  fence_done : array[GapId] of boolean;

  -- reader cache and MSHRs
  present    : array[Line] of boolean;
  mshr       : array[Line] of boolean;

  -- writer store buffer, performed stores so far
  writer_pc  : Slot;

-- ----------------------------------------------------------------------------
-- Program
-- ----------------------------------------------------------------------------

function split(i : LoadId) : boolean;
begin
  return kind[i] = SPLIT_XY | kind[i] = SPLIT_YX;
end;

function halves(i : LoadId) : 1..2;
begin
  if split(i) then return 2; endif;
  return 1;
end;

function line_of(i : LoadId; h : Half) : Line;
begin
  switch kind[i]
  case LD_X:     return LINE_X;
  case LD_Y:     return LINE_Y;
  case SPLIT_XY: if h = 0 then return LINE_X; endif; return LINE_Y;
  else           if h = 0 then return LINE_Y; endif; return LINE_X;
  endswitch;
end;

function acquire(i : LoadId) : boolean;
begin
  if i = 2 then return false; endif;
  return gap[i] = GAP_ACQUIRE;
end;

function store_line(pc : Slot) : Line;
begin
  if pc = 1 then return LINE_Y; endif;
  return LINE_X;
end;

function memory(l : Line) : Version;
begin
  if l = LINE_X then
    if writer_pc >= 3 then return 2; endif;
    if writer_pc >= 1 then return 1; endif;
    return 0;
  endif;
  if writer_pc >= 2 then return 1; endif;
  return 0;
end;

-- ----------------------------------------------------------------------------
-- Load queue facts
-- ----------------------------------------------------------------------------

function read_done(s : HalfState) : boolean;
begin
  return s = H_READ;
end;

function armed(s : HalfState) : boolean;
begin
  return s = H_FILLED | s = H_READ;
end;

function finished(i : LoadId) : boolean;
begin
  if !read_done(half[i][0]) then return false; endif;
  return !split(i) | read_done(half[i][1]);
end;

-- Value as the squash rule sees it
function has_value(i : LoadId) : boolean;
begin
  if committed[i] then return true; endif;
  for h : Half do
    if h < halves(i) & half[i][h] != H_READ then return false; endif;
  endfor;
  return true;
end;

function address_known(i : LoadId) : boolean;
begin
  if half[i][0] = H_IDLE then return false; endif;
  return !split(i) | half[i][1] != H_IDLE;
end;

function touches(i : LoadId; l : Line) : boolean;
begin
  for h : Half do
    if h < halves(i) & line_of(i, h) = l then return true; endif;
  endfor;
  return false;
end;

function armed_on(i : LoadId; l : Line) : boolean;
begin
  if committed[i] then return false; endif;
  for h : Half do
    if h < halves(i) then
      if line_of(i, h) = l & armed(half[i][h]) then return true; endif;
    endif;
  endfor;
  return false;
end;

function older_committed(i : LoadId) : boolean;
begin
  for j : LoadId do
    if j < i & !committed[j] then return false; endif;
  endfor;
  return true;
end;

function older_fence_open(i : LoadId) : boolean;
begin
  for g : GapId do
    if g < i & gap[g] = GAP_FENCE & !fence_done[g] then return true; endif;
  endfor;
  return false;
end;

function older_acquire_open(i : LoadId) : boolean;
begin
  for j : LoadId do
    if j < i & acquire(j) & !committed[j] then return true; endif;
  endfor;
  return false;
end;

function all_committed() : boolean;
begin
  for i : LoadId do
    if !committed[i] then return false; endif;
  endfor;
  return true;
end;

-- ----------------------------------------------------------------------------
-- Squash decision
-- ----------------------------------------------------------------------------

-- Rules 1 and 2 of the ordering section
function tso_squashes(i : LoadId; l : Line) : boolean;
begin
  if !armed_on(i, l) then return false; endif;
  return !older_committed(i) | older_fence_open(i) | older_acquire_open(i);
end;

function blocks(j : LoadId; l : Line) : boolean;
begin
  return !has_value(j) & (!address_known(j) | touches(j, l));
end;

-- Squash rule of RVWMO mode
function rvwmo_squashes(i : LoadId; l : Line) : boolean;
begin
  if !armed_on(i, l) then return false; endif;
  if older_fence_open(i) | older_acquire_open(i) then return true; endif;
  for j : LoadId do
    if j < i & blocks(j, l) then return true; endif;
  endfor;
  return false;
end;

procedure clear_load(i : LoadId);
begin
  half[i][0] := H_IDLE;
  undefine value[i][0];
  if split(i) then
    half[i][1] := H_IDLE;
  else
    undefine half[i][1];
  endif;
  undefine value[i][1];
  committed[i] := false;
end;

-- The core refetches from the oldest squashed load
procedure squash_from(first : 0..NO_LOAD);
begin
  for i : LoadId do
    if i >= first then
      assert !committed[i] "squash of a committed load";
      clear_load(i);
    endif;
  endfor;
end;

-- Invalidation or eviction of the reader's copy
procedure lose_line(l : Line);
var tso_first   : 0..NO_LOAD;
var rvwmo_first : 0..NO_LOAD;
begin
  tso_first := NO_LOAD;
  rvwmo_first := NO_LOAD;
  for i : LoadId do
    assert (rvwmo_squashes(i, l) -> tso_squashes(i, l))
      "RVWMO mode squashes a load that TSO mode keeps";
    if tso_squashes(i, l) & tso_first = NO_LOAD then tso_first := i; endif;
    if rvwmo_squashes(i, l) & rvwmo_first = NO_LOAD then rvwmo_first := i; endif;
  endfor;

  if rvwmo then
    squash_from(rvwmo_first);
  else
    squash_from(tso_first);
  endif;
  present[l] := false;
end;

-- ----------------------------------------------------------------------------
-- Allowed outcomes
-- ----------------------------------------------------------------------------

-- Slots of the global memory order in which a read of version v of line l
-- can take place, counted in writer stores performed before it
function first_slot(l : Line; v : Version) : Slot;
begin
  if l = LINE_X then
    if v = 0 then return 0; endif;
    if v = 1 then return 1; endif;
    return 3;
  endif;
  if v = 0 then return 0; endif;
  return 2;
end;

function last_slot(l : Line; v : Version) : Slot;
begin
  if l = LINE_X then
    if v = 0 then return 0; endif;
    if v = 1 then return 2; endif;
    return 3;
  endif;
  if v = 0 then return 1; endif;
  return 3;
end;

function fence_between(j : LoadId; i : LoadId) : boolean;
begin
  for g : GapId do
    if j <= g & g < i & gap[g] = GAP_FENCE then return true; endif;
  endfor;
  return false;
end;

-- Preserved program order between two reads, the first older. RVWMO orders
-- same-line reads (CoRR), reads across a FENCE r,r and reads after an
-- acquire, and leaves the two halves of a split load unordered.
function ordered(j : LoadId; hj : Half; i : LoadId; hi : Half; tso : boolean) : boolean;
begin
  if tso then return true; endif;
  if line_of(j, hj) = line_of(i, hi) then return true; endif;
  if j = i then return false; endif;
  return acquire(j) | fence_between(j, i);
end;

-- The outcome is allowed when every read can be placed in the global memory
-- order after the store it read and before the next store to its line,
-- after every read ordered before it. Placing each read at its earliest slot
-- in program order decides this.
function allowed(tso : boolean) : boolean;
var slot : array[LoadId] of array[Half] of Slot;
var t    : Slot;
begin
  for i : LoadId do
    for h : Half do
      if h < halves(i) then
        t := first_slot(line_of(i, h), value[i][h]);
        for j : LoadId do
          for hj : Half do
            if hj < halves(j) & (j < i | (j = i & hj < h)) then
              if ordered(j, hj, i, h, tso) & slot[j][hj] > t then
                t := slot[j][hj];
              endif;
            endif;
          endfor;
        endfor;
        if t > last_slot(line_of(i, h), value[i][h]) then return false; endif;
        slot[i][h] := t;
      endif;
    endfor;
  endfor;
  return true;
end;

-- ----------------------------------------------------------------------------
-- Reader
-- ----------------------------------------------------------------------------

function may_issue(i : LoadId; h : Half) : boolean;
begin
  if committed[i] | acquire(i) | h >= halves(i) then return false; endif;
  return h = 0 | read_done(half[i][0]);
end;

ruleset i : LoadId; h : Half do

  rule "translate"
    may_issue(i, h) & half[i][h] = H_IDLE
  ==>
  begin
    half[i][h] := H_KNOWN;
  end;

  rule "read hit"
    may_issue(i, h) & half[i][h] = H_KNOWN & present[line_of(i, h)]
  ==>
  begin
    half[i][h] := H_READ;
    value[i][h] := memory(line_of(i, h));
  end;

  -- Allocates the MSHR or merges on the one in flight
  rule "miss"
    may_issue(i, h) & half[i][h] = H_KNOWN & !present[line_of(i, h)]
  ==>
  begin
    half[i][h] := H_PARKED;
    mshr[line_of(i, h)] := true;
  end;

  rule "complete after fill"
    may_issue(i, h) & half[i][h] = H_FILLED
  ==>
  begin
    half[i][h] := H_READ;
  end;

  rule "give up fill"
    may_issue(i, h) & half[i][h] = H_FILLED
  ==>
  begin
    half[i][h] := H_KNOWN;
    undefine value[i][h];
  end;
endruleset;

ruleset i : LoadId do

  rule "commit"
    !committed[i] & !acquire(i) & finished(i) & older_committed(i)
    & !older_fence_open(i)
  ==>
  begin
    committed[i] := true;
  end;

  -- LR.aq performs at commit and completes at once
  rule "acquire performs"
    !committed[i] & acquire(i) & older_committed(i) & !older_fence_open(i)
  ==>
  begin
    half[i][0] := H_READ;
    value[i][0] := memory(line_of(i, 0));
    committed[i] := true;
  end;
endruleset;

ruleset g : GapId do
  rule "fence completes"
    gap[g] = GAP_FENCE & !fence_done[g] & older_committed(g + 1)
  ==>
  begin
    fence_done[g] := true;
  end;
endruleset;

ruleset l : Line do

  -- Every load parked on the MSHR reads the line as installed
  rule "install"
    mshr[l] & !all_committed()
  ==>
  begin
    present[l] := true;
    mshr[l] := false;
    for i : LoadId do
      for h : Half do
        if h < halves(i) then
          if line_of(i, h) = l & half[i][h] = H_PARKED then
            half[i][h] := H_FILLED;
            value[i][h] := memory(l);
          endif;
        endif;
      endfor;
    endfor;
  end;

  rule "evict"
    present[l] & !all_committed()
  ==>
  begin
    lose_line(l);
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Writer
-- ----------------------------------------------------------------------------

-- The store's Inv reaches the reader before the store is performed
rule "store performs"
  writer_pc < STORE_COUNT
==>
begin
  if present[store_line(writer_pc)] then
    lose_line(store_line(writer_pc));
  endif;
  writer_pc := writer_pc + 1;
end;

-- ----------------------------------------------------------------------------
-- Start and restart
-- ----------------------------------------------------------------------------

procedure reset();
begin
  for i : LoadId do clear_load(i); endfor;
  for g : GapId do fence_done[g] := false; endfor;
  for l : Line do
    present[l] := false;
    mshr[l] := false;
  endfor;
  writer_pc := 0;
end;

-- A program holds at most one split load, so a second split load becomes a
-- load of its first half's line. An acquire is only placed on a load that is
-- not split, because a misaligned LR faults, so a split load given an
-- acquire gets a fence instead. The duplicate programs merge.
ruleset mode : boolean; k0 : Kind; k1 : Kind; k2 : Kind; g0 : Order; g1 : Order do
  startstate "program"
  begin
    rvwmo := mode;
    kind[0] := k0;
    kind[1] := k1;
    kind[2] := k2;
    for i : LoadId do
      for j : LoadId do
        if j < i & split(j) & kind[i] = SPLIT_XY then kind[i] := LD_X; endif;
        if j < i & split(j) & kind[i] = SPLIT_YX then kind[i] := LD_Y; endif;
      endfor;
    endfor;
    gap[0] := g0;
    gap[1] := g1;
    for g : GapId do
      if gap[g] = GAP_ACQUIRE & split(g) then gap[g] := GAP_FENCE; endif;
    endfor;
    reset();
  end;
endruleset;

rule "run again"
  all_committed() & writer_pc = STORE_COUNT
==>
begin
  reset();
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "RVWMO mode returns an outcome that RVWMO allows"
  (rvwmo & all_committed()) -> allowed(false);

invariant "TSO mode returns an outcome that TSO allows"
  (!rvwmo & all_committed()) -> allowed(true);

-- The second half reads after the first, so the first half can be older but
-- never newer than the second, in both modes
invariant "a split load never returns a first half newer than its second"
  forall i : LoadId do
    (committed[i] & split(i))
    -> first_slot(line_of(i, 0), value[i][0]) <= last_slot(line_of(i, 1), value[i][1])
  endforall;

-- Message passing without a fence: ld y returns the new value and ld x the
-- old one, which only the RVWMO relaxation allows
cover "RVWMO mode shows MP with r1=1 and r2=0"
  rvwmo & kind[0] = LD_Y & kind[1] = LD_X & gap[0] = GAP_NONE
  & all_committed() & value[0][0] = 1 & value[1][0] = 0;
