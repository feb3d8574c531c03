Maintenance engine and walkers
==============================

A maintenance command or a reclaim runs as a walk over every set of the four
slices. The maintenance engine (``lnd_maint``, one per block) queues commands
and reclaims, starts the four walkers together and reports the walk as done
once all four are done. Each slice has its own walker (``lnd_maint_walk``),
which offers one walk slot per set to the tag pipeline, sends further slots to
sets whose dirty lines were not all written back, and then waits for the
write-backs that were in its eviction buffer at the end of its walk. A walk
slot writes back as many dirty lines of its set as it can have eviction
entries for, so a flush takes about one slot per set. The
behaviour seen at the pins is specified in the interface specification,
sections Maintenance and Reclaim.

Engine
------

The engine holds one queued command and one queued reclaim. A command written
to ``MAINT_CMD`` arrives as a pulse on ``ctrl_maint_cmd_valid``. The register
block refuses a command while the engine is busy, so a queued command is never
overwritten. A reclaim arrives at a commit with the ways that each partition
lost. The engine ORs the ways of every such commit into the queued reclaim
until its walk starts, so the reclaims of several commits run as one walk. A
reclaim that arrives in the cycle its walk is started is kept for the next
walk.

A partition can get a queued way back by a later commit. In every cycle, the
engine drops from the queued reclaim each way that its partition has in the
active mask on ``ctrl_maint_masks``, and then adds the ways of a reclaim that
arrives in that cycle. The ways of a new reclaim are not masked in their own
cycle, because the commit changes the active masks only at the end of it. A
queued reclaim whose ways have all dropped out leaves the queue. The masks
never change the walk that runs.

When no walk runs and every slice has finished its clear after reset, the
engine starts the queued reclaim if any of its ways is left, and otherwise the
queued command. A reclaim walks with ``match`` set to ``MatchReclaim``,
``clean`` and ``invalidate`` set and ``reclaim_ways`` holding the merged ways
that are left in the start cycle. The start is a one-cycle pulse on
``maint_slice_start`` to all four walkers in the next cycle, and
``maint_slice_cmd`` holds the command of the walk from that pulse until the
walk is done.

Each walker pulses ``slice_maint_done`` once. In the cycle after the engine has
seen all four pulses, it pulses ``maint_ctrl_done`` for a command or
``maint_ctrl_reclaim_done`` for a reclaim, and busy falls in that same cycle
unless more work is queued. A queued walk starts one cycle after the done
pulse of the previous one.

.. list-table:: Engine outputs
   :header-rows: 1

   * - Output
     - Meaning
   * - ``maint_ctrl_busy``
     - High from the cycle after a command or reclaim arrives until its done
       pulse, and while any other work is queued. A queued reclaim whose ways
       all came back stops holding it one cycle after the cycle they dropped
       out
   * - ``maint_ctrl_done``, ``maint_ctrl_reclaim_done``
     - One pulse per command walk or reclaim walk
   * - ``maint_ctrl_err``
     - High with the done pulse when a write-back error arrived from the
       arrival of the command or reclaim up to the cycle before its done
       pulse
   * - ``maint_slice_start``, ``maint_slice_cmd``
     - Start pulse to the four walkers, and the command held for the walk

Each queued command and reclaim keeps its own error flag, set by a write-back
error from any slice (``slice_maint_wb_err_valid``). The flag of a merged
reclaim starts with its first commit, and starts again with the next commit
once every queued way has dropped out. The flag moves with the work when its
walk starts, so an error that arrives while a command waits behind a reclaim
is reported with both done pulses.

Walker
------

On the start pulse the walker registers the command, which it drives on
``walk_tag_cmd`` until the next start, and offers a first visit to each set in
turn, from set 0 to ``SetsPerSlice - 1``. A first visit looks at every way
(``ways`` all ones, ``again`` clear). The offer sits in a register and stays
unchanged until the tag pipeline takes it on ``tag_walk_take_s0``. The next
offer is loaded in the take cycle, so the walker can issue a slot in every
cycle.

Every taken slot returns one result three cycles after its take. A result
whose ``dirty_left`` is not zero names a set with dirty lines of the scope that
the slot did not write back. The walker puts the set and those ways into a
queue of ``QueueDepth`` entries (8).

The head of the queue is offered as a later visit (``again`` set, ``ways`` the
dirty ways left) ahead of the next first visit. Up to three later visits can
be in flight at once, counting the one in the offer and those at S1 and S2.
A later visit whose result arrives in a cycle does not count in that cycle.
Each later visit in flight can still take a free entry at its S2, so another
one is loaded into the offer only in a cycle in which ``evict_walk_free_count``
is greater than the number of later visits in flight and that number is below
three. A set leaves the queue when its later visit is loaded and returns, if
dirty ways are still left, only with its result, so a set never has two
visits in flight, and its later visits never overlap its first visit. Because
an offer is held until it is taken, a later visit can reach S2 after other
slots have used the last free entries. It then writes nothing back and its
set returns to the queue with the same ways.

