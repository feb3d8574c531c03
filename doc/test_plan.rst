Test plan
=========

The block is verified by self-checking SystemVerilog testbenches, each built
from modules, tasks and bus-functional models. Expected values come from the
block's transaction-level reference model (``dv/model``) or from a
testbench's own model of a standard, never from the design. Every test runs
with assertions on, on a fixed seed, and prints its progress and a closing
``N passed, N failed`` line. The tests are listed in ``dv/tests.list``.
``make test`` runs every test marked ``sim`` or ``both`` under the
simulator, and ``make coverage`` runs every test marked ``both`` or ``vlt``
under Verilator 5.052. Most unit tests and most 16-set top-level tests are
marked ``both``. The slice tests, ``xbar_odd``, ``xbar_one_slot``,
``maint_walk_1024``, ``maint_walk_rate`` and ``maint_walk_queue2`` run under
the simulator only, to keep CI within its time on two cores, and line and
branch coverage and the cover points stay met without them. The 1024-set
top-level tests, ``top_reset_release`` and several 16-set top-level tests
run under the simulator only, and the ``_rand`` copies of three of them run
under Verilator only, from a random state.

Invariants are concurrent assertions in checker modules (``dv/chk``), bound
into every testbench that holds the unit. They cover every handshake and
FIFO, the ROB and tracker bookkeeping, the queue protocol between crossbar
and slice, credits, the victim choice (inside the request's mask, never a
reserved way), at most one MSHR per line, at most one live allocation per
way, same-line write-back order, and equal masks across the line requests of
one transaction.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Testbench
     - Unit
     - What it shows
   * - ``dv/port/tb_port.sv``
     - Port front end
     - Every burst type, size and length on random IDs against a random
       slice responder; R data, order per ID, RLAST, B order, nothing lost
       or duplicated, mask snapshots, reset in mid-traffic, ROB and trackers
       full, back-to-back R lines
   * - ``dv/xbar/tb_xbar.sv``
     - Crossbar
     - Per-queue order, rewind re-delivery, two-flit writes, full queues,
       response round robin and credits, at three sets of queue depths
   * - ``dv/ctrl/tb_part_ctrl.sv``
     - Partition control
     - Register reset values and access, PSLVERR, commit on ``frame_sync``
       only when armed, software commit, write-one-to-clear interrupts, the
       write-back error log
   * - ``dv/evict/lnd_evict_tb.sv``
     - Eviction buffer and memory master
     - Same-line write-back order, forwarding from the youngest entry, no
       retirement while pinned, BRESP error reports, with a memory of 60 to
       200 cycles of latency
   * - ``dv/data_array/lnd_data_array_tb.sv``, ``lnd_secded_tb.sv``
     - Data array and SECDED
     - Reads, writes and read-modify-writes against a behavioural model with
       injected bit flips; every single-bit error corrected and double-bit
       error detected
   * - ``dv/model/tb_ref_model.sv``
     - Reference model
     - Hand-timed operations that the model must accept and ones it must
       reject, so that the model is shown to catch stale, torn and lost data
   * - ``dv/slice/tb_slice.sv``
     - Slice
     - Four queue models, response queues with credits and the memory model
       on a slice of 16 and one of 1024 sets, checked against the reference
       model; directed and random tests listed below
   * - ``dv/gate/tb_gate_reset.sv``
     - Block
     - Every VALID and READY output, ``pready``, ``pslverr`` and ``irq`` in
       reset and after the release, and the release counts of the interface
       specification (``top_reset_release`` and ``top_reset_release_1024`` on
       the RTL, and the netlist in ``make pnr``)

Slice tests
-----------

``tb_slice`` runs every test below in one run unless ``+test=NAME`` picks one.
The entries ``slice_1`` to ``slice_8`` of ``dv/tests.list`` run all of them
on eight seeds, and the ``slice_*_acks`` and ``slice_replay_other`` entries
run one test each. The slice testbench is described in
``dv/slice/README.rst``.

