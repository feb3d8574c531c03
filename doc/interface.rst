Lindy-LLC interface specification
=================================

Lindy-LLC is a 4 MiB memory-side last-level cache. It sits between the SoC
interconnect and the DRAM controller, and every DRAM access of its four
requesters passes through it. Because of that, the cache is the single point
of ordering for every address and needs no snooping.

This document specifies what you see at the block's pins: ports, sideband
encoding, address mapping, the outcome wherever requests meet on one address
or resource, error responses and reset, and it ends with the register map. It is
written so that a reference model can be built from it alone.

Structure
---------

The cache has four slices of 1 MiB. A slice has 16 ways of 64-byte lines and
``SetsPerSlice`` sets (1024 in the product). Each line address belongs to
exactly one slice, and the tag pipeline of that slice puts all requests to
the line in one order.

.. code-block:: text

     AXI4 slave x4       +-----------+  request links  +---------------------+  AXI4 master x4
   --------------------->| lnd_port  |================>| lnd_slice x4        |----------------->
                         | x4 (ROB)  |<================|  tag pipe, MSHRs,   |  DRAM controller
                         +-----------+  responses      |  eviction buffer,   |
                              ^ masks                  |  data array         |
   APB, frame_sync ----> lnd_part_ctrl --> irq         +---------------------+

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``SetsPerSlice``
     - 1024
     - Sets in each slice, a power of two from 16 to 1024. Smaller values are
       used by tests and by the layout build.
   * - ``InQueueDepth``
     - 16
     - Entries of each per-port input queue in each slice
   * - ``RspQueueDepth``
     - 16
     - Beats of each per-port response queue in each slice

Ports
-----

All ports are synchronous to ``clk``. The slave ports are packed arrays
indexed by port number (``[3:0]``), and the master ports by slice number.

.. list-table:: Clock, reset and sideband
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - The only clock (384 MHz in the reference flow)
   * - ``rst_n``
     - in
     - 1
     - Active-low reset, asserted asynchronously, released inside the block
       through a two-flop synchronizer
   * - ``frame_sync``
     - in
     - 1
     - Single-cycle pulse, synchronous to ``clk``, that commits an armed
       shadow configuration
   * - ``irq``
     - out
     - 1
     - Level interrupt, active high, the OR of the enabled status bits

.. list-table:: AXI4 slave port ``p`` (prefix ``s_axi_``, each signal ``[3:0]`` over ports)
   :header-rows: 1

   * - Channel
     - Signals
     - Notes
   * - AW
     - ``awvalid awready awid[7:0] awaddr[39:0] awlen[7:0] awsize[2:0]
       awburst[1:0] awlock awcache[3:0] awprot[2:0] awqos[3:0]
       awregion[3:0] awuser[4:0]``
     - ``awcache``, ``awprot``, ``awqos`` and ``awregion`` are ignored
   * - W
     - ``wvalid wready wdata[255:0] wstrb[31:0] wlast``
     - No write interleaving (AXI4)
   * - B
     - ``bvalid bready bid[7:0] bresp[1:0]``
     -
   * - AR
     - ``arvalid arready arid[7:0] araddr[39:0] arlen[7:0] arsize[2:0]
       arburst[1:0] arlock arcache[3:0] arprot[2:0] arqos[3:0]
       arregion[3:0] aruser[4:0]``
     - As AW
   * - R
     - ``rvalid rready rid[7:0] rdata[255:0] rresp[1:0] rlast``
     -

.. list-table:: AXI4 master port ``s`` (prefix ``m_axi_``, each signal ``[3:0]`` over slices)
   :header-rows: 1

   * - Channel
     - Signals
     - Notes
   * - AW
     - ``awvalid awready awid[5:0] awaddr[39:0] awlen[7:0] awsize[2:0]
       awburst[1:0] awcache[3:0] awprot[2:0]``
     - Always one line: ``awlen`` 1, ``awsize`` 5, INCR, 64-byte aligned,
       ``awcache`` ``0011``, ``awprot`` ``000``
   * - W
     - ``wvalid wready wdata[255:0] wstrb[31:0] wlast``
     - Two beats, lower half first
   * - B
     - ``bvalid bready bid[5:0] bresp[1:0]``
     - ``bready`` is high whenever a write is outstanding
   * - AR
     - ``arvalid arready arid[5:0] araddr[39:0] arlen[7:0] arsize[2:0]
       arburst[1:0] arcache[3:0] arprot[2:0]``
     - As AW
   * - R
     - ``rvalid rready rid[5:0] rdata[255:0] rresp[1:0] rlast``
     - ``rready`` is always high once reset is released

