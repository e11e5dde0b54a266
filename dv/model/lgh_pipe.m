-- ----------------------------------------------------------------------------
-- lgh_pipe.m
-- Cycle model of the update pipe, load queue and store buffer
-- ----------------------------------------------------------------------------

-- Lines A and C share set 0, lines B and D share set 1, one way per set.
-- This hart stores A then B, and loads D then C.
-- The other hart stores C then D, and loads B then A.

const
  LINE_A     : 0;
  LINE_B     : 1;
  LINE_C     : 2;
  LINE_D     : 3;
  SB_DEPTH   : 2;
  LOAD_COUNT : 2;
  POISON     : 2;
  SCRUBS     : false;

type
  Line     : 0..3;
  SetIndex : 0..1;
  Data     : 0..2;
  SbIndex  : 0..SB_DEPTH;
  LoadId   : 0..LOAD_COUNT-1;

  ArrayState : enum { ARR_I, ARR_S, ARR_E, ARR_M };
  OpKind     : enum { OP_SNOOP, OP_INSTALL, OP_DRAIN, OP_SCRUB };
  SnoopKind  : enum { SNP_NONE, INV, FWD_GETS, FWD_GETM };
  Grant      : enum { GRANT_NONE, GRANT_S, GRANT_E, GRANT_M };
  ReqKind    : enum { REQ_NONE, GETS, GETM };
  DirState   : enum { DIR_I, DIR_S, DIR_O };
  LoadState  : enum { LD_WAIT, LD_DONE, LD_COMMITTED };

  Way : record
    state : ArrayState;
    tag   : Line;
    data  : Data;
  end;

  Op : record
    valid : boolean;
    kind  : OpKind;
    line  : Line;
    snoop : SnoopKind;
    entry : SbIndex;
    hit   : boolean;
    data  : Data;
    drop  : boolean;
  end;

  Mshr : record
    request : ReqKind;
    grant   : Grant;
    fill    : Data;
  end;

  Load : record
    state : LoadState;
    value : Data;
  end;

var
  -- this hart
  way       : array[SetIndex] of Way;
  pipe      : array[0..5] of Op;
  mshr      : array[Line] of Mshr;
  sb_head   : SbIndex;
  sb_issue  : SbIndex;
  sb_wait   : boolean;
  lq        : array[LoadId] of Load;

  -- home and the other hart
  dir       : array[Line] of DirState;
  busy      : array[Line] of boolean;
  memory    : array[Line] of Data;
  snoop     : array[Line] of SnoopKind;
  writer_pc : 0..2;
  reader_pc : 0..2;
  reader_b  : Data;

-- ----------------------------------------------------------------------------
-- Helpers
-- ----------------------------------------------------------------------------

function set_of(l : Line) : SetIndex;
begin
  return l % 2;
end;

function sb_line(i : SbIndex) : Line;
begin
  if i = 0 then return LINE_A; endif;
  return LINE_B;
end;

function load_line(i : LoadId) : Line;
begin
  if i = 0 then return LINE_D; endif;
  return LINE_C;
end;

function present(l : Line) : boolean;
begin
  return way[set_of(l)].state != ARR_I & way[set_of(l)].tag = l;
end;

function owned(l : Line) : boolean;
begin
  return present(l)
         & (way[set_of(l)].state = ARR_E | way[set_of(l)].state = ARR_M);
end;

function in_pipe(k : OpKind; l : Line; first : 0..5) : boolean;
begin
  for s := first to 5 do
    if pipe[s].valid & pipe[s].kind = k & pipe[s].line = l then
      return true;
    endif;
  endfor;
  return false;
end;

function victim_barred(l : Line) : boolean;
var s : SetIndex;
begin
  s := set_of(l);
  return way[s].state != ARR_I & way[s].tag != l
         & mshr[way[s].tag].request != REQ_NONE;
end;

-- From its U2 victim decision an install owns the victim line, which counts
-- as a writeback in flight, so no new request for it starts. A scrub of a
-- clean line names it in U2 before its data check is known, and keeps it
-- named after U3 only when it drops the line.
function victim_in_flight(l : Line) : boolean;
begin
  for stage := 3 to 4 do
    if pipe[stage].valid & pipe[stage].kind = OP_INSTALL
       & pipe[stage].line != l & set_of(pipe[stage].line) = set_of(l)
       & present(l) then
      return true;
    endif;
  endfor;
  if pipe[3].valid & pipe[3].kind = OP_SCRUB & pipe[3].hit & pipe[3].line = l then
    return true;
  endif;
  if pipe[4].valid & pipe[4].kind = OP_SCRUB & pipe[4].drop & pipe[4].line = l then
    return true;
  endif;
  return false;