.. list-table::
   :header-rows: 1

   * - Test
     - Case
   * - ``partial_write_back_to_back``
     - Design review finding 1
   * - ``fill_install_sweep``
     - Design review finding 2, and the install-issued rejection of the
       pipeline model
   * - ``consume_between_reads``
     - Design review finding 4 and the re-arm of the protocol models
   * - ``evict_b_sweep``
     - Design review finding 5 and the retirement forward of the pipeline
       model
   * - ``held_response_queue``
     - Second review case R1 and the reserved-way counterexample
   * - ``ordered_reads_around_write``
     - Second review case R3 and the replay-block counterexample
   * - ``hits_under_writebacks``
     - Second review case R4 (hit throughput of one port while three keep
       the eviction buffer full, reported)
   * - ``failed_fill_merge_sweep``
     - A write merging around a failed fill
   * - ``mask_confinement``, ``stash_and_consume``, ``memory_errors``,
       ``stash_hit_outside_mask``, ``forward_merge_sweep``
     - Allocation within the mask, empty masks, stash writes, consume-once,
       fill and write-back errors, forwarding from the eviction buffer
   * - ``random``, ``random_backpressure``, ``random_errors``,
       ``random_one_set``, ``random_few_lines``
     - Random collisions of every request type on few sets and lines, with
       memory latency, backpressure and errors

Top-level tests
---------------

The top-level testbench drives the whole block through four AXI4 master
models, four memory models on one DRAM image, an APB master and a frame-sync
generator. Every read beat is checked against the reference model, and the
probes of ``lnd_top_probes`` check the mask of every line request and every
allocation. The testbench, its plusargs and the details of most tests are in
``dv/top/README.rst``. A test runs at 16 sets unless its name ends in
``_1024``, and a name ending in ``_rand`` starts from a random state.

