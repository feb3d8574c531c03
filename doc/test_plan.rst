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

Not yet tested
--------------

The maintenance engine, reclaim, the stash prefill engine, ECC error logging
and the counters are not built. Their cases (design review findings 6, 7, 8
and 11, and second review case R2) are kept here so that their tests are
written with them.

.. list-table::
   :header-rows: 1

   * - Case
     - Planned test
   * - Clean and invalidate of sets holding several dirty lines of the
       partition, then a read-back of every line
     - Top level, maintenance
   * - A command and a prefill written in the first cycles after reset,
       then a DRAM image check
     - Top level, maintenance and stash
   * - A prefill with an injected read error and with an empty mask
     - Top level, stash
   * - Flush time of one partition in an idle slice with and without dirty
       lines, and other partitions' hit throughput meanwhile
     - Top level, maintenance
   * - A dirty line of the flushed partition evicted by a miss just before
       the walker reaches its set, with its write-back held back; done must
       wait for its B
     - Top level, maintenance
