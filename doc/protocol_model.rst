Protocol models
===============

The ordering and replay rules of a slice are checked with three small Murphi
models. Each model describes one set of one
slice, in which every request meets every other. The message model treats each
tag pipeline slot as one atomic step and checks the protocol between the pipeline,
the MSHRs, the eviction buffer and DRAM. The pipeline model steps S0, S1 and S2
cycle by cycle and checks that the same-set gap, the registered state forward and
the hazard checks keep the protocol of the message model. The walk model adds the
walk slot of a maintenance command or reclaim to the pipeline model and checks
that a command writes back every dirty line of its scope and finishes.

The models are in ``dv/murphi``. They are checked with Rumur, which turns a model
into a C program that explores every reachable state.

Running the models
------------------

You run the models with ``make model``, which calls ``dv/murphi/run.sh``. The
script needs the Debian package ``rumur`` and a C compiler, and it fails at once if
``rumur`` is missing. It builds in ``build/murphi``, compiles each verifier with
``-O2 -mcx16`` and prints one line per run, followed by ``N passed, N failed`` and
``PASS`` or ``FAIL``. The make target is not part of CI.

Each model holds one constant per rule of the plan or fix of the design review
(``FIX_REPLAY_BLOCK`` for example). All are ``true`` in the shipped model. For each
of them the script also builds a copy with that constant set to ``false`` and
requires the verifier to report the expected violation, and it prints the trace
of rules that leads there. A run therefore fails if the full model finds an error
or if a copy without a fix does not find its counterexample.

A run can also set other constants of a model. The walk model is run three
times in this way, once for the clean of a partition, once for its invalidate
and once for the range commands and the reclaim, to keep each run short. The walk model has cover points as well, one
for each case it is meant to reach, and its verifier fails if one of them is
never reached.

The environment variables ``MODEL_ONLY`` (a shell pattern on the run names, such
as ``pipe*``), ``MODEL_THREADS`` (0 uses every core) and ``MODEL_BUILD_DIR``
select runs, threads and the build folder.

Message model
-------------

``lnd_msg.m`` holds one set of two ways and two line addresses, two ports, two
MSHRs with three targets each, two eviction entries, one maintenance walk and a DRAM
that answers fill reads in any order. Requests are reads, consume-once reads,
partial writes (one of two byte groups) and full writes. A request carries either
a one-way mask or an empty mask (non-allocating). Each byte group of a line holds
a version number, and a write stores a new version.

The steps are a port request slot, a fill from DRAM, a copy from an eviction
entry, an install, a target replay, a walk that cleans and invalidates one way, an
eviction entry sending AW and W, DRAM completing a write, and a B response. A fill,
copy or B that arrives for an MSHR or entry in a state that does not expect it is
an error. A request that is rejected sleeps until a wake-up (an MSHR freed, a
target served, an install or an entry retired).

Pipeline model
--------------

``lnd_pipe.m`` holds the same set, ports, MSHRs and eviction entries. One rule is
the clock. In each cycle it resolves the slot in S2, looks up the slot in S1 and
issues a new slot at S0, in that order of evaluation but from the state at the
start of the cycle, as the hardware does. The model holds the tag registers, the
1R1W state RAM (valid, dirty and reserved per way) with its registered forward,
the S1 and S2 pipeline registers, the MSHR table with its install-issued and
replay-busy flags, the eviction table, one response credit per port, and per port
an input queue with issue and commit pointers. Ports, DRAM fills, eviction copies,
DRAM writes with their B and response draining are separate rules that may fire
any number of times between two clock edges.

The stalls and bypasses are only those of the plan: the same-set gap, the
registered forward, response credits at issue, reject at S2 with rewind of the
queue and squash of its younger slot, the install-issued rejection, MSHR re-arm,
and eviction retirement between S1 and S2. Sources are arbitrated in the plan's
priority (install, replay, walk, port queues in round robin). The walk issues one
slot that cleans and invalidates one valid way, and it is rejected while no
eviction entry is free. The walk model replaces this walk with the walk slot of
the interface specification.

Stored states
-------------

The message and pipeline models store each state once up to a renaming of
parts that are interchangeable. After every step the message model sorts its
MSHRs (busy ones first, by line) and its eviction entries (live ones first, by
age) and renames every reference to them. The pipeline model sorts its
eviction entries in the same way, but it only moves free MSHRs behind the busy
ones, because its install and replay arbiters take the lowest busy MSHR and a
sort by line would change their choice. It also clears the wake-up flag of a
queue that has no slot in S1 or S2, since the queue's next issue clears that
flag before anything reads it. Its first request comes from port 0, and the two
start states give the first turn of the round robin to either port. Both
models forget the line and mask of a finished write and the mask of a finished
read, which no later step reads.

These reductions leave out no behaviour. Every state that is not stored is a
renamed copy of a stored one, or differs from one only in a field that is never
read again. A trace can therefore show an MSHR or an eviction entry under
another index from one step to the next.

Walk model
----------

``lnd_walk.m`` keeps the clock, the stalls and bypasses, the MSHRs with replay and
re-arm, and the eviction table of ``lnd_pipe.m``. The set has two ways and two
lines (X and Y), and there are two ports, two MSHRs and two eviction entries.
Partition P allocates in way 1 and is the partition walked, partition Q owns way
0, and a third partition has an empty mask. The ports send two requests in all,
each a read or partial write of P or a partial write of the empty-mask partition,
which goes around the cache into the eviction buffer. P allocates in the higher
way because a walk slot writes back the lowest dirty way itself and hands the
others to the read-out lane. P's victim choice and the replays of its MSHRs
therefore meet the way in the lane.

