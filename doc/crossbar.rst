Crossbar
========

The crossbar (``lnd_xbar``) connects the four port front ends to the four
slices. It carries line requests from each port to the input queues that sit
at the slice side, response beats from each slice back to each port, and
write acknowledges on a separate narrow link. Each direction is registered
once.

Request links
-------------

A port sends at most one flit per cycle, to one slice. The flit is taken when
the port's valid is high and the crossbar's ready for the flit's slice is
high. The flit is registered in the port's link register and reaches the
input queue of that port in that slice in the next cycle. A read is one flit.
A write sends one flit for each 32-byte half it carries, beat 0 first, and
the link register keeps the first flit until the last one arrives. The
whole line request is then written into the queue in one cycle.

Ready counts queue entries and write data slots, not flits. An entry is
reserved when the last flit of a request is taken and freed when the slice
commits it, so a request in the link register already holds its entry and no
flit can be lost. A write also reserves a data slot in the same way. For a
read flit, ready for a slice is high exactly while fewer than ``InQueueDepth``
entries are reserved. For a write flit it also needs fewer than
``WriteDataDepth`` data slots reserved, so a read is taken while every data
slot of its queue is held. Both counts come from counter registers, and ready
depends only on them and on the write bit of the flit on offer, which the port
drives from its link register. It does not depend on the port's valid in the
same cycle.

Input queues
------------

Each slice has one input queue per port, 16 entries deep by default
(``InQueueDepth``, any depth of one or more). A queue keeps the header of
every request in its entry and the write data and strobes of each write in a
separate data store of ``WriteDataDepth`` slots (4 by default, any depth of
one or more). A read holds no data slot. A queue has three pointers.

.. list-table::
   :header-rows: 1

   * - Pointer
     - Moves on
     - Meaning
   * - write
     - a request arriving from the link register
     - next free entry
   * - issue
     - ``slice_xbar_req_issue``, or back to commit on ``slice_xbar_req_rewind``
     - entry presented to the slice
   * - commit
     - ``slice_xbar_req_commit``
     - oldest entry not yet committed

The queue presents the entry at the issue pointer as ``xbar_slice_req``. An
entry stays in the queue until it is committed, so a request rejected by the
tag pipeline is presented again after the rewind, in its original order. When
a rewind and an issue come in the same cycle, the rewind wins.

When no entry waits at the issue pointer, the request in the link register is
presented in the cycle it arrives, so an unloaded request does not pay for the
queue. It is written into the queue in the same cycle, whether or not it is
issued.

The data store has its own write, issue and commit pointers, which move only
for writes. Its write pointer steps when a write arrives, its commit pointer
when a write is committed, and its issue pointer names the slot of the first
write at or after the issue pointer. The issue pointer steps when a write is
issued and goes back to the commit pointer on a rewind. A flag for each entry
records whether it is a write, so that a commit knows whether it frees a slot.

The headers are held in a two-port RAM of ``InQueueDepth`` × 65 bits and the
write data in one of ``WriteDataDepth`` × 576 bits. Both RAMs always read the
entry after the issue pointer, or the oldest entry on a rewind, and a register
holds the entry on show until it is issued. The data RAM reads the slot of the
next write, which is used only if the entry read is a write. The source of
the next entry (the arriving request, the copy of the last pushed request, the
RAMs or the held register) is chosen a cycle ahead, so that only the valid
waits for the link and an issue never reaches a RAM address in its own cycle.
The RAMs return old data when the entry read is written in the same cycle, so
the queue then takes the request from the copy of the last pushed request
that the port's link keeps. A header and its data slot are written in the same
cycle, so this one case covers both. A presented read carries zero data and
strobes.

At the default depths both stores are small enough for the RAM wrapper to
build them from registers. The sixteen queues hold these bits:

.. list-table::
   :header-rows: 1

   * - Store
     - Per queue
     - All 16 queues
     - Built from
   * - Headers, 16 × 65 bits
     - 1,040
     - 16,640
     - registers
   * - Write data and strobes, 4 × 576 bits
     - 2,304
     - 36,864
     - registers

With 16 slots of write data the line lookup rate of the throughput test is the
same as with 16 whole-line entries. With 4 slots it stays above the target of
3.6 (see the README for the measured rate).

Response queues
---------------

Each slice has one response queue per port, 16 beats deep by default
(``RspQueueDepth``). The slice may push one beat per cycle into each of its
queues and must hold a credit for it. It starts with ``RspQueueDepth`` credits
for each queue and gets one back, in the cycle after, for every beat that
leaves. A beat pushed into an empty queue can leave in the same cycle.

Each port takes one beat per cycle from the four queues that hold beats for
it, in round-robin order over the slices, and the beat is registered on its
way to the port. A port never back-pressures the response link. Beats from
one slice to one port keep their order.

Write acknowledges
------------------

Each slice can send one acknowledge per port per cycle. Acknowledges are
registered once and reach the port in the next cycle, with no queue and no
back-pressure.

Latency
-------

.. list-table::
   :header-rows: 1

   * - Path
     - Cycles
   * - Port flit taken to request presented to an idle slice queue
     - 1
   * - Beat pushed by a slice to beat at an idle port
     - 1
   * - Beat leaving a response queue to its credit at the slice
     - 1
   * - Write acknowledge from the slice to the port
     - 1

Reset
-----

All pointers, counters, entry flags and valid registers are reset, and the
queues come out of reset empty with every credit at the slice. The request
link's ready is high in reset, because it only reflects free entries and data
slots. This is safe because the
ports are reset with the crossbar and offer no flit while in reset.
