DRAM controller dispatcher and channel queues
=============================================

The dispatcher (``lnd_dmc_dispatch``) takes the requests that the ports send
through their crossings, maps each line to its bank, row and column, and hands
them to the two channel queues (``lnd_dmc_queue``). It answers each write as
soon as its channel queue takes it, and it holds the read lines that the
channels return until each port's read crossing takes them. Each channel queue
keeps 32 reads and 32 writes with their age order and their hazards, and it
shows the scheduler a registered view of every entry. Everything described here
runs on ``core_clk``.

The return buffers of one port are in ``lnd_dmc_dispatch_ret`` and the age
matrix of a queue is in ``lnd_dmc_queue_age``. The write data buffer and the
return buffers sit behind the RAM wrapper ``lnd_ram_1r1w``.

.. list-table:: Sizes
   :header-rows: 1

   * - Item
     - Value
   * - Read entries and write entries per channel queue
     - 32 and 32
   * - Write data buffer per channel
     - 32 lines of data and strobes, one per write entry
   * - Read entries of one port in one channel queue
     - at most 10, one per reserved return line
   * - Return buffer per port and channel
     - 10 lines
   * - Age unit
     - 8 DFI clocks

Dispatcher
----------

Reads
~~~~~

Each port has one read crossing per channel. For each channel, a round-robin
arbiter (``lnd_arb_rr``) chooses among the ports whose crossing head is valid
and which have a free line in their return buffer of that channel. The chosen
read is mapped with ``line_loc`` and written into the channel's read stage, a
register in front of the queue, in the cycle in which the stage is empty or
passes its read on.

A read reserves its line of the return buffer when the dispatcher takes it
from the crossing. The dispatcher counts the reserved lines of each port and
channel, up by one for each read taken and down by one for each line taken
out of the buffer, and a registered flag says whether the count is below 10.
Every read in the stage, in the queue, on the DFI or in the buffer holds one
line, so a port never has more than 10 reads of a channel in the queue. A
port without a free line is left out of the arbitration, and its read waits
in the crossing, so it holds up no other port's reads. Every queued read can
issue whenever the DRAM timing allows, so a request that the queue orders
behind a read never waits for the read's port to take data. The port's reads
in the other channel go on while that channel has free lines.

Writes
~~~~~~

Each port has one write crossing. Its head names its channel. For each channel
a round-robin arbiter chooses among the ports whose head goes to that channel
and moves the chosen write into the channel's write stage, with its strobe
summary (the ``halves`` of the entry) and its data. A port has at most one
write in the two stages. Its next write waits until the queue has taken the
one in a stage, so its B answers go out in the order of its writes. The port's
B crossing must have room when a write is taken. Only the dispatcher writes
into that crossing, so the room is still there when the queue takes the write.

The B answer is pushed in the cycle in which the queue takes the write (early
B). From that cycle on the queue orders the write against every later request
to its line, so a read that the master sends after it has seen the B returns
the written data or newer data.

A write is answered without a queue entry in two cases. These answers keep the
port's write order like any other.

.. list-table::
   :header-rows: 1

   * - Case
     - Answer
   * - The write's channel reports ``dfi_stopped``
     - B SLVERR
   * - No strobe of the line is set
     - B OKAY, because nothing in the DRAM changes

A write that waits in a stage when its channel stops is not queued. It leaves
the stage with B SLVERR as soon as its B crossing has room, in the port's
write order, and the queue is not offered it. Otherwise a full queue, which a
stopped channel never empties, would hold the write and every later write of
its port until ``CTRL.RECOVER``. The answer is decided by ``dfi_stopped`` in
the clock in which the write leaves the stage. A write that the queue takes in
a clock in which ``dfi_stopped`` is still low is queued and answered OKAY,
and like every write that the queue holds at the stop it is written after
recovery.

Return buffers
~~~~~~~~~~~~~~

Each port has a return buffer of 10 lines in each channel. A line that the DFI
unit returns on ``dfi_disp_ret`` goes into the buffer that ``ret.port`` selects
in the line's channel. A channel returns at most one line per clock and every
read has its line reserved, so a buffer never overflows.

The port's read crossing is fed from its two buffers in turn. A line is read
from a buffer when the output of the buffer RAM is empty or goes into the
crossing in the same clock, so a port moves one line per clock while its
crossing has room. The line waits in the RAM's output register while the
crossing is full. Each line taken from a buffer frees its reservation, and the
next read of the port in that channel can be taken one clock later.

