-- Slice message model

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
  FIX_VICTIM_GUARD : true;
  FIX_REPLAY_BLOCK : true;
  FIX_REARM : true;
  FIX_AW_ORDER : true;
  FIX_B_ORDER : true;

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
  req_state_t : enum { R_IDLE, R_READY, R_ASLEEP, R_PENDING, R_DONE };

  req_t : record
    st : req_state_t;
    op : op_t;
    line : line_t;
    mask : mask_t;
    seen : count_t;
  end;

  port_rec_t : record
    req : array [slot_t] of req_t;
    head : head_t;
  end;

  way_rec_t : record
    valid : boolean;
    resv : boolean;
    dirty : boolean;
    line : line_t;
    data : data_t;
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
  end;

  evict_state_t : enum { E_FREE, E_DATA, E_SENT, E_BDONE };

  evict_rec_t : record
    st : evict_state_t;
    line : line_t;
    data : data_t;
    strb : strb_t;
    age : 0..NUM_EVICT-1;
    rank : 0..NUM_EVICT-1;
    border : 0..NUM_EVICT-1;
    pinned : boolean;
    written : boolean;
  end;

var
  port : array [port_t] of port_rec_t;
  way : array [way_t] of way_rec_t;
  mshr : array [mshr_t] of mshr_rec_t;
  ev : array [evict_t] of evict_rec_t;
  fill_msg : array [mshr_t] of boolean;
  b_msg : array [evict_t] of boolean;
  dram : array [line_t] of data_t;
  ref : array [line_t] of data_t;
  count : array [line_t] of count_t;
  walks : 0..NUM_WALKS;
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

function hit_way(x : line_t) : opt_t;
begin
  for w : way_t do
    if way[w].valid & way[w].line = x then
      return w;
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

function free_evict() : opt_t;
begin
  for e : evict_t do
    if ev[e].st = E_FREE then
      return e;
    end;
  end;
  return -1;
end;

function live_evicts() : 0..NUM_EVICT;
var n : 0..NUM_EVICT;
begin
  n := 0;
  for e : evict_t do
    if ev[e].st != E_FREE then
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

-- Memory-side value: DRAM with the unwritten eviction entries applied oldest first
function mem_value(x : line_t) : data_t;
var d : data_t;
begin
  d := dram[x];
  for a : 0..NUM_EVICT-1 do
    for e : evict_t do
      if ev[e].st != E_FREE & ev[e].line = x & ev[e].age = a & !ev[e].written then
        for g : group_t do
          if ev[e].strb[g] then
            d[g] := ev[e].data[g];
          end;
        end;
      end;
    end;
  end;
  return d;
end;

-- A way stays reserved until its MSHR has served its last target
function victim_ok(w : way_t; mk : mask_t) : boolean;
begin
  return in_mask(w, mk) & !way[w].resv;
end;

function any_victim(mk : mask_t) : boolean;
begin
  return exists w : way_t do victim_ok(w, mk) end;
end;

-- Invalid ways first, otherwise any eligible way (covers every RRIP outcome)
function victim_pick(w : way_t; mk : mask_t) : boolean;
begin
  return victim_ok(w, mk)
       & (!way[w].valid | !exists u : way_t do victim_ok(u, mk) & !way[u].valid end);
end;

function victim_fits(w : way_t) : boolean;
begin
  return !(way[w].valid & way[w].dirty) | free_evict() != -1;
end;

-- Port request path that allocates an MSHR with a victim
function port_allocates(op : op_t; x : line_t; mk : mask_t) : boolean;
var e : opt_t;
begin
  if hit_way(x) != -1 | mshr_of(x) != -1 then
    return false;
  end;
  e := youngest_evict(x);
  if e != -1 then
    if !full_strb(ev[e].strb) then
      return false;
    end;
  end;
  return mk != MASK_NONE & op != CO;
end;

-- State changes

procedure wake();
begin
  for p : port_t do
    if port[p].head < REQS_PER_PORT then
      if port[p].req[port[p].head].st = R_ASLEEP then
        port[p].req[port[p].head].st := R_READY;
      end;
    end;
  end;
end;

-- Forget finished requests that no older read can still be compared with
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

procedure accept(p : port_t; st : req_state_t);
begin
  port[p].req[port[p].head].st := st;
  port[p].head := port[p].head + 1;
  tidy(p);
end;

