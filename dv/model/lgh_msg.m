-- ----------------------------------------------------------------------------
-- lgh_msg.m
-- Message-level model of the L1 coherence protocol
-- ----------------------------------------------------------------------------

const
  HART_COUNT         : 2;
  LINE_COUNT         : 2;
  WAY_COUNT          : 2;
  MSHR_COUNT         : 2;
  WB_COUNT           : 1;
  SNOOP_DEPTH        : 2;
  SNOOP_RESP_CREDITS : 2;
  GET_CREDITS        : 1;
  PUT_CREDITS        : 1;
  ACK_CREDITS        : 1;
  HOLD_LIMIT         : 1;
  ERROR_LIMIT        : 0;

  -- An MSHR, its line and its index, stays busy until its CompAck has left
  -- the block, not only until the install queues the CompAck.
  BUSY_UNTIL_SENT    : true;

type
  Hart  : scalarset(HART_COUNT);
  Line  : scalarset(LINE_COUNT);
  Value : scalarset(2);
  Index : 0..MSHR_COUNT-1;

  ArrayState  : enum { ARR_I, ARR_S, ARR_E, ARR_M };
  MshrState   : enum { MSHR_NONE, IS_D, IM_D, SM_A };
  Grant       : enum { GRANT_NONE, GRANT_S, GRANT_E, GRANT_M, GRANT_UPGRADE };
  WbState     : enum { WB_NONE, MI_A, EI_A, SI_A, II_A };
  ReqKind     : enum { REQ_NONE, GETS, GETM, UPGRADE, PUTM, PUTE, PUTS };
  SnoopKind   : enum { SNP_NONE, INV, FWD_GETS, FWD_GETM, SNP_ANSWERED };
  RespInKind  : enum { RIN_NONE, DATA_S, DATA_E, DATA_M, UPGRADE_ACK, PUT_ACK };
  RespOutKind : enum { ROUT_NONE, INV_ACK, SNOOP_ACK, SNOOP_DATA };
  DirState    : enum { DIR_I, DIR_S, DIR_O };
  Phase       : enum { PH_IDLE, PH_SNOOP, PH_ACKS, PH_COMPACK };

  Credit      : 0..2;

  L1Line : record
    state   : ArrayState;
    data    : Value;
    mshr    : MshrState;
    index   : Index;
    grant   : Grant;
    fill    : Value;
    wb      : WbState;
    wb_data : Value;
  end;

  L1 : record
    line               : array[Line] of L1Line;
    live               : boolean;
    amo_hold           : boolean;
    amo_line           : Line;
    resv_valid         : boolean;
    resv_line          : Line;
    hold_count         : 0..HOLD_LIMIT;
    get_credits        : Credit;
    put_credits        : Credit;
    ack_credits        : Credit;
    snoop_resp_credits : Credit;
  end;

  Request : record
    kind : ReqKind;
    tag  : Index;
    data : Value;
  end;

  RespIn : record
    kind : RespInKind;
    data : Value;
  end;

  RespOut : record
    kind  : RespOutKind;
    dirty : boolean;
    data  : Value;
  end;

  QueuedAck : record
    queued : boolean;
    tag    : Index;
  end;

  OpenIndex : record
    open : boolean;
    line : Line;
  end;

  Waiter : record
    hart : Hart;
    kind : ReqKind;
  end;

  HomeLine : record
    dir       : DirState;
    sharers   : array[Hart] of boolean;
    owner     : Hart;
    memory    : Value;
    phase     : Phase;
    requester : Hart;
    kind      : ReqKind;
    acks      : array[Hart] of boolean;
    queue     : array[0..HART_COUNT-1] of Waiter;
    queued    : 0..HART_COUNT;
  end;

var
  cache         : array[Hart] of L1;
  home          : array[Line] of HomeLine;
  snoop_credits : array[Hart] of Credit;
  last_write    : array[Line] of Value;
  errors_left   : 0..ERROR_LIMIT;

  request  : array[Hart] of array[Line] of Request;
  snoop    : array[Hart] of array[Line] of SnoopKind;
  resp_in  : array[Hart] of array[Line] of RespIn;
  resp_out : array[Hart] of array[Line] of RespOut;
  comp_ack : array[Hart] of array[Line] of QueuedAck;

  -- Get transactions that the home has taken and not yet closed by CompAck
  home_index : array[Hart] of array[Index] of OpenIndex;

-- ----------------------------------------------------------------------------
-- L1 helpers
-- ----------------------------------------------------------------------------

function valid(h : Hart; l : Line) : boolean;
begin
  return cache[h].line[l].state != ARR_I;
end;

function ways_used(h : Hart) : 0..LINE_COUNT;
var n : 0..LINE_COUNT;
begin
  n := 0;
  for l : Line do
    if valid(h, l) then n := n + 1; endif;
  endfor;
  return n;
end;