.. list-table:: APB slave
   :header-rows: 1

   * - Signal
     - Dir
     - Width
     - Meaning
   * - ``psel penable pwrite``
     - in
     - 1
     - APB3 control
   * - ``paddr``
     - in
     - 12
     - Byte address of a 32-bit register
   * - ``pwdata`` / ``prdata``
     - in / out
     - 32
     - Write and read data
   * - ``pready``
     - out
     - 1
     - Low during reset and in the first cycle after its release, high
       after that (no wait states)
   * - ``pslverr``
     - out
     - 1
     - Unmapped address, or a write to a read-only register

Sideband in AxUSER
------------------

AxUSER is the block's own sideband, not a standard encoding.

.. list-table::
   :header-rows: 1

   * - Bits
     - Name
     - Meaning
   * - [2:0]
     - partition
     - Partition of the requester. Allocation is confined to this
       partition's active way mask.
   * - [3]
     - stash
     - On a write: a write line that covers all 64 bytes allocates without
       reading DRAM. Ignored on reads.
   * - [4]
     - consume-once
     - On a read: every line the burst touches is dropped after it is read,
       even if dirty, without write-back. Ignored on writes.

Address mapping
---------------

The line address is ``a[39:6]``. The slice of a line is
``a[7:6] ^ a[9:8] ^ a[11:10] ^ a[13:12]``, so power-of-two strides up to
8 KiB spread over all slices. Within a slice the set index is
``a[8+log2(SetsPerSlice)-1:8]`` and the tag is everything above it. The
memory side sees the full line address, so DRAM addresses equal the request
addresses.

Bursts
------

The slave ports take INCR, WRAP and FIXED bursts of every size from 1 to 32
bytes and every legal length, narrow and unaligned ones included. The port
splits a burst into line requests, one for each 64-byte line it touches. A
FIXED burst makes one line request for each beat, and a WRAP burst that
wraps back into the line it started in makes a second line request for the
part of that line reached after the wrap. A WRAP burst of at most 64 bytes
stays inside one line and makes one line request. A write line whose beats
carry no strobe at all is not sent. A port sends the line requests
of its reads in AR order and those of its writes in AW order. Masters must keep bursts
inside 4 KiB as AXI4 requires.

Exclusive accesses (``AxLOCK`` = 1) are treated as normal accesses and
answered OKAY, which tells the master that exclusive access is not supported.
The block never answers EXOKAY or DECERR.

Read data and order
-------------------

R beats carry data on the byte lanes that AXI4 assigns to each beat. Lanes
outside the beat's bytes are undefined.

Reads with the same ID on one port return in AR order, burst by burst. Reads
with different IDs may return in any order, and their beats may interleave,
but only at 64-byte line boundaries of the bursts. ``rlast`` marks the last
beat of each burst.

Write responses
---------------

A write burst gets its B once every line it touches has been ordered in its
slice (see below) and every older burst with the same ID on the same port has
had its B. Bursts with the same ID on one port therefore get their B in AW
order. Bursts with different IDs may get B in any order.

A line write counts as ordered at these points:

.. list-table::
   :header-rows: 1

   * - Case
     - Ordered when
   * - Write hit
     - It passes the slice's tag pipeline and updates the line
   * - Write miss in a partition with a non-empty mask
     - It is merged into the line buffer of the line's MSHR. Its line ack
       follows when the MSHR installs the line
   * - Full-line write with the stash bit
     - It allocates the line (hit or miss), without a DRAM read. A miss in
       a partition with an empty mask allocates nothing and is ordered in the
       eviction buffer like any other write
   * - Write miss in a partition with an empty mask
     - Its data is in the eviction buffer, which will write it to DRAM