The command is accepted in the start state. At that point older write-backs of X
and Y fill the eviction buffer until their B responses arrive. Way 1 holds
nothing, X dirty, or X dirty and still reserved by the MSHR that installed it,
with a read of port 1 left to replay. That replay waits because port 1 has not
taken an earlier response. Way 0 holds nothing, or Y dirty for P (a way P lost)
or for Q. The commands are clean and invalidate of P, clean and invalidate of a
range that holds X only, and a reclaim of the lines P owns in way 0.
``make model`` runs the clean of P as ``walk_clean``, the invalidate of P as
``walk_inval`` and the other three commands as ``walk_range``.

The walker sends a first visit to the set. The result of a walk slot reaches the
walker one cycle after S2, and while it lists dirty ways left, the walker sends a
later visit for those ways once an eviction entry is free. Walk slots come after
installs and replays. When a port queue could issue in the same cycle, the model
lets the arbiter pick either, which covers the share of one slot in four and any
other share. A walk slot writes back its lowest dirty way through an eviction
entry. While the read-out lane is empty it makes every further dirty way it
can reserve an entry for clean or invalid as well and hands it to the lane.
When a result lists no dirty way, the walker waits for the lane to be empty,
then notes every eviction entry live in that step and is done when all of them
have retired.

A way handed to the lane is pending from the clock edge that ends the walk
slot's S2, so the slot that reaches S1 in the next cycle compares against it.
It stays pending until its read-out allocates the reserved entry, which makes
the entry live for the next S1 lookup and wakes every sleeping queue and
replay. The read-out reads the way's data and allocates the entry in one step,
which may fire between any two clock edges. The model has no data array banks,
so it leaves out the conditions of a free cycle and the lane's slot on the
maintenance source, and its read-outs cover every cycle that either could
give. S0 holds no source for the lane. At S1 a port request or a replay
leaves the pending ways out of its victim choice and is marked when its line
is the line of a pending way. At S2 a marked slot that does not hit is
rejected as a line hazard, a replay included, and sleeps until a wake-up. A
wake-up after the slot issued counts, for a replay as for a queue. A slot that
hits a pending way is served as usual, and a write makes the way dirty again.
The RTL also refuses a write or a prefill that hits a pending way, so the
model lets through writes that the RTL retries after the read-out.

The rules of the walk and the lane each have a constant in ``lnd_walk.m``,
and ``make model`` runs a copy with each of them set to ``false``.

.. list-table::
   :header-rows: 1
   :widths: 26 26 48

   * - Constant
     - Copy
     - Rule
   * - ``FIX_WALK_WRITEBACK``
     - ``walk_no_writeback``
     - A dirty way is written back before an invalidate drops it.
   * - ``FIX_WALK_LEFT``
     - ``walk_no_left``
     - The walker sends later visits for the dirty ways a result lists.
   * - ``FIX_RECHECK_DIRTY``
     - ``walk_no_recheck_dirty``
     - A later visit writes back a listed way only if it is still dirty.
   * - ``FIX_RECHECK_MATCH``
     - ``walk_no_recheck_match``
     - A later visit writes back a listed way only if it still matches.
   * - ``FIX_WALK_RESERVED``
     - ``walk_no_reserved``
     - An installed reserved way is walked like any other.
   * - ``FIX_WALK_KEEP_RESV``
     - ``walk_no_keep_resv``
     - An invalidate keeps the reserved bit of a way.
   * - ``FIX_DRAIN_ALL``
     - ``walk_no_drain_all``
     - Done waits for every eviction entry live at the last result.
   * - ``FIX_DRAIN_RETIRE``
     - ``walk_no_drain_retire``
     - An entry that retires in the cycle of the last result is not waited
       for.
   * - ``FIX_OUT_DRAIN``
     - ``walk_no_out_drain``
     - The walker waits for the read-out lane to be empty before it notes the
       live entries.
   * - ``FIX_LANE_VICTIM``
     - ``walk_no_lane_victim``
     - A pending way is never a victim.
   * - ``FIX_LANE_MATCH``
     - ``walk_no_lane_match``
     - A slot whose line is the line of a pending way, and that does not
       hit, is rejected at S2.
   * - ``FIX_LANE_LOAD``
     - ``walk_no_lane_load``
     - The ways are pending from the clock edge that ends the walk slot's S2.
   * - ``FIX_LANE_LIVE``
     - ``walk_no_lane_live``
     - A way stays pending until the entry of its read-out is live.
   * - ``FIX_REPLAY_WINDOW``
     - ``walk_no_replay_window``
     - A replay rejected at S2 counts a wake-up that came after it issued.

Two copies change the lane's timing instead of dropping a check. Without
``FIX_LANE_LOAD`` the slot at S1 in the cycle after the walk slot's S2 does
not see the new pending ways. Without ``FIX_LANE_LIVE`` a read-out lets its
way go when it reads the data, and its entry is allocated at the next clock
edge.

An observer beside the model notes the lines dirty in the scope at acceptance
and their data, the cycle the walk passes the set (S2 of the first visit), the
ways installed and the lines written after that cycle, and the lines the walk
cleaned, invalidated or wrote back.

Properties
----------

