Design review
=============

The plan of the cache was reviewed before any design work by reviewers who
had no part in it. They worked concrete cases through the plan step by step,
recomputed its budgets and reported only faults they could show. A second
review of the plan followed later. Each finding that held is listed below
with its fix and the test or run that covers it.

A unit or top-level test named here is an entry of ``dv/tests.list``. A
slice test is a test of ``tb_slice``, which the entries ``slice_1`` to
``slice_8`` run. All of them run under ``make test`` unless the row says
otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A one-byte write hit (read-modify-write, written at S6) followed one
       cycle later by a full-line write hit to the same line (written at
       S3). The old granule comes back over the younger write, and the S6
       write also needs the single port that the slot three behind uses at
       S3.
     - high
     - S0 issues nothing to the set of a marked partial write until its S6
       write, and keeps slots off its bank in the cycle of that write.
     - Slice test ``partial_write_back_to_back``; data array test ``data_array_16``
   * - 2
     - A write misses in its tag read, the MSHR's install issues, and the
       write then merges at S2 into the line buffer after the install read
       it. Bytes are lost or the ack is never sent.
     - high
     - From the cycle its install issues, an MSHR takes no more merges. Such
       a slot is rejected and its retry hits.
     - Slice tests ``fill_install_sweep`` and ``failed_fill_merge_sweep``; pipeline model ``FIX_INSTALL_REJECT``;
       proof ``dv/formal/mshr/mshr.sby`` (``mshr_merge_open``)
   * - 3
     - A dirty eviction of X and a non-allocating partial write to X one
       cycle later. The younger entry sends first and the older full line
       overwrites the write in DRAM.
     - high
     - An entry never sends AW while an older entry for the same line has not
       sent. Same-line entries share AWID.
     - Top test ``top_review3``; eviction buffer test ``evict_slice1``; proof
       ``dv/formal/evict/evict.sby``, task ``order``
   * - 4
     - After install, a walk, a consume-once target or a new eviction
       removes the line and the next read target replays and misses. A second
       MSHR for the line, or an MSHR waiting on itself, hangs the slice.
     - high
     - The MSHR is re-armed for its line with a new victim and fill, keeping
       its remaining targets.
     - Slice test ``consume_between_reads``; message model ``FIX_REARM``
   * - 5
     - An eviction entry retires on its B in the cycle a read matches it at
       S1. The read's MSHR then copies another line's data from the reused
       entry.
     - medium
     - No retirement while an MSHR copies from an entry. A retirement in the
       S1 match cycle is forwarded, and the miss reads DRAM.
     - Slice test ``evict_b_sweep``; eviction buffer test ``evict_slice1``; proof
       ``dv/formal/evict/evict.sby``, tasks ``retire`` and ``copy``
   * - 6
     - Clean and invalidate of a partition whose set holds two dirty lines.
       The first slot invalidates both and writes back one, so the other
       line's data is lost.
     - high
     - The walk applies the command to clean lines and to one dirty line per
       slot, and each noted dirty way gets its own slot.
     - Slice test ``walk_scope``; top tests ``top_maint_ops`` and
       ``top_maint_traffic``
   * - 7
     - Software starts a range clean or a prefill a few cycles after reset,
       before the state clear reaches the set. Garbage dirty lines go to
       DRAM.
     - high
     - Maintenance, reclaim and prefill wait until every slice has finished
       its clear.
     - Top tests ``top_maint_reset`` and ``top_prefill_first_cycles``
   * - 8
     - A prefill line whose DRAM read fails, or a descriptor whose mask is
       empty, never installs, so the descriptor never completes.
     - medium
     - A line finishes on hit, merge or MSHR retirement, installed or
       failed. Failed fetches set an error bit. An empty mask finishes
       without fetching.
     - Slice test ``prefill``; top tests ``top_prefill_error`` and
       ``top_prefill``
   * - 9
     - Read hit latency counted honestly is 15 to 17 cycles, over the limit
       of 14.
     - high
     - SECDED in S4, empty queues and the ROB RAM bypassed for the oldest
       line of an ID, R starts on the first beat. The budget is 12.
     - Top tests ``top_latency`` and ``top_latency_1024`` (11 cycles measured);
       reorder buffer proof ``rob`` (``make formal``) for the bypassed start
   * - 10
     - 16 eviction entries held about 206 cycles give 0.078 lines per cycle
       per slice, half of what 32 MSHRs fetch.
     - high
     - 32 eviction entries
     - Top test ``top_dirty_stream`` (lines per cycle reported)
   * - 11
     - A flush of a fully dirty one-way partition is paced by the eviction
       buffer, so the walk alone cannot meet 1,200 cycles.
     - high
     - The target is 1,200 cycles with no dirty lines, and 1,200 cycles plus
       the write-back drain with dirty lines.
     - Top test ``top_maint_perf`` at 1024 sets
   * - 12
     - S2 held forwarding, victim choice, the reject decision and enable
       fan-out, about 21 gate levels against 18.
     - medium
     - Same-set slots are two cycles apart, so the victim is chosen in S1 with
       one registered forward.
     - ``make synth SYNTH_TOP=lnd_slice``, see the README for the worst path
   * - 13
     - 8-deep queues with both sides fully loaded give about 3.5 lookups per
       cycle, below 3.6.
     - medium
     - Queues start at 16 and are parameters, set by the throughput test.
     - Top test ``top_throughput``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - With a one-way mask, two MSHRs evict each other's line before either
       line's read replays, so both reads hang while DRAM traffic continues.
     - high
     - A line whose MSHR still has read targets to replay is never chosen as
       victim. A request rejected for that reason wakes when the last target
       has been served.
     - Slice test ``held_response_queue``; message and pipeline models ``FIX_VICTIM_GUARD``;
       proof ``dv/formal/mshr/mshr.sby`` (``mshr_victim_guard``)
   * - R2
     - A flush reports done while a dirty line of the partition, evicted by an
       ordinary miss just before the walker reached its set, still waits in
       the eviction buffer.
     - high
     - A walker is done only when every eviction entry that was live when its
       last set was walked has its B, whatever created the entry.
     - Top test ``top_maint_evict_race``; walk model
   * - R3
     - A same-ID read issued after an install hits and returns an older value
       than the earlier read of that ID, which still waits in the MSHR's
       target list behind a full response queue.
     - high
     - While an MSHR still has read targets to replay, port requests to its
       line are rejected and woken when the last target has been served.
     - Slice test ``ordered_reads_around_write``; pipeline model ``FIX_REPLAY_BLOCK``
   * - R4
     - While a flush of dirty lines keeps the eviction buffer full, port
       lookups wait at S0 for an eviction entry although they would hit.
     - high
     - Port lookups issue without reserving an MSHR or eviction entry. S2
       rejects only a miss that cannot get what it needs.
     - Slice test ``hits_under_writebacks`` (reported); pipeline model ``FIX_LATE_RESERVE``
   * - R5
     - Nothing synchronizes the release of the asynchronous reset, so flops
       of one slice can leave reset on different edges and leave a set
       uncleared.
     - high
     - A reset synchronizer (asynchronous assertion, synchronous release)
       drives every reset flop of the block.
     - ``lnd_rst_sync`` in ``lnd_llc``; top tests ``top_reset_mid`` and ``top_first_cycle``

