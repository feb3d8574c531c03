-- Slice tag pipeline model

const
  NUM_LINES : 2;
  NUM_WAYS : 2;
  NUM_PORTS : 2;
  NUM_MSHRS : 2;
  NUM_EVICT : 2;
  NUM_GROUPS : 2;
  REQS_PER_PORT : 2;
  TOTAL_REQS : 4;
  MAX_TARGETS : 3;
  NUM_WALKS : 1;
  MAX_COUNT : 5;
  MAX_REARM : TOTAL_REQS + NUM_WALKS;

  -- hazard rules, each false in a counterexample run
  FIX_SET_GAP : true;
  FIX_FORWARD : true;
  FIX_INSTALL_REJECT : true;
  FIX_RETIRE_FORWARD : true;
  FIX_VICTIM_GUARD : true;
  FIX_REPLAY_BLOCK : true;
  FIX_LATE_RESERVE : true;
  FIX_WAKE_WINDOW : true;

type
  line_t : 0..NUM_LINES-1;
  way_t : 0..NUM_WAYS-1;
  port_t : 0..NUM_PORTS-1;
  mshr_t : 0..NUM_MSHRS-1;
  evict_t : 0..NUM_EVICT-1;
  group_t : 0..NUM_GROUPS-1;
  slot_t : 0..REQS_PER_PORT-1;
  head_t : 0..REQS_PER_PORT;
  count_t : 0..MAX_COUNT;
  opt_t : -1..7;

  data_t : array [group_t] of count_t;
  strb_t : array [group_t] of boolean;

  op_t : enum { RD, CO, WP, WF };
  mask_t : enum { MASK_ALL, MASK_ONE, MASK_NONE };
  req_state_t : enum { R_IDLE, R_QUEUED, R_PENDING, R_DONE };

  req_t : record
    st : req_state_t;
    op : op_t;
    line : line_t;
    mask : mask_t;
    seen : count_t;
  end;

  port_rec_t : record
    req : array [slot_t] of req_t;
    made : head_t;
    issue : head_t;
    commit : head_t;
    asleep : boolean;
    woken : boolean;
    credit : boolean;
    rsp : boolean;
  end;

  -- state RAM entry of the set
  way_state_t : record
    valid : boolean;
    dirty : boolean;
    resv : boolean;
  end;
  set_state_t : array [way_t] of way_state_t;

  kind_t : enum { K_PORT, K_INSTALL, K_REPLAY, K_WALK };

  slot_rec_t : record
    valid : boolean;
    kind : kind_t;
    port : port_t;
    slot : slot_t;
    mshr : mshr_t;
    state : set_state_t;
    buf : data_t;
    bmask : strb_t;
    credit : boolean;
    reserve : boolean;
    hit : opt_t;
    mmatch : opt_t;
    mnonalloc : boolean;
    ematch : opt_t;
    choice : opt_t;
  end;

  target_t : record
    port : port_t;
    slot : slot_t;
  end;

  mshr_phase_t : enum { M_FREE, M_WAIT, M_COPY, M_FILLED, M_REPLAY };

  mshr_rec_t : record
    phase : mshr_phase_t;
    line : line_t;
    way : way_t;
    nonalloc : boolean;
    mask : mask_t;
    buf : data_t;
    bmask : strb_t;
    tgt : array [0..MAX_TARGETS-1] of target_t;
    ntgt : 0..MAX_TARGETS;
    src : evict_t;
    rearms : 0..MAX_REARM+1;
    install_issued : boolean;
    replay_busy : boolean;
  end;

  evict_state_t : enum { E_FREE, E_LIVE, E_BDONE };

  evict_rec_t : record
    st : evict_state_t;
    line : line_t;
    data : data_t;
    strb : strb_t;
    age : 0..NUM_EVICT-1;
    pinned : boolean;
    written : boolean;
  end;

var
  port : array [port_t] of port_rec_t;
  rr : port_t;
  tag : array [way_t] of line_t;
  ram : set_state_t;
  fwd_valid : boolean;
  fwd : set_state_t;
  cdata : array [way_t] of data_t;
  s1 : slot_rec_t;
  s2 : slot_rec_t;
  mshr : array [mshr_t] of mshr_rec_t;
  fill_msg : array [mshr_t] of boolean;
  ev : array [evict_t] of evict_rec_t;
  dram : array [line_t] of data_t;
  ref : array [line_t] of data_t;
  count : array [line_t] of count_t;
  walks : 0..NUM_WALKS;
  walk_busy : boolean;
  walk_asleep : boolean;
  walk_woken : boolean;
  made : 0..TOTAL_REQS;

-- Helpers

function is_read(op : op_t) : boolean;
begin
  return op = RD | op = CO;
end;

function writes_group(op : op_t; g : group_t) : boolean;
begin
  return op = WF | (op = WP & g = 0);
end;

function in_mask(w : way_t; mk : mask_t) : boolean;
begin
  return mk = MASK_ALL | (mk = MASK_ONE & w = 0);
end;

