-- DRAM controller channel queue model

const
  NUM_PORTS : 2;
  NUM_LINES : 2;
  TOTAL_REQS : 3;
  READ_ENTRIES : 2;
  WRITE_ENTRIES : 2;
  B_DEPTH : 4;
  RETURN_LINES : 2;
  HIGH_MARK : 2;
  LOW_MARK : 0;
  BATCH_CYCLES : 2;
  AGE_LIMIT : 3;
  TURN_CYCLES : 1;
  RESETS : 1;
  STREAM : true;

  -- queue rules, each false in a counterexample run
  FIX_READ_HAZARD : true;
  FIX_WRITE_HAZARD : true;
  FIX_WRITE_ORDER : true;
  FIX_NO_MERGE : true;
  FIX_PICK_CLEAR : true;
  FIX_EARLY_B : true;
  FIX_FORCE_DIRECTION : true;
  FIX_FORCE_READY : true;
  FIX_SAME_ID_ORDER : true;
  FIX_ID_CHANNEL_HOLD : true;
  FIX_COUNT_AT_R : true;
  FIX_RETURN_LINE : true;
  FIX_DISPATCH_RESERVE : true;
  FIX_PURGE : true;

type
  port_t : 0..NUM_PORTS-1;
  port_opt_t : 0..NUM_PORTS;
  line_t : 0..NUM_LINES-1;
  tag_t : 0..TOTAL_REQS-1;
  -- -1 is none, TOTAL_REQS is the stream
  pick_t : -1..TOTAL_REQS;
  version_t : 0..TOTAL_REQS;
  age_t : 0..AGE_LIMIT;
  epoch_t : 0..RESETS;

  req_state_t : enum { R_NONE, R_FIFO, R_QUEUED, R_PICKED, R_BUFFER, R_ISSUED, R_DONE, R_LOST };
  dir_t : enum { DIR_READ, DIR_WRITE };

  req_t : record
    st : req_state_t;
    port : port_t;
    write : boolean;
    far : boolean;
    line : line_t;
    version : version_t;
    deps : array [tag_t] of boolean;
    age : age_t;
    urgent : boolean;
    discard : boolean;
    bsent : boolean;
    epoch : epoch_t;
  end;

  port_rec_t : record
    epoch : epoch_t;
    purging : boolean;
    out_far : boolean;
    out_count : 0..TOTAL_REQS;
    lines : 0..TOTAL_REQS;
    near_buf : array [0..RETURN_LINES-1] of pick_t;
    near_n : 0..RETURN_LINES;
    far_buf : pick_t;
    held : boolean;
    bq : array [0..B_DEPTH-1] of pick_t;
    bn : 0..B_DEPTH;
  end;

var
  req : array [tag_t] of req_t;
  made : 0..TOTAL_REQS;
  port : array [port_t] of port_rec_t;
  rq : array [0..READ_ENTRIES-1] of pick_t;
  rn : 0..READ_ENTRIES;
  wq : array [0..WRITE_ENTRIES-1] of pick_t;
  wn : 0..WRITE_ENTRIES;
  picked : pick_t;
  dir : dir_t;
  batch : 0..BATCH_CYCLES;
  turn : 0..TURN_CYCLES;
  forced : pick_t;
  dram : array [line_t] of version_t;
  ref : array [line_t] of version_t;
  count : array [line_t] of version_t;
  resets : 0..RESETS;

-- Request helpers

function queued(k : tag_t) : boolean;
begin
  return req[k].st = R_QUEUED;
end;

function blocked(k : tag_t) : boolean;
begin
  return exists j : tag_t do req[k].deps[j] end;
end;

function older_same_id(k : tag_t) : boolean;
begin
  for i : 0..READ_ENTRIES-1 do
    if i < rn then
      if rq[i] = k then
        return false;
      end;
      if req[rq[i]].port = req[k].port then
        return true;
      end;
    end;
  end;
  return false;
end;

function line_free(p : port_t) : boolean;
begin
  return port[p].lines < RETURN_LINES;
end;

-- A queued read can be picked once its hazards are clear and no older read of its
-- port and ID is queued. Without the reservation at dispatch it also needs a free
-- return line.
function read_ready(k : tag_t) : boolean;
begin
  return queued(k) & !req[k].write & !blocked(k)
       & (!FIX_DISPATCH_RESERVE & FIX_RETURN_LINE -> line_free(req[k].port))
       & (FIX_SAME_ID_ORDER -> !older_same_id(k));
end;

function write_ready(k : tag_t) : boolean;
begin
  return queued(k) & req[k].write & !blocked(k);