Review of the maintenance, reclaim, prefill, ECC and counter parts
------------------------------------------------------------------

Before these parts were built, a reviewer who had no part in the plan read
the requirements, the plan, the findings above and the specification of the
built part, and hunted faults where the new parts meet the built pipeline.
The reviewer recomputed the flush and hit-throughput budgets and found that
they hold, the second with about 0.2% of margin.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 14
     - A write misses, merges with a read from another port, installs dirty
       and is acknowledged, and its way stays reserved until the read
       replays. Software, having seen the B, starts a clean and invalidate
       of the partition, and the walker reaches the set while the read waits
       for response credit. If the walker skips every reserved way, the
       command reports done with the acknowledged line still dirty.
     - high
     - Only a reserved way whose fill is not installed is skipped. An
       installed reserved way is cleaned (reservation kept) or invalidated,
       and the MSHR's next replay re-arms.
     - Top test ``top_maint_install_gap``; slice test ``walk_rearm``; walk
       model rules
   * - 15
     - A long prefill for P takes P's mask at its start. A frame-sync commit
       moves four of P's ways to Q with reclaim, and the reclaim empties
       them. The prefill then goes on allocating into those ways for about
       200,000 cycles, evicting Q's lines.
     - medium
     - Each prefill line takes its partition's active mask in the cycle it
       is sent to its slice. A line sent with an empty mask finishes without
       fetching.
     - Top test ``top_prefill_reclaim``
   * - 16
     - During a clean and invalidate, a written-back dirty line gets BRESP
       SLVERR. Its entry has its B, so the command reports done although the
       line is in neither the cache nor DRAM.
     - medium
     - ``MAINT_ERR`` is set with done when any write-back of the block got an
       error response while the command ran. Done means every write-back
       live at the end of each slice's walk has its B.
     - Top test ``top_maint_wb_error``