-- Requests offered: the consume-once bit makes any miss non-allocating, and full
-- writes are left to the message model. Lines and ports are symmetric, so the
-- first request is port 0 to line 0, and the start state gives either port the
-- first turn of the round robin.
function request_offered(p : port_t; op : op_t; x : line_t; mk : mask_t) : boolean;
begin
  if made = 0 & (p != 0 | x != 0) then
    return false;
  end;
  if mk = MASK_ALL then
    return false;
  end;
  return (op = CO -> mk = MASK_ONE) & op != WF;
end;

function mshr_of(x : line_t) : opt_t;
begin
  for m : mshr_t do
    if mshr[m].phase != M_FREE & mshr[m].line = x then
      return m;
    end;
  end;
  return -1;
end;

-- Does port p have a read target in MSHR m
function has_read_target(m : mshr_t; p : port_t) : boolean;
begin
  for i : 0..MAX_TARGETS-1 do
    if i < mshr[m].ntgt then
      if mshr[m].tgt[i].port = p & is_read(port[mshr[m].tgt[i].port].req[mshr[m].tgt[i].slot].op) then
        return true;
      end;
    end;
  end;
  return false;
end;

function free_mshr() : opt_t;
begin
  for m : mshr_t do
    if mshr[m].phase = M_FREE then
      return m;
    end;
  end;
  return -1;
end;

function free_mshrs() : 0..NUM_MSHRS;
var n : 0..NUM_MSHRS;
begin
  n := 0;
  for m : mshr_t do
    if mshr[m].phase = M_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function free_evict() : opt_t;
begin
  for e : evict_t do
    if ev[e].st = E_FREE then
      return e;
    end;
  end;
  return -1;
end;

function free_evicts() : 0..NUM_EVICT;
var n : 0..NUM_EVICT;
begin
  n := 0;
  for e : evict_t do
    if ev[e].st = E_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function youngest_evict(x : line_t) : opt_t;
var best : opt_t;
begin
  best := -1;
  for e : evict_t do
    if ev[e].st != E_FREE & ev[e].line = x then
      if best = -1 then
        best := e;
      elsif ev[e].age > ev[best].age then
        best := e;
      end;
    end;
  end;
  return best;
end;

function full_strb(s : strb_t) : boolean;
begin
  return forall g : group_t do s[g] end;
end;

-- Memory-side value of one group: DRAM with unwritten eviction entries, oldest first
function mem_group(x : line_t; g : group_t) : count_t;
var d : count_t;
begin
  d := dram[x][g];
  for a : 0..NUM_EVICT-1 do
    for e : evict_t do
      if ev[e].st != E_FREE & ev[e].line = x & ev[e].age = a & !ev[e].written
         & ev[e].strb[g] then
        d := ev[e].data[g];
      end;
    end;
  end;
  return d;
end;

-- Reservations held by slots in flight (reservation at issue only)
function held_mshrs() : 0..2;
var n : 0..2;
begin
  n := 0;
  if s1.valid & s1.reserve then
    n := n + 1;
  end;
  if s2.valid & s2.reserve then
    n := n + 1;
  end;
  return n;
end;

-- Line a slot in S1 looks up
function s1_line() : line_t;
begin
  if s1.kind = K_PORT then
    return port[s1.port].req[s1.slot].line;
  else
    return mshr[s1.mshr].line;
  end;
end;

-- State entry seen in S1: the RAM read at S0, or the registered S2 write of the cycle of that read
function s1_state() : set_state_t;
begin
  if FIX_FORWARD & fwd_valid then
    return fwd;
  else
    return s1.state;
  end;
end;

function s1_hit(st : set_state_t; x : line_t) : opt_t;
begin
  for w : way_t do
    if st[w].valid & tag[w] = x then
      return w;
    end;
  end;
  return -1;
end;

-- A way stays reserved until its MSHR has served its last target
function victim_ok(st : set_state_t; w : way_t; mk : mask_t) : boolean;
begin
  return in_mask(w, mk) & !st[w].resv;
end;

-- Invalid ways first, otherwise any eligible way (covers every RRIP outcome)
function victim_pick(st : set_state_t; w : way_t; mk : mask_t) : boolean;
begin
  return victim_ok(st, w, mk)
       & (!st[w].valid | !exists u : way_t do victim_ok(st, u, mk) & !st[u].valid end);
end;

function any_victim(st : set_state_t; mk : mask_t) : boolean;
begin
  return exists w : way_t do victim_ok(st, w, mk) end;
end;

-- Does the S1 slot choose a way, and is w a legal choice
function s1_chooses() : boolean;
var st : set_state_t; x : line_t; r : req_t;
begin
  if !s1.valid | s1.kind = K_INSTALL then
    return false;
  end;
  st := s1_state();
  if s1.kind = K_WALK then
    return exists w : way_t do st[w].valid & !st[w].resv end;
  end;
  if s1.kind = K_REPLAY & FIX_VICTIM_GUARD then
    return false;
  end;
  x := s1_line();
  if s1_hit(st, x) != -1 then
    return false;
  end;
  if s1.kind = K_PORT then
    r := port[s1.port].req[s1.slot];
    if r.mask = MASK_NONE | r.op = CO then
      return false;
    end;
    return any_victim(st, r.mask);
  end;
  return any_victim(st, mshr[s1.mshr].mask);
end;