Purge after a port reset
~~~~~~~~~~~~~~~~~~~~~~~~

While ``port_disp_purge_req`` of a port is high, the port's buffers are emptied
one line per clock, the lines are dropped and their reservations are freed as
usual. No B is sent for the port, and its writes still go into the queues and
are written, except those to a stopped channel, which are dropped as they
would be answered SLVERR. The reserved lines of a port and channel count its
reads from the clock the dispatcher takes a read from the crossing to the
clock it takes the read's line from the return buffer. Every read it
dispatches comes back as exactly one line (data, a dropped read or a
time-out), so a count of zero means that no read of the port is left anywhere
on the core side.
``disp_port_purge_done`` is registered and is high while the request is high,
both counts of the port are zero, neither of its read crossings nor its write
crossing has a valid head, and no write of the port is in a stage.

``disp_seq_pending`` is high, one clock late, while any crossing head is valid
or a stage holds a request. The sequencer uses it to wake the channels.

Channel queue
-------------

Allocation
~~~~~~~~~~

The queue takes at most one read and one write per clock. Its ready outputs
are registered and are high while a free entry exists. A read entry is free
from the clock after it issues. A write entry keeps its slot of the write data
buffer after it issues, until the DFI unit releases the slot
(``dfi_queue_wdb_release_valid``) after the write's data is sent, and is free
only then. A new entry takes the lowest free index. The write data is written
into the write data buffer at the entry's index in the clock of allocation.

Hazards
~~~~~~~

At allocation the new entry is compared with every entry of both queues that
is still queued, which excludes an entry that issues its last command in the
same clock. The new entry depends on each match below, and it is not ready
until every entry it depends on has issued its last command.

.. list-table::
   :header-rows: 1

   * - New entry
     - Depends on
   * - Read
     - every queued write to its line, which is then marked urgent
   * - Read
     - every queued read of the same port and ID, to any line
   * - Write
     - every queued read to its line
   * - Write
     - every queued write to its line

A read and a write accepted in one clock to one line take the write as the
older one, so the read depends on the write and returns its data. Two writes
to one line are both kept and issue in the order of their allocation. A queued
write is never replaced or merged, so a read accepted between two writes to a
line returns the data of the first one.

Each entry holds its dependencies as two bit vectors, one over the read entries
and one over the write entries. An issue report with ``last`` clears the
entry's column in every vector. A write that sends one half as BL16 stays
queued with that half marked ``HalfNone`` and keeps its dependants waiting
until its last command.

View
~~~~

``queue_sched_rd_view`` and ``queue_sched_wr_view`` show every entry, all from
registers. An issue report in clock ``t`` shows in the view from clock
``t + 1``, and so does a new entry taken in clock ``t``.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``valid``
     - The entry is queued and has not issued its last command
   * - ``ready``
     - Queued, with no dependency left
   * - ``row_hit``
     - ``sched_queue_bank_open[bank]`` and ``sched_queue_bank_row[bank]``
       equal to the entry's row, as the scheduler showed them one clock
       earlier
   * - ``aged``
     - The entry has waited at least ``cfg_age_limit`` units of 8 DFI clocks.
       An age limit of 0 turns it off
   * - ``urgent``
     - A queued read depends on this write. Always 0 for reads
   * - ``port``, ``id``, ``loc``
     - As the dispatcher gave them
   * - ``halves``
     - Strobe summary of each half of a write, ``HalfNone`` once that half
       has been sent. ``HalfNone`` for reads

The age of an entry counts the ticks of a free-running counter that ticks once
every 8 clocks, so ``aged`` rises between ``8 * cfg_age_limit - 6`` and
``8 * cfg_age_limit + 1`` clocks after the entry was taken. The count saturates
at 1023 units.

The age matrices give the order of allocation. ``queue_sched_rd_older[i][j]``
is set when read entries ``i`` and ``j`` are both queued and ``j`` is older.
A new entry's row takes every entry that stays queued, and an entry's row and
column clear when it is allocated or leaves, so a bit is never set for a free
entry. The oldest of a set of candidates is the one whose row has no bit set
within the set. The write matrix works the same way over the write entries.

``queue_sched_rd_count`` and ``queue_sched_wr_count`` count queued entries.
``queue_seq_empty`` is high when no read is queued and no write holds a slot
of the write data buffer, issued or not.

