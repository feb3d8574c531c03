Test plan
=========

The block is verified by self-checking SystemVerilog testbenches, each built
from modules, tasks and bus-functional models. Expected values come from the
block's transaction-level reference model (``dv/model``) or from a
testbench's own model of a standard, never from the design. Every test runs
under the simulator and under Verilator 5.052 with assertions on, on fixed
seeds, and prints its progress and a closing ``N passed, N failed`` line.
``make test`` runs the list in ``dv/tests.list``.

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

Slice tests
-----------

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
generator. Its tests are listed in ``dv/top/README.rst``.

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
   * - Top-level tests ``top_maint_*``, ``top_prefill_*``, ``top_ecc_*``,
       ``top_counters``, ``top_rready_hold``, ``top_fairness``
     - Listed in ``dv/top/README.rst``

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
     - ``top_cover_evict_copy``, ``top_commit_traffic``, ``top_random_init``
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
     - ``top_dram_errors``, ``top_wb_error``, ``top_ecc``, ``top_regs``,
       ``top_maint_busy``, ``top_maint_reclaim``, ``top_prefill_queue``,
       except the two DECERR bins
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

The tests in this table hit the bins in the Verilator coverage data of the
16-set top-level tests and of ``xbar_16``, except the two DECERR bins.
``top_spec_errors`` answers a fill and a write-back with DECERR, which the
covergroup samples under the simulator, but the Verilator coverage data of
that test has not been read.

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