end;

-- Same-set interlock on admission to U1. It is evaluated after the advance,
-- so stages 2 to 5 hold what was in U1 to U4 in the admission cycle.
function interlocked(l : Line) : boolean;
begin
  for s := 2 to 5 do
    if pipe[s].valid & set_of(pipe[s].line) = set_of(l) then
      return true;
    endif;
  endfor;
  return false;
end;

procedure clear_op(s : 0..5);
begin
  pipe[s].valid := false;
  undefine pipe[s].kind;
  undefine pipe[s].line;
  undefine pipe[s].snoop;
  undefine pipe[s].entry;
  undefine pipe[s].hit;
  undefine pipe[s].data;
  undefine pipe[s].drop;
end;

function oldest_waiting_load() : 0..LOAD_COUNT;
begin
  for i : LoadId do
    if lq[i].state != LD_COMMITTED then return i; endif;
  endfor;
  return LOAD_COUNT;
end;

-- Rules 1 and 2 of the ordering section
procedure squash_broadcast(l : Line);
var oldest : 0..LOAD_COUNT;
var hit    : boolean;
begin
  oldest := oldest_waiting_load();
  hit := false;
  for i : LoadId do
    if lq[i].state = LD_DONE & load_line(i) = l & i != oldest then
      hit := true;
    endif;
    if hit & lq[i].state = LD_DONE then
      lq[i].state := LD_WAIT;
      undefine lq[i].value;
    endif;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Pipe stages
-- ----------------------------------------------------------------------------

-- U2 decisions, including the drain cancel-and-rewind
procedure stage_u2();
var l : Line;
var s : SetIndex;
begin
  if pipe[2].valid then
    l := pipe[2].line;
    if pipe[2].kind = OP_DRAIN then
      if !owned(l) then
        for s := 0 to 1 do
          if pipe[s].valid & pipe[s].kind = OP_DRAIN then
            clear_op(s);
          endif;
        endfor;
        sb_issue := pipe[2].entry;
        if pipe[2].entry = sb_head then
          sb_wait := true;
        endif;
        clear_op(2);
      endif;
    elsif pipe[2].kind = OP_INSTALL & victim_barred(l) then
      -- Victim choice skips a line with a request outstanding, and with one
      -- way there is nothing else, so the install retries from U0.
      clear_op(2);
    elsif pipe[2].kind = OP_SCRUB then
      -- A clean line with no request outstanding is named in U2, and the
      -- scrub finds an uncorrectable word in it. The drop takes effect from
      -- U3.
      s := set_of(l);
      pipe[2].hit := (way[s].state = ARR_S | way[s].state = ARR_E)
                     & mshr[way[s].tag].request = REQ_NONE;
      pipe[2].drop := pipe[2].hit;
      if pipe[2].hit then
        pipe[2].line := way[s].tag;
      endif;
    endif;
  endif;
end;