function ack_holds(h : Hart; l : Line) : boolean;
begin
  return BUSY_UNTIL_SENT & comp_ack[h][l].queued;
end;

function index_busy(h : Hart; i : Index) : boolean;
begin
  for l : Line do
    if (cache[h].line[l].mshr != MSHR_NONE & cache[h].line[l].index = i)
       | (ack_holds(h, l) & comp_ack[h][l].tag = i) then
      return true;
    endif;
  endfor;
  return false;
end;

function mshrs_used(h : Hart) : 0..MSHR_COUNT;
var n : 0..MSHR_COUNT;
begin
  n := 0;
  for i : Index do
    if index_busy(h, i) then n := n + 1; endif;
  endfor;
  return n;
end;

function wbs_used(h : Hart) : 0..LINE_COUNT;
var n : 0..LINE_COUNT;
begin
  n := 0;
  for l : Line do
    if cache[h].line[l].wb != WB_NONE then n := n + 1; endif;
  endfor;
  return n;
end;

function reserved(h : Hart; l : Line) : boolean;
begin
  return cache[h].resv_valid & cache[h].resv_line = l;
end;

function amo_held(h : Hart; l : Line) : boolean;
begin
  return cache[h].amo_hold & cache[h].amo_line = l;
end;

-- Upgrades and reservations bar a way from victim choice
function barred(h : Hart; l : Line) : boolean;
begin
  return valid(h, l) & (cache[h].line[l].mshr = SM_A | reserved(h, l));
end;

function barred_count(h : Hart) : 0..LINE_COUNT;
var n : 0..LINE_COUNT;
begin
  n := 0;
  for l : Line do
    if barred(h, l) then n := n + 1; endif;
  endfor;
  return n;
end;

-- A new bar may be placed only if one way of the set stays evictable.
function may_bar(h : Hart) : boolean;
begin
  return barred_count(h) + 1 < WAY_COUNT;
end;

function evictable(h : Hart; l : Line) : boolean;
begin
  return valid(h, l) & cache[h].line[l].mshr = MSHR_NONE
         & !barred(h, l) & !amo_held(h, l);
end;

function snoop_waiting(h : Hart; l : Line) : boolean;
begin
  return snoop[h][l] = INV | snoop[h][l] = FWD_GETS | snoop[h][l] = FWD_GETM;
end;

function line_free(h : Hart; l : Line) : boolean;
begin
  return cache[h].line[l].mshr = MSHR_NONE & cache[h].line[l].wb = WB_NONE;
end;

-- A new Get or Upgrade also waits for the CompAck of the line to leave
function may_request(h : Hart; l : Line) : boolean;
begin
  return line_free(h, l) & !ack_holds(h, l);
end;

-- Snoop answers win the response-out wires over a queued CompAck
function answer_waiting(h : Hart) : boolean;
begin
  for l : Line do
    if resp_out[h][l].kind != ROUT_NONE then return true; endif;
  endfor;
  return false;
end;

-- ----------------------------------------------------------------------------
-- Index names
-- ----------------------------------------------------------------------------

function is_get(k : ReqKind) : boolean;
begin
  return k = GETS | k = GETM | k = UPGRADE;
end;

function renamed(i : Index; a : Index; b : Index) : Index;
begin
  if i = a then
    return b;
  elsif i = b then
    return a;
  endif;
  return i;
end;

-- Swap two index names in every message and record of one block
procedure swap_index(h : Hart; a : Index; b : Index);
var open : OpenIndex;
begin
  for l : Line do
    if cache[h].line[l].mshr != MSHR_NONE then
      cache[h].line[l].index := renamed(cache[h].line[l].index, a, b);
    endif;
    if is_get(request[h][l].kind) then
      request[h][l].tag := renamed(request[h][l].tag, a, b);
    endif;
    if comp_ack[h][l].queued then
      comp_ack[h][l].tag := renamed(comp_ack[h][l].tag, a, b);
    endif;
  endfor;
  open := home_index[h][a];
  home_index[h][a] := home_index[h][b];
  home_index[h][b] := open;
end;

function index_named(h : Hart; i : Index) : boolean;
begin
  if home_index[h][i].open then
    return true;
  endif;
  for l : Line do
    if (cache[h].line[l].mshr != MSHR_NONE & cache[h].line[l].index = i)
       | (is_get(request[h][l].kind) & request[h][l].tag = i)
       | (comp_ack[h][l].queued & comp_ack[h][l].tag = i) then
      return true;
    endif;
  endfor;
  return false;
end;