Each slot holds a place in the queue from the cycle it is offered. A result
with no dirty ways left frees the place, any other result keeps it as a queue
entry, and a later visit moves it from the queue back into the offer. No
first visit is offered while every place is held, so the queue never
overflows. An idle slice keeps four places held (three slots in flight and
one offer), so with 8 entries the first visits go at one per cycle. A
``QueueDepth`` below 5 slows them.

While the last result found dirty lines of the scope (``found``), the walker
loads a first visit only when the read-out lane is empty and at least four
entries more than the later visits in flight are free, or once it has waited
15 cycles for that. The slot then finds entries and the lane for most of the
set's dirty lines, so a flush under port traffic spends about one slot per
set. A result without dirty lines ends this pacing, so clean sets go at full
rate. The wait is bounded because the next set may have nothing to write
back.

The walk ends when every set has had its first visit, every result is in, the
queue is empty and the read-out lane of the tag pipeline holds no set
(``tag_walk_busy`` low). The lane lets its set go only after the last
read-out has allocated its entry, so the entries of a walk's read-outs are
live by then. In the next cycle the walker takes a snapshot of
``evict_walk_live``, leaving out an entry that retires in that cycle, and then
clears each entry of the snapshot as it retires on
``evict_walk_retire_valid``. Whatever created them, these entries hold the
walk until they have their B. Entries allocated after the snapshot do not
hold it. Once the snapshot is empty, the walker pulses ``walk_maint_done`` and
goes idle.

An idle slice of 1,024 sets whose tag pipeline takes a walk slot in every
cycle pulses done 1,030 cycles after the start pulse: 1,024 slots, three
cycles for the last result, and three for the snapshot and the done pulse.
With dirty lines in the scope, the walk also waits for their write-backs,
which the eviction buffer paces.

A reset in mid-walk drops the walk, its queue and its snapshot. The engine
forgets its queued work on the same reset.

Protocol with the tag pipeline
------------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Rule
   * - ``walk_tag_valid``, ``walk_tag_slot``
     - The offer. Once raised, it stays unchanged until taken. Never offered
       while the walker is idle
   * - ``walk_tag_cmd``
     - The command of the walk, registered at the start pulse and held while
       any slot of the walk is in the pipeline
   * - ``tag_walk_take_s0``
     - The pipeline issued the offer at S0 in this cycle. At most one take per
       cycle, and only while an offer is valid. An empty slot that the
       read-out lane takes on the walker's source is not a take, so the offer
       may wait behind the lane's slots
   * - ``tag_walk_rsp_valid``, ``tag_walk_rsp``
     - One result per taken slot, three cycles after its take and in take
       order. ``dirty_left`` holds the matching dirty ways of the slot's mask
       that the slot did not write back, and ``found`` is set when the slot
       found any matching dirty way
   * - ``tag_walk_busy``
     - The read-out lane holds lines of walk slots whose eviction entries are
       not yet allocated. Raised in the cycle after the S2 of the slot that
       hands them over
   * - ``evict_walk_free_count``
     - Read in the cycle a later visit is loaded into the offer, against the
       later visits in flight
   * - ``evict_walk_live``, ``evict_walk_retire_valid``, ``evict_walk_retire_idx``
     - Snapshot at the end of the walk, and retirements that clear it

Ports
-----

.. list-table:: ``lnd_maint``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``ctrl_clear_done``
     - in
     - Every slice has finished its clear after reset
   * - ``ctrl_maint_cmd_valid``, ``ctrl_maint_cmd``
     - in
     - A command written through ``MAINT_CMD``, never while busy
   * - ``ctrl_maint_reclaim_valid``, ``ctrl_maint_reclaim_ways``
     - in
     - A commit with ways to reclaim, and those ways for each partition
   * - ``ctrl_maint_masks``
     - in
     - The active way mask of each partition, in every cycle
   * - ``slice_maint_wb_err_valid``
     - in
     - A write-back of that slice got an error response
   * - ``slice_maint_done``
     - in
     - The walker of that slice is done
   * - ``maint_ctrl_busy``, ``maint_ctrl_done``, ``maint_ctrl_reclaim_done``,
       ``maint_ctrl_err``
     - out
     - See the table of engine outputs
   * - ``maint_slice_start``, ``maint_slice_cmd``
     - out
     - Start pulse and the command of the walk

