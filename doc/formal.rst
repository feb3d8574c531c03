Formal proofs
=============

The formal proofs take the real RTL of a unit, or of two units together, and
wrap it in a small harness (``dv/formal/NAME/lnd_formal_NAME.sv``) that drives
its inputs freely within a few stated assumptions. Each harness keeps a
reference model or a followed request in registers of its own and states
every property as a one-expression assertion, which is what Yosys takes
through ``read_slang``. SymbiYosys runs each harness at reduced sizes. The
same properties are also written as concurrent SVA in the bound checkers, so
that they run in every simulation.

Running the proofs
------------------

You run the proofs with ``make formal``, which starts every
``dv/formal/*/*.sby`` through ``dv/formal/run.py``, at most four at a time
(``FORMAL_JOBS``). Each task of a file with tasks runs as a job of its own.
The runner prints each proof with its result and time, and the step fails on
anything but PASS: a counterexample, an engine error, an undecided induction
or a time-out (``FORMAL_TIMEOUT``, 1,800 s a job). Work folders and logs are
in ``build/formal``. A proof file marked ``# expect: FAIL`` holds a known
counterexample; it runs, is listed as ``KNOWN-FAIL`` and is not counted.

``make formal-faults`` applies each row of ``dv/formal/faults.tsv`` (file, old
line, new line) to a copy of ``rtl/`` and ``dv/formal/``, runs the row's proof
on the copy and passes only if that proof reports FAIL. It is not part of CI.

.. list-table:: Proofs
   :header-rows: 1

   * - Proof
     - Units
     - Sizes
     - Kind
     - Engine
     - Time
   * - ``epoch/epoch.sby``
     - ``lnd_part_ctrl``, ``lnd_port_rsplit``, ``lnd_port_wsplit``
     - Full size
     - Unbounded (PDR)
     - ``abc pdr``
     - 58 s
   * - ``in_queue/in_queue.sby``
     - ``lnd_xbar_in_queue``
     - ``Depth`` 3, ``DataDepth`` 2
     - Bounded, depth 11
     - ``abc bmc3``
     - 26 s
   * - ``rob/rob.sby``
     - ``lnd_port_rob``
     - ``Entries`` 8, IDs 0 and 1
     - Bounded, depth 9
     - ``abc bmc3``
     - 55 s
   * - ``slot/walk.sby``
     - ``lnd_tag_pipe_arb``
     - Full size, 8 sets
     - k-induction, depth 16
     - ``smtbmc yices``
     - 10 s
   * - ``slot/port.sby``
     - ``lnd_tag_pipe_arb``
     - Full size, 8 sets
     - k-induction, depth 20
     - ``smtbmc yices``
     - 235 s
   * - ``slot/contended.sby``
     - ``lnd_tag_pipe_arb``
     - Full size, 8 sets
     - k-induction, depth 20
     - ``smtbmc yices``
     - 34 s
   * - ``lane/lane.sby``
     - ``lnd_tag_pipe_readout``
     - 16 sets
     - k-induction, depth 20
     - ``smtbmc yices``
     - 21 s
   * - ``lane/lane_cover.sby``
     - ``lnd_tag_pipe_readout``
     - 16 sets
     - Cover, depth 32
     - ``smtbmc yices``
     - 5 s

The times are those of one ``make formal`` run with ``FORMAL_JOBS=4``, which
took 64 s in all on a machine heavily loaded by other work. An earlier run
with ``FORMAL_JOBS=2`` took 93 s. ``make formal-faults`` with one job took
86 s. The input queue's time is taken from a later ``make formal`` run with
``FORMAL_JOBS=4`` on the queue that reads write data from its slots, and its
faults f04 and f08 failed their proof in 5 s and 6 s. The times of
``slot/port.sby`` and ``slot/contended.sby`` are from a later ``make formal``
run with ``FORMAL_JOBS=1`` on the arbiter with urgent ports, which passed
every proof in 752 s on a shared machine. ``make formal-faults`` then
caught all nine faults with one job, f09 in 8 s. The times of the read-out
lane's proofs are from a ``make formal`` run with ``FORMAL_JOBS=2``, which
passed all 14 proofs in 254 s. ``make formal-faults`` with ``FORMAL_JOBS=2``
then caught all ten faults in 26 s, f10 in 6 s.

Epoch commit
------------

The harness holds partition control with idle slices and engines, and the read
and write splitters of one port, which take the mask snapshot. It models the
APB master (``penable`` only with ``psel`` and after a setup phase, an access
phase after each setup phase, address and data held), and keeps its own copy of the arm bit, the
shadow set and the active set, written from the APB writes that complete
without ``pslverr`` and committed on ``frame_sync`` while armed or on a
``COMMIT_CTRL`` write with the commit bit. The proof shows that:

- the active masks always equal the model's active set,
- they change only in the cycle after a commit, and then take the shadow set
  of the commit cycle,
- every read segment of the followed read burst (the one burst with ARID 1)
  carries the active mask of its partition at its AR handshake,
- every write line of the followed write burst (AWID 1, given tracker 1)
  carries the active mask of its partition at its AW handshake.

The block has one active set, ``active_q`` in ``lnd_part_ctrl``, and
``lnd_llc`` connects it as ``ctrl_port_masks`` to the four ports, the
maintenance engine and the stash engine. The slices keep no masks; a lookup
uses the mask in its request header. Every port and slice therefore sees a
commit in the same cycle, and one request is looked up under the one mask that
its burst took at the handshake.

The harness leaves out the link register of the port, which copies the
segment's mask into the flit, the write splitter's queue beyond its output,
the register reads, the counters and error logs, and a reset after the first
cycle. The port checker covers the link with the SVA listed below.

Crossbar input queue
--------------------

The harness drives the queue as the request link does: a request reserves at
the link handshake when the queue shows space for it and its write halves,
and is pushed in the next cycle, and a push into another slice's queue
replaces the link's copy of the last pushed header. Each request carries its
sequence number in the low bits of its line address, and a followed request
(any sequence number, held for the run) is recorded with its header fields
and the low 8 data bits and 4 strobe bits of each half. The slice side issues
only a presented request and commits or rewinds only issued ones, never both
in one cycle. The proof shows that:

- the presented request is always the next one due, in push order, so that a
  rewind presents the oldest uncommitted request again and a commit never
  skips or repeats one,
- a request that is pushed and not issued is presented,
- the followed request is presented with its own header, data and strobes,
  and without data in a half that it does not write,
- the queue shows space exactly while fewer than ``Depth`` requests are
  reserved and not committed.

The queue shows a held write's data straight from the slot that the data
issue pointer of each half names, and only the header passes through the
header store and the head register. The data compare is made in every cycle
that the followed request is presented, so it covers the data issue pointers
through issue, commit and rewind.

The proof is bounded at depth 11, chosen to keep ``make formal`` short. Fault
f04 below shows that it reaches the forward of a header written in the cycle
it is read, and fault f08 that it reaches a data issue pointer that steps on
a read. Only the compared data bits are driven. A PDR run of the harness at
``Depth`` 3 and ``DataDepth`` 2 was stopped undecided after 240 s, so no
unbounded result is claimed. The proof writes no trace (``aigsmt none``),
because sby stops with an error while it converts a ``bmc3`` trace of this
harness. To see a counterexample, run the harness with the engine ``smtbmc
yices``.

Reorder buffer
--------------

The buffer takes a parameter ``Entries`` (default ``RobEntries``, 64) for this
proof, which runs it with 8 entries in four pick groups of two. The harness
allocates lines of IDs 0 and 1 with 32-byte beats, one half or both halves
from the lower one, and answers every half a line needs exactly once, in any
order and at any time later, with the line's number and the half in the low
data bits and a free error flag. ``RREADY`` is free. A followed line (any line
number) is checked as it leaves on R:

- its beats leave with its own ID, only after every beat of every older
  line of that ID,
- no beat of it leaves twice, each is the half due next, and ``RRESP``
  carries that half's own error,
- ``RLAST`` is set on its last beat exactly when it ends its burst,
- no younger line of its ID leaves before it has left whole.

The proof is bounded at depth 9, chosen to keep ``make formal`` short. Fault
f05 shows that it reaches two lines of one ID, and a cover run of the harness,
which is not part of ``make formal``, reached a line started from the response
link in step 3 and one started from the RAM in step 6. It leaves out narrow
and wrapping beats, more than two IDs, and the claim that a line leaves at
all. The simulation SVA covers every size and ID.

Walk slot
---------

The harness holds the slot arbiter of the tag pipeline at full size and builds
the state it reads from its own grants: the slot in S1 with its set, port and
two-beat flag, and the partial writes tracked from S1 to S5 with the bank of
the one in S3. Each port candidate carries a free partial bit, which only a
write may have, and a granted partial write enters the tracking. A granted
port slot may be squashed, and a partial write may leave the tracking at S1
or S2, as a reject does. Every candidate is free and may change in any
cycle, with sets drawn from eight sets of all four banks, except that the
walker holds its offer unchanged until it is granted.
The state clear is done.

The walker is granted a slot within 9 cycles of its offer: it waits at most 8
cycles, whatever the installs, replays, prefill and ports offer. The
arbiter puts a walker first once it has waited three cycles, but only while
its set and bank are free, so the cycles beyond three are those in which a
slot ahead holds them, such as a partial write on its way to its S6 write. A
bound of 8 fails with a counterexample, so 9 is exact.

Port slot
---------

The same harness follows the request of one port, which stays offered
unchanged until it issues, as the input queue presents it. A rewind that
replaces it starts a new wait. The other port queues may withdraw their
requests for a while, but each presents the same request, with its partial
bit, until it is granted, unless it had a grant in the last three cycles,
whose reject at S2 may rewind the queue. The downstream answers in time: the
followed port's response credit never falls while its request waits (only its
own slots take that credit) and is short for at most 4 cycles in a row.
Installs, replays and prefill are not offered, because they go ahead of every
port by design and their number is bounded by the MSHRs and the prefill
queue, not by the arbiter. The walker may offer a slot in any set.

The harness keeps the walker's offer and the followed request offered, each
with its set, until they are granted. In the slice the walker and the read-out
lane share that source, and the lane raises its offer only while the source
has no offer waiting and holds it with its set until the grant, so the source
keeps that assumption (proved in Read-out lane below). Runs of copies of these
harnesses in which the walker's set may change every cycle while offered still
proved the port bounds of 13 and 44 cycles, but not the walk bound of 9.

The arbiter makes a port queue urgent once it has waited 4 cycles with credit,
one queue at a time and in turn, as the slice notes describe. Two proofs bound
the wait from the request's offer to its issue:

.. list-table::
   :header-rows: 1

   * - Proof
     - Other sources in the request's bank
     - Bound
     - Exact
   * - ``slot/port.sby``
     - None while it waits
     - Issues within 13 cycles (waits at most 12)
     - Yes, a bound of 12 fails with a counterexample
   * - ``slot/contended.sby``
     - Other ports send to its bank and its set, partial writes among them
     - Issues within 44 cycles (waits at most 43)
     - Not shown, a bounded run with a bound of 43 found no counterexample
       to depth 50

The contended bound is the sum of the steps of the rule. The request waits up
to 4 cycles for credit and 4 more before it is urgent. Up to three other
queues can take an urgent turn first (one already running and two in turn
order), and each turn takes at most 9 cycles with its pick, because the
partial writes to its set and bank that were granted before the turn drain
within 6 cycles and an urgent walker can take one slot. The request's own turn
takes at most 8 cycles. To let the induction close in a few steps, the harness
adds these steps as assertions of their own (an urgent turn lasts fewer than 8
cycles, at most three picks come before the followed port's, and the cycles
waited are bounded by the picks) together with invariants of the arbiter
state: at most one urgent port, wait counts no higher than 4, and
round-robin masks that are contiguous. The proof shows every one of them
along with the bound, and ``slot/port.sby`` checks them too. It runs to depth
20 although 14 steps close the induction, because the counterexample of fault
f09 is 15 steps long.

Without the urgent rule the contended wait had no bound. Port 0 waits for set
X, port 3 sends a full-line write to set X every other cycle, and port 1 sends
a request to another set in the cycles between. While port 3's slot holds set
X in S1, only port 1 is eligible, and its grant moves the pointer past port 0,
so port 3 is granted ahead of port 0 whenever set X is free. Holding the other
ports off the set alone is not enough either, because their partial writes to
other sets of the bank hold the bank at S3 (fault f09). Their reads and
whole-granule writes to other sets of the bank are not held, because they
never hold the bank beyond their own S3 cycle.

Read-out lane
-------------

The harness ``dv/formal/lane/lnd_lane_formal.sv`` holds the read-out lane
``lnd_tag_pipe_readout`` of a slice with 16 sets and builds what the lane reads
from the tag pipeline: the maintenance source and its grant at S0, the walk
slots that hand ways over at S2, the lookups at S1 and the pipeline's use of
the data array and the eviction buffer port. It keeps its own reference of the
handed-over ways, both those not yet read out and those whose eviction entry is
not yet live, and follows the tag and line of one way, which may be any way.
The harness assumes the following, and each assumption holds in the slice:

- The walker holds its offer and set until it is taken, which is a grant of
  the source while the lane has no offer up. A grant comes only while the
  source offers, and the source is granted within 9 cycles of each offer. This
  is the bound that ``slot/walk.sby`` proves for an offer held with its set
  until its grant, and this proof shows that the source keeps every offer that
  way while the lane's offer hides the walker's.
- A walk slot hands ways over at its S2, two cycles after its take, only while
  the lane shows room, with at least one way and a set of the slice. Walk
  slots are never squashed or rejected.
- An S3 access or an eviction at S3 belongs to a slot in S3, and S5 reports a
  data error only for a slot that was in S3 two cycles before. The sets, the
  tags, the S1 lookups, the S6 writes, the data error flags and the eviction
  entry index are otherwise free.
- In the S3 cycle of a granted lane slot, no slot is in S3 and no S6 write
  uses the bank of the lane's set. Nothing enters S1 for a lane slot, and the
  arbiter's partial-write hold keeps the lane's offer from its grant while a
  partial write to its bank is in S3, which is the slot that writes at S6 three
  cycles later. The tag pipeline checker asserts both in every simulation.

The data array answers with error flags and no data, so the line data is not
checked. The proof shows that:

- a chosen way is read out within 24 cycles (``OutOfferWait`` + 20) of the
  cycle in which it is chosen, and the chosen way is the lowest way not yet
  read, chosen in the cycle after the hand-over or after the last read-out,
- the offer rises only after a cycle in which the maintenance source had no
  offer waiting, only for a chosen way that has waited ``OutOfferWait`` cycles
  and is not read out in that cycle, and never while a granted lane slot is on
  its way to S3,
- the offer is held with its set until its grant, every offer of the
  maintenance source keeps its set until its grant, and a lane slot keeps its
  set up to its S3 cycle,
- in the S3 cycle of a granted lane slot, the chosen way is read out whenever
  a way is chosen, even with the report queue full,
- a read-out takes the lowest way that was handed over and not yet read, in a
  cycle in which neither the S3 access nor the S6 write uses its bank and the
  slot in S3 puts no line into the eviction buffer, so no way is read twice,
- the read-out allocates its entry in the next cycle with the line of the way
  it read, and its line goes into that entry three cycles after the read,
- no error report is pushed into a full report queue without a pop in the same
  cycle,
- at S1, the pending ways of a slot in the lane's set are exactly the
  handed-over ways whose entry is not yet live (it is live from the cycle after
  its allocation), a slot with the tag of the followed pending way is marked,
  busy is high exactly while such a way is left, and room exactly while none is
  left and no offer is up.

Helper invariants, proved with the properties, tie the lane's registers to the
reference: the ways left, the chosen way and its line, the allocation stages,
at most one granted lane slot on its way, and the lane's wait count against
the harness's. They also bound the chosen way's wait by the source's wait in
each phase (before the offer, while the offer waits, while the granted slot
goes to S3), and the queued reports and read-outs in flight by 4. The limit is
5 in the S4 and S5 cycles of a lane slot, because the slot may read out while
they are at 4 and its empty S5 cycle passes one report on.

The bound is exact. ``lane/lane_cover.sby`` reaches a read-out of a way that
waited 24 cycles, at step 30. The way waits 4 cycles, a walker offer raised in
that cycle waits 8 cycles before its grant, the lane's offer then waits 8
cycles, and its slot reaches S3 three cycles after the grant. A bounded run of
a copy of the harness with a bound of 23 cycles (``WayBound`` 24), which is
not part of ``make formal``, fails at step 30. The cover task also reaches a
lane slot's read-out with the report queue full, a lane slot that reads the
next way after a way was read out in a free cycle before the grant, and the
allocation of the followed way read in a lane slot while S1 marks a slot of
its line.

``lane/lane.sby`` runs k-induction with ``smtbmc yices`` to depth 20. The
induction closes at depth 5. The depth lets the base case reach the
counterexample of fault f10 (step 11) and that of a copy, run by hand, in
which a lane slot does not read out with the report queue full (step 15).

Checker assertions
------------------

.. list-table::
   :header-rows: 1

   * - Proof
     - Concurrent SVA
   * - Epoch commit
     - ``lnd_part_ctrl_chk``: commit only on an armed frame sync or the
       software command, masks stable outside a commit, the shadow set taken
       at a commit, the shadow set changed only by its writes, the arm bit set
       only by a ``COMMIT_CTRL`` write. ``lnd_port_chk``: every read and write
       line request carries the mask of its partition at its burst's
       handshake, and one mask for every line of a burst
   * - Input queue
     - ``lnd_xbar_in_queue_chk``: a reference queue of the pushed requests,
       the presented request equal to the next one due, a held request not
       issued always presented, with the pointer and slot invariants
   * - Reorder buffer
     - ``lnd_port_chk``: a reference of the lines of each ID with the data
       that arrived for them, and every R beat equal to the next beat of the
       oldest line of its ID, with its error
   * - Walk and port slots
     - ``lnd_tag_pipe_chk``: the walker waits fewer than 9 cycles, and a port
       request with credit, with no install, replay or prefill offered, waits
       fewer than 13 cycles if no other candidate is in its bank and fewer
       than 44 cycles otherwise. While a port is urgent, no other port is
       granted a request to its set or a partial write to its bank
   * - Read-out lane
     - ``lnd_tag_pipe_chk``: a chosen way read within K + 20 cycles, the
       offer raised over no waiting offer and held with its set until its
       grant, the granted slot empty with a free bank and line port at its
       S3, a handed-over line pending at S1 or found by the eviction lookup,
       no victim, install or allocation in a pending way

Planted faults
--------------

.. list-table:: ``make formal-faults``
   :header-rows: 1

   * - Fault
     - Proof
     - Change
     - Outcome
   * - f01
     - Epoch commit
     - ``lnd_part_ctrl``: a frame sync commits without the arm bit
     - FAIL, caught
   * - f02
     - Epoch commit
     - ``lnd_port_rsplit``: a read segment takes the live mask instead of the
       snapshot
     - FAIL, caught
   * - f03
     - Epoch commit
     - ``lnd_port_wsplit``: a write line takes the live mask instead of the
       snapshot
     - FAIL, caught
   * - f04
     - Input queue
     - ``lnd_xbar_in_queue``: a header written in its read cycle is read from
       the store instead of the link's copy
     - FAIL, caught
   * - f05
     - Reorder buffer
     - ``lnd_port_order``: every new line is made the head of its ID
     - FAIL, caught
   * - f06
     - Walk slot
     - ``lnd_tag_pipe_arb``: an urgent walker yields to eligible ports
     - FAIL, caught
   * - f07
     - Port slot
     - ``lnd_tag_pipe_arb``: the port round-robin pointer never moves
     - FAIL, caught
   * - f08
     - Input queue
     - ``lnd_xbar_in_queue``: the data issue pointer of a half steps on every
       issue, reads included
     - FAIL, caught
   * - f09
     - Port slot under contention
     - ``lnd_tag_pipe_arb``: other ports' partial writes are held off the
       urgent port's set only, not its bank
     - FAIL, caught
   * - f10
     - Read-out lane
     - ``lnd_tag_pipe_readout``: the lane raises its offer while a walker
       offer waits
     - FAIL, caught

The checker assertions were run against five of the faults, each on a copy,
in the simulator. Faults f04 and f08 each fail crossbar test ``xbar_small``
through the input queue's reference queue and also its data issue pointer
check. Fault f05 fails port test ``port_1`` through the reorder buffer
reference (and the RLAST check), and f06 fails slice test ``slice_1`` through
the walk slot bound alone. Fault f09 fails ``slice_1`` and ``top_contention``
through the urgent turn assertion.

.. include:: formal_hazards.rst