-- Index values are only compared, so a block's names are brought into one
-- canonical order after every change, and states that differ only in names
-- are merged. The queued CompAck takes index 0, and so does a lone index.
-- With more CompAck credits the choice would depend on line order, which
-- symmetry reduction does not allow.
procedure normalize(h : Hart);
var named : 0..MSHR_COUNT;
var last  : Index;
begin
  assert ACK_CREDITS = 1 "index names need one queued CompAck per block";
  for l : Line do
    if comp_ack[h][l].queued then
      if comp_ack[h][l].tag != 0 then
        swap_index(h, 0, comp_ack[h][l].tag);
      endif;
      return;
    endif;
  endfor;

  named := 0;
  for i : Index do
    if index_named(h, i) then
      named := named + 1;
      last := i;
    endif;
  endfor;
  if named = 1 & last != 0 then
    swap_index(h, 0, last);
  endif;
end;

procedure write_line(h : Hart; l : Line; v : Value);
begin
  assert cache[h].line[l].state = ARR_E | cache[h].line[l].state = ARR_M
    "store to a line without write permission";
  cache[h].line[l].state := ARR_M;
  cache[h].line[l].data := v;
  last_write[l] := v;

  -- Home memory is stale until the dirty data returns
  undefine home[l].memory;
end;

-- Get, Upgrade or non-binding request of a line
procedure send_get(h : Hart; l : Line; i : Index; m : MshrState; k : ReqKind);
begin
  assert request[h][l].kind = REQ_NONE "two requests for one line";
  assert !index_busy(h, i) "Get on a busy MSHR index";
  cache[h].get_credits := cache[h].get_credits - 1;
  cache[h].line[l].mshr := m;
  cache[h].line[l].index := i;
  request[h][l].kind := k;
  request[h][l].tag := i;
  normalize(h);
end;

-- Line goes to the writeback buffer with its Put
procedure send_put(h : Hart; l : Line);
begin
  assert cache[h].put_credits > 0 "Put without credit";
  assert wbs_used(h) < WB_COUNT "writeback buffer overflow";
  assert request[h][l].kind = REQ_NONE "two requests for one line";
  cache[h].put_credits := cache[h].put_credits - 1;
  if cache[h].line[l].state = ARR_M then
    cache[h].line[l].wb := MI_A;
    cache[h].line[l].wb_data := cache[h].line[l].data;
    request[h][l].kind := PUTM;
    request[h][l].data := cache[h].line[l].data;
  elsif cache[h].line[l].state = ARR_E then
    cache[h].line[l].wb := EI_A;
    cache[h].line[l].wb_data := cache[h].line[l].data;
    request[h][l].kind := PUTE;
  else
    cache[h].line[l].wb := SI_A;
    request[h][l].kind := PUTS;
  endif;
  cache[h].line[l].state := ARR_I;
  undefine cache[h].line[l].data;
end;

procedure evict(h : Hart; l : Line);
begin
  assert evictable(h, l) "victim not evictable";
  send_put(h, l);
end;

procedure send_response(h : Hart; l : Line; k : RespOutKind; dirty : boolean;
                        v : Value; has_data : boolean);
begin
  assert resp_out[h][l].kind = ROUT_NONE "second snoop response for a line";
  resp_out[h][l].kind := k;
  if has_data then
    resp_out[h][l].dirty := dirty;
    resp_out[h][l].data := v;
  endif;
end;

-- ----------------------------------------------------------------------------
-- Home helpers
-- ----------------------------------------------------------------------------

procedure send_grant(l : Line; k : RespInKind; v : Value; has_data : boolean);
var r : Hart;
begin
  r := home[l].requester;
  assert resp_in[r][l].kind = RIN_NONE "second response for a line";
  resp_in[r][l].kind := k;
  if has_data then
    resp_in[r][l].data := v;
  endif;
  if k = DATA_S then
    home[l].dir := DIR_S;
    home[l].sharers[r] := true;
    undefine home[l].owner;
  else
    home[l].dir := DIR_O;
    home[l].owner := r;
    for h : Hart do home[l].sharers[h] := false; endfor;
  endif;
  home[l].phase := PH_COMPACK;
  undefine home[l].kind;

  -- Memory is stale from an M grant until the owner's data returns
  if k = DATA_M | k = UPGRADE_ACK then
    undefine home[l].memory;
  endif;
end;

procedure send_snoop(h : Hart; l : Line; k : SnoopKind);
begin
  assert snoop_credits[h] > 0 "snoop without credit";
  assert snoop[h][l] = SNP_NONE "second snoop for a line";
  snoop_credits[h] := snoop_credits[h] - 1;
  snoop[h][l] := k;
end;

function others_sharing(l : Line; r : Hart) : 0..HART_COUNT;
var n : 0..HART_COUNT;
begin
  n := 0;
  for h : Hart do
    if home[l].sharers[h] & h != r then n := n + 1; endif;
  endfor;
  return n;
end;

-- Snoops needed to serve the queue head must all have credits
function snoops_ready(l : Line) : boolean;
var r : Hart;
var k : ReqKind;
begin
  r := home[l].queue[0].hart;
  k := home[l].queue[0].kind;
  if home[l].dir = DIR_O then
    return home[l].owner = r | snoop_credits[home[l].owner] > 0;
  elsif home[l].dir = DIR_S & k != GETS then
    for h : Hart do
      if home[l].sharers[h] & h != r & snoop_credits[h] = 0 then
        return false;
      endif;
    endfor;
  endif;
  return true;