Review of the first release
---------------------------

The RTL and the measured figures of the first release were read against the
requirements. These findings held.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - Port 0 reads a run of misses and then holds RREADY low. Its response
       queues in the slices fill and its next replay waits for credit. The
       MSHRs offered one replay at a time, held until taken, so port 1's
       misses in the same slice installed but never replayed, the 32 MSHRs
       filled and every port's misses in that slice stopped.
     - high
     - Replays are picked only among MSHRs whose head target can be answered
       now. An offered read whose port lost its credit is withdrawn.
     - Top test ``top_rready_hold``; MSHR unit test ``mshr_replay_1``
   * - 18
     - Every crossbar input-queue entry held a whole 641-bit line, also for
       reads, so the 16 queues of 16 entries took 224 register-file macros,
       about half of whose words were unused.
     - medium
     - Headers and write data are kept in separate stores. Reads take no
       data storage, and the data store is sized by the throughput test.
     - Crossbar tests ``xbar_16`` and ``xbar_one_slot``; top test
       ``top_throughput``; input queue proof ``in_queue`` (``make formal``)
   * - 19
     - The whole block met 2.604 ns only by the synthesis layout estimate.
       With ideal clocks it failed by 507 ps in the victim choice, the
       response credits, the tag RAM enables, the S2 decision into the MSHR
       byte merge, and the port's splitter, write tracker and ROB pick.
     - high
     - Each of these paths was shortened in the RTL. The current slacks of the
       block, one slice and one port are in the README's measured results.
       The block as a whole still misses the clock with ideal clocks, which
       the README lists as a known issue.
     - ``make synth`` of the block, of one slice and of one port
   * - 20
     - Under random misses into small partition masks, address handshakes
       waited up to about 1,000 cycles, and nothing showed that every port
       kept making progress.
     - medium
     - The guarantee is stated in the specification (Progress under load)
       and measured. A port request waiting on a set that other ports keep
       busy now becomes urgent and holds them off that set, which bounds its
       wait.
     - Top tests ``top_fairness`` and ``top_set_contention``; slot proofs
       ``walk``, ``port`` and ``contended`` (``make formal``)
   * - 33
     - A flush of one partition with four dirty ways in every set, under
       uniform random hits of other partitions on all four ports. The walk
       took a tag-pipeline slot for every dirty line it wrote back, four per
       set, and with hits filling the slice it had exactly its slot in four.
       The other partitions kept 0.739 to 0.750 of their hit rate, under the
       0.75 of the requirements on some draws.
     - high
     - A walk slot makes every dirty line it can have an eviction entry for
       clean or invalid in its one state write. The lowest is read at S3 and
       the others by a read-out lane of the data array in cycles their bank
       is free (row 34 gives how the lane meets port requests). While sets are dirty the walker waits
       for a few free entries and an empty lane before a first visit, so it
       spends about one slot per set.
     - Top tests ``top_maint_hit_share`` (eight draws), ``top_maint_perf``
       and ``top_walk_traffic``, ``top_walk_slow_b``, ``top_walk_shrink`` and
       ``top_walk_refill``; the walk protocol model; slice tests ``hits_under_walk`` and
       ``walk_under_writebacks``; data array tests ``data_array_16`` and
       ``data_array_1024``; eviction buffer tests ``evict_slice0``,
       ``evict_slice1`` and ``evict_slice3``
   * - 34
     - A flush of a partition with 15 dirty ways in one set in 64, while
       three ports keep data bank 0 busy with hits and a fourth reads a line
       of another partition in one of those sets. The read-out lane held
       every request to the set until its last line was read and stopped
       every slot while a line waited, so that read took 63 to 78 cycles
       from AR to its first beat, against the 58 that the 44-cycle issue
       bound gives.
     - high
     - No slot is held for the lane. A handed-over way stays pending until
       its eviction entry is found at S1, pending ways are never victims,
       and a slot of a pending line is refused unless it is a read that
       hits. A way that has waited 4 cycles for a free bank cycle takes an
       empty slot of the maintenance source, which the lane raises only over
       no waiting offer and holds with its set until its grant.
     - Top tests ``top_readout_bound``, ``top_readout_bound_1024`` and
       ``top_readout_meet``; slice tests ``walk_pending_lines``,
       ``walk_lane_window`` and ``readout_reports_under_errors``; the walk
       protocol model and its copies ``walk_no_lane_victim``,
       ``walk_no_lane_match``, ``walk_no_lane_load`` and ``walk_no_lane_live``
   * - 35
     - With the holds gone, a stream of reads that report data errors in
       every S5 cycle keeps the lane's report queue full, and a lane that
       reads out only with report room never finishes its set, so the flush
       never ends.
     - medium
     - The lane's granted empty slot reads out even with the queue full,
       because the slot's own empty S5 cycle frees a place first.
     - Slice test ``readout_reports_under_errors``
   * - 36
     - If the maintenance source may change its set while it is offered (the
       lane taking over from a waiting walker offer), the walk bound of 9
       cycles no longer holds: a run of the walk proof with one change gave
       14.
     - low
     - The lane raises its offer only when the source has none waiting and
       keeps its set until the grant.
     - Slot proofs ``walk``, ``port`` and ``contended``; the checker
       assertion on the held offer