function s1_choice_ok(w : way_t) : boolean;
var st : set_state_t;
begin
  st := s1_state();
  if s1.kind = K_WALK then
    return st[w].valid & !st[w].resv;
  elsif s1.kind = K_PORT then
    return victim_pick(st, w, port[s1.port].req[s1.slot].mask);
  else
    return victim_pick(st, w, mshr[s1.mshr].mask);
  end;
end;

-- State changes

procedure wake();
begin
  for p : port_t do
    port[p].asleep := false;
    port[p].woken := true;
  end;
  walk_asleep := false;
  walk_woken := true;
end;

procedure new_version(x : line_t);
begin
  assert count[x] < MAX_COUNT "version counter range";
  count[x] := count[x] + 1;
end;

procedure tidy(p : port_t);
var older_done : boolean;
begin
  older_done := true;
  for s : slot_t do
    if port[p].req[s].st != R_DONE then
      older_done := false;
    elsif older_done then
      undefine port[p].req[s];
      port[p].req[s].st := R_DONE;
    else
      -- keep only what an older read of the port compares with
      undefine port[p].req[s].mask;
      if !is_read(port[p].req[s].op) then
        undefine port[p].req[s].line;
        undefine port[p].req[s].seen;
      end;
    end;
  end;
end;

-- A read is ordered when it is served
procedure serve_read(p : port_t; s : slot_t; d : data_t);
var x : line_t;
begin
  x := port[p].req[s].line;
  for g : group_t do
    assert d[g] = ref[x][g] "read returns a value other than the latest ordered write";
  end;
  for s2 : slot_t do
    if s2 > s & port[p].req[s2].st = R_DONE & is_read(port[p].req[s2].op)
       & port[p].req[s2].line = x then
      assert port[p].req[s2].seen = count[x] "same-ID reads observe a write in reverse";
    end;
  end;
  port[p].req[s].seen := count[x];
  port[p].req[s].st := R_DONE;
  tidy(p);
end;

procedure alloc_evict(x : line_t; d : data_t; s : strb_t);
var e : opt_t; n : 0..NUM_EVICT;
begin
  e := free_evict();
  assert e != -1 "eviction entry allocated while none is free";
  n := 0;
  for f : evict_t do
    if ev[f].st != E_FREE then
      n := n + 1;
    end;
  end;
  ev[e].age := n;
  ev[e].st := E_LIVE;
  ev[e].line := x;
  ev[e].data := d;
  ev[e].strb := s;
  ev[e].pinned := false;
  ev[e].written := false;
end;

procedure free_evict_entry(e : evict_t);
begin
  for f : evict_t do
    if ev[f].st != E_FREE & ev[f].age > ev[e].age then
      ev[f].age := ev[f].age - 1;
    end;
  end;
  undefine ev[e];
  ev[e].st := E_FREE;
  wake();
end;

procedure free_mshr_entry(m : mshr_t);
begin
  undefine mshr[m];
  mshr[m].phase := M_FREE;
  mshr[m].install_issued := false;
  mshr[m].replay_busy := false;
  wake();
end;

procedure start_fetch(m : mshr_t; e : opt_t);
begin
  for g : group_t do
    mshr[m].bmask[g] := false;
  end;
  undefine mshr[m].buf;
  if e != -1 then
    if ev[e].st = E_FREE | ev[e].line != mshr[m].line then
      error "pin of an eviction entry that has retired";
    end;
    assert full_strb(ev[e].strb) "fetch from a partial eviction entry";
    ev[e].pinned := true;
    mshr[m].src := e;
    mshr[m].phase := M_COPY;
  else
    undefine mshr[m].src;
    fill_msg[m] := true;
    mshr[m].phase := M_WAIT;
  end;
end;

procedure add_target(m : mshr_t; p : port_t; s : slot_t);
begin
  assert mshr[m].ntgt < MAX_TARGETS "target list overflow";
  mshr[m].tgt[mshr[m].ntgt].port := p;
  mshr[m].tgt[mshr[m].ntgt].slot := s;
  mshr[m].ntgt := mshr[m].ntgt + 1;
end;

procedure merge_write(m : mshr_t; op : op_t);
var x : line_t;
begin
  x := mshr[m].line;
  new_version(x);
  for g : group_t do
    if writes_group(op, g) then
      mshr[m].buf[g] := count[x];
      mshr[m].bmask[g] := true;
      ref[x][g] := count[x];
    end;
  end;
end;

procedure pop_target(m : mshr_t);
begin
  for i : 0..MAX_TARGETS-2 do
    if i + 1 < mshr[m].ntgt then
      mshr[m].tgt[i] := mshr[m].tgt[i+1];
    end;
  end;
  mshr[m].ntgt := mshr[m].ntgt - 1;
  undefine mshr[m].tgt[mshr[m].ntgt];
end;

procedure clear_slot(var sl : slot_rec_t);
begin
  undefine sl;
  sl.valid := false;
end;