.. list-table::
   :header-rows: 1

   * - Tests
     - What they show
   * - ``top_bfm_loop``
     - The bus models against the reference model, and a planted bad beat
       that the model must report
   * - ``top_random``, ``top_random_parts``, ``top_random_parts_rand``,
       ``top_random_1024``, ``top_random_init``
     - Random bursts of every kind on all ports with backpressure, memory
       stalls, stash writes and consume-once reads, with small and empty
       masks in ``random_parts``, and occupancy checked at quiet points
   * - ``top_contention``, ``top_contention_fixed``,
       ``top_contention_fixed_rand``, ``top_fast_memory``
     - The same traffic in a small shared window, with more FIXED bursts, or
       with a memory latency of 1 to 6 cycles
   * - ``top_raw_ports``, ``top_same_id``, ``top_spec_merge``,
       ``top_wrap_atomic``
     - The ordering rules of the interface specification
   * - ``top_reset_mid``, ``top_reset_mid_rand``, ``top_first_cycle``,
       ``top_first_cycle_1024``, ``top_first_cycle_1024_rand``,
       ``top_spec_reset``
     - Resets in mid-traffic and without traffic, and transfers in the first
       cycle after each release
   * - ``top_regs``
     - Register reset values, fields and PSLVERR
   * - ``top_masks``, ``top_epoch``, ``top_commit_traffic``
     - Masks, commits on armed frame syncs, lost ways still hit, one epoch
       for every burst, and the address-handshake wait across commits
   * - ``top_spec_errors``, ``top_dram_errors``, ``top_wb_error``,
       ``top_ecc``
     - Every error source with its response, log and interrupt
   * - ``top_evict_race``, ``top_review3``, ``top_wb_no_wait``,
       ``top_dirty_stream``
     - Reads and writes of lines in the eviction buffer, same-line
       write-back order, write-backs while fills are held, and the read rate
       over dirty victims
   * - ``top_latency``, ``top_latency_1024``, ``top_throughput``
     - The latency and throughput targets
   * - ``top_maint_ops``, ``top_maint_ops_1024``
     - Clean, invalidate and both, by partition and by range, on a quiet
       cache, over sets that hold several dirty lines of the partition and
       lines of another, and a range across 4 GiB. At done every line of the
       scope is clean or gone with its dirty data in DRAM, the other lines
       are untouched, and every line reads its last write
   * - ``top_maint_traffic``, ``top_maint_traffic_1024``
     - Each command while other partitions write and read around the scope
       and a non-allocating partition writes into it. Every line of the scope
       that was dirty at the start is clean or gone at done
   * - ``top_maint_shrink``
     - A commit with reclaim shrinks the mask of the partition that a flush
       walks. The flush covers every way, and the reclaim runs after it
   * - ``top_maint_reclaim``, ``top_maint_reclaim_1024``
     - Reclaim with and without the reclaim bit, ways given back before and
       during the walk, reclaims of two commits merged behind a running
       command, a command refused meanwhile, and a reclaim under traffic
   * - ``top_maint_busy``
     - Command fields, a second command refused without effect, and done with
       and without the interrupt enable
   * - ``top_maint_evict_race``
     - A dirty line of the scope evicted by a miss around the command, with
       its write-back held. Done waits for its B
   * - ``top_maint_install_gap``
     - A walk between the install that acknowledged a write and the replay of
       the reads merged with it, while the reading ports hold RREADY low
   * - ``top_maint_wb_error``
     - A failed write-back in a flush, in another partition during a flush
       and in a reclaim, each with ``MAINT_ERR``, and a flush without errors
   * - ``top_maint_reset``, ``top_maint_reset_1024``
     - A reset in mid-flush, and commands and reclaims written in the first
       cycles after a release, which wait for the clear
   * - ``top_maint_perf``
     - The flush targets at 1024 sets and other partitions' hit throughput
       during a flush
   * - ``top_maint_hit_share``
     - Other partitions' hit share during a flush of four dirty ways in every
       set at 1,024 sets, on eight draws of the hit lines, each at least 0.75
       of the rate without the flush (share and flush time printed)
   * - ``top_readout_bound``, ``top_readout_bound_1024``
     - A read hit of one port to a set whose dirty lines a flush reads out of
       a data array bank that three other ports keep busy with hits. Each
       read returns its first beat within 58 cycles of its AR handshake, the
       hit latency plus the issue bound of the interface specification
   * - ``top_readout_meet``, ``top_readout_meet_2``, ``top_readout_meet_3``
     - Cleans and flushes of a partition with fifteen dirty ways in two sets,
       one of them in a data array bank that two other ports keep busy, while
       two ports read, consume, write whole and partial lines and write around
       the cache on the lines the command is reading out. At done every line
       of the scope that was dirty at the command is in DRAM with that data or
       newer, unless a consume-once read may have dropped it first
   * - ``top_readout_replay``
     - Flushes started at ten times around the installs of lines whose
       MSHRs hold a partial write miss, three merged writes and a merged
       read, while every port keeps data array bank 0 busy with hits. In set 0
       the merged line lies above six dirty lines, so the walk hands it to the
       read-out lane. Every write and read is answered OKAY with the model's
       data, the untouched dirty lines are in DRAM and gone at done, every
       merged line holds its last write in DRAM after a closing flush, and
       some merged lines are removed between their install and their read
   * - ``top_readout_reports``
     - Flushes of fifteen dirty lines in set 0 of every slice, each with a
       flipped bit, while the four ports stream reads of one slice's lines in
       the other banks, each with a flipped bit in every granule.
       ``ECC_CORR_COUNT`` equals the reads plus the flushed lines,
       ``ECC_ERR_COUNT`` stays 0, and the flushed lines are gone at done with
       their data in DRAM
   * - ``top_walk_traffic``, ``top_walk_traffic_2``, ``top_walk_traffic_3``
     - Clean, invalidate and both of a partition with six dirty ways in every
       set, while every port writes whole and partial lines, reads and
       consume-once reads those lines and brings new lines into the same sets.
       At done every line of the scope that was dirty when the command was
       accepted is in DRAM with that data or newer, and the removed lines read
       back from DRAM
   * - ``top_walk_slow_b``, ``top_walk_slow_b_2``
     - The same with B 400 to 900 cycles after the write data, so that the
       eviction buffers stay nearly full and the walks wait for entries
   * - ``top_walk_shrink``, ``top_walk_shrink_2``
     - A commit with reclaim that takes ways 4-7 from the partition while a
       flush or a clean of it walks under that traffic, and the reclaim walk
       that follows under the same writes
   * - ``top_walk_refill``, ``top_walk_refill_2``
     - Misses of the walked partition and of another one with the same four
       ways, which allocate into the ways that an invalidate or flush empties
   * - ``top_prefill``, ``top_prefill_queue``, ``top_prefill_rate``,
       ``top_prefill_error``, ``top_prefill_reclaim``,
       ``top_prefill_first_cycles``, ``top_prefill_first_cycles_1024``
     - Prefill outcomes over dirty lines and every slice, the descriptor
       queue and its refusals, the limit of 8 lines per slice, the rate,
       failed fills, empty masks, commits during a prefill, and the wait for
       the clear
   * - ``top_consume_race``, ``top_spec_consume``, ``top_spec_stash``
     - Consume-once reads and stash writes, alone and racing other ports
   * - ``top_counters``
     - Hit and occupancy counters and their clears
   * - ``top_rready_hold``, ``top_spec_rsp_full``, ``top_fairness``
     - A port that holds RREADY or BREADY delays only itself, and every port
       keeps its share under miss traffic
   * - ``top_cover_pools``, ``top_cover_commit_walk``, ``top_cover_walk_cap``,
       ``top_cover_evict_copy``
     - Written for cover points, see below