Review of the walk, prefill and replay rules
--------------------------------------------

The rules made precise for the maintenance walk, the prefill slot, the error
reports, the counters and the replay pick were reviewed in the same way
before they were tested, by a reviewer who had no part in them and read only
the requirements, the plan and the specification. These findings held.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 21
     - A port streams read hits to a slice while one of its misses waits
       there to replay. Each returned beat lifts its credit just enough for
       the next queued hit, which issues on the live count, so the registered
       credit flag offers the replay only when the credit is gone again. The
       read never returns, and more misses pile up towards 32 MSHRs.
     - high
     - While an MSHR's head read target for a port waits for credit, that
       port's reads in the slice are held back, so the credit collects for
       the replay.
     - Slice test ``replay_under_hits``; top test ``top_rready_hold``
   * - 22
     - Three ports keep the eviction buffer full with dirty misses, and the
       entry that frees always goes to the refused port miss that holds the
       claim. A flush never gets an entry for its dirty lines and never
       finishes.
     - high
     - When a walk and refused port misses both wait for an entry, the
       entries that free go to them in turn.
     - Slice test ``walk_under_writebacks``; top test ``top_maint_perf``
   * - 23
     - With one later visit in flight a slice writes back about one line in
       four to five cycles, half of what the eviction buffer can retire at a
       short memory latency, and the target's drain term hides it.
     - medium
     - Up to three later visits in flight, each loaded only while more
       entries are free than later visits are in flight. The write-back
       rate of a flush is reported.
     - Walker unit test ``maint_walk_rate``; top test ``top_maint_perf``
   * - 24
     - A write-back error that arrives in the last cycles before done is
       seen by the engine only after its done.
     - low
     - The specification leaves errors within three cycles of acceptance
       or done open.
     - Specification (Maintenance)
   * - 25
     - A partition loses ways with reclaim and gets them back by a later
       commit before the reclaim starts. The queued reclaim then removes the
       partition's lines from ways in its active mask.
     - low
     - A queued reclaim drops every way its partition has in its active
       mask.
     - Engine unit test ``maint_1``
   * - 26
     - A later visit for a dirty way whose line was evicted meanwhile finds a
       newer dirty line of the scope in the way and writes it back, although
       the specification said such lines are not affected.
     - low
     - The specification says lines installed after the walk passed a set
       may or may not be affected. No data is lost.
     - Specification (Maintenance)