-- Entries of one table are interchangeable. Busy MSHRs are kept first in their
-- own order, because the install and replay arbiters take the lowest busy one,
-- and live eviction entries in age order, so each state is stored once. Wake-up
-- flags of queues with nothing in flight are cleared for the same reason.
procedure rename_mshr(a : mshr_t; b : mshr_t);
begin
  if s1.valid & (s1.kind = K_INSTALL | s1.kind = K_REPLAY) then
    if s1.mshr = a then
      s1.mshr := b;
    elsif s1.mshr = b then
      s1.mshr := a;
    end;
  end;
  if s2.valid then
    if s2.kind = K_INSTALL | s2.kind = K_REPLAY then
      if s2.mshr = a then
        s2.mshr := b;
      elsif s2.mshr = b then
        s2.mshr := a;
      end;
    end;
    if s2.mmatch = a then
      s2.mmatch := b;
    elsif s2.mmatch = b then
      s2.mmatch := a;
    end;
  end;
end;

procedure canonical();
var mr : mshr_rec_t; er : evict_rec_t; flag : boolean;
begin
  -- a wake-up matters only to a queue with a slot in S1 or S2
  for p : port_t do
    if !(s1.valid & s1.kind = K_PORT & s1.port = p)
       & !(s2.valid & s2.kind = K_PORT & s2.port = p) then
      port[p].woken := false;
    end;
  end;
  if !(s1.valid & s1.kind = K_WALK) & !(s2.valid & s2.kind = K_WALK) then
    walk_woken := false;
  end;

  for pass : 1..NUM_MSHRS-1 do
    for a : 0..NUM_MSHRS-2 do
      if mshr[a].phase = M_FREE & mshr[a+1].phase != M_FREE then
        mr := mshr[a];
        mshr[a] := mshr[a+1];
        mshr[a+1] := mr;
        flag := fill_msg[a];
        fill_msg[a] := fill_msg[a+1];
        fill_msg[a+1] := flag;
        rename_mshr(a, a+1);
      end;
    end;
  end;
  for pass : 1..NUM_EVICT-1 do
    for a : 0..NUM_EVICT-2 do
      if (ev[a].st = E_FREE & ev[a+1].st != E_FREE)
         | (ev[a].st != E_FREE & ev[a+1].st != E_FREE & ev[a].age > ev[a+1].age) then
        er := ev[a];
        ev[a] := ev[a+1];
        ev[a+1] := er;
        for m : mshr_t do
          if mshr[m].phase = M_COPY then
            if mshr[m].src = a then
              mshr[m].src := a+1;
            elsif mshr[m].src = a+1 then
              mshr[m].src := a;
            end;
          end;
        end;
        if s2.valid then
          if s2.ematch = a then
            s2.ematch := a+1;
          elsif s2.ematch = a+1 then
            s2.ematch := a;
          end;
        end;
      end;
    end;
  end;
end;

-- Start state

ruleset first : port_t do
startstate
begin
  for p : port_t do
    undefine port[p];
    for s : slot_t do
      port[p].req[s].st := R_IDLE;
    end;
    port[p].made := 0;
    port[p].issue := 0;
    port[p].commit := 0;
    port[p].asleep := false;
    port[p].woken := false;
    port[p].credit := true;
    port[p].rsp := false;
  end;
  rr := first;
  for w : way_t do
    undefine tag[w];
    undefine cdata[w];
    ram[w].valid := false;
    ram[w].dirty := false;
    ram[w].resv := false;
  end;
  fwd_valid := false;
  undefine fwd;
  clear_slot(s1);
  clear_slot(s2);
  for m : mshr_t do
    undefine mshr[m];
    mshr[m].phase := M_FREE;
    mshr[m].install_issued := false;
    mshr[m].replay_busy := false;
    fill_msg[m] := false;
  end;
  for e : evict_t do
    undefine ev[e];
    ev[e].st := E_FREE;
  end;
  for x : line_t do
    for g : group_t do
      dram[x][g] := 0;
      ref[x][g] := 0;
    end;
    count[x] := 0;
  end;
  walks := NUM_WALKS;
  walk_busy := false;
  walk_asleep := false;
  walk_woken := false;
  made := 0;
end;
end;

-- Ports queue requests

ruleset p : port_t; op : op_t; x : line_t; mk : mask_t do
  rule "port queues a request"
    port[p].made < REQS_PER_PORT & made < TOTAL_REQS & request_offered(p, op, x, mk)
  ==>
  begin
    made := made + 1;
    port[p].req[port[p].made].st := R_QUEUED;
    port[p].req[port[p].made].op := op;
    port[p].req[port[p].made].line := x;
    port[p].req[port[p].made].mask := mk;
    port[p].made := port[p].made + 1;
  end;
end;

ruleset p : port_t do
  rule "port takes a response"
    port[p].rsp
  ==>
  begin
    port[p].rsp := false;
    port[p].credit := true;
  end;
end;

-- Memory side

