Protocol models
===============

The ordering and replay rules of a slice are checked with two small Murphi
models. Both models describe one set of one
slice, in which every request meets every other. The message model treats each
tag pipeline slot as one atomic step and checks the protocol between the pipeline,
the MSHRs, the eviction buffer and DRAM. The pipeline model steps S0, S1 and S2
cycle by cycle and checks that the same-set gap, the registered state forward and
the hazard checks keep the protocol of the message model.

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
or if a copy without a fix no longer finds its counterexample.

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
eviction entry is free.

Properties
----------

Both models check the same properties.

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
       model, and true by construction in the message model), so writes from one
       port to one line apply in issue order and a read sees every earlier write of
       its port. A read never observes a change to its line that a younger read of
       the same port and ID, already answered, did not observe.
   * - Progress
     - No reachable state has requests outstanding and nothing left to do. The
       message model also checks that every state can still reach the state in which
       every request is complete. An MSHR is re-armed at most as many times as there
       are requests and walks, because each re-arm needs the line to be dropped by a
       consume-once read, a walk or a victim choice (a larger count is reported as a
       livelock).
       The pipeline model also requires that a hit at the head of a port queue is
       never held at S0 by MSHR or eviction occupancy.

Results
-------

The figures below were measured with ``dv/murphi/run.sh``, the script behind
``make model``, on an 8-core machine shared with other jobs (load average 40 to
60), with both models running at the same time. The times are therefore upper
bounds. Every copy with a rule switched off found its counterexample within 20
seconds. If a run takes longer than five minutes on your machine, set
``TOTAL_REQS`` to 3 in both models, which cuts each state space more than tenfold.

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
     - 1,132,334
     - 285 s
     - No error
   * - Pipeline
     - 2 ways, 2 lines, 2 ports, 2 MSHRs (3 targets), 2 eviction entries, 4 requests,
       1 walk, response queue depth 1
     - 5,237,257
     - 257 s
     - No error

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
  While an MSHR has installed its line and still has read targets to replay, every
  port request to that line is rejected at S2 and retried after the MSHR's last
  target is served or the MSHR is re-armed. One replay per MSHR is in the pipeline
  at a time, and a replay needs a response credit of its target's port at S0.

Reserved way
  An allocating miss reserves its victim way, and the way stays reserved through
  the install until the MSHR has served its last target. A reserved way is never
  chosen as a victim and is skipped by the walk, but a valid reserved way hits. A
  miss that finds no victim in its mask is rejected and retried after the next
  wake-up, which comes when such an MSHR serves its last target.

Re-arm
  A replay can still miss, because a consume-once target dropped the line. The
  MSHR is then re-armed into its own reserved way with a new fetch (a copy from the
  youngest full eviction entry of the line, or DRAM), and its remaining targets are
  kept in order. A line therefore never has two MSHRs, and a re-arm never needs a
  victim or an eviction entry.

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

What the models leave out
-------------------------

The models were cut down to keep each run within five minutes. They leave out the
following, which the slice and top-level tests must cover.

* The data array stages S3 to S6. Data is read and written at S2, so the
  read-modify-write of a partial write, its set block and its bank conflict are not
  modelled.
* More than one set. Different-set slots never interleave in the pipeline model.
* Masks of more than one way. The only masks offered are one way and empty.
* Full-line writes that allocate, and stash writes that allocate without a fill.
  Full writes appear only as non-allocating writes, and only in the message model.
* The maintenance walk of a whole set. Both models walk one unreserved way with
  one slot and do not note dirty ways across slots, and the walk's share of one
  slot in four is not modelled.
* Fill and write-back errors, ECC, epoch commits, prefill and the counters.
* RRIP itself. The victim is any eligible way, with invalid ways first, which
  covers every RRIP choice.
* Fairness. The queue that holds the claim on the next free MSHR or eviction entry
  is not modelled, and starvation is checked only for hits.
* Write targets replayed in order. The models acknowledge every merged write at the
  install, which orders the data the same way.
* Progress in the pipeline model covers stuck states and the re-arm bound only.
  A cycle of replays that are rejected forever would not be reported there.
* Four requests in all, at most two per port, one read ID per port, three targets
  per MSHR and one response credit per port.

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

``make model`` prints the trace of every counterexample it finds and keeps the
full trace, with every state, in the run's log in ``build/murphi``. Because the
verifier searches with several threads, a run may report a different trace of the
same class of violation than the one given above.