All three models check the properties below. The walk model adds those of the
second table.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Property
     - Check
   * - Ownership
     - At most one MSHR per line. At most one way per line. A way is reserved if and
       only if exactly one fetching MSHR owns it. An installed line has no fetch in
       flight. A pinned eviction entry has its copying MSHR.
   * - Data
     - A read returns, for every byte group, the latest write ordered before it (the
       reference). A cached line equals the reference, and a clean cached line equals
       memory. A line that is not cached is in an MSHR line buffer (written groups)
       or in memory. Memory means DRAM with the unwritten eviction entries of the line
       applied oldest first.
   * - Order
     - The requests of one port pass S2 in issue order (asserted in the pipeline
       and walk models, and true by construction in the message model), so writes
       from one port to one line apply in issue order and a read sees every earlier
       write of its port. A read never observes a change to its line that a younger read of
       the same port and ID, already answered, did not observe.
   * - Progress
     - No reachable state has requests outstanding and nothing left to do. The
       message model also checks that every state can still reach the state in which
       every request is complete. An MSHR is re-armed at most as many times as there
       are requests and walks, because each re-arm needs the line to be dropped by a
       consume-once read, a walk or a victim choice (a larger count is reported as a
       livelock).
       The pipeline model also requires that a hit at the head of a port
       queue is never held at S0 by MSHR or eviction occupancy.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Property
     - Check in the walk model
   * - Write-back order
     - A new eviction entry holds the latest write of each byte group it
       carries, and DRAM never takes an older version of a group than the one it
       holds. Entries of one line send AW oldest first, as in the message model.
   * - Scope
     - A walk slot changes only valid ways that match its command.
   * - Read-out lane
     - An install never writes a pending way. A line still to be read out
       counts as the youngest write of its line in memory, so the Data
       properties fail when a miss fetches the line from DRAM, or a write
       around the cache enters the eviction buffer, before the read-out.
   * - Cache at done
     - No valid way of the scope is dirty unless its line was installed or
       written after the walk passed the set. After an invalidate, no valid way
       of the scope holds a line installed before the pass.
   * - DRAM at done
     - Every line dirty in the scope at acceptance has in DRAM its data of that
       moment or newer data. Every line that the walk cleaned, invalidated or
       wrote back has its latest write in DRAM. Both hold unless the line was
       written after the pass. DRAM here means DRAM itself, without the eviction
       buffer.
   * - Progress
     - No reachable state is stuck, and from every reachable state the walk can
       still reach done (a Rumur liveness property). The re-arm bound of the
       pipeline model applies.
   * - Cover points
     - The run fails unless each of these cases is reached. A first visit writes
       back a way, leaves a dirty way, or meets an installed reserved dirty way. A
       later visit writes back a way, leaves a dirty way, finds a listed way
       changed, or writes back a line installed after the pass. A miss evicts a
       line dirty at acceptance before the pass, a miss copies from a write-back,
       a write hits after the pass, and a replay misses after the walk and
       re-arms (except in ``walk_clean``, where nothing drops a line). A walk
       slot hands a way to the read-out lane, and the walker waits for the
       lane at its end. Under a clean a read and a write hit a pending way.
       Under an invalidate a port miss and a write around the cache are
       rejected as line hazards, a replay is rejected as one, and a miss finds
       its one way pending. The lane's cases are reached in ``walk_clean`` and
       ``walk_inval`` only, because a range or a reclaim matches one way and
       hands none over. The walker waits for write-backs at its end. Done comes with a line
       of the scope dirtied after the pass, and with a line dirty at acceptance
       that a write made dirty again before the pass.

Results
-------

The figures below were measured with ``dv/murphi/run.sh``, as ``make model``
runs it, on an 8-core machine shared with other jobs at a load average of 6 to
15. Every run used two verifier threads (``MODEL_THREADS=2``), and some ran
next to other model runs, so the times are upper bounds. The walk runs used
two verifier threads, the full models one after another and the copies
beside them, at a load average of 7 to 12. If a run takes longer than five minutes
on your machine, set ``TOTAL_REQS`` to 3 in the message and pipeline models,
which cuts each state space more than tenfold, and give the walk model fewer
commands per run (``FIRST_CMD`` and ``LAST_CMD``).

A copy of the pipeline model without the reductions of Stored states, with an
error placed where a port without a read target hits the line of a replaying
MSHR, reached that error in 80 s, so the models explore the requests that the
narrower replay rule (see Replay phase below) lets through. No such copy has
been run with the reductions.

.. list-table::
   :header-rows: 1
   :widths: 18 42 14 12 14

   * - Model
     - Size
     - States
     - Time
     - Result
   * - Message
     - 2 ways, 2 lines, 2 ports, 2 MSHRs (3 targets), 2 eviction entries, 4 requests,
       1 walk
     - 819,788
     - 149 s
     - No error
   * - Pipeline
     - 2 ways, 2 lines, 2 ports, 2 MSHRs (3 targets), 2 eviction entries, 4 requests,
       1 walk, response queue depth 1
     - 2,852,238
     - 100 s
     - No error
   * - Walk (``walk_clean``)
     - 2 ways, 2 lines, 2 ports, 2 MSHRs (3 targets), 2 eviction entries, 2 requests,
       9 start states of a clean of a partition
     - 1,626,466
     - 123 s
     - No error, every cover point reached
   * - Walk (``walk_inval``)
     - The same, for the invalidate of a partition
     - 2,992,362
     - 279 s
     - No error, every cover point reached
   * - Walk (``walk_range``)
     - The same, for clean and invalidate of a range and for a reclaim
     - 4,285,077
     - 158 s
     - No error, every cover point reached