Ordering of requests to one line
--------------------------------

Every read and write line request to a line goes through the slice that owns
the line, and that slice applies them one at a time. A line request is
applied atomically: a read line request sees either all or none of the bytes
of a given write line request. The order in which a slice applies requests to
one line is called the line order below.

.. list-table::
   :header-rows: 1

   * - Requests that meet on one line
     - Outcome
   * - Two writes from the same port
     - Applied in AW order, whatever their IDs
   * - A read and a write from the same port
     - The order is free unless the AR handshake comes after the write's B,
       in which case the read sees the write
   * - Requests from different ports
     - The order is free. The line order is one total order that every
       port's reads observe
   * - Two reads with the same ID on the same port
     - The later read never returns, for any byte, a value older in line
       order than the one the earlier read returned
   * - A write and a read whose AR handshake is after the write's B
     - The read returns the write's bytes or newer ones

Each byte of a read returns the value of the last write to that byte that
precedes the read in line order, or the DRAM contents if there is none since
the line was last fetched.

For a reference model this means: a read of a byte must return a value that
was current for that byte at some instant between the read's AR handshake and
its last R beat, where a write becomes current at some instant between its
AW handshake and its B, and the sequence of values that one ID's reads
observe never goes back.

The Murphi models of the slice protocol (see :doc:`protocol_model`) fixed
the points below, which you can observe at the ports.

- A read line request is ordered when it is answered: at a hit, at the replay
  of a read that waited in an MSHR, or at the fill of a non-allocating MSHR.
  A read that misses can therefore return a write whose AW handshake came
  after the read's AR handshake.
- Requests from one port to one slice are applied in the order the port sent
  them, whatever their IDs.
- A line that is neither cached nor held by an MSHR reads as DRAM with every
  write-back of the line still in the eviction buffer applied, oldest first.

Consume-once reads
------------------

A read with the consume-once bit returns its bytes like an ordinary read.
Then each line it touched is dropped from the cache without write-back, even
if it is dirty, so the rest of the line is dropped too. After that, and until
the next write to the line, the line reads what DRAM holds. DRAM holds every
write-back of the line that the cache started before the consume-once read
was ordered. A consume-once read that misses does not allocate. A burst that
makes several line requests to one line (FIXED, or WRAP back into its line)
drops it at each request, so later requests read DRAM.

Writes that another port merges into the line while the consume-once read is
in flight either precede it in line order, and are dropped with it, or follow
it and stay in the cache.

Partitions and epochs
---------------------

Each of the eight partitions has a 16-bit active way mask. A lookup hits in
any way, whatever its partition, and a write hit updates the line where it
is. A miss allocates only in a way of the requester's active mask, chosen by
2-bit RRIP within that mask. A partition whose mask is empty never
allocates. Its read misses fetch the line for that request only, and its
write misses go to DRAM through the eviction buffer.

At its address handshake a transaction takes a snapshot of its partition's
active mask, and every line of the burst uses that snapshot. This snapshot is
the transaction's epoch, so every transaction observes exactly one
configuration.

Software writes the shadow masks over APB and arms them. The next
``frame_sync`` pulse, or the software commit command, copies all eight shadow
masks to the active set in one cycle. A transaction whose address handshake
is in the cycle after the commit, or later, uses the new masks; earlier
transactions keep their snapshots. No port stalls at a commit.

Ways a partition loses keep their lines, which stay hittable until they are
evicted by a partition that owns the way.

Errors
------

.. list-table::
   :header-rows: 1

   * - Event
     - Response
   * - DRAM read error (RRESP SLVERR or DECERR) on a fill
     - Nothing is installed. Every read target of the fill gets SLVERR on
       the beats of that line. A write merged into the failed fill gets
       SLVERR in its B and is not applied.
   * - DRAM write error (BRESP not OKAY) on a write-back
     - The write was already acknowledged to its master. The line address is
       logged, the write-back error status bit is set, and ``irq`` rises if
       enabled. Until the next write to a byte of the write-back, a read may
       return for that byte either the data of the write-back or what DRAM
       held before it, because reads can be answered from the eviction buffer
       before the error arrives.
   * - A read beat any of whose line data cannot be read
     - ``rresp`` SLVERR on that beat. The B of a write burst is SLVERR if any
       of its lines was answered with an error.