-- U4 writes tags, state and data and broadcasts lost lines
procedure stage_u4();
var l : Line;
var s : SetIndex;
var g : Grant;
begin
  if pipe[4].valid then
    l := pipe[4].line;
    s := set_of(l);
    if pipe[4].kind = OP_DRAIN then
      assert present(l) & owned(l) "drain writes a line without permission";
      way[s].data := 1;
      way[s].state := ARR_M;
      assert pipe[4].entry = sb_head "store performed out of order";
      sb_head := sb_head + 1;

    elsif pipe[4].kind = OP_SCRUB then
      -- A clean line with a word it cannot correct leaves with PutS or PutE
      if pipe[4].drop then
        assert present(l) & (way[s].state = ARR_S | way[s].state = ARR_E)
               "scrub drops a line it does not hold clean";
        assert mshr[l].request = REQ_NONE "scrub drops a line with a request outstanding";
        way[s].state := ARR_I;
        undefine way[s].tag;
        undefine way[s].data;
        dir[l] := DIR_I;
        squash_broadcast(l);
      endif;

    elsif pipe[4].kind = OP_SNOOP then
      if present(l) then
        if pipe[4].snoop = FWD_GETS then
          way[s].state := ARR_S;
        else
          way[s].state := ARR_I;
          undefine way[s].tag;
          undefine way[s].data;
          squash_broadcast(l);
        endif;
      endif;

    else
      -- Victim leaves with its writeback in the same write
      if way[s].state != ARR_I & way[s].tag != l then
        if way[s].state = ARR_M then
          memory[way[s].tag] := way[s].data;
        endif;
        dir[way[s].tag] := DIR_I;
        squash_broadcast(way[s].tag);
      endif;
      g := mshr[l].grant;
      way[s].tag := l;
      way[s].data := mshr[l].fill;
      if g = GRANT_S then
        way[s].state := ARR_S;
      elsif g = GRANT_E then
        way[s].state := ARR_E;
      else
        way[s].state := ARR_M;
        -- The install performs the SB head's store in the same operation
        if sb_head < SB_DEPTH & sb_line(sb_head) = l then
          way[s].data := 1;
          -- A drain of the same entry behind it would write the store twice
          for stage := 0 to 3 do
            if pipe[stage].valid & pipe[stage].kind = OP_DRAIN
               & pipe[stage].entry = sb_head then
              clear_op(stage);
            endif;
          endfor;
          sb_head := sb_head + 1;
          sb_wait := false;
          if sb_issue < sb_head then sb_issue := sb_head; endif;
        endif;
      endif;
    endif;
  endif;
end;

-- U5 answers the snoop or sends CompAck
procedure stage_u5();
var l : Line;
begin
  if pipe[5].valid then
    l := pipe[5].line;
    if pipe[5].kind = OP_SNOOP then
      if pipe[5].snoop = FWD_GETS then
        if dir[l] = DIR_O then
          assert present(l) "FwdGetS to an owner without the line";
          memory[l] := way[set_of(l)].data;
          dir[l] := DIR_S;
        endif;
      else
        if pipe[5].snoop = FWD_GETM & pipe[5].hit then
          memory[l] := pipe[5].data;
        endif;
        dir[l] := DIR_I;
      endif;
      snoop[l] := SNP_NONE;
    elsif pipe[5].kind = OP_INSTALL then
      busy[l] := false;
      mshr[l].request := REQ_NONE;
      mshr[l].grant := GRANT_NONE;
      undefine mshr[l].fill;
    endif;
  endif;
end;

-- U0 picks snoops first, then installs, then the next SB drain, then a scrub
procedure stage_u0_pick(snoop_line : 0..4; install_line : 0..4; scrub : boolean);
begin
  if !pipe[0].valid then
    if snoop_line < 4 then
      pipe[0].valid := true;
      pipe[0].kind := OP_SNOOP;
      pipe[0].line := snoop_line;
      pipe[0].snoop := snoop[snoop_line];
    elsif install_line < 4 then
      pipe[0].valid := true;
      pipe[0].kind := OP_INSTALL;
      pipe[0].line := install_line;
    elsif sb_issue < SB_DEPTH & !sb_wait then
      pipe[0].valid := true;
      pipe[0].kind := OP_DRAIN;
      pipe[0].line := sb_line(sb_issue);
      pipe[0].entry := sb_issue;
      sb_issue := sb_issue + 1;
    elsif scrub then
      pipe[0].valid := true;
      pipe[0].kind := OP_SCRUB;
      pipe[0].line := LINE_B;
    endif;
  endif;
end;

function snoop_eligible(l : Line) : boolean;
begin
  return snoop[l] != SNP_NONE & !in_pipe(OP_SNOOP, l, 0);
end;

function install_eligible(l : Line) : boolean;
begin
  return mshr[l].grant != GRANT_NONE & !in_pipe(OP_INSTALL, l, 0)
         & !victim_barred(l);
end;

function any_snoop() : boolean;
begin
  for l : Line do
    if snoop_eligible(l) then return true; endif;
  endfor;
  return false;
end;

function any_install() : boolean;
begin
  for l : Line do
    if install_eligible(l) then return true; endif;
  endfor;
  return false;
end;

-- A load in LT replays when U4 writes a tag of its set in the same cycle,
-- because the tag RAM row it reads is undefined.
procedure load_read(i : LoadId; tag_write_set : 0..2);
var l : Line;
begin
  l := load_line(i);

  -- Row under write reads as poison
  if tag_write_set = set_of(l) then
    lq[i].state := LD_DONE;
    lq[i].value := POISON;
  elsif present(l) then
    lq[i].state := LD_DONE;
    lq[i].value := way[set_of(l)].data;
  endif;

  -- Replay on a tag write to the same set
  if tag_write_set = set_of(l) then
    lq[i].state := LD_WAIT;
    undefine lq[i].value;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Clock