end;

-- A Get of this block on the line is queued or being served
function home_open(h : Hart; l : Line) : boolean;
begin
  if home[l].phase != PH_IDLE & home[l].requester = h then
    return true;
  endif;
  for q := 0 to HART_COUNT - 1 do
    if q < home[l].queued & home[l].queue[q].hart = h then
      return true;
    endif;
  endfor;
  return false;
end;

function owes(h : Hart; l : Line) : boolean;
begin
  return (home[l].phase = PH_SNOOP & home[l].owner = h)
       | (home[l].phase = PH_ACKS & home[l].acks[h])
       | (home[l].phase = PH_COMPACK & home[l].requester = h);
end;

procedure finish_acks(l : Line);
begin
  if home[l].kind = UPGRADE then
    send_grant(l, UPGRADE_ACK, home[l].memory, false);
  else
    send_grant(l, DATA_M, home[l].memory, true);
  endif;
end;

-- ----------------------------------------------------------------------------
-- Reset release
-- ----------------------------------------------------------------------------

ruleset h : Hart do
  rule "reset release"
    !cache[h].live
  ==>
  begin
    cache[h].live := true;
    cache[h].get_credits := GET_CREDITS;
    cache[h].put_credits := PUT_CREDITS;
    cache[h].ack_credits := ACK_CREDITS;
    cache[h].snoop_resp_credits := SNOOP_RESP_CREDITS;
    snoop_credits[h] := SNOOP_DEPTH;
  end;
endruleset;

-- ----------------------------------------------------------------------------
-- Core side
-- ----------------------------------------------------------------------------

ruleset h : Hart; l : Line; i : Index do

  rule "GetS"
    cache[h].live & may_request(h, l) & !valid(h, l)
    & !index_busy(h, i) & cache[h].get_credits > 0
  ==>
  begin
    send_get(h, l, i, IS_D, GETS);
  end;

  rule "GetM"
    cache[h].live & may_request(h, l) & !valid(h, l)
    & !index_busy(h, i) & cache[h].get_credits > 0
  ==>
  begin
    send_get(h, l, i, IM_D, GETM);
  end;

  rule "Upgrade"
    cache[h].live & may_request(h, l) & cache[h].line[l].state = ARR_S
    & !index_busy(h, i) & cache[h].get_credits > 0 & may_bar(h)
  ==>
  begin
    send_get(h, l, i, SM_A, UPGRADE);
  end;

  -- Prefetches and ownership probes send ordinary Gets, and only while an
  -- MSHR stays free for demand requests
  rule "prefetch GetS"
    cache[h].live & may_request(h, l) & !valid(h, l) & !index_busy(h, i)
    & mshrs_used(h) + 1 < MSHR_COUNT & cache[h].get_credits > 0
  ==>
  begin
    send_get(h, l, i, IS_D, GETS);
  end;

  rule "probe GetM"
    cache[h].live & may_request(h, l) & !valid(h, l) & !index_busy(h, i)
    & mshrs_used(h) + 1 < MSHR_COUNT & cache[h].get_credits > 0
  ==>
  begin
    send_get(h, l, i, IM_D, GETM);
  end;

  rule "probe Upgrade"
    cache[h].live & may_request(h, l) & cache[h].line[l].state = ARR_S
    & !index_busy(h, i) & mshrs_used(h) + 1 < MSHR_COUNT
    & cache[h].get_credits > 0 & may_bar(h)
  ==>
  begin
    send_get(h, l, i, SM_A, UPGRADE);
  end;

endruleset;

ruleset h : Hart; l : Line do

  rule "evict"
    cache[h].live & evictable(h, l) & wbs_used(h) < WB_COUNT
    & cache[h].put_credits > 0
  ==>
  begin
    evict(h, l);
  end;

  -- A scrub that drops a clean line with an uncorrectable word sends the
  -- Put of an eviction, and only for a line with no transaction open, so
  -- the eviction rule above covers it.

  -- A way lost to an uncorrectable tag is dropped with no message, because
  -- its line address is unknown. Only clean lines are modelled, since the
  -- data of a lost M line is lost by design.
  rule "lost way"
    cache[h].live & (cache[h].line[l].state = ARR_S | cache[h].line[l].state = ARR_E)
    & !amo_held(h, l) & errors_left > 0
  ==>
  begin
    errors_left := errors_left - 1;
    cache[h].line[l].state := ARR_I;
    undefine cache[h].line[l].data;
    if reserved(h, l) then
      cache[h].resv_valid := false;
      undefine cache[h].resv_line;
      undefine cache[h].hold_count;
    endif;
  end;

  rule "AMO start"
    cache[h].live & !cache[h].amo_hold
    & cache[h].line[l].state = ARR_M & line_free(h, l)
    & !snoop_waiting(h, l)
  ==>
  begin
    cache[h].amo_hold := true;
    cache[h].amo_line := l;
  end;

  rule "LR"
    cache[h].live & !cache[h].resv_valid
    & cache[h].line[l].state = ARR_M & line_free(h, l)
    & !snoop_waiting(h, l) & may_bar(h)
  ==>
  begin
    cache[h].resv_valid := true;
    cache[h].resv_line := l;
    cache[h].hold_count := 0;
  end;

  rule "LR hold timeout"
    reserved(h, l) & snoop_waiting(h, l)
  ==>
  begin
    if cache[h].hold_count + 1 = HOLD_LIMIT then
      cache[h].resv_valid := false;
      undefine cache[h].resv_line;
      undefine cache[h].hold_count;
    else
      cache[h].hold_count := cache[h].hold_count + 1;
    endif;
  end;