Reset
-----

The block has one clock and one reset. ``rst_n`` is asserted asynchronously
and released inside the block by a synchronizer of two flops on ``clk``. The
output of the synchronizer clears every flop of control state in every unit
(ports, crossbar, slices, partition control and the maintenance and prefill
engines). It falls as soon as ``rst_n`` falls, and rises on the second rising
edge of ``clk`` that finds ``rst_n`` high.

Dirty data is lost at reset, and every transaction in flight on any port is
abandoned. The DRAM controller is expected to be reset with the cache. While
``rst_n`` is low every VALID and READY output and ``pready`` are low, so no
port accepts a transfer while the logic behind it is in reset. The outputs
``pslverr`` and ``irq`` are low as well.

After the release, each slice clears its state one set per cycle. The ports open once every slice is clear, as counted in rising edges
of ``clk`` from the first edge that finds ``rst_n`` high:

.. list-table::
   :header-rows: 1

   * - Port
     - READY high from edge
   * - APB (``pready`` high)
     - 3
   * - AXI4 slave ports (``awready`` and ``arready`` high on every port)
     - ``SetsPerSlice`` + 2 (1,026 at 1,024 sets)

``wready`` rises with the first accepted write address. A READY that is high
from edge N is sampled at edge N + 1, so the first transfer is accepted at edge
N + 1. The counts are checked by the tests ``top_reset_release`` and ``top_reset_release_1024`` of
``make test``, and on the synthesized netlist by ``make pnr``, which also
checks that every control output is known from the second cycle of reset on
when the netlist starts from unknown values.

Memory side
-----------

Each slice drives its own AXI4 master. Fills use ``arid`` equal to the index
of the MSHR (0 to 31). Write-backs use an ``awid`` that is a 6-bit hash of
the line address, so two write-backs of one line always share an ID and the
DRAM controller keeps them in order. A slice never sends AW for a line while
an older write-back of the same line has not sent its own. Read data may
return in any order across IDs. Write-backs are sent on channels that never
wait for reads.

Maintenance
-----------

A maintenance command cleans, invalidates, or cleans and invalidates one
scope: every line owned by a partition (the partition whose miss allocated
the line), in any way, or every line whose address lies in an inclusive
range. Clean writes each dirty line of the scope to DRAM and keeps it, clean.
Invalidate removes each line of the scope and writes a dirty one to DRAM
first, so a dirty line is never dropped by a command. You start a command by
writing ``MAINT_CMD`` (see the register map). Commands run one at a time.

The command walks every set of every slice once, the four slices together,
while traffic goes on. A line is affected when it is in scope at the moment
the walk reaches its set. A line that is in an MSHR waiting for its fill is
not affected. Lines that are installed, or written and made dirty, in a set
after the walk passed it may or may not be affected: a walk that is still
waiting for an eviction buffer entry to write back a dirty way of the set
takes whatever line of its scope is dirty in that way when the entry frees. A line that is installed but
whose MSHR still serves merged requests is handled like any other line: a
clean writes it back and keeps it, an invalidate removes it, and the request
still waiting on it fetches the line again.

A command is done when every slice has walked all its sets and every
write-back that was in that slice's eviction buffer at the end of its walk
has received its B response, whatever started the write-back. Then
``STATUS.MAINT_BUSY`` clears, and ``IRQ_STATUS.MAINT_DONE`` is set in the next
cycle. At that point DRAM holds, for every line of the scope that was dirty when the
command was accepted, the data the line had then or newer data. A line that
a consume-once read drops before the command's walk reaches it is the
exception, because that read drops it without write-back (Consume-once
reads). The line can be dirty again at done if a write reached it after the walk passed its set,
and a line invalidated by the command reads from DRAM. The walk of a slice
ends in the cycle its walker learns that its last set has no dirty line of
the scope left, and a write-back whose B arrives in that cycle counts as
having received it. If any write-back of
the block got a BRESP other than OKAY between the acceptance of the command
and its done, ``IRQ_STATUS.MAINT_ERR`` is set in the same cycle as
``MAINT_DONE``, because a line of the scope may then be in neither the cache
nor DRAM. An error response that arrives within three cycles of the
acceptance or of the done may or may not be counted. The error is also logged as every write-back error is.