-- ----------------------------------------------------------------------------

function scrub_allowed() : boolean;
begin
  for s := 0 to 5 do
    if pipe[s].valid & pipe[s].kind = OP_SCRUB then return false; endif;
  endfor;
  return sb_wait & sb_head = 1 & present(LINE_B) & way[set_of(LINE_B)].state = ARR_S
         & mshr[LINE_B].request = REQ_NONE;
end;

-- The oldest load commits before the next edge once it has its value. A later
-- commit would only keep the next load squashable for longer.
function commit_ready() : boolean;
var oldest : 0..LOAD_COUNT;
begin
  oldest := oldest_waiting_load();
  return oldest < LOAD_COUNT & lq[oldest].state = LD_DONE;
end;

-- One rule per cycle; the parameters choose which loads issue, which snoop
-- is oldest, which grant installs, and whether a scrub starts. A scrub reads
-- B while B is in S, no scrub is in the pipe and the SB waits for ownership
-- of B, which is when an Upgrade of B can start beside it.
ruleset load_mask : 0..3; snoop_line : 0..4; install_line : 0..4; scrub : boolean do
  rule "cycle"
    (snoop_line = 4 -> !any_snoop())
    & (snoop_line < 4 -> snoop_eligible(snoop_line))
    & (install_line = 4 -> !any_install())
    & (install_line < 4 -> install_eligible(install_line))
    & ((load_mask & 1) != 0 -> lq[0].state = LD_WAIT)
    & ((load_mask & 2) != 0 -> lq[1].state = LD_WAIT)
    & !commit_ready()
    & (scrub -> SCRUBS & scrub_allowed())
  ==>
  var tag_write_set : 0..2;
  begin
    tag_write_set := 2;
    if pipe[4].valid & pipe[4].kind = OP_INSTALL then
      tag_write_set := set_of(pipe[4].line);
    endif;

    -- FwdGetM data read before U4 invalidates the line
    if pipe[4].valid & pipe[4].kind = OP_SNOOP & pipe[4].snoop = FWD_GETM then
      pipe[4].hit := present(pipe[4].line);
      if pipe[4].hit then
        pipe[4].data := way[set_of(pipe[4].line)].data;
      endif;
    endif;

    for i : LoadId do
      if (load_mask & (i + 1)) != 0 then
        load_read(i, tag_write_set);
      endif;
    endfor;

    stage_u5();
    stage_u4();
    stage_u2();

    -- Advance
    pipe[5] := pipe[4];
    pipe[4] := pipe[3];
    pipe[3] := pipe[2];
    pipe[2] := pipe[1];
    clear_op(1);
    if pipe[0].valid & !interlocked(pipe[0].line) then
      pipe[1] := pipe[0];
      clear_op(0);
    endif;
    stage_u0_pick(snoop_line, install_line, scrub);

    -- Head found its line again
    if sb_wait & sb_head < SB_DEPTH then
      if owned(sb_line(sb_head)) then sb_wait := false; endif;
    endif;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- This hart, between clock edges
-- ----------------------------------------------------------------------------

ruleset i : LoadId do
  rule "commit load"
    lq[i].state = LD_DONE & oldest_waiting_load() = i
  ==>
  begin
    assert lq[i].value != POISON "load commits a value read during a write of its row";
    lq[i].state := LD_COMMITTED;
    if i = 1 then
      assert !(lq[0].value = 1 & lq[1].value = 0) "MP: D new then C old";
      undefine lq[0].value;
      undefine lq[1].value;
    endif;
  end;

  rule "load miss request"
    lq[i].state = LD_WAIT & !present(load_line(i))
    & mshr[load_line(i)].request = REQ_NONE & !victim_in_flight(load_line(i))
  ==>
  begin
    mshr[load_line(i)].request := GETS;
  end;
endruleset;

-- A prefetch of B lets B be owned while A is not. It is issued only while
-- the store buffer is not empty, because later it adds no new order.
rule "prefetch"
  sb_head < SB_DEPTH & !present(LINE_B) & mshr[LINE_B].request = REQ_NONE
  & !victim_in_flight(LINE_B)