Every copy with a rule switched off found its counterexample.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Run
     - States
     - Time
     - Result
   * - ``msg_no_victim_guard``
     - 2,260,989
     - 131 s
     - Counterexample found
   * - ``msg_no_replay_block``
     - 75,787
     - 3 s
     - Counterexample found
   * - ``msg_no_rearm``
     - 128,591
     - 6 s
     - Counterexample found
   * - ``msg_no_aw_order``
     - 12,929
     - 0 s
     - Counterexample found
   * - ``msg_no_b_order``
     - 326,653
     - 28 s
     - Counterexample found
   * - ``pipe_no_set_gap``
     - 53,093
     - 2 s
     - Counterexample found
   * - ``pipe_no_forward``
     - 110,527
     - 4 s
     - Counterexample found
   * - ``pipe_no_install_reject``
     - 297,079
     - 10 s
     - Counterexample found
   * - ``pipe_no_retire_forward``
     - 168,496
     - 5 s
     - Counterexample found
   * - ``pipe_no_victim_guard``
     - 104,783
     - 3 s
     - Counterexample found
   * - ``pipe_no_replay_block``
     - 1,985,091
     - 55 s
     - Counterexample found
   * - ``pipe_no_late_reserve``
     - 107,400
     - 4 s
     - Counterexample found
   * - ``pipe_no_wake_window``
     - 108,952
     - 3 s
     - Counterexample found
   * - ``walk_no_writeback``
     - 9,819
     - 0 s
     - Counterexample found
   * - ``walk_no_left``
     - 156,949
     - 7 s
     - Counterexample found
   * - ``walk_no_recheck_dirty``
     - 2,362,232
     - 112 s
     - Counterexample found
   * - ``walk_no_recheck_match``
     - 2,370,500
     - 170 s
     - Counterexample found
   * - ``walk_no_reserved``
     - 203,862
     - 8 s
     - Counterexample found
   * - ``walk_no_keep_resv``
     - 34,800
     - 0 s
     - Counterexample found
   * - ``walk_no_drain_all``
     - 556,938
     - 11 s
     - Counterexample found
   * - ``walk_no_drain_retire``
     - 2,760,443
     - 61 s
     - Counterexample found
   * - ``walk_no_out_drain``
     - 335,572
     - 6 s
     - Counterexample found
   * - ``walk_no_lane_victim``
     - 331,099
     - 7 s
     - Counterexample found
   * - ``walk_no_lane_match``
     - 644,010
     - 12 s
     - Counterexample found
   * - ``walk_no_lane_load``
     - 419,787
     - 8 s
     - Counterexample found
   * - ``walk_no_lane_live``
     - 2,052,985
     - 48 s
     - Counterexample found
   * - ``walk_no_replay_window``
     - 2,317,652
     - 61 s
     - Counterexample found

Rules for the specification
---------------------------

Writing the models needed the decisions below. The interface specification and the
RTL follow them.

Ordering point
  A request is ordered at S2 of the slot that serves it. A write is ordered when it
  hits, when it merges into an MSHR line buffer, or when it enters the eviction
  buffer as a non-allocating write. A read is ordered when it is answered: at S2 of
  a hit (a port slot or a replay), or at the fill of a non-allocating MSHR. A read
  that merges into an MSHR is not ordered by the merge.

Read value
  A read returns, per byte, the latest write ordered before it. A line that is not
  cached or buffered reads as memory: DRAM with the live eviction entries of the
  line applied oldest first. A read that misses can therefore return a write issued
  after it by any port, up to the cycle it is answered. The reference model must
  accept any such write, because AXI does not order a read against a write that is
  still outstanding.

Port order
  Requests from one port to one slice pass S2 in issue order, since a reject rewinds
  the queue and squashes its younger slot. Writes from one port to one line are
  therefore applied in issue order, and a read sees every earlier write of its own
  port.

Write acknowledge
  A write hit and a non-allocating write are complete at S2, and their
  acknowledgement may leave the slice after that. A write merged into an MSHR is
  acknowledged at the install.

Install
  The fill merges under the written bytes. The install writes the line dirty if any
  byte was written. From the cycle its install issues at S0 at the latest, an MSHR
  takes no more merges, so a request that reaches S2 in that cycle or later is
  rejected, whether read or write. Stopping merges earlier, when the install is
  offered, is also safe.

Replay phase
  While an MSHR has installed its line and still has read targets to replay, a
  request to that line from a port with a read target in the MSHR is rejected at S2
  and retried after the next wake-up. Only such a port can see its reads go
  backwards, because its later read would otherwise hit the line ahead of its own
  earlier read. A request of any other port is an ordinary lookup, so a port that
  holds its responses back delays no other port's requests to the line. If the
  line has gone (a consume-once read or a walk dropped it), that lookup misses and
  is rejected too, until the replay re-arms the MSHR. One replay per MSHR is in the
  pipeline at a time, and a replay needs a response credit of its target's port at
  S0.

Reserved way
  An allocating miss reserves its victim way, and the way stays reserved through
  the install until the MSHR has served its last target. A reserved way is never
  chosen as a victim, but a valid reserved way hits, and the walk handles it like
  any other valid way (see Walk slot below). A miss that finds no victim in its
  mask is rejected and retried after the next wake-up, which comes when such an
  MSHR serves its last target.

Re-arm
  A replay can still miss, because a consume-once target or an invalidating walk
  dropped the line. The MSHR is then re-armed into its own reserved way with a new
  fetch (a copy from the youngest full eviction entry of the line, or DRAM), and its
  remaining targets are kept in order. A line therefore never has two MSHRs that
  fetch or replay it, and a re-arm never needs a victim or an eviction entry.

Same-set gap and forward
  S0 issues no slot to the set of the slot in S1. S1 takes the state entry from the
  forward register when S2 wrote the set in the previous cycle, and from its own
  state RAM read otherwise.