procedure new_version(x : line_t);
begin
  assert count[x] < MAX_COUNT "version counter range";
  count[x] := count[x] + 1;
end;

-- A read is ordered when it is served: it must return the latest ordered write,
-- and an older read of the same port and line served after a younger one must
-- not see a change the younger one missed.
procedure serve_read(p : port_t; s : slot_t; d : data_t);
var x : line_t;
begin
  x := port[p].req[s].line;
  assert port[p].req[s].st = R_PENDING | port[p].req[s].st = R_READY "read served twice";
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

procedure drop_line(w : way_t);
var x : line_t;
begin
  x := way[w].line;
  way[w].valid := false;
  way[w].dirty := false;
  undefine way[w].line;
  undefine way[w].data;
  new_version(x);
  ref[x] := mem_value(x);
end;

procedure alloc_evict(x : line_t; d : data_t; s : strb_t);
var e : opt_t;
begin
  e := free_evict();
  assert e != -1 "eviction entry allocated while none is free";
  ev[e].age := live_evicts();
  ev[e].st := E_DATA;
  ev[e].line := x;
  ev[e].data := d;
  ev[e].strb := s;
  ev[e].pinned := false;
  ev[e].written := false;
  undefine ev[e].rank;
  undefine ev[e].border;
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
  wake();
end;

-- Take the victim way: write back a dirty line, reserve the way
procedure take_victim(w : way_t);
var all : strb_t;
begin
  for g : group_t do
    all[g] := true;
  end;
  if way[w].valid & way[w].dirty then
    alloc_evict(way[w].line, way[w].data, all);
  end;
  way[w].valid := false;
  way[w].dirty := false;
  way[w].resv := true;
  undefine way[w].line;
  undefine way[w].data;
end;

-- Start the fetch: copy from the youngest full eviction entry, else read DRAM
procedure start_fetch(m : mshr_t);
var e : opt_t;
begin
  e := youngest_evict(mshr[m].line);
  for g : group_t do
    mshr[m].bmask[g] := false;
  end;
  undefine mshr[m].buf;
  if e != -1 then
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

procedure add_target(m : mshr_t; p : port_t);
begin
  assert mshr[m].ntgt < MAX_TARGETS "target list overflow";
  mshr[m].tgt[mshr[m].ntgt].port := p;
  mshr[m].tgt[mshr[m].ntgt].slot := port[p].head;
  mshr[m].ntgt := mshr[m].ntgt + 1;
end;

-- A write is ordered when it merges into the line buffer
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

procedure reject(p : port_t);
begin
  port[p].req[port[p].head].st := R_ASLEEP;
end;

-- Entries of one table are interchangeable. Keep busy MSHRs first in line order
-- and live eviction entries in age order, so each state is stored once.
function mshr_after(a : mshr_t; b : mshr_t) : boolean;
begin
  if mshr[a].phase = M_FREE then
    return mshr[b].phase != M_FREE;
  end;
  return mshr[b].phase != M_FREE & mshr[a].line > mshr[b].line;
end;

function evict_after(a : evict_t; b : evict_t) : boolean;
begin
  if ev[a].st = E_FREE then
    return ev[b].st != E_FREE;
  end;
  return ev[b].st != E_FREE & ev[a].age > ev[b].age;
end;

procedure canonical();
var mr : mshr_rec_t; er : evict_rec_t; flag : boolean;
begin
  for pass : 1..NUM_MSHRS-1 do
    for a : 0..NUM_MSHRS-2 do
      if mshr_after(a, a+1) then
        mr := mshr[a];
        mshr[a] := mshr[a+1];
        mshr[a+1] := mr;
        flag := fill_msg[a];
        fill_msg[a] := fill_msg[a+1];
        fill_msg[a+1] := flag;
      end;
    end;
  end;
  for pass : 1..NUM_EVICT-1 do
    for a : 0..NUM_EVICT-2 do
      if evict_after(a, a+1) then
        er := ev[a];
        ev[a] := ev[a+1];
        ev[a+1] := er;
        flag := b_msg[a];
        b_msg[a] := b_msg[a+1];
        b_msg[a+1] := flag;
        for m : mshr_t do
          if mshr[m].phase = M_COPY then
            if mshr[m].src = a then
              mshr[m].src := a+1;
            elsif mshr[m].src = a+1 then
              mshr[m].src := a;
            end;
          end;
        end;
      end;
    end;
  end;
end;

-- Start state