Requirements and their tests
----------------------------

.. list-table::
   :header-rows: 1

   * - Requirement
     - Covered by
   * - Every read returns the latest write to each byte in AXI order
     - The reference model in every slice and top-level test
   * - After a consume-once read the address returns what DRAM held
     - ``top_spec_consume``, ``top_consume_race``, slice test
       ``stash_and_consume``
   * - No allocation evicts a way outside the requester's active mask
     - ``lnd_tag_pipe_chk`` in every slice and top-level test, the allocation
       probe of ``lnd_top_probes``, ``top_masks``, ``top_prefill_reclaim``
   * - When a flush completes, no line of the partition that was dirty at
       its start remains dirty
     - ``top_maint_ops``, ``top_maint_traffic``, ``top_maint_shrink``,
       ``top_cover_commit_walk``, ``top_maint_evict_race``, the
       ``top_walk`` and ``top_readout_meet`` tests
   * - Every request observes a single epoch
     - The epoch proof, ``lnd_port_chk``, the mask probe of
       ``lnd_top_probes``, ``top_epoch``, ``top_commit_traffic``
   * - A commit that shrinks a mask while a flush of that partition is
       mid-walk
     - ``top_maint_shrink``, ``top_cover_commit_walk``, ``top_walk_shrink``
   * - A read of a line in the eviction buffer while another port writes it
     - ``top_evict_race``, ``top_cover_evict_copy``
   * - A consume-once read racing a partial write merged from another port
     - ``top_consume_race``
   * - A prefill range that spans slices and hits dirty lines
     - ``top_prefill``
   * - A double-bit error on a dirty victim
     - ``top_ecc``
   * - Each reset alone, in mid-traffic, and an access in the first cycle
       after it ends
     - ``top_reset_mid``, ``top_first_cycle``, ``top_spec_reset``,
       ``top_maint_reset``, ``top_reset_release``
   * - Read-hit latency, lookups per cycle, commit stall, flush time and hit
       throughput during a flush
     - ``top_latency``, ``top_throughput``, ``top_commit_traffic``,
       ``top_maint_perf``, ``top_maint_hit_share``, with the figures in the
       README
   * - A port request issues within 44 cycles whatever the other ports and a
       maintenance command do
     - ``top_readout_bound``, ``top_readout_bound_1024``