Eviction entries
  A request that matches a partial entry is rejected until the entry retires, and
  a miss that matches a full entry copies from the youngest one. Entries of one line
  send AW oldest first. A B retires the oldest outstanding entry with that BID, so
  entries of one line retire oldest first and the youngest live entry is always the
  latest copy. An entry that retires between a request's S1 match and its S2 is
  treated as no match, and the miss reads DRAM.

Non-allocating MSHR
  A consume-once miss, or a read miss with an empty mask, gets a non-allocating MSHR.
  Every other request to that line is rejected until it retires. A consume-once hit,
  at a port slot or a replay, answers and then drops the line without write-back,
  and the line then reads as memory.

Resources at issue
  A port request issues without reserving an MSHR or an eviction entry. At S2 only a
  miss that needs one that is not free is rejected, so hits and merges never wait on
  MSHR or eviction occupancy. A read still reserves its response credit at issue.

Wake-up
  A rejected queue sleeps until a wake-up (an MSHR freed, a target served, an install
  or an eviction entry retired). If a wake-up happened after the rejected slot
  issued, the queue issues again at once instead of sleeping.

Walk slot
  A way matches when it is valid and in the scope of the command. The first visit
  applies the command to every matching clean way, and an invalidate clears the
  valid bit but leaves the reserved bit set. It writes back the lowest matching
  dirty way if an eviction entry is free at S2, and then cleans that way, or clears
  its valid and dirty bits for an invalidate. The other matching dirty ways are left
  as they are and returned in the slot's result. A reserved way whose fill is not
  installed is not valid, so the walk skips it. An installed reserved way is
  handled like any other, and after an invalidate the next replay of its MSHR
  misses and re-arms the MSHR into the same way.

Later visits
  A later visit takes only the ways listed in the last result. It writes a way back
  only if the way is still dirty and still matches, because a miss can have
  evicted the line and reserved the way, or filled it with another line, in
  between. The dirty check covers the valid check, since an invalid way is never
  dirty. Checking valid instead of dirty is also safe for data (a copy of the walk
  model changed that way, run by hand for all five commands, finds no error), but
  then a later visit writes back clean lines and an invalidate drops clean lines
  installed after the pass.

Walk done
  The walk of a set ends in the cycle the walker takes a result with no dirty way
  left. Done then waits for every eviction entry live in that cycle, whatever
  started it, because a port miss can evict a dirty line of the scope before the
  walk reaches its set. An entry that retires in that same cycle has had its B and
  is not waited for.

Read-out lane
  A way that a walk slot hands to the read-out lane is pending from the cycle
  after the slot's S2 until the eviction entry of its read-out is live for S1
  lookups, so S1 finds the line in one of the two in every cycle. A lane that
  takes the way one cycle late, or that lets the way go when it reads the
  bank rather than when the entry is live, lets a miss take the way or fetch
  the line from DRAM. A pending way is never a victim. A port request or
  replay whose line is the line of a pending way, and that does not hit, is
  rejected at S2 and sleeps until a wake-up. The RTL rejects a write or a
  prefill that hits a pending way as well, so that the line is written back as
  the walk slot left it. An invalidate hands over an
  installed reserved way like any other, so the MSHR of that way can still
  have reads to replay. Its replay then misses and is rejected instead of
  re-arming, and the install after the re-arm cannot meet a pending way
  because the re-arm waits for the read-out's entry. A rejected replay
  counts a wake-up that came after it issued, as a queue does. Otherwise the
  allocation of the read-out's entry and the entry's retirement can both
  fall between the replay's S0 and its S2, and the replay, and the requests
  rejected behind it, sleep for good. The wake-up at the allocation
  shortens the wait, but no property of the model needs it, because the
  retirement of the entry wakes the queues as well. A copy of the walk model
  without it, run by hand for the invalidate of P, finds no error.

Lines the walk affects
  A later visit can write back a line that was installed or written after the walk
  passed the set, if the line sits in a way that the first visit left dirty, and an
  invalidate then removes it. A line dirty at acceptance can also be dirty at done
  with no write after the pass. This happens when a miss evicted it and a write
  merged into the MSHR of its next fill, which was not installed when the walk
  passed. DRAM then holds the data the line had at acceptance.

What the models leave out
-------------------------

The models were cut down to keep each run within five minutes. They leave out the
following, which the slice and top-level tests must cover. The reductions of
Stored states above leave out nothing more.

* The data array stages S3 to S6. Data is read and written at S2, so the
  read-modify-write of a partial write, its set block and its bank conflict are not
  modelled.
* More than one set. Different-set slots never interleave in the pipeline model.
* Masks of more than one way. The only masks offered are one way and empty.
* Full-line writes that allocate, and stash writes that allocate without a fill.
  Full writes appear only as non-allocating writes, and only in the message model.
* The walk slot in the message and pipeline models. They walk one unreserved way
  with one slot and do not note dirty ways across slots. The walk model checks
  the walk slot itself.
* Fill and write-back errors, ECC, epoch commits, prefill and the counters.
* RRIP itself. The victim is any eligible way, with invalid ways first, which
  covers every RRIP choice.
* Fairness. The queue that holds the claim on the next free MSHR or eviction entry
  is not modelled, and starvation is checked only for hits.