end;

function ready(k : tag_t) : boolean;
begin
  return read_ready(k) | write_ready(k);
end;

function any_read_ready() : boolean;
begin
  return STREAM | exists k : tag_t do read_ready(k) end;
end;

function any_write_ready() : boolean;
begin
  return exists k : tag_t do write_ready(k) end;
end;

function aged(k : tag_t) : boolean;
begin
  return queued(k) & req[k].age = AGE_LIMIT;
end;

-- An entry may force its direction once aged, or as an urgent write
function may_force(k : tag_t) : boolean;
begin
  return (aged(k) | (queued(k) & req[k].write & req[k].urgent))
       & (FIX_FORCE_READY -> ready(k));
end;

-- Oldest aged ready entry of the direction, else none
function first_aged(d : dir_t) : pick_t;
begin
  if d = DIR_READ then
    for i : 0..READ_ENTRIES-1 do
      if i < rn then
        if aged(rq[i]) & read_ready(rq[i]) then
          return rq[i];
        end;
      end;
    end;
  else
    for i : 0..WRITE_ENTRIES-1 do
      if i < wn then
        if aged(wq[i]) & write_ready(wq[i]) then
          return wq[i];
        end;
      end;
    end;
  end;
  return -1;
end;

-- Port side helpers

-- Oldest request of port p still in its crossing, of one kind
function fifo_head(p : port_t; write : boolean; far : boolean) : pick_t;
begin
  for k : tag_t do
    if req[k].st = R_FIFO & req[k].port = p & req[k].write = write
       & (write | req[k].far = far) then
      return k;
    end;
  end;
  return -1;
end;

-- The dispatcher takes a read of port p only with a line of its return buffer free
function may_dispatch(p : port_t) : boolean;
begin
  return fifo_head(p, false, false) != -1
       & (FIX_DISPATCH_RESERVE & FIX_RETURN_LINE -> line_free(p));
end;

-- The core holds nothing of port p: no read queued, picked or buffered
function core_clear(p : port_t) : boolean;
begin
  return !exists k : tag_t do
           (req[k].st = R_QUEUED | req[k].st = R_PICKED | req[k].st = R_BUFFER)
           & req[k].port = p & !req[k].write
         end;
end;

function request_done(k : tag_t) : boolean;
begin
  if req[k].st = R_LOST | req[k].st = R_DONE then
    return true;
  end;
  return req[k].write & req[k].st = R_ISSUED & req[k].bsent;
end;

-- Reads of a port whose master holds RREADY low need not complete
function all_done() : boolean;
begin
  return made = TOTAL_REQS
       & forall k : tag_t do
           request_done(k) | (!req[k].write & port[req[k].port].held)
         end;
end;

-- State changes

procedure send_b(k : tag_t);
var p : port_t;
begin
  p := req[k].port;
  if req[k].epoch != port[p].epoch then
    req[k].bsent := true;
  else
    assert port[p].bn < B_DEPTH "B queue overflow";
    port[p].bq[port[p].bn] := k;
    port[p].bn := port[p].bn + 1;
  end;
end;

procedure clear_entry(k : tag_t);
begin
  undefine req[k].deps;
  undefine req[k].age;
  undefine req[k].urgent;
end;

procedure remove_read(k : tag_t);
var j : 0..READ_ENTRIES;
begin
  j := 0;
  for i : 0..READ_ENTRIES-1 do
    if i < rn & rq[i] != k then
      rq[j] := rq[i];
      j := j + 1;
    end;
  end;
  rn := j;
  for i : 0..READ_ENTRIES-1 do
    if i >= rn then
      rq[i] := -1;
    end;
  end;
end;

procedure remove_write(k : tag_t);
var j : 0..WRITE_ENTRIES;
begin
  j := 0;
  for i : 0..WRITE_ENTRIES-1 do
    if i < wn & wq[i] != k then
      wq[j] := wq[i];
      j := j + 1;
    end;
  end;
  wn := j;
  for i : 0..WRITE_ENTRIES-1 do
    if i >= wn then
      wq[i] := -1;
    end;
  end;
end;

procedure forget_channel(p : port_t);
begin
  if port[p].out_count = 0 then
    undefine port[p].out_far;
  end;
end;