startstate
begin
  for p : port_t do
    undefine port[p];
    for s : slot_t do
      port[p].req[s].st := R_IDLE;
    end;
    port[p].head := 0;
  end;
  for w : way_t do
    undefine way[w];
    way[w].valid := false;
    way[w].resv := false;
    way[w].dirty := false;
  end;
  for m : mshr_t do
    undefine mshr[m];
    mshr[m].phase := M_FREE;
    fill_msg[m] := false;
  end;
  for e : evict_t do
    undefine ev[e];
    ev[e].st := E_FREE;
    b_msg[e] := false;
  end;
  for x : line_t do
    for g : group_t do
      dram[x][g] := 0;
      ref[x][g] := 0;
    end;
    count[x] := 0;
  end;
  walks := NUM_WALKS;
  made := 0;
end;


-- Port request slot

-- Requests offered: the consume-once bit makes any miss non-allocating, and a full
-- write is offered only as a non-allocating write (partial and full eviction entries).
-- Lines and ports are symmetric, so the first request is port 0 to line 0.
function request_offered(p : port_t; op : op_t; x : line_t; mk : mask_t) : boolean;
begin
  if made = 0 & (p != 0 | x != 0) then
    return false;
  end;
  if mk = MASK_ALL then
    return false;
  end;
  return (op = CO -> mk = MASK_ONE) & (op = WF -> mk = MASK_NONE);
end;


-- A new request is made as it is first offered; a woken request is offered again
function offered(p : port_t; op : op_t; x : line_t; mk : mask_t) : boolean;
var h : head_t;
begin
  h := port[p].head;
  if h = REQS_PER_PORT then
    return false;
  end;
  if port[p].req[h].st = R_IDLE then
    return made < TOTAL_REQS & request_offered(p, op, x, mk);
  end;
  return port[p].req[h].st = R_READY
       & port[p].req[h].op = op & port[p].req[h].line = x & port[p].req[h].mask = mk;
end;

ruleset p : port_t; op : op_t; x : line_t; mk : mask_t; v : way_t do
  rule "port request slot"
    offered(p, op, x, mk)
    & (port_allocates(op, x, mk) & any_victim(mk) -> victim_pick(v, mk))
    & (!(port_allocates(op, x, mk) & any_victim(mk)) -> v = 0)
  ==>
  var r : req_t; h : opt_t; m : opt_t; e : opt_t; n : opt_t;
      all : strb_t;
  begin
    if port[p].req[port[p].head].st = R_IDLE then
      made := made + 1;
    end;
    port[p].req[port[p].head].op := op;
    port[p].req[port[p].head].line := x;
    port[p].req[port[p].head].mask := mk;
    port[p].req[port[p].head].st := R_READY;
    r := port[p].req[port[p].head];
    h := hit_way(x);
    m := mshr_of(x);

    -- only a port with a read target in the MSHR can see its reads go backwards
    if m != -1 & FIX_REPLAY_BLOCK & mshr[m].phase = M_REPLAY & has_read_target(m, p) then
      reject(p);

    elsif h != -1 then
      if is_read(r.op) then
        serve_read(p, port[p].head, way[h].data);
        if r.op = CO then
          drop_line(h);
        end;
        port[p].head := port[p].head + 1;
      else
        new_version(x);
        for g : group_t do
          if writes_group(r.op, g) then
            way[h].data[g] := count[x];
            ref[x][g] := count[x];
          end;
        end;
        way[h].dirty := true;
        accept(p, R_DONE);
      end;

    elsif m != -1 then
      if mshr[m].nonalloc | mshr[m].phase = M_REPLAY | mshr[m].ntgt = MAX_TARGETS then
        reject(p);
      else
        if !is_read(r.op) then
          merge_write(m, r.op);
        end;
        add_target(m, p);
        accept(p, R_PENDING);
      end;

    else
      e := youngest_evict(x);
      if e != -1 & !full_strb(ev[e].strb) then
        reject(p);

      elsif r.mask = MASK_NONE | r.op = CO then
        if is_read(r.op) then
          n := free_mshr();
          if n = -1 then
            reject(p);
          else
            undefine mshr[n];
            mshr[n].line := x;
            mshr[n].nonalloc := true;
            mshr[n].ntgt := 0;
            mshr[n].rearms := 0;
            start_fetch(n);
            add_target(n, p);
            accept(p, R_PENDING);
          end;
        else
          if free_evict() = -1 then
            reject(p);
          else
            new_version(x);
            for g : group_t do
              all[g] := writes_group(r.op, g);
              if all[g] then
                ref[x][g] := count[x];
              end;
            end;
            alloc_evict(x, ref[x], all);
            accept(p, R_DONE);
          end;
        end;

      else
        n := free_mshr();
        if n = -1 | !any_victim(r.mask) then
          reject(p);
        elsif !victim_fits(v) then
          reject(p);
        else
          undefine mshr[n];
          mshr[n].line := x;
          mshr[n].nonalloc := false;
          mshr[n].mask := r.mask;
          mshr[n].ntgt := 0;
          mshr[n].rearms := 0;
          take_victim(v);
          mshr[n].way := v;
          start_fetch(n);
          if !is_read(r.op) then
            merge_write(n, r.op);
          end;
          add_target(n, p);
          accept(p, R_PENDING);
        end;
      end;
    end;
    canonical();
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

  rule "MSHR installs its line"
    mshr[m].phase = M_FILLED & !mshr[m].nonalloc
  ==>
  var w : way_t; p : port_t; s : slot_t; i : 0..MAX_TARGETS; dirty : boolean;
  begin
    w := mshr[m].way;
    if !way[w].resv | way[w].valid then
      error "install into a way that is not reserved";
    end;
    dirty := exists g : group_t do mshr[m].bmask[g] end;
    way[w].valid := true;
    way[w].dirty := dirty;
    way[w].line := mshr[m].line;
    way[w].data := mshr[m].buf;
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
      way[w].resv := false;
      undefine mshr[m].way;
    end;
    if mshr[m].ntgt = 0 then
      free_mshr_entry(m);
    else
      mshr[m].phase := M_REPLAY;
      wake();
    end;
    canonical();
  end;

  rule "non-allocating MSHR answers its read"
    mshr[m].phase = M_FILLED & mshr[m].nonalloc
  ==>
  begin
    serve_read(mshr[m].tgt[0].port, mshr[m].tgt[0].slot, mshr[m].buf);
    free_mshr_entry(m);
    canonical();
  end;
