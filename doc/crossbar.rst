Crossbar
========

The crossbar (``lnd_xbar``) connects the four port front ends to the four
slices. It carries line requests from each port to the input queues that sit
at the slice side, response beats from each slice back to each port, and
write acknowledges on a separate narrow link. Each direction is registered
once.

.. list-table::
   :header-rows: 1

   * - Module
     - Count
     - Contents
   * - ``lnd_xbar``
     - 1
     - Instances, the response arbiter of each port (``lnd_arb_rr`` over the
       four slices) and the registers of the response and write-ack links
   * - ``lnd_xbar_req_link``
     - 4, one for each port
     - Ready for each slice, entry and data-slot reservations, the link
       register and the copy of the last pushed header
   * - ``lnd_xbar_in_queue``
     - 16, one for each slice and port
     - Input queue with its header RAM and write data slots
   * - ``lnd_xbar_rsp_queue``
     - 16, one for each slice and port
     - Response queue with its beat RAM and credit return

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
flit can be lost. A write also reserves, in the same way, one data slot for
each 32-byte half it writes. For a read flit, ready for a slice is high
exactly while fewer than ``InQueueDepth`` entries are reserved. For a write
flit, each half named in ``hdr.halves`` must also have fewer than
``WriteDataDepth`` slots reserved, so a read is taken while every data slot
of its queue is held. The counts come from counter registers, and ready
depends only on them and on the write bit and halves of the flit on offer,
which the port drives from its link register. It does not depend on the
port's valid in the same cycle.

Input queues
------------

Each slice has one input queue per port, 16 entries deep by default
(``InQueueDepth``, any depth of one or more). A queue keeps the header of
every request in its entry and the write data and strobes in two data stores,
one for each 32-byte half, of ``WriteDataDepth`` slots each (4 by default,
any depth of one or more). A write holds one slot in the store of each half
it writes, so a single-beat write of 32 bytes takes one slot. A read holds
none. A queue has three pointers.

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

Each data store has its own write, issue and commit pointers, which move only
for the writes of its half. Its write pointer steps when such a write
arrives, its commit pointer when one is committed, and its issue pointer
names the slot of the first such write at or after the issue pointer. The
issue pointer steps when such a write is issued and goes back to the commit
pointer on a rewind. Two flags for each entry record the halves it writes, so
that a commit knows which slots it frees.

The headers are held in a two-port RAM of ``InQueueDepth`` × 65 bits, which
always reads the entry after the issue pointer, or the oldest entry on a
rewind, and a header register holds the header on show until it is issued.
The source of the next header (the arriving request, the copy of the last
pushed header, the RAM or the header register) is chosen a cycle ahead, so
that only the valid waits for the link and an issue never reaches a RAM
address in its own cycle. The RAM returns the old header when the entry read
is written in the same cycle, so the queue then takes the header from the
copy of the last pushed header that the port's link keeps.

Each half of the write data is held in ``WriteDataDepth`` slots of 288 bits
(256 data bits and 32 strobes) that are read without a clock. The data on
show comes straight from the slot that the data issue pointer of its half
names, which is a register, and only a request arriving at an empty queue
shows the data of the link register instead. A slot is written at the end
of the cycle in which its request arrives and can be read in the next one,
so the queue keeps no second copy of the line data. A presented request
carries zero data and strobes in every half it does not write, and a read in
both.

At the default depths the header RAM is small enough for the RAM wrapper to
build it from registers, and the input queues use no RAM macro. The sixteen
queues hold these bits:

.. list-table::
   :header-rows: 1

   * - Store
     - Per queue
     - All 16 queues
   * - Headers, 16 × 65 bits
     - 1,040
     - 16,640
   * - Write data and strobes, 2 × 4 × 288 bits
     - 2,304
     - 36,864
   * - Halves written, 16 × 2 bits
     - 32
     - 512
   * - Header RAM output and header register, 2 × 65 bits
     - 130
     - 2,080

The depths were chosen with the throughput test, which measures line lookups
with uniform random single-beat hits, half of them whole-granule writes. With
two slots of each half the rate falls to the target of 3.6, and with four it
stays clear of it (see Measured results in the README).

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

Checkers and tests
------------------

The checkers are bound by ``dv/chk/lnd_top_bind.sv``.

.. list-table::
   :header-rows: 1

   * - Checker
     - Asserts
   * - ``lnd_xbar_chk``
     - Flit format (a read is one flit, a write's second flit follows its
       first), ready falling only after the link reserved the last entry or
       data slot that the flit needs, reads never waiting for data slots,
       write acks passing through one register unchanged, and a response
       link that carries no beat a slice did not send and never idles while
       beats for its port wait
   * - ``lnd_xbar_in_queue_chk``
     - Pointer order and range, no overflow, reservations covering every held
       entry and the flit in the link register, issue only of a presented
       entry and commit or rewind only of issued ones, one data slot for
       each half a held write writes, and a reference queue against which
       every presented request must equal the next one due, whole
   * - ``lnd_xbar_rsp_queue_chk``
     - No overflow or underflow, a push only with a credit, one credit per
       beat that left, a cycle later, and the head beat held until popped

``dv/xbar/tb_xbar.sv`` drives the crossbar from four port models and four
slice models that issue, commit and rewind at random and push response beats
within their credits. A reference of every queue checks each presented
request, response beat, write ack and ready. Directed phases fill a queue
and its data slots and check which flits are refused, and a random phase
resets the crossbar in mid-traffic. The run fails unless it met full queues,
rewinds, bypasses and two-flit writes. ``dv/tests.list`` runs it at four sets
of depths (``xbar_small``, ``xbar_16``, ``xbar_odd`` and
``xbar_one_slot``), and ``xbar_16`` is the block's own.