==>
begin
  mshr[LINE_B].request := GETS;
end;

ruleset e : 0..SB_DEPTH-1 do

  rule "ownership request"
    sb_wait & e >= sb_head & !owned(sb_line(e))
    & mshr[sb_line(e)].request = REQ_NONE & !victim_in_flight(sb_line(e))
  ==>
  begin
    mshr[sb_line(e)].request := GETM;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Home and the other hart
-- ----------------------------------------------------------------------------

ruleset l : Line do
  rule "home grants"
    mshr[l].request != REQ_NONE & mshr[l].grant = GRANT_NONE
    & !busy[l] & snoop[l] = SNP_NONE
  ==>
  begin
    busy[l] := true;
    mshr[l].fill := memory[l];
    if mshr[l].request = GETM then
      mshr[l].grant := GRANT_M;
      dir[l] := DIR_O;
    elsif dir[l] = DIR_I then
      mshr[l].grant := GRANT_E;
      dir[l] := DIR_O;
    else
      mshr[l].grant := GRANT_S;
      dir[l] := DIR_S;
    endif;
  end;
endruleset;

procedure remote_access(l : Line; write : boolean);
begin
  if dir[l] = DIR_O then
    if write then snoop[l] := FWD_GETM; else snoop[l] := FWD_GETS; endif;
  elsif dir[l] = DIR_S & write then
    snoop[l] := INV;
  endif;
end;

function remote_ready(l : Line; write : boolean) : boolean;
begin
  return !busy[l] & snoop[l] = SNP_NONE
         & (dir[l] = DIR_I | (dir[l] = DIR_S & !write));
end;

rule "other hart writes"
  writer_pc < 2 & !busy[LINE_C + writer_pc] & snoop[LINE_C + writer_pc] = SNP_NONE
==>
var l : Line;
begin
  l := LINE_C + writer_pc;
  if remote_ready(l, true) then
    memory[l] := 1;
    writer_pc := writer_pc + 1;
  else
    remote_access(l, true);
  endif;
end;

rule "other hart reads"
  reader_pc < 2 & !busy[LINE_B - reader_pc] & snoop[LINE_B - reader_pc] = SNP_NONE
==>
var l : Line;
begin
  l := LINE_B - reader_pc;
  if remote_ready(l, false) then
    if reader_pc = 0 then
      reader_b := memory[l];
    else
      assert !(reader_b = 1 & memory[l] = 0) "MP: B new then A old";
      undefine reader_b;
    endif;
    reader_pc := reader_pc + 1;
  else
    remote_access(l, false);
  endif;
end;

-- ----------------------------------------------------------------------------
-- Reset state and restart
-- ----------------------------------------------------------------------------

procedure reset();
begin
  for s : SetIndex do
    way[s].state := ARR_I;
    undefine way[s].tag;
    undefine way[s].data;
  endfor;
  for s := 0 to 5 do clear_op(s); endfor;
  for l : Line do
    mshr[l].request := REQ_NONE;
    mshr[l].grant := GRANT_NONE;
    undefine mshr[l].fill;
    dir[l] := DIR_I;
    busy[l] := false;
    memory[l] := 0;
    snoop[l] := SNP_NONE;
  endfor;
  for i : LoadId do
    lq[i].state := LD_WAIT;
    undefine lq[i].value;
  endfor;
  sb_head := 0;
  sb_issue := 0;
  sb_wait := false;
  writer_pc := 0;
  reader_pc := 0;
  undefine reader_b;
end;

function finished() : boolean;
begin
  for s := 0 to 5 do
    if pipe[s].valid then return false; endif;
  endfor;
  for l : Line do
    if mshr[l].request != REQ_NONE | snoop[l] != SNP_NONE then return false; endif;
  endfor;
  return sb_head = SB_DEPTH & writer_pc = 2 & reader_pc = 2
         & lq[0].state = LD_COMMITTED & lq[1].state = LD_COMMITTED;
end;

startstate
begin
  reset();
end;

rule "run again"
  finished()
==>
begin
  reset();
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "single writer"
  forall l : Line do
    owned(l) -> dir[l] = DIR_O
  endforall;

invariant "data value"
  forall l : Line do
    (present(l) & dir[l] != DIR_O) -> way[set_of(l)].data = memory[l]
  endforall;

invariant "store buffer order"
  sb_head <= sb_issue | sb_wait;

liveness "every run completes"
  finished();