end;

-- Replay of the oldest read target

ruleset m : mshr_t; v : way_t do
  rule "read target replays"
    mshr[m].phase = M_REPLAY
    & ((hit_way(mshr[m].line) != -1 | FIX_VICTIM_GUARD) -> v = 0)
    & (hit_way(mshr[m].line) = -1
       -> FIX_REARM
          & (!FIX_VICTIM_GUARD -> victim_pick(v, mshr[m].mask) & victim_fits(v)))
  ==>
  var x : line_t; h : opt_t; p : port_t; s : slot_t; op : op_t;
  begin
    x := mshr[m].line;
    h := hit_way(x);
    p := mshr[m].tgt[0].port;
    s := mshr[m].tgt[0].slot;
    if h != -1 then
      op := port[p].req[s].op;
      serve_read(p, s, way[h].data);
      if op = CO then
        drop_line(h);
      end;
      pop_target(m);
      if mshr[m].ntgt = 0 then
        if FIX_VICTIM_GUARD then
          way[mshr[m].way].resv := false;
        end;
        free_mshr_entry(m);
      else
        wake();
      end;
    else
      -- re-arm: the line left after the install, fetch it again for the rest
      assert mshr[m].rearms < MAX_REARM "livelock: MSHR re-armed again and again";
      mshr[m].rearms := mshr[m].rearms + 1;
      if !FIX_VICTIM_GUARD then
        take_victim(v);
        mshr[m].way := v;
      end;
      start_fetch(m);
    end;
    canonical();
  end;
end;

-- Maintenance walk: clean and invalidate one way

ruleset w : way_t do
  rule "walk cleans and invalidates a way"
    walks > 0 & way[w].valid & !way[w].resv & victim_fits(w)
  ==>
  var all : strb_t;
  begin
    for g : group_t do
      all[g] := true;
    end;
    if way[w].dirty then
      alloc_evict(way[w].line, way[w].data, all);
    end;
    way[w].valid := false;
    way[w].dirty := false;
    undefine way[w].line;
    undefine way[w].data;
    walks := walks - 1;
    canonical();
  end;
end;

-- Eviction entries: AW, DRAM write, B

