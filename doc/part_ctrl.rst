Partition control
=================

Partition control (``lnd_part_ctrl``) is the block's APB slave. It holds the
shadow and active way masks, commits them, passes maintenance commands and
prefill descriptors to their engines, and keeps the interrupt status, the two
error logs and the counters. It is one instance beside the ports, and every
output that leaves it for a port, a slice or an engine starts at a flop or at
a single gate after one. The register map and its timing at the pins are in
the register description, section Registers.

APB access
----------

The port has no wait states after reset. ``pready`` comes from a flop that
rises in the second cycle after the synchronized release. In every cycle of a
transfer before the one in which it completes, the block loads ``paddr`` and
``pwdata`` into registers and decides the response (``pslverr`` and whether a
read returns data) from the bus address. The last load before completion is
the one used, so a transfer whose setup phase falls in reset still writes
the right register.

In the completing cycle only ``psel`` and ``penable`` come from the bus. The
write decode, every payload (masks, command, descriptor, commit, counter
clears) and the read select start from the registered address and data. A
read therefore returns the register's value in its completing cycle, and
``prdata`` is a multiplexer of flops.

A command is refused while the maintenance engine is busy, and also when a
commit in the setup cycle starts a reclaim, so that a queued command is never
overwritten. A descriptor is refused while the prefill queue is full, and
either one is refused when its count or kind is zero.

Masks and commit
----------------

Software writes the shadow masks and arms them. The commit is the OR of an
armed ``frame_sync`` pulse and a software commit, and it copies all eight
shadow masks into the active register in that cycle. The active register
feeds the four ports, the maintenance engine and the prefill engine
directly, so every user of the masks changes on the same edge. The ports take
a snapshot of their partition's mask at each address handshake, and the
slices see only that snapshot.

At a commit, every partition whose reclaim bit is set loses the ways that
are in its active mask but not in the new one. Those ways go to the
maintenance engine in the same cycle as one reclaim, which the engine merges
with any reclaim still queued.

Interrupts and logs
-------------------

Each interrupt event sets its status bit in the cycle after it happens, and
a write of one clears it. An event in the clearing cycle keeps its bit set.
``irq`` is a flop of the OR of the enabled status bits.

The write-back error log and the uncorrectable data error log
(``lnd_part_err_log``) keep the first error since they were last cleared,
with its address and kind, and count the errors of every slice. When several
slices report in one cycle, the lowest slice is logged. Clearing a log with
its status bit keeps the errors of that cycle as the start of the new log.

Counters
--------

``lnd_part_stats`` counts the hits of each partition from the slices'
registered hit reports, so a count trails its hits by one cycle, and counts
corrected errors up to the top of the counter. Each slice keeps its own
occupancy counts (``lnd_part_count``) of valid lines per partition. The
occupancy register sums the four slices' counts for the partition selected by
the address.

Occupancy counts of a slice
---------------------------

Each slice holds one ``lnd_part_count``. It registers the install and the
leaving ways that the tag pipeline reports after S2, each leaving way with
the owner read from the tag RAMs, and adds them to eight counts of
``OccWidth`` bits (enough for every line of a full slice) in the next cycle.
A count therefore follows its event by two cycles. The counts stay exact
because every install and every removal of a valid line passes through the
S2 state write, which reports it.

Structure
---------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lnd_part_ctrl``
     - APB decode, shadow and active masks, arm bit, commit, reclaim ways,
       command and descriptor payloads, interrupt status and enables, read
       multiplexer
   * - ``lnd_part_err_log``
     - Two instances, for write-back errors and for uncorrectable data
       errors. Each keeps the first error and a 16-bit count
   * - ``lnd_part_stats``
     - 32-bit hit counters of the eight partitions, the 32-bit
       corrected-error counter and the occupancy sum over the slices

Checker and tests
-----------------

``lnd_part_ctrl_chk``, bound by ``dv/chk/lnd_top_bind.sv``, asserts the
APB protocol of the master and the answers of the slave, a commit only on an
armed frame sync or the software command, active masks that change only at a
commit and then to the shadow set, a shadow set changed only by its own
writes and armed only by a ``COMMIT_CTRL`` write, the disarm at a commit,
``irq`` as the OR of the enabled status bits, and a command, descriptor or
reclaim sent exactly with its accepted write or commit, never to a busy
engine or a full queue.

``dv/ctrl/tb_part_ctrl.sv`` drives the unit alone against a reference of its
registers, with stand-ins for the maintenance and prefill engines and random
events from the slices. It checks every register and its reset value,
PSLVERR on reserved, misaligned and read-only offsets, the commit, the
refusals, the interrupt bits, both error logs and the counters up to their
limits (test ``part_ctrl``). ``dv/ctrl/tb_part_count.sv`` checks the
occupancy counts of one slice against its own record of the slice's lines,
under random installs, evictions and walks (tests ``part_count`` and
``part_count_1024``).
