-- Slice maintenance walk model

const
  NUM_LINES : 2;
  NUM_WAYS : 2;
  NUM_PORTS : 2;
  NUM_MSHRS : 2;
  NUM_EVICT : 2;
  NUM_GROUPS : 2;
  REQS_PER_PORT : 2;
  TOTAL_REQS : 2;
  MAX_TARGETS : 3;
  MAX_COUNT : 7;
  MAX_REARM : TOTAL_REQS + NUM_WAYS + 1;

  -- commands walked: 0 and 1 clean and invalidate a partition, 2 and 3 a
  -- range, 4 is a reclaim
  FIRST_CMD : 0;
  LAST_CMD : 4;

  -- the range of a range command holds line 0 only
  RANGE_LINE : 0;
  -- partition P lost this way, which a reclaim takes
  LOST_WAY : 0;

  -- walk rules, each false in a counterexample run
  FIX_WALK_WRITEBACK : true;
  FIX_WALK_LEFT : true;
  FIX_RECHECK_DIRTY : true;
  FIX_RECHECK_MATCH : true;
  FIX_WALK_RESERVED : true;
  FIX_WALK_KEEP_RESV : true;
  FIX_DRAIN_ALL : true;
  FIX_DRAIN_RETIRE : true;
  FIX_OUT_DRAIN : true;
  FIX_LANE_VICTIM : true;
  FIX_LANE_MATCH : true;
  FIX_LANE_LOAD : true;
  FIX_LANE_LIVE : true;
  FIX_REPLAY_WINDOW : true;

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
  ways_t : array [way_t] of boolean;

  op_t : enum { RD, WP };
  -- P allocates in way 1 and is the walked partition, Q allocates in way 0,
  -- E has an empty mask
  part_t : enum { PART_P, PART_Q, PART_E };
  req_state_t : enum { R_IDLE, R_QUEUED, R_PENDING, R_DONE };

  req_t : record
    st : req_state_t;
    op : op_t;
    line : line_t;
    part : part_t;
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
    again : boolean;
    ways : ways_t;
    lmatch : boolean;
    hit : opt_t;
    mmatch : opt_t;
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
    part : part_t;
    buf : data_t;
    bmask : strb_t;
    tgt : array [0..MAX_TARGETS-1] of target_t;
    ntgt : 0..MAX_TARGETS;
    src : evict_t;
    rearms : 0..MAX_REARM+1;
    install_issued : boolean;
    replay_busy : boolean;
    -- replay rejected for a line still to be read out, and a wake-up since
    -- the replay issued
    replay_sleep : boolean;
    replay_woken : boolean;
  end;

  evict_state_t : enum { E_FREE, E_LIVE, E_BDONE };

  evict_rec_t : record
    st : evict_state_t;
    line : line_t;
    data : data_t;
    strb : strb_t;
    age : 0..NUM_EVICT-1;
    pinned : boolean;
    -- written by a walk slot, kept only when FIX_DRAIN_ALL is off
    by_walk : boolean;
  end;

  cmd_op_t : enum { C_CLEAN, C_INVAL };
  cmd_match_t : enum { C_PART, C_RANGE, C_RECLAIM };
  walk_phase_t : enum { W_FIRST, W_SLOT, W_AGAIN, W_OUT, W_DRAIN, W_DONE };

var
  port : array [port_t] of port_rec_t;
  rr : port_t;
  tag : array [way_t] of line_t;
  owner : array [way_t] of part_t;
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
  made : 0..TOTAL_REQS;

  -- walker
  cmd_op : cmd_op_t;
  cmd_match : cmd_match_t;
  walk : walk_phase_t;
  walk_left : ways_t;
  walk_rsp : boolean;
  walk_rsp_left : ways_t;
  walk_wait : array [evict_t] of boolean;
  -- entries retired in this cycle, kept only when FIX_DRAIN_RETIRE is off
  retire_now : array [evict_t] of boolean;

  -- read-out lane: ways a walk slot made clean or invalid whose lines still
  -- wait to be read out (pending), their line addresses, and the entries
  -- reserved
  out_ways : ways_t;
  out_line : array [way_t] of line_t;
  out_resv : 0..NUM_EVICT;
  -- ways loaded in this cycle, kept only when FIX_LANE_LOAD is off
  out_loading : boolean;
  -- a read-out whose entry is not yet allocated, only when FIX_LANE_LIVE is off
  out_flight : boolean;
  out_fway : way_t;
  out_fdata : data_t;

  -- observer: the walk has passed the set, lines dirty in scope at acceptance,
  -- ways installed or written after the pass, lines written after the pass,
  -- lines the walk cleaned, invalidated or wrote back
  passed : boolean;
  due : array [line_t] of boolean;
  due_data : array [line_t] of data_t;
  fresh : array [way_t] of boolean;
  late : array [way_t] of boolean;
  late_write : array [line_t] of boolean;
  touched : array [line_t] of boolean;