ruleset e : evict_t do
  rule "eviction entry sends AW and W"
    ev[e].st = E_DATA
    & (FIX_AW_ORDER -> !exists f : evict_t do
         ev[f].st = E_DATA & ev[f].line = ev[e].line & ev[f].age < ev[e].age end)
  ==>
  var n : 0..NUM_EVICT;
  begin
    n := 0;
    for f : evict_t do
      if f != e & ev[f].st = E_SENT & ev[f].line = ev[e].line & !ev[f].written then
        n := n + 1;
      end;
    end;
    ev[e].rank := n;
    ev[e].st := E_SENT;
  end;

  -- same AWID for one line: DRAM completes those writes in AW order
  rule "DRAM completes a write"
    ev[e].st = E_SENT & !ev[e].written & ev[e].rank = 0
  ==>
  begin
    for g : group_t do
      if ev[e].strb[g] then
        dram[ev[e].line][g] := ev[e].data[g];
      end;
    end;
    for f : evict_t do
      if f != e & ev[f].st = E_SENT & ev[f].line = ev[e].line & !ev[f].written then
        ev[f].rank := ev[f].rank - 1;
      end;
    end;
    ev[e].border := 0;
    for f : evict_t do
      if f != e & b_msg[f] & ev[f].line = ev[e].line then
        ev[e].border := ev[e].border + 1;
      end;
    end;
    ev[e].written := true;
    b_msg[e] := true;
  end;

  -- same AWID: B returns in AW order
  rule "B arrives"
    b_msg[e] & (FIX_B_ORDER -> ev[e].border = 0)
  ==>
  begin
    if ev[e].st != E_SENT then
      error "B for an entry that did not send";
    end;
    for f : evict_t do
      if f != e & b_msg[f] & ev[f].line = ev[e].line & ev[f].border > 0 then
        ev[f].border := ev[f].border - 1;
      end;
    end;
    b_msg[e] := false;
    if ev[e].pinned then
      ev[e].st := E_BDONE;
    else
      free_evict_entry(e);
    end;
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
  all_done() & (forall e : evict_t do ev[e].st = E_FREE end)
==>
begin
end;

-- Data helpers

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

function mem_group(x : line_t; g : group_t) : count_t;
var d : data_t;
begin
  d := mem_value(x);
  return d[g];
end;

-- Ownership

invariant "one MSHR per line"
  forall m1 : mshr_t do forall m2 : mshr_t do
    (m1 < m2 & mshr[m1].phase != M_FREE & mshr[m2].phase != M_FREE)
      -> mshr[m1].line != mshr[m2].line
  end end;

invariant "one line per way"
  forall w1 : way_t do forall w2 : way_t do
    (w1 < w2 & way[w1].valid & way[w2].valid) -> way[w1].line != way[w2].line
  end end;

invariant "reserved way has exactly one MSHR"
  forall w : way_t do
    way[w].resv =
      exists m : mshr_t do
        mshr[m].phase != M_FREE & !mshr[m].nonalloc & !isundefined(mshr[m].way)
        & mshr[m].way = w
      end
  end;

invariant "fetching MSHR holds an empty way"
  forall m : mshr_t do
    (mshr[m].phase = M_WAIT | mshr[m].phase = M_COPY | mshr[m].phase = M_FILLED)
    & !mshr[m].nonalloc -> !way[mshr[m].way].valid
  end;

invariant "installed line has no fetch"
  forall m : mshr_t do
    (mshr[m].phase = M_WAIT | mshr[m].phase = M_COPY | mshr[m].phase = M_FILLED)
      -> hit_way(mshr[m].line) = -1
  end;

invariant "pinned entry has its copying MSHR"
  forall e : evict_t do
    (ev[e].st != E_FREE & ev[e].pinned) ->
      exists m : mshr_t do mshr[m].phase = M_COPY & mshr[m].src = e end
  end;

-- Data

invariant "cached line holds the latest write"
  forall w : way_t do way[w].valid -> way[w].data = ref[way[w].line] end;

invariant "clean line matches memory"
  forall w : way_t do
    (way[w].valid & !way[w].dirty) ->
      forall g : group_t do way[w].data[g] = mem_group(way[w].line, g) end
  end;

invariant "uncached line is in the line buffer or in memory"
  forall x : line_t do forall g : group_t do
    hit_way(x) = -1 ->
      (buffered(x, g) ? buffered_ok(x, g) : mem_group(x, g) = ref[x][g])
  end end;

-- Progress

liveness "every request completes" all_done();