ruleset m : mshr_t do
  rule "DRAM answers a fill read"
    fill_msg[m]
  ==>
  var x : line_t;
  begin
    if mshr[m].phase != M_WAIT then
      error "fill data for an MSHR that is not waiting";
    end;
    x := mshr[m].line;
    for g : group_t do
      if !mshr[m].bmask[g] then
        mshr[m].buf[g] := dram[x][g];
      end;
    end;
    fill_msg[m] := false;
    mshr[m].phase := M_FILLED;
  end;

  rule "eviction entry copies into an MSHR"
    mshr[m].phase = M_COPY
  ==>
  var e : evict_t;
  begin
    e := mshr[m].src;
    if ev[e].st = E_FREE | !ev[e].pinned | ev[e].line != mshr[m].line then
      error "copy from an entry that is not pinned for this line";
    end;
    for g : group_t do
      if !mshr[m].bmask[g] then
        mshr[m].buf[g] := ev[e].data[g];
      end;
    end;
    ev[e].pinned := false;
    undefine mshr[m].src;
    mshr[m].phase := M_FILLED;
    if ev[e].st = E_BDONE then
      free_evict_entry(e);
    end;
    canonical();
  end;

  rule "non-allocating MSHR answers its read"
    mshr[m].phase = M_FILLED & mshr[m].nonalloc & port[mshr[m].tgt[0].port].credit
  ==>
  var p : port_t;
  begin
    p := mshr[m].tgt[0].port;
    serve_read(p, mshr[m].tgt[0].slot, mshr[m].buf);
    port[p].credit := false;
    port[p].rsp := true;
    free_mshr_entry(m);
    canonical();
  end;
end;

-- Same-line write-backs share an AWID, so DRAM writes and acknowledges them oldest first
ruleset e : evict_t do
  rule "DRAM writes an eviction entry and returns B"
    ev[e].st = E_LIVE & !ev[e].written
    & !exists f : evict_t do
        ev[f].st != E_FREE & ev[f].line = ev[e].line & ev[f].age < ev[e].age
      end
  ==>
  begin
    for g : group_t do
      if ev[e].strb[g] then
        dram[ev[e].line][g] := ev[e].data[g];
      end;
    end;
    ev[e].written := true;
    if ev[e].pinned then
      ev[e].st := E_BDONE;
    else
      free_evict_entry(e);
    end;
    canonical();
  end;
end;

-- Clock: S2 resolves, S1 looks up, S0 issues

-- Something for the pipeline to do: a slot in flight, a forward to drop, or a source
function pipe_busy() : boolean;
begin
  return s1.valid | s2.valid | fwd_valid
       | (exists m : mshr_t do
            (mshr[m].phase = M_FILLED & !mshr[m].nonalloc & !mshr[m].install_issued)
            | (mshr[m].phase = M_REPLAY & !mshr[m].replay_busy
               & port[mshr[m].tgt[0].port].credit)
          end)
       | (walks > 0 & !walk_busy & !walk_asleep)
       | (exists q : port_t do
            port[q].issue < port[q].made & !port[q].asleep
            & (is_read(port[q].req[port[q].issue].op) -> port[q].credit)
          end);
end;