-- Issue the command picked in the last cycle
procedure issue(k : pick_t);
var p : port_t;
begin
  if k = -1 | k = TOTAL_REQS then
    return;
  end;
  p := req[k].port;
  if req[k].write then
    assert req[k].version > dram[req[k].line] "writes of one line reach DRAM out of order";
    dram[req[k].line] := req[k].version;
    req[k].st := R_ISSUED;
    if !FIX_EARLY_B then
      send_b(k);
    end;
  else
    assert req[k].version = dram[req[k].line]
      "read returns a value other than the last write accepted before it";
    if req[k].discard then
      req[k].st := R_DONE;
      port[p].lines := port[p].lines - 1;
    else
      if port[p].near_n = RETURN_LINES then
        error "read data with no free return line";
      end;
      port[p].near_buf[port[p].near_n] := k;
      port[p].near_n := port[p].near_n + 1;
      req[k].st := R_BUFFER;
      if !FIX_COUNT_AT_R then
        port[p].out_count := port[p].out_count - 1;
        forget_channel(p);
      end;
    end;
  end;
end;

-- Start state

startstate
begin
  for k : tag_t do
    undefine req[k];
    req[k].st := R_NONE;
  end;
  made := 0;
  for p : port_t do
    undefine port[p];
    port[p].epoch := 0;
    port[p].purging := false;
    port[p].out_count := 0;
    port[p].lines := 0;
    for i : 0..RETURN_LINES-1 do
      port[p].near_buf[i] := -1;
    end;
    port[p].near_n := 0;
    port[p].far_buf := -1;
    port[p].held := false;
    for i : 0..B_DEPTH-1 do
      port[p].bq[i] := -1;
    end;
    port[p].bn := 0;
  end;
  for i : 0..READ_ENTRIES-1 do
    rq[i] := -1;
  end;
  rn := 0;
  for i : 0..WRITE_ENTRIES-1 do
    wq[i] := -1;
  end;
  wn := 0;
  picked := -1;
  dir := DIR_READ;
  batch := 0;
  turn := 0;
  forced := -1;
  for x : line_t do
    dram[x] := 0;
    ref[x] := 0;
    count[x] := 0;
  end;
  resets := 0;
end;

-- Ports: AR and AW handshakes

-- Ports and lines are symmetric, so the first request is port 0 to line 0. A far
-- read goes to the other channel, whose queue is not modelled.
ruleset p : port_t; write : boolean; far : boolean; x : line_t do
  rule "port accepts a request"
    made < TOTAL_REQS & !port[p].purging
    & (made = 0 -> p = 0 & x = 0)
    & (far -> !write & x = 0)
    & (FIX_ID_CHANNEL_HOLD & !write -> port[p].out_count = 0 | port[p].out_far = far)
  ==>
  var k : tag_t;
  begin
    k := made;
    made := made + 1;
    req[k].st := R_FIFO;
    req[k].port := p;
    req[k].write := write;
    req[k].far := far;
    req[k].line := x;
    req[k].discard := false;
    req[k].epoch := port[p].epoch;
    if write then
      req[k].bsent := false;
    else
      port[p].out_far := far;
      port[p].out_count := port[p].out_count + 1;
    end;
  end;
end;

-- The other channel keeps same-ID order, so it answers a port's far reads oldest first
ruleset p : port_t do
  rule "other channel returns a read"
    fifo_head(p, false, true) != -1 & port[p].far_buf = -1
  ==>
  var k : tag_t;
  begin
    k := fifo_head(p, false, true);
    port[p].far_buf := k;
    req[k].st := R_BUFFER;
    if !FIX_COUNT_AT_R then
      port[p].out_count := port[p].out_count - 1;
      forget_channel(p);
    end;
  end;
end;

-- Ports: R and B

ruleset p : port_t; far : boolean do
  rule "port sends R"
    !port[p].held & (far -> port[p].far_buf != -1) & (!far -> port[p].near_n > 0)
  ==>
  var k : tag_t;
  begin
    if far then
      k := port[p].far_buf;
      port[p].far_buf := -1;
    else
      k := port[p].near_buf[0];
      for i : 0..RETURN_LINES-1 do
        if i < RETURN_LINES - 1 then
          port[p].near_buf[i] := port[p].near_buf[i+1];
        else
          port[p].near_buf[i] := -1;
        end;
      end;
      port[p].near_n := port[p].near_n - 1;
      port[p].lines := port[p].lines - 1;
    end;
    assert req[k].epoch = port[p].epoch "R answers a read accepted before the port reset";
    for j : tag_t do
      if j < k & req[j].port = p & !req[j].write & req[j].epoch = port[p].epoch then
        assert req[j].st = R_DONE | req[j].st = R_LOST "same-ID reads return out of order";
      end;
    end;
    req[k].st := R_DONE;
    if FIX_COUNT_AT_R then
      port[p].out_count := port[p].out_count - 1;
      forget_channel(p);
    end;
  end;

  rule "port sends B"
    port[p].bn > 0
  ==>
  var k : tag_t;
  begin
    k := port[p].bq[0];
    for j : tag_t do
      if j < k & req[j].port = p & req[j].write & req[j].epoch = port[p].epoch then
        assert req[j].bsent | req[j].st = R_LOST "B out of write order";
      end;
    end;
    req[k].bsent := true;
    for i : 0..B_DEPTH-2 do
      port[p].bq[i] := port[p].bq[i+1];
    end;
    port[p].bq[B_DEPTH-1] := -1;
    port[p].bn := port[p].bn - 1;
  end;