endruleset;

ruleset h : Hart; l : Line; v : Value do

  -- A store of the value a line in M already holds is left out because it
  -- changes no state.
  rule "store"
    cache[h].live & line_free(h, l)
    & (cache[h].line[l].state = ARR_E
       | (cache[h].line[l].state = ARR_M & cache[h].line[l].data != v))
  ==>
  begin
    write_line(h, l, v);
  end;

endruleset;

ruleset h : Hart; v : Value do

  rule "AMO finish"
    cache[h].amo_hold
  ==>
  begin
    write_line(h, cache[h].amo_line, v);
    cache[h].amo_hold := false;
    undefine cache[h].amo_line;
  end;

  rule "SC success"
    cache[h].resv_valid
  ==>
  begin
    write_line(h, cache[h].resv_line, v);
    cache[h].resv_valid := false;
    undefine cache[h].resv_line;
    undefine cache[h].hold_count;
  end;

endruleset;

-- ----------------------------------------------------------------------------
-- Install
-- ----------------------------------------------------------------------------

procedure install(h : Hart; l : Line);
var g : Grant;
begin
  g := cache[h].line[l].grant;
  assert cache[h].ack_credits > 0 "CompAck without credit";
  assert !comp_ack[h][l].queued "second CompAck for a line";
  if g = GRANT_UPGRADE then
    assert cache[h].line[l].state = ARR_S "UpgradeAck for a line not in S";
    cache[h].line[l].state := ARR_M;
  else
    assert valid(h, l) | ways_used(h) < WAY_COUNT "install without a free way";
    assert cache[h].line[l].fill = last_write[l] "stale fill data";
    cache[h].line[l].data := cache[h].line[l].fill;
    if g = GRANT_S then
      cache[h].line[l].state := ARR_S;
    elsif g = GRANT_E then
      cache[h].line[l].state := ARR_E;
    else
      cache[h].line[l].state := ARR_M;
    endif;
  endif;

  -- The CompAck takes the MSHR index into the response-out queue
  comp_ack[h][l].queued := true;
  comp_ack[h][l].tag := cache[h].line[l].index;
  cache[h].ack_credits := cache[h].ack_credits - 1;
  cache[h].line[l].mshr := MSHR_NONE;
  undefine cache[h].line[l].index;
  cache[h].line[l].grant := GRANT_NONE;
  undefine cache[h].line[l].fill;
  normalize(h);
end;

ruleset h : Hart; l : Line do

  rule "install"
    cache[h].line[l].grant != GRANT_NONE & cache[h].ack_credits > 0
    & (cache[h].line[l].grant = GRANT_UPGRADE | valid(h, l) | ways_used(h) < WAY_COUNT)
  ==>
  begin
    install(h, l);
  end;

endruleset;

ruleset h : Hart; l : Line; victim : Line do

  rule "install with eviction"
    cache[h].line[l].grant != GRANT_NONE & cache[h].line[l].grant != GRANT_UPGRADE
    & cache[h].ack_credits > 0 & ways_used(h) = WAY_COUNT & !valid(h, l)
    & evictable(h, victim) & wbs_used(h) < WB_COUNT
    & cache[h].put_credits > 0
  ==>
  begin
    evict(h, victim);
    install(h, l);
  end;

endruleset;

-- ----------------------------------------------------------------------------
-- L1 receives
-- ----------------------------------------------------------------------------