ruleset v : way_t do
  rule "clock"
    pipe_busy()
    & (s1_chooses() -> s1_choice_ok(v)) & (!s1_chooses() -> v = 0)
  ==>
  var
    n1 : slot_rec_t;
    n2 : slot_rec_t;
    st : set_state_t;
    x : line_t;
    r : req_t;
    p : port_t;
    s : slot_t;
    m : opt_t;
    e : opt_t;
    n : opt_t;
    w : opt_t;
    all : strb_t;
    can_issue : boolean;
    install_now : opt_t;
    replay_now : opt_t;
    walk_now : boolean;
    port_now : opt_t;
    port_ok : array [port_t] of boolean;
    reject_port : opt_t;
    commit : boolean;
    credit_back : boolean;
    dirty : boolean;
    i : 0..MAX_TARGETS;
    ram_s0 : set_state_t;
    hit_waiting : array [port_t] of boolean;
  begin
    clear_slot(n1);
    clear_slot(n2);
    reject_port := -1;

    -- S1 lookup
    if s1.valid then
      n2 := s1;
      st := s1_state();
      n2.state := st;
      n2.hit := -1;
      n2.mmatch := -1;
      n2.ematch := -1;
      n2.choice := -1;
      if s1.kind != K_WALK then
        x := s1_line();
        n2.hit := s1_hit(st, x);
        n2.mmatch := mshr_of(x);
        if n2.mmatch != -1 then
          n2.mnonalloc := mshr[n2.mmatch].nonalloc;
        end;
        n2.ematch := youngest_evict(x);
      end;
      if s1_chooses() then
        n2.choice := v;
      end;
    end;

    -- S0 sources
    can_issue := !(FIX_SET_GAP & s1.valid);
    install_now := -1;
    replay_now := -1;
    walk_now := false;
    port_now := -1;
    for m2 : mshr_t do
      if install_now = -1 & mshr[m2].phase = M_FILLED & !mshr[m2].nonalloc
         & !mshr[m2].install_issued then
        install_now := m2;
      end;
      if replay_now = -1 & mshr[m2].phase = M_REPLAY & !mshr[m2].replay_busy then
        if port[mshr[m2].tgt[0].port].credit then
          replay_now := m2;
        end;
      end;
    end;
    for q : port_t do
      port_ok[q] := port[q].issue < port[q].made & !port[q].asleep
        & (is_read(port[q].req[port[q].issue].op) -> port[q].credit)
        & (!FIX_LATE_RESERVE -> (free_mshrs() > held_mshrs() & free_evicts() > held_mshrs()));
    end;
    if can_issue then
      if install_now != -1 then
        replay_now := -1;
      elsif replay_now != -1 then
      elsif walks > 0 & !walk_busy & !walk_asleep then
        walk_now := true;
      elsif port_ok[rr] then
        port_now := rr;
      elsif port_ok[1 - rr] then
        port_now := 1 - rr;
      end;
    else
      install_now := -1;
      replay_now := -1;
    end;

    -- S0 reads: state RAM before this cycle's write, line buffer before this cycle's merge
    ram_s0 := ram;
    if install_now != -1 then
      n1.buf := mshr[install_now].buf;
      n1.bmask := mshr[install_now].bmask;
    end;

    -- A hit waits only for higher-priority slots, the same-set gap and its own queue's reject
    for q : port_t do
      hit_waiting[q] := false;
    end;
    if can_issue & install_now = -1 & replay_now = -1 & !walk_now & port_now = -1 then
      for q : port_t do
        if port[q].issue < port[q].made & !port[q].asleep
           & (is_read(port[q].req[port[q].issue].op) -> port[q].credit) then
          x := port[q].req[port[q].issue].line;
          hit_waiting[q] := s1_hit(ram, x) != -1 & mshr_of(x) = -1;
        end;
      end;
    end;

    -- S2 resolve
    if s2.valid then
      st := s2.state;
      credit_back := s2.credit;

      if s2.kind = K_PORT then
        p := s2.port;
        s := s2.slot;
        r := port[p].req[s];
        x := r.line;
        m := s2.mmatch;
        commit := true;
        assert s = port[p].commit "port request resolved out of order";

        -- only a port with a read target in the MSHR can see its reads go backwards
        if m != -1 & FIX_REPLAY_BLOCK & mshr[m].phase = M_REPLAY & has_read_target(m, p) then
          commit := false;

        elsif s2.hit != -1 then
          w := s2.hit;
          if is_read(r.op) then
            serve_read(p, s, cdata[w]);
            credit_back := false;
            port[p].rsp := true;
            if r.op = CO then
              st[w].valid := false;
              st[w].dirty := false;
              undefine cdata[w];
              new_version(x);
              for g : group_t do
                ref[x][g] := mem_group(x, g);
              end;
            end;
          else
            new_version(x);
            for g : group_t do
              if writes_group(r.op, g) then
                cdata[w][g] := count[x];
                ref[x][g] := count[x];
              end;
            end;
            st[w].dirty := true;
            port[p].req[s].st := R_DONE;
            tidy(p);
          end;

        elsif m != -1 then
          if s2.mnonalloc | mshr[m].phase = M_FREE | mshr[m].phase = M_REPLAY
             | mshr[m].ntgt = MAX_TARGETS then
            commit := false;
          elsif FIX_INSTALL_REJECT & (mshr[m].install_issued | install_now = m) then
            commit := false;
          else
            if !is_read(r.op) then
              merge_write(m, r.op);
            end;
            add_target(m, p, s);
            port[p].req[s].st := R_PENDING;
          end;

        else
          e := s2.ematch;
          if e != -1 then
            if ev[e].st = E_FREE then
              if FIX_RETIRE_FORWARD then
                e := -1;
              else
                error "eviction entry used after it retired";
              end;
            end;
          end;
          if e != -1 & !full_strb(ev[e].strb) then
            commit := false;

          elsif r.mask = MASK_NONE | r.op = CO then
            if is_read(r.op) then
              n := free_mshr();
              if n = -1 then
                commit := false;
              else
                undefine mshr[n];
                mshr[n].line := x;
                mshr[n].nonalloc := true;
                mshr[n].ntgt := 0;
                mshr[n].rearms := 0;
                mshr[n].install_issued := false;
                mshr[n].replay_busy := false;
                start_fetch(n, e);
                add_target(n, p, s);
                port[p].req[s].st := R_PENDING;
              end;
            else
              if free_evict() = -1 then
                commit := false;
              else
                new_version(x);
                for g : group_t do
                  all[g] := writes_group(r.op, g);
                  if all[g] then
                    ref[x][g] := count[x];
                  end;
                end;
                alloc_evict(x, ref[x], all);
                port[p].req[s].st := R_DONE;
                tidy(p);
              end;
            end;

          else
            n := free_mshr();
            w := s2.choice;
            if n = -1 | w = -1 then
              commit := false;
            elsif st[w].valid & st[w].dirty & free_evict() = -1 then
              commit := false;
            else
              if st[w].valid & st[w].dirty then
                for g : group_t do
                  all[g] := true;
                end;
                alloc_evict(tag[w], cdata[w], all);
              end;
              st[w].valid := false;
              st[w].dirty := false;
              st[w].resv := true;
              undefine cdata[w];
              undefine mshr[n];
              mshr[n].line := x;
              mshr[n].way := w;
              mshr[n].nonalloc := false;
              mshr[n].mask := r.mask;
              mshr[n].ntgt := 0;
              mshr[n].rearms := 0;
              mshr[n].install_issued := false;
              mshr[n].replay_busy := false;
              start_fetch(n, e);
              if !is_read(r.op) then
                merge_write(n, r.op);
              end;
              add_target(n, p, s);
              port[p].req[s].st := R_PENDING;
            end;
          end;
        end;

        if commit then
          port[p].commit := port[p].commit + 1;
        else
          -- a wake-up since the slot issued means the reason may be gone already
          port[p].issue := port[p].commit;
          port[p].asleep := !(FIX_WAKE_WINDOW & port[p].woken);
          reject_port := p;
        end;

      elsif s2.kind = K_INSTALL then
        m := s2.mshr;
        w := mshr[m].way;
        if !st[w].resv | st[w].valid then
          error "install into a way that is not reserved";
        end;
        dirty := exists g : group_t do s2.bmask[g] end;
        st[w].valid := true;
        st[w].dirty := dirty;
        cdata[w] := s2.buf;
        mshr[m].install_issued := false;
        undefine mshr[m].buf;
        undefine mshr[m].bmask;

        -- ack write targets, keep read targets in order
        i := 0;
        while i < mshr[m].ntgt do
          p := mshr[m].tgt[i].port;
          s := mshr[m].tgt[i].slot;
          if is_read(port[p].req[s].op) then
            i := i + 1;
          else
            if port[p].req[s].st != R_PENDING then
              error "write ack for a request that is not pending";
            end;
            port[p].req[s].st := R_DONE;
            tidy(p);
            for j : 0..MAX_TARGETS-2 do
              if j >= i & j + 1 < mshr[m].ntgt then
                mshr[m].tgt[j] := mshr[m].tgt[j+1];
              end;
            end;
            mshr[m].ntgt := mshr[m].ntgt - 1;
            undefine mshr[m].tgt[mshr[m].ntgt];
          end;
        end;
        if mshr[m].ntgt = 0 | !FIX_VICTIM_GUARD then
          st[w].resv := false;
          undefine mshr[m].way;
        end;
        if mshr[m].ntgt = 0 then
          free_mshr_entry(m);
        else
          mshr[m].phase := M_REPLAY;
          wake();
        end;

      elsif s2.kind = K_REPLAY then
        m := s2.mshr;
        x := mshr[m].line;
        p := s2.port;
        s := s2.slot;
        mshr[m].replay_busy := false;
        if s2.hit != -1 then
          w := s2.hit;
          r := port[p].req[s];
          serve_read(p, s, cdata[w]);
          credit_back := false;
          port[p].rsp := true;
          if r.op = CO then
            st[w].valid := false;
            st[w].dirty := false;
            undefine cdata[w];
            new_version(x);
            for g : group_t do
              ref[x][g] := mem_group(x, g);
            end;
          end;
          pop_target(m);
          if mshr[m].ntgt = 0 then
            if FIX_VICTIM_GUARD then
              st[mshr[m].way].resv := false;
            end;
            free_mshr_entry(m);
          else
            wake();
          end;
        else
          -- re-arm: the line left after the install, fetch it again for the rest
          w := s2.choice;
          e := s2.ematch;
          if e != -1 then
            if ev[e].st = E_FREE then
              if FIX_RETIRE_FORWARD then
                e := -1;
              else
                error "eviction entry used after it retired";
              end;
            end;
          end;
          if FIX_VICTIM_GUARD then
            w := mshr[m].way;
            if st[w].valid | !st[w].resv then
              error "re-arm into a way that is not reserved and empty";
            end;
            assert mshr[m].rearms < MAX_REARM "livelock: MSHR re-armed again and again";
            mshr[m].rearms := mshr[m].rearms + 1;
            start_fetch(m, e);
          elsif w != -1 then
            if !(st[w].valid & st[w].dirty & free_evict() = -1) then
              assert mshr[m].rearms < MAX_REARM "livelock: MSHR re-armed again and again";
              mshr[m].rearms := mshr[m].rearms + 1;
              if st[w].valid & st[w].dirty then
                for g : group_t do
                  all[g] := true;
                end;
                alloc_evict(tag[w], cdata[w], all);
              end;
              st[w].valid := false;
              st[w].dirty := false;
              st[w].resv := true;
              undefine cdata[w];
              mshr[m].way := w;
              start_fetch(m, e);
            end;
          end;
        end;

      else
        w := s2.choice;
        if w = -1 then
          walks := walks - 1;
          walk_busy := false;
        elsif !st[w].valid then
          walks := walks - 1;
          walk_busy := false;
        elsif st[w].dirty & free_evict() = -1 then
          walk_busy := false;
          walk_asleep := !(FIX_WAKE_WINDOW & walk_woken);
        else
          if st[w].dirty then
            for g : group_t do
              all[g] := true;
            end;
            alloc_evict(tag[w], cdata[w], all);
          end;
          st[w].valid := false;
          st[w].dirty := false;
          undefine cdata[w];
          walks := walks - 1;
          walk_busy := false;
        end;
      end;

      if credit_back then
        port[s2.port].credit := true;
      end;
      ram := st;
      fwd := st;
      fwd_valid := true;
    else
      fwd_valid := false;
      undefine fwd;
    end;

    for q : port_t do
      if hit_waiting[q] & q != reject_port then
        error "hit held back by MSHR or eviction occupancy";
      end;
    end;

    -- Squash younger slots of a rejected queue
    if reject_port != -1 then
      if n2.valid & n2.kind = K_PORT & n2.port = reject_port then
        if n2.credit then
          port[n2.port].credit := true;
        end;
        clear_slot(n2);
      end;
      if port_now = reject_port then
        port_now := -1;
      end;
    end;

    -- S0 issue
    if install_now != -1 then
      n1.valid := true;
      n1.kind := K_INSTALL;
      n1.mshr := install_now;
      n1.credit := false;
      n1.reserve := false;
      mshr[install_now].install_issued := true;
      tag[mshr[install_now].way] := mshr[install_now].line;
    elsif replay_now != -1 then
      n1.valid := true;
      n1.kind := K_REPLAY;
      n1.mshr := replay_now;
      n1.port := mshr[replay_now].tgt[0].port;
      n1.slot := mshr[replay_now].tgt[0].slot;
      n1.credit := true;
      n1.reserve := false;
      port[n1.port].credit := false;
      mshr[replay_now].replay_busy := true;
    elsif walk_now then
      n1.valid := true;
      n1.kind := K_WALK;
      n1.credit := false;
      n1.reserve := false;
      walk_busy := true;
      walk_woken := false;
    elsif port_now != -1 then
      p := port_now;
      n1.valid := true;
      n1.kind := K_PORT;
      n1.port := p;
      n1.slot := port[p].issue;
      n1.credit := is_read(port[p].req[port[p].issue].op);
      n1.reserve := !FIX_LATE_RESERVE;
      if n1.credit then
        port[p].credit := false;
      end;
      port[p].issue := port[p].issue + 1;
      port[p].woken := false;
      rr := 1 - p;
    end;
    if n1.valid then
      n1.state := ram_s0;
    end;

    s1 := n1;
    s2 := n2;
    canonical();
  end;
