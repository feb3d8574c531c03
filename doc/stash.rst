Stash prefill engine
====================

The stash prefill engine (``lnd_stash``, one per block) turns the prefill
descriptors that software queues through ``PF_CTRL`` into prefill lines for the
slices. It holds up to four descriptors, walks each one with a cursor per
slice, and reports every descriptor as done, in queue order, once all of its
lines have finished in their slices. The behaviour seen at the pins is
specified in the interface specification, section Stash prefill.

Operation
---------

A descriptor is stored as its first and last line and its partition. Each
slice has its own cursor, which steps through the descriptor one aligned group
of four lines at a time. Because the slice of a line is
``a[7:6]^a[9:8]^a[11:10]^a[13:12]``, every group holds exactly one line of each
slice, and the cursor finds its line in the group by XOR-ing the slice number
with the folded group address. A cursor therefore moves one group per cycle
and never looks at lines of other slices. The first group can start below the
descriptor, and the cursor steps over it without sending anything.

In each cycle a round-robin arbiter picks one slice whose cursor stands on a
line of the descriptor, whose prefill queue is ready and which holds fewer
than 8 unfinished lines. The picked line takes the active mask of its
descriptor's partition in that cycle. If the mask has ways, the line is sent
with it. If the mask is empty, the line is finished at once and nothing is
sent. At most one line leaves the engine per cycle, and no line leaves before
every slice has finished its clear after reset. A slice at its limit of 8
lines only stops its own cursor, so the other slices keep their share of the
sends.

The slices report a finished line without saying which descriptor it belongs
to, and a slice can finish its lines in any order. To keep every finish with
its own descriptor, a cursor moves on to the next descriptor only once every
line it sent for the current one has finished. A fill error reported by a
slice is then recorded against the descriptor of that slice's cursor. The
oldest descriptor is done when every cursor has left it. The done pulse carries
the error flag if any of its lines reported a failed fill.

Each cursor keeps its own copy of its descriptor's range and partition,
loaded when it moves to the descriptor, and compares its line with that copy.
The select among the four queued descriptors is therefore off the path from
the range compare to the cursor step, which was the worst path of the block
in synthesis before the copy was added (``syn/README.rst``).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``ctrl_clear_done``
     - in
     - Every slice has finished its clear after reset
   * - ``ctrl_stash_desc_valid``, ``ctrl_stash_desc``
     - in
     - A descriptor written through ``PF_CTRL`` (never while full, never with
       no lines)
   * - ``ctrl_stash_masks``
     - in
     - The active way mask of every partition, read in the send cycle
   * - ``stash_ctrl_full``
     - out
     - Four descriptors are queued
   * - ``stash_ctrl_busy``
     - out
     - At least one descriptor is queued or running
   * - ``stash_ctrl_done``, ``stash_ctrl_err``
     - out
     - One pulse per descriptor, in queue order, with its error flag
   * - ``stash_slice_pf_valid``, ``stash_slice_pf``
     - out
     - A prefill line with its partition and mask. Valid is raised only
       while the slice's ready is high, so every valid is a transfer
   * - ``slice_stash_pf_ready``
     - in
     - The slice's prefill queue has room
   * - ``slice_stash_pf_done_valid``, ``slice_stash_pf_done_err``
     - in
     - A prefill line finished in that slice, and whether its fill failed

Busy rises in the cycle after the descriptor is written and falls in the cycle
after its done pulse, so ``PREFILL_BUSY`` is never low while a done is still to
come.

Throughput
----------

Within one descriptor the engine keeps every slice at 8 unfinished lines, so
it sends about 32 lines per finish latency, up to one line per cycle. At a
descriptor boundary a slice waits for its own lines of the previous descriptor
to finish, which costs up to one finish latency per descriptor and slice.
The unit testbench measures these rates with every slice always ready and
finish latencies drawn evenly between the given bounds. The limit is 32 lines
per mean finish latency, and at most one line per cycle. The figures below are
from the simulator with seed 1 (test ``stash_1``).

.. list-table::
   :header-rows: 1

   * - Descriptors
     - Finish latency (cycles)
     - Lines per cycle
     - Limit
   * - 1 of 4,096 lines
     - 60 to 200
     - 0.24
     - 0.25
   * - 1 of 4,096 lines
     - 60
     - 0.52
     - 0.53
   * - 1 of 4,096 lines
     - 200
     - 0.16
     - 0.16
   * - 1 of 4,096 lines
     - 1
     - 1.00
     - 1.00
   * - 16 of 256 lines
     - 60 to 200
     - 0.22
     - 0.25
   * - 32 of 64 lines
     - 60 to 200
     - 0.18
     - 0.25

A line counts against its slice from the send cycle until the cycle after its
finish pulse, so each line holds its place for one cycle more than its finish
latency. That cycle is the gap between the measured rate and the limit.

Verification
------------

The unit testbench is ``dv/stash/lnd_stash_tb.sv``. It models the four slices
with random ready and random finish latencies, finishes lines out of order and
with random fill errors, and changes the partition masks at random, empty ones
included. It checks that every line of every descriptor is sent exactly once to
its own slice with the mask of its send cycle, or else that its partition's
mask was empty at a cycle in which the engine could have reached it. It also
checks the limit of 8 lines per slice, done order and error flags against the
lines' own finishes, the wait for the clear, a slice that stops finishing, and
a reset in mid-run. It runs as ``stash_1`` and ``stash_2`` on two seeds. The
checker ``lnd_stash_chk``, bound by ``dv/chk/lnd_stash_bind.sv``, repeats the
per-line rules at the ports, and asserts that a slice never holds lines of two
descriptors and that no descriptor is done while a slice holds one of its
lines.