Third review
------------

Three plans were reviewed in the same way before they were built: the
acknowledgement of every merged write at the install, the partition control
that registers the APB address and write data in the setup phase, and the
crossbar input queue that presents write data straight from its slots. The
reviewer recomputed the acknowledgement rate against the write-miss rate and
the acknowledgement bandwidth of each port and found that both hold. Row 29
was present before these plans and is exposed by one of their cases.

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 27
     - Software writes ``0x00F0`` to ``SHADOW_MASK3`` with its setup phase in
       the last cycle of reset. The transfer waits through the first cycle
       after the release and completes in the second. The address, data and
       refusal registers load only in the setup phase, when they are held in
       reset, so the write completes on their reset values. The mask write is
       lost, and a read in the same position returns ``ID``.
     - high
     - The registers load in every cycle in which ``psel`` is high and the
       transfer does not complete, so the last load before completion is
       used. The design was built that way. The register map now says so
       instead of naming the setup phase alone.
     - Top-level test ``top_spec_reset`` (transfers whose setup phase falls
       in reset or in the first cycle after the release)
   * - 28
     - An MSHR holds, in arrival order, a consume-once read of port 0, a read
       of port 2 and a write of port 1. The install hands the write to the
       acknowledge queue, where it waits behind other MSHRs. The consume-once
       replay drops the line, and the read of port 2, which waits only for
       older writes, replays, misses and re-arms the MSHR. The write's ack
       then leaves. A re-arm keeps the remaining targets and the next install
       hands every write target to the queue, so the write is acknowledged a
       second time, or again with SLVERR if the new fill fails. The extra ack
       can land in a tracker that now belongs to a later burst, whose B then
       leaves before its line is ordered.
     - high
     - None needed. The design hands over at an install only the write
       targets whose ack is neither queued nor sent, and a re-arm empties the
       line buffer, so no write is acknowledged twice and no dropped byte
       comes back.
     - ``slice_rearm_acks``, with the ack queued and sent at the re-arm and
       a failing new fill
   * - 29
     - Port 2 reads X and misses, port 0 writes X and merges, and port 2
       then holds RREADY low until its response queues fill. The install
       acknowledges the write, and port 2's read waits for credit. Port 0
       reads X after its B. Every port request to X is rejected while the
       MSHR has a read to replay, so the read waits at the head of port 0's
       input queue in that slice, the queue fills and port 0's link register
       holds every later flit. Port 0 stops for as long as port 2 holds
       RREADY, although such a port should delay only its own reads.
     - high
     - While an MSHR has reads to replay, reject only the requests of the
       ports that have a read target in it. A request of another port cannot
       make a later read of one ID return older data than an earlier one.
       Check the rule in the pipeline model before it is built.
     - ``slice_replay_other``, and the ``pipe`` and ``msg`` runs of
       ``make model`` with the rule, whose copies without it still find the
       reversed reads
   * - 30
     - An MSHR holds a read of port 0 and a write of port 1, and a read of X
       from port 2 is rejected while the read waits to replay. The replay is
       a wake-up, and the MSHR goes to Ack with the write's ack still queued.
       The hazard table still rejects requests to the line until the MSHR
       retires, which now happens when its last ack leaves, and that is no
       wake-up. Read as written, the retry is rejected again, and in an idle
       slice port 2's queue is never woken. The phase table also says that
       Replay serves only read targets, while a failed fill replays its
       write targets.
     - low
     - The hazard table rejects requests to the line until the last read
       target is served. The Replay row also names the write targets of a
       failed fill.
     - ``slice_replay_other`` (a port with a read target is rejected and
       woken by the replay), and the stuck-state check of the ``pipe`` run
   * - 31
     - An MSHR with only write targets installs line X in way 3, which is no
       longer reserved, and waits in Ack behind other acks. A miss with a
       one-way mask evicts X and allocates a second MSHR on way 3, or a
       consume-once read drops X and the next read of X allocates a second
       MSHR for X. The protocol model states that a line never has two MSHRs,
       and the slice's checks of one MSHR per line and one per way count the
       MSHR in Ack, so they fail although nothing is wrong.
     - low
     - State that an MSHR in Ack has no line and no way, and restrict both
       invariants and their checks to MSHRs outside Ack.
     - Stated in the slice design note (MSHRs) and the protocol model note
       (What the models leave out)
   * - 32
     - The 32 MSHRs of a slice install within a few cycles of each other,
       each with seven merged writes ahead of a read. The pick serves one
       MSHR per cycle in turn, so the last read waits about 7 × 32 = 224
       cycles for its older acks, with its line blocked and its way reserved.
       No target is missed, but the plan says the wait costs a few cycles.
     - low
     - State the bound, or pick first the MSHRs that have a read waiting for
       their acks.
     - The bound of 224 cycles is stated in the slice design note (MSHRs).
       No test measures it