Maintenance, prefill, errors and counters
-----------------------------------------

.. list-table::
   :header-rows: 1

   * - Testbench or test
     - What it shows
   * - ``dv/maint/lnd_maint_walk_tb.sv``
     - The walker against a model of the tag pipeline and eviction buffer:
       every set visited once, later visits until no dirty way is left and
       only while an entry is free, at most three in flight, done only after
       every entry live at the end retired, reset in mid-walk, and the
       write-back rate of a flush (``maint_walk_rate``)
   * - ``dv/maint/lnd_maint_tb.sv``
     - The engine with four walker models: command and reclaim order,
       merging of reclaims from several commits, regained ways dropped from
       a queued reclaim, busy, done with error, waiting for the clear
   * - ``dv/stash/lnd_stash_tb.sv``
     - Every line of every descriptor sent once to its slice with the mask of
       its send cycle, the limit of 8 per slice, descriptor order, errors,
       the clear wait, reset, and the engine's rate
   * - ``dv/stash/lnd_mshr_replay_tb.sv``
     - The replay pick among MSHRs whose head target can be answered, with
       credit withdrawn and restored
   * - ``dv/ctrl/tb_part_ctrl.sv``, ``tb_part_count.sv``
     - Every register, refusals, command, descriptor and reclaim pulses, the
       new interrupt bits, the ECC log, the corrected-error and hit
       counters, occupancy sums, and the per-slice occupancy counters against
       a model of the slice contents
   * - Slice tests ``walk_scope``, ``walk_idle_time``, ``walk_rearm``,
       ``hits_under_walk``
     - Walks by partition, range and reclaim with several dirty lines in a
       set and a full eviction buffer, an installed reserved line
       invalidated before its replay, and hit throughput during a flush
   * - Slice tests ``prefill``, ``counters``, ``ecc_reports``,
       ``held_credits_replays``
     - Prefill outcomes, occupancy and hit events, error reports with
       flipped bits, and replays of other ports while one port has no
       response credit
   * - Slice tests ``walk_pending_lines``, ``walk_lane_window``,
       ``readout_reports_under_errors``
     - Requests to the lines of a clean and of an invalidating clean while
       they wait in the read-out lane, with hits to the bank's other sets so
       that the lane asks for empty slots: hits are served and misses wait
       until the line is in the eviction buffer. A miss into the handed-over
       way, a write around the cache of the handed-over line and a read of
       it, each issued a swept number of cycles after the hand-over, with the
       model's data. Read-outs of lines with a corrected granule while every
       port streams hits with corrected granules, so that the lane's report
       queue runs out of room: every line is read out and each correction is
       reported once
   * - Top-level tests of maintenance, prefill, data errors, counters and
       progress
     - Listed under Top-level tests above

Waits under contention
----------------------

Two top-level tests measure waits that the progress rules of the interface
specification leave without a figure. Both check every read beat against the
reference model, and both print their figures.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Pass condition
   * - ``top_set_contention``
     - Port 3 streams whole-line write hits to one set of slice 2 while port 1
       sends hits to the other sets of that slice and port 0 reads lines of the
       written set. Eight patterns of 3,000 cycles each vary the write length
       (whole and half lines), the write IDs, gaps on port 3, a second writer or
       a second stream to other sets on port 2, port 1 writing instead of
       reading, other sets in the written set's data array bank, and port 0's
       read length and reads in flight.
     - In every pattern port 0, which always has a read waiting, completes a
       read in every stretch of 256 cycles while the streams run, and every
       read of port 0 takes at most 256 cycles from its AR handshake to its
       last R beat. The 256 cycles are this test's own bound, not a figure of
       the requirements.
   * - ``top_replay_wait``
     - Every MSHR of slice 1 is taken by a partial write miss of port 0, ports
       1 to 3 merge a two-beat FIXED partial write each into every MSHR (seven
       writes per MSHR), and 320 cycles after the start one line read per line
       is spread over the ports. The memory answers after 600 cycles, so the
       fills return back to back. Rounds with reads alone and with one write
       per MSHR, started the same way, give the reference, and a last round
       uses 400 to 800 cycles of memory latency.
     - Every read and write is answered OKAY with the model's data, every
       write is answered after its line's fill (so it was merged), and nothing
       hangs. The test prints the worst AR handshake to first R beat and fill
       to first R beat, and what the six merged writes add to them.

