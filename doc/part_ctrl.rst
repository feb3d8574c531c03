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