-- Helpers

function is_read(op : op_t) : boolean;
begin
  return op = RD;
end;

function writes_group(op : op_t; g : group_t) : boolean;
begin
  return op = WP & g = 0;
end;

function in_mask(w : way_t; pt : part_t) : boolean;
begin
  return (pt = PART_P & w = 1) | (pt = PART_Q & w = 0);
end;

function request_offered(op : op_t; x : line_t; pt : part_t) : boolean;
begin
  return pt != PART_Q & (pt = PART_E -> op = WP);
end;

-- A valid way the command takes
function walk_match(w : way_t) : boolean;
begin
  switch cmd_match
  case C_PART:
    return owner[w] = PART_P;
  case C_RANGE:
    return tag[w] = RANGE_LINE;
  else
    return owner[w] = PART_P & w = LOST_WAY;
  end;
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

function free_mshr() : opt_t;
begin
  for m : mshr_t do
    if mshr[m].phase = M_FREE then
      return m;
    end;
  end;
  return -1;
end;

-- A free entry that no read-out has reserved
function free_evict() : opt_t;
var n : 0..NUM_EVICT; first : opt_t;
begin
  n := 0;
  first := -1;
  for e : evict_t do
    if ev[e].st = E_FREE then
      n := n + 1;
      if first = -1 then
        first := e;
      end;
    end;
  end;
  if n > out_resv then
    return first;
  end;
  return -1;
end;

-- The lane holds a set: ways pending or a read-out not yet in its entry
function out_pending() : boolean;
begin
  return out_flight | exists u : way_t do out_ways[u] end;
end;

-- Pending ways as S1 compares them
function s1_pending(w : way_t) : boolean;
begin
  return out_ways[w] & !out_loading;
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
      if ev[e].st = E_LIVE & ev[e].line = x & ev[e].age = a & ev[e].strb[g] then
        d := ev[e].data[g];
      end;
    end;
  end;
  -- a line still to be read out follows every live entry into memory
  if out_flight then
    if out_line[out_fway] = x then
      d := out_fdata[g];
    end;
  end;
  for w : way_t do
    if out_ways[w] & out_line[w] = x then
      d := cdata[w][g];
    end;
  end;
  return d;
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
  if fwd_valid then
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

function victim_ok(st : set_state_t; w : way_t; pt : part_t) : boolean;
begin
  return in_mask(w, pt) & !st[w].resv & !(FIX_LANE_VICTIM & s1_pending(w));
end;

-- The line of the S1 slot is the line of a pending way
function s1_line_match(x : line_t) : boolean;
begin
  return FIX_LANE_MATCH & exists u : way_t do s1_pending(u) & out_line[u] = x end;
end;

-- Victim of the S1 slot, the one way of its partition
function s1_victim() : opt_t;
var st : set_state_t; r : req_t;
begin
  if !s1.valid | s1.kind != K_PORT then
    return -1;
  end;
  st := s1_state();
  r := port[s1.port].req[s1.slot];
  if s1_hit(st, r.line) != -1 then
    return -1;
  end;
  for w : way_t do
    if victim_ok(st, w, r.part) then
      return w;
    end;
  end;
  return -1;
end;

-- Sources at S0, from the state at the start of the cycle
function port_ready(q : port_t) : boolean;
begin
  return port[q].issue < port[q].made & !port[q].asleep
       & (is_read(port[q].req[port[q].issue].op) -> port[q].credit);
end;

function walk_ready() : boolean;
begin
  return walk = W_FIRST | (walk = W_AGAIN & free_evict() != -1);
end;

function install_ready() : opt_t;
begin
  for m : mshr_t do
    if mshr[m].phase = M_FILLED & !mshr[m].install_issued then
      return m;
    end;
  end;
  return -1;
end;