end;

-- Finished

function all_done() : boolean;
begin
  return made = TOTAL_REQS
         & forall p : port_t do forall s : slot_t do
             port[p].req[s].st = R_DONE | port[p].req[s].st = R_IDLE
           end end;
end;

rule "finished"
  all_done() & !pipe_busy() & (forall e : evict_t do ev[e].st = E_FREE end)
==>
begin
end;

-- Ownership

invariant "one MSHR per line"
  forall m1 : mshr_t do forall m2 : mshr_t do
    (m1 < m2 & mshr[m1].phase != M_FREE & mshr[m2].phase != M_FREE)
      -> mshr[m1].line != mshr[m2].line
  end end;

invariant "one line per way"
  forall w1 : way_t do forall w2 : way_t do
    (w1 < w2 & ram[w1].valid & ram[w2].valid) -> tag[w1] != tag[w2]
  end end;

invariant "reserved way has exactly one MSHR"
  forall w : way_t do
    ram[w].resv =
      exists m : mshr_t do
        mshr[m].phase != M_FREE & !mshr[m].nonalloc & !isundefined(mshr[m].way)
        & mshr[m].way = w
      end
  end;

invariant "fetching MSHR holds an empty way"
  forall m : mshr_t do
    (mshr[m].phase = M_WAIT | mshr[m].phase = M_COPY | mshr[m].phase = M_FILLED)
    & !mshr[m].nonalloc -> !ram[mshr[m].way].valid
  end;