ruleset h : Hart; l : Line do

  rule "L1 receives response"
    resp_in[h][l].kind != RIN_NONE
  ==>
  var k : RespInKind;
  begin
    k := resp_in[h][l].kind;
    if k = PUT_ACK then
      if cache[h].line[l].wb = WB_NONE then
        error "PutAck without a writeback entry";
      endif;
      cache[h].line[l].wb := WB_NONE;
      undefine cache[h].line[l].wb_data;
    elsif cache[h].line[l].grant != GRANT_NONE then
      error "second grant for one transaction";
    elsif k = UPGRADE_ACK then
      if cache[h].line[l].mshr != SM_A then
        error "UpgradeAck outside SM_A";
      endif;
      cache[h].line[l].grant := GRANT_UPGRADE;
    elsif k = DATA_M then
      if cache[h].line[l].mshr != IM_D & cache[h].line[l].mshr != SM_A then
        error "Data(M) outside IM_D and SM_A";
      endif;
      cache[h].line[l].grant := GRANT_M;
      cache[h].line[l].fill := resp_in[h][l].data;
    else
      if cache[h].line[l].mshr != IS_D then
        error "Data(S) or Data(E) outside IS_D";
      endif;
      if k = DATA_S then
        cache[h].line[l].grant := GRANT_S;
      else
        cache[h].line[l].grant := GRANT_E;
      endif;
      cache[h].line[l].fill := resp_in[h][l].data;
    endif;
    resp_in[h][l].kind := RIN_NONE;
    undefine resp_in[h][l].data;
  end;

  -- A snoop waits only for an AMO or LR hold on its own line
  rule "L1 serves snoop"
    snoop_waiting(h, l) & !amo_held(h, l) & !reserved(h, l)
  ==>
  var k  : SnoopKind;
  var st : ArrayState;
  var wb : WbState;
  begin
    k := snoop[h][l];
    st := cache[h].line[l].state;
    wb := cache[h].line[l].wb;
    if cache[h].snoop_resp_credits = 0 then
      error "snoop response waits for a credit";
    endif;
    if cache[h].line[l].grant != GRANT_NONE then
      error "snoop meets a granted line that is not installed";
    endif;

    if k = INV then
      if st = ARR_S then
        cache[h].line[l].state := ARR_I;
        undefine cache[h].line[l].data;
        if cache[h].line[l].mshr = SM_A then
          cache[h].line[l].mshr := IM_D;
        endif;
      elsif wb = SI_A then
        cache[h].line[l].wb := II_A;
        undefine cache[h].line[l].wb_data;
      elsif st != ARR_I | wb = MI_A | wb = EI_A then
        error "Inv to an owner";
      endif;
      send_response(h, l, INV_ACK, false, last_write[l], false);
    else
      if st = ARR_S | wb = SI_A then
        error "forwarded snoop to a sharer";
      elsif st = ARR_M | st = ARR_E then
        send_response(h, l, SNOOP_DATA, st = ARR_M, cache[h].line[l].data, true);
        if k = FWD_GETS then
          cache[h].line[l].state := ARR_S;
        else
          cache[h].line[l].state := ARR_I;
          undefine cache[h].line[l].data;
        endif;
      elsif wb = MI_A | wb = EI_A then
        send_response(h, l, SNOOP_DATA, wb = MI_A, cache[h].line[l].wb_data, true);
        cache[h].line[l].wb := II_A;
        undefine cache[h].line[l].wb_data;

        -- The home now treats the Put as stale and never reads its data
        undefine request[h][l].data;
      else
        send_response(h, l, SNOOP_ACK, false, last_write[l], false);
      endif;
    endif;

    cache[h].snoop_resp_credits := cache[h].snoop_resp_credits - 1;
    snoop[h][l] := SNP_ANSWERED;
  end;

endruleset;

-- ----------------------------------------------------------------------------
-- Home
-- ----------------------------------------------------------------------------