.. list-table:: ``lnd_maint_walk``
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``maint_walk_start``, ``maint_walk_cmd``
     - in
     - Start pulse and command from the engine, ignored while a walk runs
   * - ``walk_maint_done``
     - out
     - One pulse at the end of each walk
   * - ``walk_tag_valid``, ``walk_tag_slot``, ``walk_tag_cmd``
     - out
     - The offer and the command
   * - ``tag_walk_take_s0``, ``tag_walk_rsp_valid``, ``tag_walk_rsp``,
       ``tag_walk_busy``
     - in
     - Take and result from the tag pipeline, and its read-outs still to do
   * - ``evict_walk_free_count``, ``evict_walk_live``,
       ``evict_walk_retire_valid``, ``evict_walk_retire_idx``
     - in
     - Free entries, live entries and retirements of the eviction buffer

Limits
------

A set gets one later visit every five cycles at most, because its result
goes through the queue before the next visit is loaded. A flush with dirty
lines in many sets keeps three later visits in flight, which can issue up to
three visits every four cycles. In the walker unit test, whose pipeline model
writes back one line per slot as a slot does when the read-out lane is full,
every slot taken and each eviction entry held 60 cycles, a flush of 16 dirty
lines per set writes back 0.49 lines per cycle, against 0.52 that the eviction
buffer can retire. A walker that kept one later visit in flight would reach
0.27 there.

Under port traffic the walker has one tag-pipeline slot in four, and a slot
writes back several lines, so the read-out lane and the eviction buffer set
the rate. With four dirty ways in every set, hits on all four ports and a
30-cycle write response, a flush of 1,024 sets per slice takes 10,041 to
10,176 cycles on eight draws, about ten cycles a set, because each first visit
waits for the lane to empty after the set before (``top_maint_hit_share``).
Other partitions keep 0.829 to 0.848 of their hit rate meanwhile. Port
requests to the set in the lane go on. A request to a line still waiting for
its read-out, other than a read that hits it, is refused and retried once the
line is in the eviction buffer. A line that has waited 4 cycles for a free
cycle of its bank is read in an empty slot that the lane takes from the
walker's one slot in four, so :doc:`interface` (Progress under load) bounds a
port request's wait during a command as at other times.

Verification
------------

The bound checkers ``lnd_maint_chk`` and ``lnd_maint_walk_chk`` (bind file
``lnd_maint_bind``) check the rules at the ports. For the walker, they check
the held offer, one result per taken slot three cycles after its take and for
its set, first visits in set order, later visits only for the ways left, at
most three later visits in flight, each loaded only while more entries are
free than later visits are in flight, one visit per set at a time, no queue
overflow, the start only when idle, the command held during the walk, and a
done pulse only after the retirement of every entry that was live when the
last result was in and the read-out lane was empty, judged by the checker's
own snapshot. For the engine, they keep their own queued
reclaim, masked by the active masks in every cycle, and check the start only
when idle and after the clear, the ways of each reclaim walk against it, no
way of a partition's active mask in a reclaim walk, a queued reclaim ahead of
a command, busy in every cycle, the command held while the walk runs, and done
only after all four walkers and of the kind started.

.. list-table:: Unit tests
   :header-rows: 1

   * - Testbench and tests
     - What it runs
   * - ``lnd_maint_walk_tb`` (``maint_walk_16``, ``maint_walk_1024``,
       ``maint_walk_queue2``, ``maint_walk_rate``)
     - Walks against a model of the tag pipeline that takes offers with
       random stalls and answers three cycles after each take from its own
       cache image, and of an eviction buffer with random retirement
       latencies, and of other slots that allocate entries, evict dirty lines
       and make other lines dirty. It checks that every set is visited once, that
       later visits go on until no dirty way of a set is left, that each is
       loaded with a free entry, the held offer, and that done comes only
       after every entry live at the last result retired and soon after.
       It checks the limit and the load rule of later visits and one visit
       per set in flight, measures the idle walk time, and resets in
       mid-walk. Its pipeline model writes back one line per slot and reports
       no read-outs. With ``+test=rate`` it runs flushes of 16 and of 8 dirty
       lines in every set with every slot taken and a 60-cycle hold, prints
       the write-back rate and checks that it reaches 0.9 of what the
       eviction buffer model can retire (at 256 sets or more and a queue of
       8)
   * - ``lnd_maint_tb`` (``maint_1``, ``maint_2``)
     - The engine with four walker models of random latency and a model of
       the active masks that commits change. It checks the wait for the
       clear, reclaim before command, merging of reclaims across commits, a
       second request swept across the start of a walk, busy in every cycle,
       the error flag of each done pulse against the cycles of the write-back
       errors, and a reset in mid-run. Ways lost with reclaim while a command
       runs are given back before the reclaim starts: all of them (no reclaim
       walk, busy falls with the command), one partition's (the walk takes
       only the other's), some of them over two commits, lost again after
       coming back, while waiting for the clear, and in the cycles around the
       first cycle a walk can start. Random commits both take and give back
       ways