* The acknowledge queue of an installed MSHR. The models acknowledge every merged
  write at the install in one step, as the design does, but leave out the
  per-port pick and the hold of a port's writes while its acknowledgement waits.
  They therefore have no Ack phase, in which the design keeps an MSHR after its
  last read target until its last acknowledgement has left. Such an MSHR holds no
  line and no way, so its line can be evicted or dropped and a second MSHR can
  take the line or the way meanwhile. The ownership property (one MSHR per line,
  one per reserved way) holds for the MSHRs outside Ack only. A re-arm after a consume-once drop, with the write
  acknowledgements of the first install queued or sent, is covered by the slice
  test ``slice_rearm_acks``.
* Progress in the pipeline model covers stuck states and the re-arm bound only.
  A cycle of replays that are rejected forever would not be reported there.
* Four requests in all, at most two per port, one read ID per port, three targets
  per MSHR and one response credit per port.

The walk model is cut down further. It leaves out the following.

* The walk of more than one set or slice. The walker's set counter, commands
  that wait for one another, and reclaims merged from several commits are not
  modelled.
* Acceptance of a command in any state other than the start state, which has
  the eviction buffer full and at most two dirty lines. Later states reach an
  empty buffer and other contents, but no command is accepted there.
* More than two requests, and every request other than reads and partial writes.
  Consume-once reads, full-line and stash writes and non-allocating reads are
  left out, and partition Q sends nothing. Lines of Q therefore come only from the
  start state, and no request of P allocates in the way P lost. A consume-once
  hit on a pending way, which leaves the way invalid and still pending, is not
  modelled. An invalidate leaves a pending way in the same state.
* The timing of the write-back data. The model takes it at S2, so the read of the
  way at S3 and its arrival in the eviction buffer are not modelled. A write
  that hits a pending way also writes its data at S2, so a read-out sees it
  whole or not at all. The design refuses that write, and it reads the bank
  only in a cycle with no S3 access or S6 write to it, so the read-out sees
  the line whole.
* The read-out lane's slot on the maintenance source and the conditions of a
  free cycle (the bank, the eviction buffer's line port and the report
  queue). A read-out can happen in any step, so the model does not bound the
  time a way stays pending, and it has no lane slot, a bubble in which S0
  issues nothing while a source is ready.
* Fairness between the walk and port misses. A later visit and a port miss
  compete for each eviction entry that frees, and a walk that always loses is not
  reported, because the model's requests are finite.
* Write-back errors and ``MAINT_ERR``, ECC, prefill and the counters.

Counterexamples and directed tests
----------------------------------