ruleset h : Hart; l : Line do

  rule "home accepts Get"
    request[h][l].kind = GETS | request[h][l].kind = GETM
    | request[h][l].kind = UPGRADE
  ==>
  var i : Index;
  begin
    i := request[h][l].tag;
    if home_open(h, l) then
      error "request for a line with a transaction of its block open";
    endif;
    if home_index[h][i].open then
      error "Get on a transaction index still open";
    endif;
    home_index[h][i].open := true;
    home_index[h][i].line := l;

    assert home[l].queued < HART_COUNT "home queue overflow";
    home[l].queue[home[l].queued].hart := h;
    home[l].queue[home[l].queued].kind := request[h][l].kind;
    home[l].queued := home[l].queued + 1;
    request[h][l].kind := REQ_NONE;
    undefine request[h][l].tag;
    cache[h].get_credits := cache[h].get_credits + 1;
  end;

  -- A Put waits only for messages its own L1 still owes for the line
  rule "home processes Put"
    (request[h][l].kind = PUTM | request[h][l].kind = PUTE
     | request[h][l].kind = PUTS)
    & !owes(h, l)
  ==>
  var k : ReqKind;
  begin
    k := request[h][l].kind;
    if k = PUTS then
      if home[l].dir = DIR_S & home[l].sharers[h] then
        home[l].sharers[h] := false;
        if others_sharing(l, h) = 0 then
          home[l].dir := DIR_I;
        endif;
      endif;
    elsif home[l].dir = DIR_O & home[l].owner = h then
      if k = PUTM then
        home[l].memory := request[h][l].data;
      else
        assert home[l].memory = last_write[l] "PutE of a modified line";
      endif;
      home[l].dir := DIR_I;
      undefine home[l].owner;
    endif;
    assert resp_in[h][l].kind = RIN_NONE "second response for a line";
    resp_in[h][l].kind := PUT_ACK;
    request[h][l].kind := REQ_NONE;
    undefine request[h][l].data;

    -- Nothing reads the writeback data after the Put is processed
    undefine cache[h].line[l].wb_data;
    cache[h].put_credits := cache[h].put_credits + 1;
  end;

  rule "home receives snoop response"
    resp_out[h][l].kind != ROUT_NONE
  ==>
  var k : RespOutKind;
  begin
    k := resp_out[h][l].kind;
    if k = INV_ACK then
      if home[l].phase != PH_ACKS | !home[l].acks[h] then
        error "unexpected InvAck";
      endif;
      home[l].acks[h] := false;
      home[l].sharers[h] := false;
      if others_sharing(l, home[l].requester) = 0 then
        finish_acks(l);
      endif;
    elsif k = SNOOP_ACK & home[l].phase = PH_SNOOP & home[l].owner = h then
      -- The recorded owner lost the line, so memory still holds its data
      if home[l].kind = GETS then
        send_grant(l, DATA_S, home[l].memory, true);
      else
        send_grant(l, DATA_M, home[l].memory, true);
      endif;
    elsif k = SNOOP_DATA then
      if home[l].phase != PH_SNOOP | home[l].owner != h then
        error "unexpected SnoopData";
      endif;
      if home[l].kind = GETS then
        if !resp_out[h][l].dirty then
          assert home[l].memory = resp_out[h][l].data "clean SnoopData differs from memory";
        endif;
        home[l].memory := resp_out[h][l].data;
        send_grant(l, DATA_S, home[l].memory, true);
        home[l].sharers[h] := true;
      else
        send_grant(l, DATA_M, resp_out[h][l].data, true);
      endif;
    else
      error "SnoopAck outside a forwarded snoop";
    endif;

    -- Snoop entry and its credit are freed with the response credit
    resp_out[h][l].kind := ROUT_NONE;
    undefine resp_out[h][l].dirty;
    undefine resp_out[h][l].data;
    assert snoop[h][l] = SNP_ANSWERED "response without a snoop";
    snoop[h][l] := SNP_NONE;
    cache[h].snoop_resp_credits := cache[h].snoop_resp_credits + 1;
    snoop_credits[h] := snoop_credits[h] + 1;
  end;

  -- The home takes a CompAck in the step it leaves the block
  rule "home receives CompAck"
    comp_ack[h][l].queued & !answer_waiting(h)
  ==>
  var i : Index;
  begin
    i := comp_ack[h][l].tag;
    if home[l].phase != PH_COMPACK | home[l].requester != h
       | !home_index[h][i].open | home_index[h][i].line != l then
      error "unexpected CompAck";
    endif;
    home[l].phase := PH_IDLE;
    undefine home[l].requester;
    undefine home[l].kind;
    home_index[h][i].open := false;
    undefine home_index[h][i].line;
    comp_ack[h][l].queued := false;
    undefine comp_ack[h][l].tag;
    cache[h].ack_credits := cache[h].ack_credits + 1;
    normalize(h);
  end;

endruleset;

ruleset l : Line do

  rule "home serves next Get"
    home[l].phase = PH_IDLE & home[l].queued > 0 & snoops_ready(l)
  ==>
  var r : Hart;
  var k : ReqKind;
  begin
    r := home[l].queue[0].hart;
    k := home[l].queue[0].kind;
    for i := 0 to HART_COUNT - 2 do
      home[l].queue[i] := home[l].queue[i + 1];
    endfor;
    undefine home[l].queue[HART_COUNT - 1];
    home[l].queued := home[l].queued - 1;

    -- A block may have lost its copy to a tag error without a Put, so an
    -- Upgrade is served with data and a Get from the recorded owner is
    -- served as if the block held nothing
    if k = UPGRADE then
      k := GETM;
    endif;
    home[l].requester := r;
    home[l].kind := k;
    if home[l].dir = DIR_O & home[l].owner = r then
      home[l].dir := DIR_I;
      undefine home[l].owner;
    endif;
    if home[l].dir = DIR_S & home[l].sharers[r] & k = GETS then
      home[l].sharers[r] := false;
      if others_sharing(l, r) = 0 then
        home[l].dir := DIR_I;
      endif;
    endif;

    if home[l].dir = DIR_O then
      if k = GETS then
        send_snoop(home[l].owner, l, FWD_GETS);
      else
        send_snoop(home[l].owner, l, FWD_GETM);
      endif;
      home[l].phase := PH_SNOOP;
    elsif k = GETS then
      if home[l].dir = DIR_I then
        send_grant(l, DATA_E, home[l].memory, true);
      else
        send_grant(l, DATA_S, home[l].memory, true);
      endif;
    elsif others_sharing(l, r) = 0 then
      finish_acks(l);
    else
      for h : Hart do
        if home[l].sharers[h] & h != r then
          send_snoop(h, l, INV);
          home[l].acks[h] := true;
        endif;
      endfor;
      home[l].phase := PH_ACKS;
    endif;
  end;