end;

-- Ports: reset of aclk alone

-- The crossings lose what they hold. The core side marks the port's reads
-- discarded, and the port takes nothing new until the core holds none of them.
ruleset p : port_t do
  rule "aclk reset of a port"
    resets < RESETS & made > 0
  ==>
  begin
    resets := resets + 1;
    for k : tag_t do
      if req[k].st != R_NONE & req[k].port = p then
        if req[k].st = R_FIFO then
          req[k].st := R_LOST;
          clear_entry(k);
        elsif !req[k].write & FIX_PURGE then
          req[k].discard := true;
        end;
        if req[k].write & !req[k].bsent & req[k].st != R_LOST then
          req[k].bsent := true;
        end;
      end;
    end;
    if FIX_PURGE then
      for i : 0..RETURN_LINES-1 do
        if i < port[p].near_n then
          req[port[p].near_buf[i]].st := R_DONE;
        end;
        port[p].near_buf[i] := -1;
      end;
      port[p].lines := port[p].lines - port[p].near_n;
      port[p].near_n := 0;
      port[p].purging := true;
    end;
    if port[p].far_buf != -1 then
      req[port[p].far_buf].st := R_LOST;
      port[p].far_buf := -1;
    end;
    for i : 0..B_DEPTH-1 do
      port[p].bq[i] := -1;
    end;
    port[p].bn := 0;
    port[p].out_count := 0;
    undefine port[p].out_far;
    port[p].epoch := port[p].epoch + 1;
  end;

  rule "purge of a port ends"
    port[p].purging & core_clear(p)
  ==>
  begin
    port[p].purging := false;
  end;

  -- One master at a time stops taking read data and never takes it again
  rule "master holds RREADY low"
    forall q : port_t do !port[q].held end
  ==>
  begin
    port[p].held := true;
  end;
end;

-- Clock: the picked command issues, the pick takes one entry, the dispatcher
-- moves one read and one write into the queues, the direction is updated