Each row gives the rule left out, the trace the model found in short form, and the
test that must cover it. X and Y are two lines of one set of one slice. A one-way
partition has a mask of a single way, and the empty-mask partition has no ways.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - Rule left out
     - Trace
     - Directed test
   * - Reserved way until the last target (message and pipeline). Without it the
       reservation ends at the install and a re-arm takes a new victim
     - Port 0 reads X twice in a one-way partition, and both reads merge into MSHR A.
       X installs. Port 1 reads Y in the same way, and its miss evicts X before A's
       reads replay. A's replay misses and re-arms, evicting Y before B's read
       replays. The two MSHRs evict each other's line at every install.
     - Slice test ``reserved_way_sweep``, one-way partition. Ports 0 and 1 each
       send two reads, to X and to Y, before the first fill returns, with memory
       latency swept over 0 to 10 cycles. Every read must complete within 2,000
       cycles. The test prints how many misses were rejected, but no cover point
       yet counts the rejections whose only victim has targets to replay.
   * - Replay block (message)
     - Port 0 reads X and misses. X installs, and the read waits to replay. Port 0
       reads X again with the same ID and hits. Port 1 writes X and hits. The first
       read replays and returns the new data, so the older read returns newer data
       than the younger one.
     - Slice test ``ordered_reads_around_write``. Port 0 reads X (ID 1) and misses. Around the fill, port 0 reads X
       again with ID 1 and port 1 writes part of X, each swept over offsets of -4 to
       +8 cycles from the install. The two reads must return data in write order
       (old then old, old then new, or new then new), never new then old.
   * - Replay block (pipeline)
     - Port 0 reads X and then sends a consume-once read of X with the same ID. The
       consume-once read hits before the first read's replay and drops the line. The
       first read then misses and is answered from DRAM after the drop.
     - Slice test ``dirty_read_then_consume``. A dirty line X; port 0 reads X and sends a consume-once read of X
       with the same ID right behind it, with the fill timed to land between them.
       The first read must return the dirty data, not the DRAM data.
   * - Re-arm (message)
     - Port 1 reads X and then sends a consume-once read of X, and port 0 reads X.
       All three merge into MSHR A. X installs, the first read replays and hits, and
       the consume-once read replays, hits and drops the line. Port 0's read then
       replays, misses, finds its own MSHR and is rejected, and nothing wakes it.
     - Slice test ``consume_between_reads``. A read, a consume-once read and a
       read of X from two ports, all merged into one MSHR before the fill returns.
       Every read must complete, the last one with the DRAM data. The same case
       with a clean and invalidate of X's partition waits for the maintenance
       engine.
   * - AW order (message)
     - Port 1 writes the whole of Y and then part of Y, both non-allocating. The
       partial write's entry sends AW first and DRAM applies it. The older full-line
       entry then overwrites the partial bytes.
     - Slice test ``aw_order_sweep`` and top test ``top_review3``, empty-mask partition. A full-line write of Y, then a partial write
       of Y, back to back, with AWREADY held low for the first AW for 0 to 20
       cycles. Also a dirty eviction of Y followed by the partial write. The DRAM
       image must hold the full line with the partial bytes over it.
   * - B order (message)
     - X is written and installed dirty, and the walk writes it back (entry E0). Port 1
       writes X in full, non-allocating (entry E1). DRAM writes E0 then E1, but E1's B
       is taken first, so E1 retires while E0 is live. A non-allocating read of X
       copies from E0 and returns the older data.
     - Slice test ``b_order_read``. Two write-backs of one line outstanding, with the memory model
       holding both B responses for 50 cycles and then returning them in order. A
       non-allocating read of the line issued between the two B responses must
       return the younger data.
   * - Same-set gap (pipeline)
     - Ports 0 and 1 read the missing line X in consecutive cycles. The second lookup
       at S1 runs in the cycle the first allocates at S2, misses the new MSHR and
       allocates a second MSHR for X.
     - Slice test ``same_set_gap``. Two ports read one missing line in the same cycle and in
       consecutive cycles. Exactly one AR must go to memory, and both reads must
       return the fill data.
   * - Registered forward (pipeline)
     - Port 0 reads the missing line X, which reserves way 0. Its next request, a
       non-allocating write of Y, reads the state RAM in the cycle the first slot
       writes it, sees way 0 unreserved and writes that stale entry back at S2. The
       reservation is lost.
     - Slice test ``forward_same_set``. A miss followed by a request to another line of the same set,
       issued in every slot from 1 to 4 cycles after it. The checker assertions
       (a reserved way has exactly one MSHR, one live allocation per way) must hold,
       and both requests must complete.
   * - Install-issued rejection (pipeline)
     - Port 0 reads the missing line X and then writes part of X. The install issues
       at S0 in the cycle the write merges at S2. The install took the line buffer
       without the write's bytes but acknowledges the write, so the cache loses it.
     - Slice test ``fill_install_sweep``. A read miss of X, then a partial write of X swept so that its S2
       falls from 2 cycles before to 2 cycles after the install's S0. A read of X
       afterwards must return the written bytes.
   * - Retirement forward (pipeline)
     - Port 1 writes part of Y, non-allocating, and then reads Y. The read matches
       the partial entry at S1, the entry's B arrives before the read reaches S2, and
       S2 uses the freed entry.
     - Slice test ``evict_b_sweep``. A dirty eviction and a partial non-allocating write of Y, each
       followed by a read of Y swept so the B falls on every cycle from the read's
       S0 to its S2. The read must return the written data.
   * - Resources at issue (pipeline)
     - Port 0's non-allocating read of X waits for DRAM in one MSHR, and port 1's read
       of X, about to be rejected, holds the reservation of the other. Port 0's read
       of the cached line Y then cannot issue, although it hits.
     - Slice test ``resources_at_issue``. All MSHRs held by misses whose fills the memory model withholds,
       and in a second run all eviction entries held by withheld B responses. Reads
       and writes that hit, from another port, must each complete within the
       unloaded hit latency plus 4 cycles.
   * - Wake-up window (pipeline)
     - Port 1 reads Y with an empty mask (non-allocating MSHR) and then writes Y. The
       write's lookup at S1 finds that MSHR. The fill returns and the MSHR retires,
       waking the queues, before the write reaches S2. The write is then rejected and
       its queue sleeps with no wake-up to come.
     - Slice test ``wake_window_sweep``. An empty-mask read of Y and a write of Y right behind it from the
       same port, with memory latency swept so the fill lands on every cycle of the
       write's S0 to S2. The write must be acknowledged within 200 cycles.
   * - Write-back before invalidate (walk)
     - Y is dirty in way 0 for P, a way P lost, and the eviction buffer is full. An
       invalidate of P visits the set and drops Y without writing it back, so DRAM
       and the eviction buffer hold only older data of Y.
     - Top test ``top_maint_ops``. An invalidate of a partition whose dirty lines
       sit in its own ways and in ways it lost, once with write-back B responses
       prompt and once with the memory model holding them so that the eviction
       buffer is full when the walk reaches the set. After done the DRAM image must
       equal the reference for every line of the scope, and no line of the scope
       may hit. Slice test ``walk_scope`` covers one set with the eviction buffer
       full, for every kind of command.
   * - Dirty ways left (walk)
     - Y is dirty in way 0 for P, a way P lost, and the eviction buffer is
       full at the first visit of a clean of P. The result lists way 0, the
       walker ignores it, and it is done after the two older B responses with
       Y still dirty.
     - Top test ``top_maint_ops``, clean, with the eviction buffer held full at
       the first visit. After done every line of the scope must be clean (an
       invalidate that follows writes nothing back) and DRAM must hold it. Slice
       test ``walk_scope`` requires each dirty line of the scope to be written
       back exactly once.
   * - Recheck of dirty (walk)
     - X is dirty in way 1 and the eviction buffer is full, so the first visit of a
       clean of P leaves way 1. Port 0 writes Y in P, whose miss evicts X and
       reserves way 1, and then writes part of X with an empty mask. A later visit
       that does not recheck writes way 1 back, with the tag still naming X and the
       data array still holding the evicted bytes. Its entry follows the newer
       write of X, so DRAM would end with the older data.
     - Top test ``top_maint_evict_race``. Dirty lines of the scope with the
       eviction buffer held full at the first visit, a miss that evicts one of
       them before the later visit, and a write of the evicted line around the
       cache or into its next fill. After done DRAM must hold the write. No slice
       test covers this case yet.
   * - Recheck of the scope (walk)
     - X is dirty in way 1 and the eviction buffer is full, so the first visit of a
       clean of a range that holds X leaves way 1. Port 0 writes Y in P, whose miss
       evicts X and installs Y dirty in way 1. A later visit that does not recheck
       the scope writes Y back, and an invalidate would remove it, although Y lies
       outside the range.
     - Top test ``top_maint_evict_race`` with a range command, where the evicting
       miss brings in a line outside the range and writes it. The memory side
       must see no write-back of that line before the test evicts it, and after an
       invalidate the line must still hit.
   * - Installed reserved way (walk)
     - X is installed dirty in way 1, and its MSHR still has a read of port 1 to
       replay, which waits because port 1 has not taken an earlier response. A
       clean of P skips the reserved way and is done with X dirty.
     - Top test ``top_maint_install_gap``. A read miss of X with a write of X merged
       into its MSHR and a second read target whose port holds RREADY low, and a
       clean of the partition started between the install and the replay. After
       done DRAM must hold the write, and the held read must return it. Slice
       test ``walk_rearm`` builds the same state and walks it with an
       invalidate.
   * - Reservation kept (walk)
     - The same start state with an invalidate of P. The walk writes X back and
       clears the reserved bit together with the valid bit, so way 1 is free while
       the MSHR still has a read to replay.
     - Top test ``top_maint_install_gap`` with an invalidate, and slice test
       ``walk_rearm``. The held read must be answered with the written data after
       its MSHR re-arms, and the checker assertion that a reserved way has exactly
       one MSHR must hold.
   * - Every live write-back at done (walk)
     - X is dirty in way 1 for P. Port 0 reads Y in P before the walk reaches the
       set, and its miss evicts X into the entry the first older B freed. The first
       visit finds nothing to do, and a walker that waits only for its own
       write-backs is done before X's write-back has its B.
     - Top test ``top_maint_evict_race``. A clean of a partition while misses of
       another line in the same set evict its dirty lines, with the memory model
       holding those B responses for 100 cycles. Done must not rise before the
       last of them, and DRAM must then hold every line of the scope. The walker
       testbench (``maint_walk_16`` and the other ``maint_walk`` tests) evicts
       dirty lines in other slots and checks that done waits for every entry
       live at the last result.
   * - Retirement at the end of the walk (walk)
     - Y is dirty for Q, outside the scope of a clean of P, so the first visit
       finds nothing to do. The B of Y's older write-back arrives in the cycle the
       walker takes the result. A walker that notes the live entries from the
       registered state and misses that retirement waits forever.
     - The walker testbench (``maint_walk_16`` and the other ``maint_walk``
       tests) retires entries in random cycles, among them the cycle of the last
       result, and requires done within a few cycles of the last retirement it
       waits for. A slice or top test that sweeps a B over the cycles around the
       walk's last result would cover it at the ports.

   * - Pending way kept from victims (walk)
     - X is dirty in way 1 and Y in way 0, both of P, and an invalidate of P
       writes back Y and hands X to the read-out lane. Port 0's read of Y,
       issued in the walk slot's S2 cycle, misses and takes way 1 as its
       victim before the read-out, so the reservation drops X's data.
     - Slice test ``walk_lane_window``. An invalidating clean of a
       partition with two dirty lines in one set, and a miss of a third line
       into the handed-over way sent 0 to 7 cycles after the handover. Each
       line must reach DRAM once, and the checker assertion that no victim is
       a pending way must hold.
   * - Pending line match (walk)
     - The same start. Port 0 writes part of X with an empty mask in the
       cycle after the walk slot's S2. The write goes around the cache into
       the eviction buffer ahead of X's read-out, whose entry would then
       carry the older data of the written group to DRAM after it.
     - Slice test ``walk_lane_window``. The same set, with a partial write
       of the handed-over line around the cache sent 0 to 7 cycles after the
       handover. The line must reach DRAM twice, the write around the cache
       after the read-out, and a later read must return the write over the
       line.
   * - Lane loaded in the cycle after S2 (walk)
     - The same start. Port 0's read of X is issued in the walk slot's S2
       cycle and reaches S1 in the next. A lane that takes X's way one cycle
       later is not yet seen there, so the read misses, takes way 1 as its
       victim and drops X's data before the read-out.
     - Slice test ``walk_lane_window``. The same set, with a read of the
       handed-over line sent 0 to 7 cycles after the handover. The read must
       return the latest data and the line must reach DRAM once. The test
       does not check that the first of these reads reaches S1 exactly in
       the cycle after the walk slot's S2.
   * - Pending until the entry is live (walk)
     - The same start, with port 0 reading X. The read-out of X reads the
       bank in the cycle the read is at S1. A lane that lets the way go at
       that read leaves the lookup with neither a pending way nor an entry,
       so the read misses, fetches X from DRAM ahead of the read-out's
       write-back and installs the older data.
     - No directed test yet. The same set, with the bank kept busy so that
       the read-out falls on each cycle of a read miss of the handed-over
       line from its S0 to its S2. The read must return the latest data.

   * - Wake-up window of a replay (walk)
     - X is installed dirty in way 1 and still reserved, with a read of port
       1 to replay, and Y is dirty in way 0, both of P. An invalidate of P
       writes back Y and hands X to the lane. The replay issues in the walk
       slot's S2 cycle and is marked at S1. The read-out's entry is
       allocated and retires before the replay reaches S2. The replay is
       rejected and sleeps, and no wake-up is left to come.
     - No directed test yet. ``top_maint_install_gap`` with an invalidate
       and a second dirty line of the partition in a lower way, with the
       held read released so that its replay issues in each of the cycles
       around the walk slot's S2 and memory answering write-backs at once.
       The held read must complete.

``make model`` prints the trace of every counterexample it finds and keeps the
full trace, with every state, in the run's log in ``build/murphi``. Because the
verifier searches with several threads, a run may report a different trace of the
same class of violation than the one given above.