endruleset;

-- ----------------------------------------------------------------------------
-- Reset state
-- ----------------------------------------------------------------------------

startstate
begin
  for h : Hart do
    for l : Line do
      cache[h].line[l].state := ARR_I;
      cache[h].line[l].mshr := MSHR_NONE;
      cache[h].line[l].grant := GRANT_NONE;
      cache[h].line[l].wb := WB_NONE;
      request[h][l].kind := REQ_NONE;
      snoop[h][l] := SNP_NONE;
      resp_in[h][l].kind := RIN_NONE;
      resp_out[h][l].kind := ROUT_NONE;
      comp_ack[h][l].queued := false;
    endfor;
    for i : Index do
      home_index[h][i].open := false;
    endfor;
    cache[h].live := false;
    cache[h].amo_hold := false;
    cache[h].resv_valid := false;
    cache[h].get_credits := 0;
    cache[h].put_credits := 0;
    cache[h].ack_credits := 0;
    cache[h].snoop_resp_credits := 0;
    snoop_credits[h] := 0;
  endfor;

  for l : Line do
    home[l].dir := DIR_I;
    home[l].phase := PH_IDLE;
    home[l].queued := 0;
    for h : Hart do
      home[l].sharers[h] := false;
      home[l].acks[h] := false;
    endfor;
  endfor;

  errors_left := ERROR_LIMIT;

  -- Every line starts with the same value in memory
  for v : Value do
    for l : Line do
      home[l].memory := v;
      last_write[l] := v;
    endfor;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Properties
-- ----------------------------------------------------------------------------

invariant "single writer, multiple readers"
  forall l : Line do
    forall h : Hart do
      (cache[h].line[l].state = ARR_E | cache[h].line[l].state = ARR_M)
      -> forall o : Hart do o = h | cache[o].line[l].state = ARR_I endforall
    endforall
  endforall;

invariant "data value"
  forall l : Line do
    forall h : Hart do
      (cache[h].line[l].state != ARR_I -> cache[h].line[l].data = last_write[l])
      & ((cache[h].line[l].wb = MI_A | cache[h].line[l].wb = EI_A)
         & request[h][l].kind != REQ_NONE
         -> cache[h].line[l].wb_data = last_write[l])
      & ((cache[h].line[l].grant = GRANT_S | cache[h].line[l].grant = GRANT_E
          | cache[h].line[l].grant = GRANT_M) -> cache[h].line[l].fill = last_write[l])
    endforall
    & (home[l].dir != DIR_O -> home[l].memory = last_write[l])
  endforall;

invariant "one transaction per line"
  forall h : Hart do
    forall l : Line do
      !(cache[h].line[l].mshr != MSHR_NONE & cache[h].line[l].wb != WB_NONE)
      & (cache[h].line[l].wb != WB_NONE -> cache[h].line[l].state = ARR_I)
      & ((cache[h].line[l].mshr = IS_D | cache[h].line[l].mshr = IM_D)
         -> cache[h].line[l].state = ARR_I)
      & (cache[h].line[l].mshr = SM_A
         -> cache[h].line[l].state = ARR_S | cache[h].line[l].state = ARR_I)
    endforall
  endforall;

invariant "holds only in M"
  forall h : Hart do
    (cache[h].resv_valid -> cache[h].line[cache[h].resv_line].state = ARR_M)
    & (cache[h].amo_hold -> cache[h].line[cache[h].amo_line].state = ARR_M)
  endforall;

invariant "one evictable way"
  forall h : Hart do
    barred_count(h) < WAY_COUNT
  endforall;

liveness "every transaction and snoop completes"
  forall h : Hart do
    forall l : Line do
        line_free(h, l) & snoop[h][l] = SNP_NONE & !comp_ack[h][l].queued
      endforall
  endforall;

cover "a CompAck waits behind a snoop answer"
  exists h : Hart do
    exists l : Line do
      comp_ack[h][l].queued & answer_waiting(h)
    endexists
  endexists;

cover "an Upgrade waits for the CompAck of its line"
  exists h : Hart do
    exists l : Line do
      comp_ack[h][l].queued & cache[h].line[l].state = ARR_S
      & line_free(h, l) & mshrs_used(h) < MSHR_COUNT
      & cache[h].get_credits > 0 & may_bar(h)
    endexists
  endexists;

cover "a Get is open beside a queued CompAck"
  exists h : Hart do
    exists l : Line do
      comp_ack[h][l].queued
      & exists m : Line do
          m != l & cache[h].line[m].mshr != MSHR_NONE
        endexists
    endexists
  endexists;