Issue reports
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Report
     - Effect
   * - Read with ``last``
     - The entry leaves
   * - Write without ``last``
     - The half ``half`` becomes ``HalfNone``
   * - Write with ``last``
     - The entry leaves the view and keeps its buffer slot until the release

The scheduler reports only entries that the view shows valid and ready, and a
read always with ``last``. The DFI unit reads the write data buffer with
``dfi_queue_wdb_rd_en`` and gets the line one clock later on
``queue_dfi_wdb_rd_data``.

Verification
------------

Three checkers hold the rules of this note as concurrent assertions.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
     - Asserts
   * - ``lnd_dmc_queue_chk``
     - each ``lnd_dmc_queue``
     - It numbers the entries in the order of allocation by itself. Every
       issue report names a queued entry, a write only when it is ready and
       passes no older entry of its line, a read or drop never ahead of an
       older read of its port and ID. The ready and urgent bits and the age
       matrices agree with the order, the counts equal the queued entries
       and stay within 32, and buffer slots are allocated, read and released
       only while free or held as they must be
   * - ``lnd_dmc_queue_cmd_chk``
     - ``lnd_dmc``
     - Every RD, WR, MWR and drop comes with one issue report and no report
       comes without one. A RD or a write command goes only to a ready entry,
       with the entry's line, buffer slot, half and last flag. A drop may
       answer a read that still waits for a write, because a stopped channel
       answers every queued read. Every RD and drop finds a free line in its
       port's return buffer, counting the lines held from each RD or drop to
       the line's removal from the buffer
   * - ``lnd_dmc_dispatch_chk``
     - ``lnd_dmc_dispatch``
     - The reserved lines of each port and channel equal the reads taken less
       the lines popped, stay within 10, include every line in the buffer,
       and a read is taken only with a free line. No return buffer is written
       when full or popped when empty. B and R go only into crossings with
       room and R holds its line until it is taken. Each write gets one B, in
       order, and a write to a stopped channel gets SLVERR at once. A staged
       write of a stopped channel is never offered to the queue and leaves
       with SLVERR once its B crossing has room. A purge is done only with
       nothing of the port left

Three unit testbenches in ``dv/dmc/queue`` drive the units alone. Each runs in
the simulator and in Verilator, with its file list and the testbench's name as
the top, and ends with ``NAME: N passed, 0 failed``.

.. code-block:: shell

   verilator --binary --timing --assert -Wno-fatal --top-module tb_dmc_queue \
     -f dv/dmc/queue/tb_dmc_queue.f

``tb_dmc_queue`` drives one queue with random reads and writes over six lines
in three banks, often with a read and a write to one line in the same clock. A
stand-in for the scheduler issues only entries that the view shows valid and
ready, sometimes the oldest ready read by the age matrix, and writes either
whole or half by half in either order. A stand-in for the DFI unit reads the
write data of every command and releases each slot a few clocks after the last
one. A reference model in the testbench keeps the order of allocation and
computes from it every ready, urgent and row-hit bit, the age windows, the
age order, the counts and the write data. The phases fill the queues, age the
entries, pair reads and writes to one line, and reset the queue in the middle
of traffic.

``tb_dmc_dispatch`` feeds the crossings of all four ports and stands in for the
queues, the schedulers, the DFI units and the far sides of the read and B
crossings. Its model maps every address by the table of the interface
specification and follows each read to its line and each write to its B, and
it checks at each read taken that the port has a free line in that channel.
One phase holds one port's read crossing, and the port must end with exactly
21 reads taken and not delivered (10 lines in each buffer and the line
waiting at the crossing). Another holds one port's B crossing full. In both
the other ports must still move work. Other phases stop one channel's
queues, stop each channel for writes, and purge two ports with lines still in
their buffers.
One phase holds channel 0's queue full while a write of port 1 waits in its
stage with a write to channel 1 behind it, then stops channel 0 and expects
the staged write answered SLVERR and both writes answered within 100 cycles.

``tb_dmc_drop_order`` joins one queue to the scheduler's pick
(``lnd_dmc_sched_pick``), with the pick's registered drop set, the masks of
the last two picks and the issue stage modelled as the scheduler has them. It
first activates the row of the older of two reads of one port and ID in the
clock before the channel stops, then runs rounds of random reads of two ports
and two IDs, with random row and column candidates of ready reads, each round
ending in a stop that drops every queued read. At every issue report it checks
that no older read of the same port and ID is still queued, by its own
numbering of the entries.