function replay_ready() : opt_t;
begin
  for m : mshr_t do
    if mshr[m].phase = M_REPLAY & !mshr[m].replay_busy & !mshr[m].replay_sleep
       & port[mshr[m].tgt[0].port].credit then
      return m;
    end;
  end;
  return -1;
end;

-- The walk and a port queue both want the next slot, and the arbiter may pick either
function walk_contends() : boolean;
begin
  return !s1.valid & install_ready() = -1 & replay_ready() = -1 & walk_ready()
       & exists q : port_t do port_ready(q) end;
end;

-- State changes

procedure wake();
begin
  for p : port_t do
    port[p].asleep := false;
    port[p].woken := true;
  end;
  for m : mshr_t do
    if mshr[m].phase != M_FREE then
      mshr[m].replay_sleep := false;
      if mshr[m].replay_busy then
        mshr[m].replay_woken := true;
      end;
    end;
  end;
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

-- A write ordered after the walk passed the set is not the walk's to clean
procedure note_write(x : line_t);
begin
  if passed then
    late_write[x] := true;
  end;
end;

procedure check_latest(x : line_t; d : data_t; s : strb_t);
begin
  for g : group_t do
    if s[g] then
      assert d[g] = ref[x][g] "write-back older than the latest write of its line";
    end;
  end;
end;

-- Allocate an entry. Its data is the latest unless it was read a cycle
-- earlier (a read-out whose entry follows at the next clock).
procedure alloc_evict(x : line_t; d : data_t; s : strb_t; from_walk : boolean; latest : boolean);
var e : opt_t; n : 0..NUM_EVICT;
begin
  e := free_evict();
  assert e != -1 "eviction entry allocated while none is free";
  if latest then
    check_latest(x, d, s);
  end;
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
  ev[e].by_walk := !FIX_DRAIN_ALL & from_walk;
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
  walk_wait[e] := false;
  if !FIX_DRAIN_RETIRE then
    retire_now[e] := true;
  end;
  wake();
end;

procedure free_mshr_entry(m : mshr_t);
begin
  undefine mshr[m];
  mshr[m].phase := M_FREE;
  mshr[m].install_issued := false;
  mshr[m].replay_busy := false;
  mshr[m].replay_sleep := false;
  mshr[m].replay_woken := false;
  wake();
end;

-- The data array keeps the bytes of a way that lost its line. The model forgets
-- them unless a later visit without the dirty recheck can read them.
procedure drop_data(w : way_t);
begin
  if FIX_RECHECK_DIRTY then
    undefine cdata[w];
  end;
  fresh[w] := false;
  late[w] := false;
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
  note_write(x);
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

-- Start state: older write-backs of both lines fill the eviction buffer. Way 1
-- holds nothing, line 0 dirty, or line 0 dirty and still reserved by the MSHR
-- that installed it, with a read of port 1 left to replay. Way 0 holds nothing,
-- or line 1 dirty for P (a way P lost) or for Q. The command is accepted in
-- this state.

procedure put_dirty(w : way_t; x : line_t; pt : part_t);
begin
  tag[w] := x;
  owner[w] := pt;
  ram[w].valid := true;
  ram[w].dirty := true;
  new_version(x);
  for g : group_t do
    cdata[w][g] := count[x];
    ref[x][g] := count[x];
  end;
end;