invariant "installed line has no fetch"
  forall m : mshr_t do
    (mshr[m].phase = M_WAIT | mshr[m].phase = M_COPY | mshr[m].phase = M_FILLED)
      -> !exists w : way_t do ram[w].valid & tag[w] = mshr[m].line end
  end;

invariant "pinned entry has its copying MSHR"
  forall e : evict_t do
    (ev[e].st != E_FREE & ev[e].pinned) ->
      exists m : mshr_t do mshr[m].phase = M_COPY & mshr[m].src = e end
  end;

-- Data

function cached(x : line_t) : boolean;
begin
  return exists w : way_t do ram[w].valid & tag[w] = x end;
end;

function buffered(x : line_t; g : group_t) : boolean;
begin
  return exists m : mshr_t do
    (mshr[m].phase = M_WAIT | mshr[m].phase = M_COPY | mshr[m].phase = M_FILLED)
    & mshr[m].line = x & mshr[m].bmask[g]
  end;
end;

function buffered_ok(x : line_t; g : group_t) : boolean;
begin
  return exists m : mshr_t do
    (mshr[m].phase = M_WAIT | mshr[m].phase = M_COPY | mshr[m].phase = M_FILLED)
    & mshr[m].line = x & mshr[m].bmask[g] & mshr[m].buf[g] = ref[x][g]
  end;
end;

invariant "cached line holds the latest write"
  forall w : way_t do forall g : group_t do
    ram[w].valid -> cdata[w][g] = ref[tag[w]][g]
  end end;

invariant "clean line matches memory"
  forall w : way_t do forall g : group_t do
    (ram[w].valid & !ram[w].dirty) -> cdata[w][g] = mem_group(tag[w], g)
  end end;

invariant "uncached line is in the line buffer or in memory"
  forall x : line_t do forall g : group_t do
    !cached(x) ->
      (buffered(x, g) ? buffered_ok(x, g) : mem_group(x, g) = ref[x][g])
  end end;