Cover points
------------

The cover points are SystemVerilog covergroups in ``dv/cov/lnd_llc_cov.sv``,
which is bound once into ``lnd_llc`` and samples signals inside the slices,
the crossbar, the maintenance and stash engines and partition control. It is
part of ``dv/top/tb_top.f``, so every top-level test runs it under the
simulator and under Verilator (``--coverage-user``). Verilator writes each bin
to its coverage data with the covergroup, coverpoint and bin name in its
``h`` field (``cg_prefill.cp_outcome.merge``; a cross bin reads
``cg_pools.slice_x_mshr.slice0_x_mshr_32``). Because that name carries no
instance path, a covergroup must not be placed in a module that is bound more
than once.

The one exception is the full response queue, sampled by
``dv/cov/lnd_xbar_cov.sv`` (covergroup ``cg_xbar_rsp_full``). It is bound into
``lnd_xbar`` by ``dv/xbar/tb_xbar.f`` only, and counts a fill only when the
crossbar is built with the block's depth of 16, so the bins come from
``xbar_16``. A response queue cannot fill in the block. A slice takes the
credits of a line's two beats when the request enters its tag pipeline, and a
credit returns one cycle after its beat is popped. While a queue holds beats,
the port's round-robin arbiter pops it at least every fourth cycle, which is
sooner than the slice can turn the returned credits into written beats, so a
queue never holds all 16 beats. The slice models of the crossbar testbench can
write a beat in the cycle its credit returns, so their queues do fill.

``dv/coverage/check_points.py`` takes the merged coverage data of
``make coverage`` and the list of required bins in
``dv/coverage/cover_points.tsv``, prints every bin with its count, and fails
if a bin is missed or absent, or if a line of either file cannot be read.
Results must be read from the coverage data, because ``get_coverage()``
returns 0 in Verilator 5.052.