ruleset cmd : FIRST_CMD..LAST_CMD; x1 : 0..2; y0 : 0..2 do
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
    rr := 0;
    for w : way_t do
      undefine tag[w];
      undefine owner[w];
      undefine cdata[w];
      ram[w].valid := false;
      ram[w].dirty := false;
      ram[w].resv := false;
      fresh[w] := false;
      late[w] := false;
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
      mshr[m].replay_sleep := false;
      mshr[m].replay_woken := false;
      fill_msg[m] := false;
    end;
    for x : line_t do
      for g : group_t do
        dram[x][g] := 0;
        ref[x][g] := 0;
      end;
      count[x] := 0;
      due[x] := false;
      undefine due_data[x];
      late_write[x] := false;
      touched[x] := false;
    end;

    -- older write-backs, oldest in entry 0
    for e : evict_t do
      undefine ev[e];
      walk_wait[e] := false;
      retire_now[e] := false;
    end;
    for e : evict_t do
      ev[e].st := E_LIVE;
      ev[e].line := e;
      new_version(e);
      for g : group_t do
        ev[e].data[g] := count[e];
        ev[e].strb[g] := true;
        ref[e][g] := count[e];
      end;
      ev[e].age := e;
      ev[e].pinned := false;
      ev[e].by_walk := false;
    end;

    -- dirty lines
    if x1 != 0 then
      put_dirty(1, 0, PART_P);
    end;
    if y0 != 0 then
      put_dirty(0, 1, (y0 = 2) ? PART_Q : PART_P);
    end;

    -- The replay waits because port 1 has not taken the response of an earlier
    -- read. That read and the one in the MSHR are outside the request budget.
    if x1 = 2 then
      ram[1].resv := true;
      mshr[0].phase := M_REPLAY;
      mshr[0].line := 0;
      mshr[0].way := 1;
      mshr[0].part := PART_P;
      mshr[0].ntgt := 1;
      mshr[0].tgt[0].port := 1;
      mshr[0].tgt[0].slot := 0;
      mshr[0].rearms := 0;
      port[1].req[0].st := R_PENDING;
      port[1].req[0].op := RD;
      port[1].req[0].line := 0;
      port[1].req[0].part := PART_P;
      port[1].made := 1;
      port[1].issue := 1;
      port[1].commit := 1;
      port[1].credit := false;
      port[1].rsp := true;
    end;

    -- Accept the command
    cmd_op := (cmd = 0 | cmd = 2) ? C_CLEAN : C_INVAL;
    cmd_match := (cmd <= 1) ? C_PART : ((cmd <= 3) ? C_RANGE : C_RECLAIM);
    for w : way_t do
      if ram[w].valid & ram[w].dirty & walk_match(w) then
        due[tag[w]] := true;
        due_data[tag[w]] := cdata[w];
      end;
    end;
    for w : way_t do
      out_ways[w] := false;
      undefine out_line[w];
    end;
    out_resv := 0;
    out_loading := false;
    out_flight := false;
    undefine out_fway;
    undefine out_fdata;
    walk := W_FIRST;
    undefine walk_left;
    walk_rsp := false;
    undefine walk_rsp_left;
    passed := false;
    made := 0;
  end;
end;

-- Ports queue requests

ruleset p : port_t; op : op_t; x : line_t; pt : part_t do
  rule "port queues a request"
    port[p].made < REQS_PER_PORT & made < TOTAL_REQS & request_offered(op, x, pt)
  ==>
  begin
    made := made + 1;
    port[p].req[port[p].made].st := R_QUEUED;
    port[p].req[port[p].made].op := op;
    port[p].req[port[p].made].line := x;
    port[p].req[port[p].made].part := pt;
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
  end;
end;

-- Same-line write-backs share an AWID, so DRAM writes and acknowledges them oldest first
ruleset e : evict_t do
  rule "DRAM writes an eviction entry and returns B"
    ev[e].st = E_LIVE
    & !exists f : evict_t do
        ev[f].st = E_LIVE & ev[f].line = ev[e].line & ev[f].age < ev[e].age
      end
  ==>
  begin
    for g : group_t do
      if ev[e].strb[g] then
        assert ev[e].data[g] >= dram[ev[e].line][g]
          "write-backs of one line reach DRAM out of order";
        dram[ev[e].line][g] := ev[e].data[g];
      end;
    end;
    if ev[e].pinned then
      ev[e].st := E_BDONE;
    else
      free_evict_entry(e);
    end;
  end;
end;

-- Walker done once every entry it waits for has retired

-- Allocate the reserved entry of a read-out, which wakes rejected requests
procedure readout_alloc(u : way_t; d : data_t; latest : boolean);
var all : strb_t;
begin
  for g : group_t do
    all[g] := true;
  end;
  out_resv := out_resv - 1;
  alloc_evict(out_line[u], d, all, true, latest);
  undefine out_line[u];
  wake();
end;

-- Read out a pending way in any step. The way stays pending until its entry
-- is live, so S1 finds the line in one of the two.
ruleset u : way_t do
  rule "read-out"
    out_ways[u] & !out_loading & !out_flight
  ==>
  var all : strb_t;
  begin
    if FIX_LANE_LIVE then
      readout_alloc(u, cdata[u], true);
    else
      -- the entry follows at the next clock edge
      for g : group_t do
        all[g] := true;
      end;
      check_latest(out_line[u], cdata[u], all);
      out_flight := true;
      out_fway := u;
      out_fdata := cdata[u];
    end;
    out_ways[u] := false;
    if !ram[u].valid then
      drop_data(u);
    end;
  end;