Requests that meet a walk on one line are ordered in the line's slice like
any other requests, and the data a read returns is never changed by a
command. A read that follows an invalidate of its line in line order fetches
the line from DRAM, which holds every write-back the cache started before the
read. A write that follows a clean of its line makes the line dirty again.
A command makes a set's dirty lines clean or invalid first and reads their
data out of the data array for the write-back afterwards. In between, a read
that finds such a line valid is served by the cache as usual. Every other
request to the line (a write, a read that misses, or a prefill of the line)
is refused in the slice and retried once the line's data is in the eviction
buffer. A miss therefore never reads DRAM ahead of the write-back, and the
write-back carries the line's data as the command found it.

A command takes at most one tag-pipeline slot in four of its slice while port
requests are waiting there, and any slot that nothing else wants. This share
holds the command's walk slots and the slots it takes to read a dirty line out
of the data array when the line has waited 4 cycles for a free cycle of its
bank. When a
command and refused port misses both wait for an eviction buffer entry,
the entries that free go to them in turn. A flush of one partition with
every slice idle and 1,024 sets therefore walks in about 1,030 cycles, plus
the time to write its dirty lines back.

A command written while ``STATUS.MAINT_BUSY`` is set is refused with
PSLVERR and changes nothing. A command written before every slice has
finished its clear after reset is accepted and waits for the clear.

Reclaim
-------

Each partition has a reclaim bit in ``SHADOW_RECLAIM``. At a commit, every
partition whose reclaim bit is set and whose new mask lacks ways of its old
active mask has those ways reclaimed: every line in them that the partition
owns is written back if dirty and invalidated. Lines of other partitions in
those ways, and the partition's lines in the ways it keeps, are untouched.
Ways a partition loses without its reclaim bit keep its lines, which stay
hittable until they are evicted.

A reclaim is queued at the commit and runs as a walk like an invalidate
command. Reclaims queued by several commits before the first of them starts
are merged into one walk, which takes, for each partition, every way it lost
in any of those commits. A queued reclaim waits for a running command. When a
reclaim and an accepted command both wait to start, the reclaim starts
first. ``STATUS.MAINT_BUSY`` stays set while a reclaim is queued, so a
command written meanwhile is refused. A way that a partition gets back by a
later commit before its reclaim starts is dropped from the queued reclaim.
If it gets the way back while the reclaim walks, the sets not yet walked
still lose that partition's lines in the way. When the walk is
done, ``IRQ_STATUS.RECLAIM_DONE`` is set, with ``MAINT_ERR`` under the same
rule as a command.

A transaction whose address handshake came before the commit keeps its old
mask, so it can still allocate in a way its partition lost. If it does so
after the reclaim walked that set, its line stays until it is evicted.

When a commit shrinks the mask of a partition while a command on that
partition is walking, the command still covers every line the partition
owns, in every way, and the reclaim of the lost ways runs after it.

Stash prefill
-------------

A prefill descriptor names a first line, a number of lines and a partition.
You write ``PF_BASE_LO`` and ``PF_BASE_HI``, then ``PF_CTRL``, which queues
the descriptor. The queue holds four descriptors, and a ``PF_CTRL`` write
while it is full, or with ``LINES`` zero, is refused with PSLVERR and queues
nothing. Descriptors are taken in queue order, and a descriptor's range must
not run past the top of the address space.

The engine sends each line of the descriptor to its slice as a prefill
request. In the cycle a line is sent it takes the active mask of the
descriptor's partition, so each line has exactly one epoch, and a commit
during a long descriptor applies to its remaining lines. A prefill request is
ordered in its slice like a port request and has these outcomes:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - The active mask is empty when the line is sent
     - Nothing is sent. The line is finished.
   * - The line is in the cache
     - Nothing changes, a dirty line stays dirty and its replacement state
       is kept. The line is finished.
   * - The line is in an MSHR
     - Nothing changes. The line is finished.
   * - Otherwise
     - The line is allocated in the mask it was sent with, like a read
       miss, and fetched. It is finished when the fill is installed or has
       failed.