.. list-table::
   :header-rows: 1

   * - Point
     - Bins
     - Tests seen to hit it
   * - Maintenance command kinds
     - Clean, invalidate, and both, each by partition and by range
     - ``top_maint_ops``, ``top_maint_traffic``
   * - Commit during a walk
     - The walked partition's mask shrinks, grows or is unchanged
     - ``top_cover_commit_walk``; ``top_maint_shrink`` (shrink),
       ``top_maint_reclaim`` (unchanged)
   * - Reclaim merged over two commits
     - A reclaim that joins one queued by an earlier commit
     - ``top_maint_reclaim``
   * - Eviction-buffer read while written
     - A read copied from the eviction buffer, with a write of another
       port to the line within 64 cycles
     - ``top_cover_evict_copy``, ``top_random``, ``top_contention``,
       ``top_maint_traffic``
   * - Consume-once read
     - On a clean line, a dirty line, and merged behind a pending write
     - ``top_random``, ``top_random_init``, ``top_consume_race``,
       ``top_prefill``
   * - Stash full-line write
     - Hit, and miss allocated without a fill
     - ``top_random``, ``top_random_init``, ``top_maint_reclaim``,
       ``top_prefill``
   * - Prefill line outcome
     - Hit, merge into an open MSHR, miss, and empty mask (finished by the
       stash engine without a lookup)
     - ``top_prefill`` (hit, merge, miss), ``top_prefill_queue``,
       ``top_prefill_error`` (miss, empty mask)
   * - Double-bit error
     - On a read, a write-back and a read-modify-write
     - ``top_ecc``
   * - Error sources
     - DRAM fill SLVERR and DECERR, write-back SLVERR and DECERR, reads and
       writes of a failed fill, double-bit read and partial write, RRESP and
       BRESP SLVERR at the ports, and PSLVERR for a misaligned, reserved or
       read-only access, ``MAINT_CMD`` while busy, and ``PF_CTRL`` full or
       with ``LINES`` zero
     - ``top_spec_errors`` (every bin but ``PF_CTRL`` full),
       ``top_dram_errors``, ``top_wb_error``, ``top_ecc``, ``top_regs``,
       ``top_maint_busy``, ``top_prefill_queue``
   * - Response queue full
     - A slice's response queue to each port full, at depth 16
     - ``xbar_16``
   * - Pool counts
     - Every slice at 0, 31 and 32 MSHRs in use, and 0 and 32 eviction
       entries in use
     - ``top_cover_pools``, ``top_cover_commit_walk``, ``top_cover_walk_cap``,
       ``top_maint_traffic``
   * - Walk slot cap
     - Every slice's walk slot granted by its one-in-four cap while a port
       queue waits
     - ``top_cover_walk_cap``, ``top_maint_traffic``
   * - Slot meeting a line in the read-out lane
     - A read hit served, a read miss refused, a write hit and a write miss
       refused, and an MSHR replay refused
     - ``top_readout_meet`` (all but the replay), ``top_walk_traffic``,
       ``top_readout_replay`` (replay)
   * - Wake-up after a lane refusal
     - A port queue refused on a line in the lane, woken by a read-out's
       entry allocation
     - ``top_readout_meet``, ``top_walk_traffic``, ``top_walk_slow_b``,
       ``top_walk_shrink``
   * - Victim choice beside pending ways
     - Every slice: a miss that allocates in the lane's set while pending
       ways of its mask are left out of the victim choice
     - ``top_readout_meet``, ``top_walk_traffic``, ``top_walk_slow_b``
   * - Read-out
     - In a free cycle of the bank, in an empty slot granted on the
       maintenance source, and in a granted slot with the report queue full,
       counting the reports of read-outs in flight
     - ``top_readout_meet``, ``top_walk_traffic`` (free cycle),
       ``top_readout_bound`` (granted slot), ``top_readout_reports`` (full)

The tests named in this table were read from each test's own Verilator
coverage data, from a run of ``make coverage`` on an earlier commit with the
same testbenches, and for the read-out lane points from a coverage run of the
top-level maintenance, walk and read-out tests. Other tests hit some of the
bins as well.

The read-out lane covergroups hold three bins that are not required: a
prefill refused on a line in the lane, a lane-refused queue woken by another
wake-up, and a read-out with four reports held in the queue itself. No test
reaches the last one. In ``top_readout_reports`` the queue was seen full only
while reports of read-outs were still on their way to it.

.. list-table::
   :header-rows: 1

   * - Test
     - What it shows
   * - ``top_cover_pools``
     - With the read and then the write address channels of the memory held,
       40 read misses and then 40 whole-line writes around the cache in every
       slice: every miss fetches its line once, every write reaches DRAM once,
       and the lines read back right
   * - ``top_cover_commit_walk``
     - A clean by partition whose write-backs are held, across commits that
       keep, grow and shrink the partition's mask: every line dirty at the
       start is clean and in DRAM afterwards
   * - ``top_cover_walk_cap``
     - A clean and an invalidate of one partition while every port streams
       single-beat hits to another partition: both finish, the partition owns
       no line, and DRAM holds its data
   * - ``top_cover_evict_copy``
     - A read from another partition of a dirty line held in the eviction
       buffer, with a partial write of another port a few cycles later: the
       read takes the line without a DRAM read, and the line reads back right