DRAM controller
---------------

The plan of the DRAM controller was reviewed in the same way before any design
work, by three reviewers who each hunted one kind of fault: ordinary
operation, limits and mode changes, and the budgets. A test named here is an
entry of ``dv/tests.list`` run by ``make test``, ``tb_dmc`` unless the name
says otherwise. The protocol model runs are those of ``make model``
(``doc/dmc_protocol_model.rst``).

.. list-table::
   :header-rows: 1
   :widths: 4 40 8 28 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - D1
     - Port 2 has one free read return slot in a pool that both channels
       share. Both schedulers pick a read of port 2 in the same DFI clock,
       and two lines arrive for one slot. DFI read data cannot wait, so a line
       is lost or overwritten.
     - high
     - One return buffer per port and channel, each written by one channel
       only, with 10 slots sized from the slot round trip.
     - ``dmc_perf_one_port`` (one port streaming over both channels, every
       line checked); the dispatcher checker's buffer-full assertion
   * - D2
     - Row-hit reads back to back. The picks one and two clocks after a read
       still see the ready bits from before the read loaded tCCD, so the next
       read comes one DFI clock early and the bursts overlap. The same breaks
       tRRD, tFAW and two activates to one bank.
     - high
     - The pick masks everything that the commands picked in the last two
       clocks affect: the column bus, the bank and the activate window.
     - ``dmc_sched`` (unit test with an independent timing checker);
       ``dmc_perf_seq`` and ``dmc_perf_random`` with the device model's
       timing checks
   * - D3
     - A write-back of line L is queued below both watermarks, and the cache
       misses L again. The read waits on the write, but the direction rules
       keep returning to reads while other ports keep reads ready, so the read
       and its MSHR wait without bound.
     - high
     - An urgent write, or an entry past the age limit, forces its direction
       and holds it until the entry has issued, over every other rule.
     - ``dmc_writeback_reread``; ``dmc_sched`` (urgent write under saturated
       reads); the pipeline model's rule-off run without the forced direction
   * - D4
     - W1(L), then R1(L) waits on W1, then a full-line W2(L) replaces W1. R1
       returns W2's data, loses its hazard, or waits on W2, which waits on R1.
     - medium
     - Queued writes are never replaced or merged.
     - ``dmc_w1r1w2``; ``dmc_queue`` (unit test); the pipeline model's
       rule-off run with merging
   * - D5
     - Port 1's master holds RREADY low. Its return slots fill, and the
       dispatcher moves its reads into the channel queue until all 32 entries
       are port 1's. The other ports' reads to that channel stop.
     - medium
     - A read enters a channel queue only with a line of its port's return
       buffer reserved (D15), so a channel queue holds at most 10 reads of
       one port.
     - ``dmc_credits`` (rates of the other ports printed with and without the
       hold)
   * - D6
     - The PHY returns read X late or drops a beat. The time-out answers X
       SLVERR and the channel goes on, X's data lands on read Y, which returns
       it with OKAY, and every later read is shifted.
     - high
     - A time-out stops the channel, discards read data for the longest read
       latency, answers every outstanding read SLVERR and waits for software
       recovery. The PHY's read latency is programmed exactly, so a lost word
       is found at the next word.
     - ``dmc_dropped_word``, ``dmc_switch_dropped``; ``dmc_dfi`` (unit test
       with a lost and a late word)
   * - D7
     - Port 0 has a read of ID 0 queued in channel B. ``aclk`` is reset for a
       few cycles and the port takes a new AR of ID 0 at once. The old read
       issues and its data answers the new AR.
     - high
     - The core side drops the data of the port's reads, and after its reset
       the port keeps its ready signals low until the core side reports that
       it holds nothing of the port.
     - ``dmc_aclk_reset`` (AR with the same ID in the first cycle after the
       reset ends)
   * - D8
     - A switch from 800 MT/s to 4266: the plan changed the clock and left
       self-refresh before writing MR13 FSP-OP, so the device ran 2133 MHz on
       the old set point.
     - high
     - FSP-OP, with VRCG at high current, is written before the clock moves;
       the clock changes inside tFC; VRCG is restored after tFC. The
       interface specification gives the order.
     - ``dmc_switch_pairs`` (the device model refuses a command at a clock
       that does not match its set point); ``dmc_seq`` (unit test of the step
       order); the sequencer model's rule-off run
   * - D9
     - The PHY raises ``dfi_phyupd_req`` during a switch. The sequencer has
       no path to acknowledge it, asserts ``dfi_init_start``, and the PHY
       never drops ``dfi_init_complete``: a hang with the DRAM in
       self-refresh. A PHY that declines the switch hangs it the same way.
     - high
     - PHY updates are acknowledged from every state, ``dfi_init_start`` is
       never raised while an update is open, and a ``dfi_init_start`` without
       answer within a limit abandons the switch with the old set kept.
     - ``dmc_switch_phyupd`` (an update at each step of a switch),
       ``dmc_switch_no_answer``; ``dmc_seq``; the sequencer model's rule-off
       runs
   * - D10
     - MR4 reports the 0.25x rate and the debt is +8 when a switch starts.
       Mode-register writes, tFC and ZQ keep refresh blocked for about
       1.7 us, and the debt reaches +9 or +10.
     - medium
     - REF all banks pays the debt down to zero or below before the blocked
       steps, and a refresh due after the clock change goes first.
     - ``dmc_switch_debt`` with the device model's debt check; the sequencer
       model's rule-off run
   * - D11
     - Crossing FIFOs sized by the faster side need 8 line entries, about
       4,900 bits each, over the 4,096-bit flop limit.
     - medium
     - Crossings are sized by the slower side: 4 line entries, 8 for AR and
       B, each under 4,096 bits of flops, with the deep storage on the core
       side.
     - Synthesis of the controller (``make synth SYNTH_TOP=lnd_dmc``, no
       crossing mapped to a macro); ``dmc_perf_one_port``
   * - D12
     - A partial write as two MASK WRITEs on a row miss takes all four command
       slots of a line, tCCDMW paces a partial stream at 25% of peak, and a
       16-write drain of partial lines keeps reads waiting about 480 ns.
     - medium
     - Fully strobed halves go as WR BL16, and write batches are bounded in
       DFI clocks.
     - ``dmc_perf_partial`` (rate and worst read wait printed); ``dmc_partial``
   * - D13
     - A port's single AR FIFO head aimed at a channel stalled by an all-bank
       refresh also holds the port's reads to the other channel, which idles.
     - low
     - One AR crossing per port and channel. The head-of-line wait of writes
       is accepted and stated.
     - ``dmc_perf_allbank`` (figure printed)
   * - D14
     - The random-read figure of the plan named tFAW and tRRD as its limit. At
       4266 they allow full rate, and tRC with bank collisions sets it, while a
       slower part gives about 67%.
     - low
     - Budget corrected. tRRD and tFAW are per frequency set.
     - ``dmc_perf_random`` and ``dmc_perf_slow``
   * - D15
     - Port 0's master holds RREADY low, and its return buffer in channel B
       fills. A read of port 0 to line L stays queued in channel B until a
       slot frees. Writes of ports 1 to 3 to L, accepted after it, wait for
       it, their reads of L wait for those writes, and their later reads of
       the same IDs wait for those. Every port stalls until port 0 raises
       RREADY.
     - high
     - A read reserves its line of the port's return buffer when the
       dispatcher moves it into the channel queue, and waits in the port's AR
       crossing while the buffer has no free line. Every queued read can
       issue as the DRAM timing allows, and the pick no longer looks at
       return slots.
     - ``dmc_rready_shared_line`` (three seeds); the dispatcher checker's
       reservation count and the controller check that every RD and drop
       finds a free return line
   * - D16
     - MR4 reads rate 7 at the 4266 set and the PHY holds ``dfi_phyupd_req``
       2,000 DFI clocks after the acknowledge, requested when channel B owes
       +47.8. Refresh waits through the update and the debt reaches 65.5.
     - medium
     - The PHY update paragraph limits an update to 32 eighths of the
       interval in force. Before the acknowledge, and before a controller
       update, the sequencer precharges and issues REF all banks until the
       debt of each channel is +23 or below, leaving power-down or finishing
       a switch's FC wait first where no refresh can go.
     - ``dmc_phyupd_long``; ``dmc_seq`` (longest update at +48, a request
       during another update, in power-down, in the FC window and a
       controller update at +40); the sequencer checker's assertion on the
       debt at each acknowledge
   * - D17
     - ``aresetn`` alone while the ports write. The core side's synchronizer
       of a write crossing's pointer resolves the cleared write pointer one
       cycle before the synchronizer of the reset state, and the still open
       core side pops an old write packet again. Its queue writes the old
       data after newer writes of other ports to the same line. R lines and
       B after ``core_rst_n`` alone, the register handshake and the purge
       flags can fail the same way.
     - high
     - A domain's own reset closes its side and leaves its crossing flops as
       they are. Each side clears them on its own clock only once it has
       seen the other side closed: the ``aclk`` side in a one-cycle Clear
       state after the follower acknowledges, the ``core_clk`` side while it
       acknowledges. The purge flags cross from flops that move only while
       their side is open.
     - ``dmc_cdc`` (each FIFO's write pointer and both handshake toggles,
       with one synchronizer forced to resolve a cycle before the reset
       state); ``dmc_reset_split_resolve``; the crossing checkers'
       clear-while-open assertions