A prefill never changes the data any read returns. The engine holds at most
8 prefill lines unfinished in each slice, and a slice at that limit does not
hold back the lines of the other slices. A descriptor is done when all its
lines are finished, and descriptors are done in queue order. Each one sets
``IRQ_STATUS.PREFILL_DONE``, and if a fill of any of its lines got a read
error it also sets ``PREFILL_ERR`` in the same cycle. A failed fill installs
nothing, so a later read of the line fetches it again. A descriptor queued
before every slice has finished its clear after reset waits for the clear.

Data errors
-----------

The data array keeps a SECDED code for each 64-bit granule. A single-bit
error is corrected on every read and counted in ``ECC_CORR_COUNT``, once for
each data array read that corrected at least one granule. The stored bits
are not repaired. An uncorrectable error is handled by the kind of access
that found it, logged with its line address and kind in the ECC error log,
and raises ``IRQ_STATUS.ECC_ERR``.

.. list-table::
   :header-rows: 1

   * - Access
     - Outcome
   * - A read, hit or replayed after a fill
     - SLVERR on each R beat that holds a bad granule. The line stays in the
       cache as it is.
   * - A write-back of a dirty line, by an eviction, a command or a reclaim
     - The line is written to DRAM as it was read, with the stored data
       bits of the bad granule uncorrected, because the memory side has no
       poison. A later read of the line from DRAM returns those bytes with
       OKAY. The log is the only record.
   * - A partial write over a bad granule
     - The write's bytes are merged into the granule as read, the granule is
       stored with a code that keeps it uncorrectable, and the write's B is
       SLVERR. Later reads of the granule answer SLVERR. When the line is
       written back, DRAM receives the merged bytes and the error is logged
       as a write-back.

The log keeps the first error since it was last cleared and counts every
data array access that found an uncorrectable error, one for each slice
that reports one in a cycle. When several slices report an error in the same cycle, the
lowest-numbered slice's address is kept. Writing 1 to ``IRQ_STATUS.ECC_ERR``
clears the log. An error that is reported in the cycle of that write starts
the new log.

Counters
--------

``OCCUPANCY``\ *n* is the number of lines in the cache owned by partition
*n*. Each slice keeps its own count exactly: it rises when a miss of the
partition installs a line, and falls when a line of the partition leaves by
eviction, by an invalidating command or reclaim, or by a consume-once read.
A read returns the sum of the four slices in that cycle, and a count
follows its event by at most three cycles. Which line a miss evicts depends
on timing, so the exact counts are for checking at quiet points, when no
request is in flight. The counts are zero after reset and cannot be
written.

``HIT_COUNT``\ *n* counts port line requests of partition *n*, the partition
in AxUSER, that find their line in the cache, once for each line request.
A request that merges into an MSHR, the replay of a request that waited for a
fill, a prefill and a maintenance walk are not counted. A request that is
refused and retried is counted once, when a hit serves it. The counters wrap at
2\ :sup:`32` and are cleared together by ``COUNTER_CTRL.CLEAR_HITS``.

Progress under load
-------------------

Every line request completes. Each slice takes the line requests of its four
input queues in turn among those that can issue. A queue whose request has
waited four cycles with response credit becomes urgent, one queue at a time:
the other ports' requests to its set and their writes to its bank are held
back until it issues. With no install, replay or prefill waiting in the slice,
a port request with response credit therefore issues within 44 cycles,
whatever the other ports send. A maintenance command stays within this bound,
because every slot it takes, for a walked set or for a dirty line it reads out
of the data array, comes from its one slot in four (see Maintenance).

A request refused because no MSHR or eviction buffer entry is free keeps the
next one that frees for itself, so the other ports cannot take every free
entry ahead of it. A port
that holds RREADY low delays only its own reads: once its response queues in
the slices fill, the lines that other ports' misses brought in are still
answered and their MSHRs freed.

.. include:: registers.rst