end;

-- The walker waits for the read-out lane, then for every write-back live then
rule "read-out lane empty"
  walk = W_OUT & !out_pending()
==>
begin
  walk := W_DRAIN;
  for f : evict_t do
    walk_wait[f] := ev[f].st != E_FREE & (FIX_DRAIN_ALL | ev[f].by_walk);
  end;
end;

rule "walk done"
  walk = W_DRAIN & forall e : evict_t do !walk_wait[e] end
==>
begin
  cover "done with a line of the scope dirtied after the pass"
    exists w : way_t do ram[w].valid & ram[w].dirty & walk_match(w) end;
  cover "done with a line dirty at acceptance dirty again from a write before the pass"
    exists w : way_t do
      ram[w].valid & ram[w].dirty & due[tag[w]] & !late_write[tag[w]]
    end;
  walk := W_DONE;
end;

-- Clock: S2 resolves, S1 looks up, S0 issues

-- Something for the pipeline or the walker to do in the next cycle
function pipe_busy() : boolean;
begin
  return s1.valid | s2.valid | fwd_valid | walk_rsp | out_loading | out_flight
       | install_ready() != -1 | replay_ready() != -1 | walk_ready()
       | (exists q : port_t do port_ready(q) end)
       | (exists e : evict_t do retire_now[e] end);
end;