-- rp and wp name the port whose read and write enter (NUM_PORTS for none), pk
-- the entry picked (-1 for none, TOTAL_REQS for the stream)
ruleset rp : port_opt_t; wp : port_opt_t; pk : pick_t do
  rule "clock"
    -- dispatch a read whenever one may go and an entry is free
    (rp = NUM_PORTS -> rn = READ_ENTRIES | forall p : port_t do !may_dispatch(p) end)
    & (rp != NUM_PORTS -> rn < READ_ENTRIES & may_dispatch(rp))
    & (wp = NUM_PORTS ->
       wn = WRITE_ENTRIES | forall p : port_t do fifo_head(p, true, false) = -1 end)
    & (wp != NUM_PORTS -> wn < WRITE_ENTRIES & fifo_head(wp, true, false) != -1)

    -- pick a ready entry of the direction, an aged one first, none in a turnaround
    & (turn > 0 -> pk = -1)
    & (pk = -1 & turn = 0 ->
         (dir = DIR_READ -> !any_read_ready()) & (dir = DIR_WRITE -> !any_write_ready()))
    & (pk = TOTAL_REQS -> STREAM & dir = DIR_READ & first_aged(DIR_READ) = -1)
    & (pk >= 0 & pk < TOTAL_REQS ->
         (dir = DIR_READ -> read_ready(pk)) & (dir = DIR_WRITE -> write_ready(pk))
         & (first_aged(dir) != -1 -> pk = first_aged(dir)))
  ==>
  var was_queued : array [tag_t] of boolean;
      kw : pick_t; kr : pick_t; merged : boolean; n : 0..WRITE_ENTRIES;
      rready : boolean; wready : boolean; old_dir : dir_t;
  begin
    for k : tag_t do
      was_queued[k] := queued(k);
    end;

    -- issue stage
    issue(picked);
    picked := -1;

    -- pick stage
    if pk >= 0 & pk < TOTAL_REQS then
      if req[pk].write then
        remove_write(pk);
      else
        remove_read(pk);
        if !FIX_DISPATCH_RESERVE then
          port[req[pk].port].lines := port[req[pk].port].lines + 1;
        end;
      end;
      req[pk].st := R_PICKED;
      clear_entry(pk);
      for k : tag_t do
        if queued(k) then
          req[k].deps[pk] := false;
        end;
      end;
      if forced = pk then
        forced := -1;
      end;
      -- an entry picked in this cycle is not matched by the entries that enter
      if FIX_PICK_CLEAR then
        was_queued[pk] := false;
      end;
    end;
    picked := pk;

    -- write enters, older than a read entering with it
    kw := -1;
    if wp != NUM_PORTS then
      kw := fifo_head(wp, true, false);
      merged := false;
      count[req[kw].line] := count[req[kw].line] + 1;
      req[kw].version := count[req[kw].line];
      ref[req[kw].line] := req[kw].version;
      if !FIX_NO_MERGE then
        for k : tag_t do
          if was_queued[k] & req[k].write & req[k].line = req[kw].line & !merged then
            req[k].version := req[kw].version;
            merged := true;
          end;
        end;
      end;
      if merged then
        req[kw].st := R_ISSUED;
      else
        req[kw].st := R_QUEUED;
        req[kw].age := 0;
        req[kw].urgent := false;
        for j : tag_t do
          req[kw].deps[j] := was_queued[j] & req[j].line = req[kw].line
            & ((!req[j].write & FIX_WRITE_HAZARD) | (req[j].write & FIX_WRITE_ORDER));
        end;
        wq[wn] := kw;
        wn := wn + 1;
      end;
      if FIX_EARLY_B | merged then
        send_b(kw);
      end;
    end;

    -- read enters: it waits for every older write of its line, which turns urgent
    if rp != NUM_PORTS then
      kr := fifo_head(rp, false, false);
      if FIX_DISPATCH_RESERVE then
        port[rp].lines := port[rp].lines + 1;
      end;
      req[kr].st := R_QUEUED;
      req[kr].version := ref[req[kr].line];
      req[kr].age := 0;
      for j : tag_t do
        req[kr].deps[j] := false;
        if (was_queued[j] | (j = kw & req[j].st = R_QUEUED))
           & req[j].write & req[j].line = req[kr].line & FIX_READ_HAZARD then
          req[kr].deps[j] := true;
          req[j].urgent := true;
        end;
      end;
      rq[rn] := kr;
      rn := rn + 1;
    end;

    -- age the entries that were queued at the start of the cycle
    for k : tag_t do
      if was_queued[k] & queued(k) & req[k].age < AGE_LIMIT then
        req[k].age := req[k].age + 1;
      end;
    end;

    -- direction for the next cycle, with a turnaround on each switch
    if turn > 0 then
      turn := turn - 1;
    end;
    old_dir := dir;
    if forced != -1 then
      if !queued(forced) then
        forced := -1;
      end;
    end;
    if FIX_FORCE_DIRECTION & forced = -1 then
      for i : 0..WRITE_ENTRIES-1 do
        if i < wn & forced = -1 then
          if may_force(wq[i]) then
            forced := wq[i];
          end;
        end;
      end;
      for i : 0..READ_ENTRIES-1 do
        if i < rn & forced = -1 then
          if may_force(rq[i]) then
            forced := rq[i];
          end;
        end;
      end;
    end;

    rready := any_read_ready();
    wready := any_write_ready();
    n := wn;
    if forced != -1 then
      if req[forced].write & dir = DIR_READ then
        dir := DIR_WRITE;
        batch := 0;
      elsif !req[forced].write then
        dir := DIR_READ;
      end;
    elsif dir = DIR_READ then
      if n >= HIGH_MARK | (!rready & wready) then
        dir := DIR_WRITE;
        batch := 0;
      end;
    else
      if n <= LOW_MARK | (!wready & rready) | batch = BATCH_CYCLES then
        dir := DIR_READ;
      end;
    end;
    if dir != old_dir then
      turn := TURN_CYCLES;
    end;
    if dir = DIR_WRITE then
      if batch < BATCH_CYCLES then
        batch := batch + 1;
      end;
    else
      batch := 0;
    end;
  end;
end;

-- Properties

invariant "DRAM holds the last accepted write once the queues are empty"
  (rn = 0 & wn = 0 & picked = -1) -> forall x : line_t do dram[x] = ref[x] end;

invariant "reserved lines cover the return buffer"
  forall p : port_t do port[p].near_n <= port[p].lines end;

invariant "forced entry is queued"
  forced != -1 -> queued(forced);

liveness "every request completes" all_done();