ruleset pick_walk : boolean do
  rule "clock"
    pipe_busy() & (walk_contends() | pick_walk)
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
    wb : opt_t;
    all : strb_t;
    left : ways_t;
    install_now : opt_t;
    replay_now : opt_t;
    walk_now : boolean;
    port_now : opt_t;
    reject_port : opt_t;
    commit : boolean;
    credit_back : boolean;
    dirty : boolean;
    i : 0..MAX_TARGETS;
    ram_s0 : set_state_t;
    live : array [evict_t] of boolean;
    was_loading : boolean;
    seen_read_pending : boolean;
    seen_write_pending : boolean;
    seen_port_hazard : boolean;
    seen_around_hazard : boolean;
    seen_replay_hazard : boolean;
    seen_victim_pending : boolean;
    seen_rearm : boolean;
    seen_out_wait : boolean;
  begin
    clear_slot(n1);
    clear_slot(n2);
    was_loading := out_loading;
    seen_read_pending := false;
    seen_write_pending := false;
    seen_port_hazard := false;
    seen_around_hazard := false;
    seen_replay_hazard := false;
    seen_victim_pending := false;
    seen_rearm := false;
    seen_out_wait := false;
    reject_port := -1;
    for f : evict_t do
      live[f] := ev[f].st != E_FREE | retire_now[f];
    end;

    -- S1 lookup
    if s1.valid then
      n2 := s1;
      st := s1_state();
      n2.state := st;
      n2.hit := -1;
      n2.mmatch := -1;
      n2.ematch := -1;
      n2.choice := -1;
      n2.lmatch := false;
      if s1.kind != K_WALK then
        x := s1_line();
        n2.hit := s1_hit(st, x);
        n2.mmatch := mshr_of(x);
        n2.ematch := youngest_evict(x);
        n2.lmatch := s1_line_match(x);
      end;
      n2.choice := s1_victim();
    end;

    -- S0 sources: install, replay, walk, then port queues in turn
    install_now := -1;
    replay_now := -1;
    walk_now := false;
    port_now := -1;
    if !s1.valid then
      install_now := install_ready();
      if install_now = -1 then
        replay_now := replay_ready();
      end;
      if install_now = -1 & replay_now = -1 then
        if walk_ready() & (pick_walk | !exists q : port_t do port_ready(q) end) then
          walk_now := true;
        elsif port_ready(rr) then
          port_now := rr;
        elsif port_ready(1 - rr) then
          port_now := 1 - rr;
        end;
      end;
    end;

    -- Walker takes the result registered after the S2 of its last slot
    if walk_rsp then
      if FIX_WALK_LEFT & exists u : way_t do walk_rsp_left[u] end then
        walk := W_AGAIN;
        walk_left := walk_rsp_left;
      elsif FIX_OUT_DRAIN & out_pending() then
        walk := W_OUT;
        seen_out_wait := true;
      else
        -- Wait for every write-back live now. One that retired this cycle has its B.
        walk := W_DRAIN;
        for f : evict_t do
          walk_wait[f] := live[f] & (FIX_DRAIN_ALL | ev[f].by_walk)
                          & (FIX_DRAIN_RETIRE -> ev[f].st != E_FREE);
        end;
        cover "walk waits for write-backs at its end" exists f : evict_t do walk_wait[f] end;
      end;
      walk_rsp := false;
      undefine walk_rsp_left;
    end;

    -- S0 reads: state RAM before this cycle's write, line buffer before this cycle's merge
    ram_s0 := ram;
    if install_now != -1 then
      n1.buf := mshr[install_now].buf;
      n1.bmask := mshr[install_now].bmask;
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

        if m != -1 & mshr[m].phase = M_REPLAY then
          commit := false;

        elsif s2.hit != -1 then
          w := s2.hit;
          seen_read_pending := is_read(r.op) & out_ways[w];
          seen_write_pending := !is_read(r.op) & out_ways[w];
          if is_read(r.op) then
            serve_read(p, s, cdata[w]);
            credit_back := false;
            port[p].rsp := true;
          else
            new_version(x);
            note_write(x);
            for g : group_t do
              if writes_group(r.op, g) then
                cdata[w][g] := count[x];
                ref[x][g] := count[x];
              end;
            end;
            st[w].dirty := true;
            cover "write hit after the walk passed the set" passed;
            late[w] := late[w] | passed;
            port[p].req[s].st := R_DONE;
            tidy(p);
          end;

        elsif s2.lmatch then
          -- line hazard: the line's data waits in the array for its read-out
          seen_port_hazard := true;
          seen_around_hazard := r.part = PART_E;
          commit := false;

        elsif m != -1 then
          if mshr[m].phase = M_FREE | mshr[m].ntgt = MAX_TARGETS
             | mshr[m].install_issued | install_now = m then
            commit := false;
          else
            if !is_read(r.op) then
              merge_write(m, r.op);
            end;
            add_target(m, p, s);
            port[p].req[s].st := R_PENDING;
          end;

        else
          -- an entry that retired after the S1 match is no match
          e := s2.ematch;
          if e != -1 then
            if ev[e].st = E_FREE then
              e := -1;
            end;
          end;
          if e != -1 & !full_strb(ev[e].strb) then
            commit := false;

          elsif r.part = PART_E then
            if free_evict() = -1 then
              commit := false;
            else
              new_version(x);
              note_write(x);
              for g : group_t do
                all[g] := writes_group(r.op, g);
                if all[g] then
                  ref[x][g] := count[x];
                end;
              end;
              alloc_evict(x, ref[x], all, false, true);
              port[p].req[s].st := R_DONE;
              tidy(p);
            end;

          else
            n := free_mshr();
            w := s2.choice;
            seen_victim_pending := w = -1 & out_ways[1];
            if n = -1 | w = -1 then
              commit := false;
            elsif st[w].valid & st[w].dirty & free_evict() = -1 then
              commit := false;
            else
              if st[w].valid & st[w].dirty then
                cover "miss evicts a line dirty at acceptance before the walk passes"
                  !passed & due[tag[w]];
                for g : group_t do
                  all[g] := true;
                end;
                alloc_evict(tag[w], cdata[w], all, false, true);
              end;
              cover "miss copies the line from a write-back" e != -1;
              st[w].valid := false;
              st[w].dirty := false;
              st[w].resv := true;
              drop_data(w);
              undefine mshr[n];
              mshr[n].line := x;
              mshr[n].way := w;
              mshr[n].part := r.part;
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
          port[p].asleep := !port[p].woken;
          reject_port := p;
        end;

      elsif s2.kind = K_INSTALL then
        m := s2.mshr;
        w := mshr[m].way;
        if !st[w].resv | st[w].valid then
          error "install into a way that is not reserved";
        end;
        assert !out_ways[w] "install into a way still to be read out";
        dirty := exists g : group_t do s2.bmask[g] end;
        st[w].valid := true;
        st[w].dirty := dirty;
        cdata[w] := s2.buf;
        fresh[w] := passed;
        late[w] := passed;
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
        if mshr[m].ntgt = 0 then
          st[w].resv := false;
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
          mshr[m].replay_woken := false;
          serve_read(p, s, cdata[w]);
          credit_back := false;
          port[p].rsp := true;
          pop_target(m);
          if mshr[m].ntgt = 0 then
            st[mshr[m].way].resv := false;
            free_mshr_entry(m);
          else
            wake();
          end;
        elsif s2.lmatch then
          -- line hazard: wait for a wake-up unless one came since the issue
          seen_replay_hazard := true;
          mshr[m].replay_sleep := !(FIX_REPLAY_WINDOW & mshr[m].replay_woken);
          mshr[m].replay_woken := false;
        else
          -- re-arm: the walk invalidated the line after the install
          mshr[m].replay_woken := false;
          e := s2.ematch;
          if e != -1 then
            if ev[e].st = E_FREE then
              e := -1;
            end;
          end;
          w := mshr[m].way;
          if st[w].valid | !st[w].resv then
            error "re-arm into a way that is not reserved and empty";
          end;
          assert mshr[m].rearms < MAX_REARM "livelock: MSHR re-armed again and again";
          mshr[m].rearms := mshr[m].rearms + 1;
          seen_rearm := true;
          start_fetch(m, e);
        end;

      else
        -- walk slot: the first visit takes every matching way, a later one the
        -- dirty ways left
        for u : way_t do
          left[u] := false;
        end;
        wb := -1;
        if !s2.again then
          passed := true;
          cover "first visit meets an installed reserved dirty way"
            exists u : way_t do st[u].valid & st[u].resv & st[u].dirty & walk_match(u) end;
          for u : way_t do
            if st[u].valid & walk_match(u) & (FIX_WALK_RESERVED | !st[u].resv) then
              if !st[u].dirty then
                touched[tag[u]] := true;
                if cmd_op = C_INVAL then
                  st[u].valid := false;
                  if !FIX_WALK_KEEP_RESV then
                    st[u].resv := false;
                  end;
                  drop_data(u);
                end;
              elsif !FIX_WALK_WRITEBACK & cmd_op = C_INVAL then
                st[u].valid := false;
                st[u].dirty := false;
                drop_data(u);
              elsif wb = -1 & free_evict() != -1 then
                wb := u;
              else
                left[u] := true;
              end;
            end;
          end;
        else
          cover "later visit finds a listed way changed"
            exists u : way_t do
              s2.ways[u] & !(st[u].valid & walk_match(u) & st[u].dirty)
            end;
          for u : way_t do
            if s2.ways[u]
               & (!FIX_RECHECK_DIRTY | (st[u].valid & st[u].dirty))
               & (!FIX_RECHECK_MATCH | walk_match(u)) then
              if wb = -1 & free_evict() != -1 then
                wb := u;
              else
                left[u] := true;
              end;
            end;
          end;
        end;
        cover "later visit writes back a line installed after the pass"
          s2.again & wb != -1 & fresh[wb];
        if wb != -1 then
          if st[wb].valid then
            assert walk_match(wb) "walk changed a line outside its scope";
          end;
          for g : group_t do
            all[g] := true;
          end;
          alloc_evict(tag[wb], cdata[wb], all, true, true);
          touched[tag[wb]] := true;
          st[wb].dirty := false;
          if cmd_op = C_INVAL then
            st[wb].valid := false;
            if !FIX_WALK_KEEP_RESV then
              st[wb].resv := false;
            end;
            drop_data(wb);
          end;
        end;
        -- Hand further dirty ways to the read-out lane while it is empty, each
        -- with a reserved entry. The array keeps their data until the read-out.
        if wb != -1 & !out_pending() then
          for u : way_t do
            if left[u] & free_evict() != -1 then
              left[u] := false;
              out_ways[u] := true;
              out_loading := !FIX_LANE_LOAD;
              out_line[u] := tag[u];
              out_resv := out_resv + 1;
              touched[tag[u]] := true;
              st[u].dirty := false;
              if cmd_op = C_INVAL then
                st[u].valid := false;
                if !FIX_WALK_KEEP_RESV then
                  st[u].resv := false;
                end;
              end;
            end;
          end;
        end;
        -- A range or a reclaim matches one way only, so only a partition
        -- command can hand a way over
        cover "walk slot hands a dirty way to the read-out lane"
          cmd_match != C_PART | exists u : way_t do out_ways[u] end;
        cover "first visit writes back a dirty way" !s2.again & wb != -1;
        cover "first visit leaves a dirty way" !s2.again & exists u : way_t do left[u] end;
        cover "later visit writes back a way" s2.again & wb != -1;
        cover "later visit leaves a dirty way" s2.again & exists u : way_t do left[u] end;
        walk_rsp := true;
        walk_rsp_left := left;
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
      mshr[install_now].install_issued := true;
      tag[mshr[install_now].way] := mshr[install_now].line;
      owner[mshr[install_now].way] := mshr[install_now].part;
    elsif replay_now != -1 then
      n1.valid := true;
      n1.kind := K_REPLAY;
      n1.mshr := replay_now;
      n1.port := mshr[replay_now].tgt[0].port;
      n1.slot := mshr[replay_now].tgt[0].slot;
      n1.credit := true;
      port[n1.port].credit := false;
      mshr[replay_now].replay_busy := true;
    elsif walk_now then
      n1.valid := true;
      n1.kind := K_WALK;
      n1.credit := false;
      n1.again := walk = W_AGAIN;
      if walk = W_AGAIN then
        n1.ways := walk_left;
      end;
      walk := W_SLOT;
      undefine walk_left;
    elsif port_now != -1 then
      p := port_now;
      n1.valid := true;
      n1.kind := K_PORT;
      n1.port := p;
      n1.slot := port[p].issue;
      n1.credit := is_read(port[p].req[port[p].issue].op);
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

    -- read-out entry allocated a cycle after the read
    if out_flight then
      readout_alloc(out_fway, out_fdata, false);
      out_flight := false;
      undefine out_fway;
      undefine out_fdata;
    end;
    if was_loading then
      out_loading := false;
    end;

    -- Only an invalidate drops a line that a replay then misses, so a run of
    -- one clean has no re-arm
    cover "replay misses after the walk and re-arms"
      (FIRST_CMD = LAST_CMD & cmd_op = C_CLEAN) | seen_rearm;

    -- Pending ways arise only under a partition command, because a range or
    -- a reclaim matches one way only. A pending way stays valid under a clean
    -- and invalid under an invalidate.
    cover "walker waits for the read-out lane at its end"
      cmd_match != C_PART | seen_out_wait;
    cover "read hits a way still to be read out"
      cmd_match != C_PART | cmd_op = C_INVAL | seen_read_pending;
    cover "write hits a way still to be read out"
      cmd_match != C_PART | cmd_op = C_INVAL | seen_write_pending;
    cover "miss rejected for a line still to be read out"
      cmd_match != C_PART | cmd_op = C_CLEAN | seen_port_hazard;
    cover "write around rejected for a line still to be read out"
      cmd_match != C_PART | cmd_op = C_CLEAN | seen_around_hazard;
    cover "replay rejected for a line still to be read out"
      cmd_match != C_PART | cmd_op = C_CLEAN | seen_replay_hazard;
    cover "miss finds its one way still to be read out"
      cmd_match != C_PART | cmd_op = C_CLEAN | seen_victim_pending;

    for f : evict_t do
      retire_now[f] := false;
    end;
    s1 := n1;
    s2 := n2;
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
  all_done() & !pipe_busy() & walk = W_DONE
  & (forall e : evict_t do ev[e].st = E_FREE end)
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
        mshr[m].phase != M_FREE & mshr[m].way = w
      end
  end;

invariant "fetching MSHR holds an empty way"
  forall m : mshr_t do
    (mshr[m].phase = M_WAIT | mshr[m].phase = M_COPY | mshr[m].phase = M_FILLED)
      -> !ram[mshr[m].way].valid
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

-- Walk at done

invariant "dirty line of the scope left at done"
  walk = W_DONE ->
    forall w : way_t do
      (ram[w].valid & ram[w].dirty & walk_match(w)) -> late[w]
    end;

invariant "line of the scope still cached after an invalidate"
  (walk = W_DONE & cmd_op = C_INVAL) ->
    forall w : way_t do
      (ram[w].valid & walk_match(w)) -> fresh[w]
    end;

invariant "dirty line of the scope not in DRAM at done"
  walk = W_DONE ->
    forall x : line_t do forall g : group_t do
      (due[x] & !late_write[x]) -> dram[x][g] >= due_data[x][g]
    end end;

invariant "line the walk took is not the latest in DRAM at done"
  walk = W_DONE ->
    forall x : line_t do forall g : group_t do
      (touched[x] & !late_write[x]) -> dram[x][g] = ref[x][g]
    end end;

-- Progress

liveness "walk completes" walk = W_DONE;
