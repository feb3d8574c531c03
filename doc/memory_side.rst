Memory side of a slice
======================

Each slice owns its line data and its path to DRAM. The data array holds the
lines of the slice with SECDED protection, and the eviction buffer holds lines
on their way to DRAM and drives the slice's AXI4 master. This note describes
both units as the tag pipeline and the MSHRs see them.

Eviction buffer
---------------

The eviction buffer (``lnd_evict``) has 32 entries. An entry is allocated at S2
by a dirty eviction, a clean or flush of the maintenance walk, or a
non-allocating write. The tag pipeline reserves a free entry before it issues
the slot, and ``evict_tag_alloc_idx_s2`` names the lowest free entry. The line
data follows at S6, either the whole victim line or the write's bytes with
their strobes. An entry that is not marked partial always writes all 64 bytes,
whatever strobes come with its data.

A walk slot also reserves an entry at S2 for each further dirty line it hands
to the read-out lane of the tag pipeline (``tag_evict_reserve_s2``). The lane
allocates a reserved entry in the cycle after it reads its line out
(``tag_evict_out_alloc_valid``), and the line follows two cycles later at the
S6 port. ``evict_tag_free_count`` counts the free entries that are not
reserved. Because a reservation keeps a second entry free, the read-out takes
the highest free entry while S2 takes the lowest, and the two never meet. An
entry of a read-out is chained behind older entries of its line like any
other.

The entry state, the lookup, the AW order and the B match are in
``lnd_evict``. The line store is in ``lnd_evict_wdata``: one 32 × 288-bit
1R1W RAM for each beat, holding its data and strobes, a queue of the entries
in AW order, and a two-beat output buffer in front of W.

Once its data is in, an entry sends AW and both W beats, and it retires at its
B. Retirement is broadcast on ``evict_tag_retire_valid`` in the cycle the entry
becomes free, and ``evict_live`` shows every allocated entry.

.. list-table:: Timing
   :header-rows: 1

   * - Event
     - Cycle
   * - Lookup at S1
     - Same cycle, from registered state
   * - Allocation seen by a lookup
     - The cycle after S2
   * - AWVALID after the line data
     - 2 cycles after S6 at the earliest
   * - First W beat
     - 2 cycles after AWVALID at the earliest
   * - Entry no longer found by a lookup
     - 2 cycles after the B handshake
   * - Retirement
     - 3 cycles after the B handshake at the earliest
   * - Copy data
     - 2 cycles after the copy request, once the entry has its data

Write-backs of one line
~~~~~~~~~~~~~~~~~~~~~~~

Two entries for the same line can be live together, for example a dirty
eviction followed by a non-allocating write to the same line. An entry never
sends AW while an older entry of its line has not sent its own. Each entry
records, at allocation, the youngest live entry of its line that still has to
send AW, and it waits for that entry. AWID is the XOR fold of the 34-bit line
address into 6 bits, so entries of one line share an ID and the DRAM controller
keeps their writes in order. The buffer matches each B to the oldest entry of
that ID still waiting for its B, which AXI4 makes correct because responses of
one ID return in AW order.

Lookup and forwarding
~~~~~~~~~~~~~~~~~~~~~

A lookup returns the youngest live entry of the line, with ``hit_full`` or
``hit_partial`` after its kind. An entry whose B has arrived is left out,
because DRAM then holds its data (and the data of every older entry of the
line). Such an entry retires soon after, and a miss that matched it would pin
it too late. The read then goes to DRAM, which returns the line.

An MSHR that forwards from a full entry pins it at S2 with
``mshr_evict_pin_valid`` and later asks for the data with
``mshr_evict_copy_valid``. The copy answer comes when the entry has its data,
so the request may come before the S6 write. The copy unpins the entry. A
pinned entry never retires. Retirement is chosen one cycle ahead from
registered state, and an entry pinned in that cycle is passed over.

Note that the buffer keeps one pin per entry. A second pin of a pinned entry is
an error that the checker reports.

Memory bursts
~~~~~~~~~~~~~

Every burst is one whole line.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - AxLEN
     - 1 (two beats)
   * - AxSIZE
     - 5 (32 bytes)
   * - AxBURST
     - INCR
   * - AxADDR
     - Line aligned
   * - AxCACHE
     - ``4'b0011``
   * - AxPROT
     - ``3'b000``
   * - AWID
     - XOR fold of the line address
   * - ARID
     - MSHR index (0 to 31)

Fill reads from the MSHRs pass through a two-entry buffer to AR. AW and W never
wait for AR, so write-backs keep flowing while fills are stalled. BREADY and
RREADY rise one cycle after reset ends and then stay high. R beats may arrive in any
order across IDs. Each beat is registered and passed to the MSHRs with its ID,
its beat number (RLAST marks beat 1) and its error flag.

A BRESP of SLVERR or DECERR raises ``evict_ctrl_wb_err_valid`` for one cycle
with the entry's line address, two cycles after the B handshake.

Data array
----------

The data array (``lnd_data_array``) has four banks, interleaved by ``set[1:0]``.
A bank is eight single-port columns, one per 64-bit granule, each 72 bits wide.
A column holds ``SetsPerSlice / 4 * 16`` words at address ``{set >> 2, way}``.

The S3 access reads or writes the granules in ``gran_en``. Only those columns
are enabled, so a write of whole granules needs no write mask. A read returns
its data two cycles later on ``data_tag_rsp_valid_s5``, after the RAM output is
checked and corrected in S4 and registered. Granules that were not read return
zero with no flags. The S6 port writes the granules of a read-modify-write.
The tag pipeline keeps the S3 access and the S6 write on different banks.

A read-out offers one way to its bank (``tag_data_out_offer``, one bit per
bank, from a register). A bank that neither the S3 access nor the S6 write
uses reads all eight columns of the offered way, and the read counts as a
read-out when ``tag_data_out_valid`` is set, which the tag pipeline raises
only for such a bank. The line returns two cycles later on
``data_tag_out_valid``, checked and corrected by decoders of its own, so it
never waits for the S3 read.

SECDED code
~~~~~~~~~~~

The code is a (72,64) Hsiao code. Its parity-check matrix is a constant table
in ``lnd_secded_enc`` and ``lnd_secded_dec``. Data columns 0 to 55 are the 56
columns of weight 3 and columns 56 to 63 are the eight rotations of
``8'b00011111``, so every check bit covers 26 data bits.

.. list-table::
   :header-rows: 1

   * - Syndrome
     - Result
   * - Zero
     - Data as stored
   * - A data column or a single check bit
     - Bit corrected, ``corrected`` set
   * - Any other value
     - ``uncorrectable`` set, data as stored

A granule written with its ``poison`` bit stores its check bits inverted. Its
syndrome is then all ones, which has even weight and always decodes as
uncorrectable, so the error survives every later read and read-modify-write.

Checks and tests
----------------

The checkers ``lnd_evict_chk`` and ``lnd_data_array_chk`` are bound by
``lnd_mem_bind``. They check every AXI master handshake (VALID held, payload
stable), the burst fields and AWID, AW order within a line against their own
record of allocation order, allocation of free entries only, the free count,
data, pin and copy only for suitable entries, no retirement of a pinned entry
or of one without its B, one bank per cycle in the data array, and that every
S6 write follows the S3 read of its line three cycles earlier. For the
read-out lane they check the free and reserved counts against the live
entries, reservations only out of free entries, each read-out allocation of a
free entry against a reservation and never the entry S2 allocates, AW only
for an entry whose line data is in, and a read-out bank that no other access
uses.

.. list-table:: Unit tests
   :header-rows: 1

   * - Testbench and tests
     - What it runs
   * - ``lnd_secded_tb`` (``secded``)
     - Every single-bit flip of 112 words, every double flip of 8 words,
       random double flips of 104 words, and poisoned words
   * - ``lnd_data_array_tb`` (``data_array_16``, ``data_array_1024``)
     - Random reads, whole-granule writes with poison, read-modify-writes and
       read-outs, some only offered, in the banks the other accesses leave
       free, against a
       reference image, with up to two bit flips per granule made in the RAM
       models, and a reset in mid-traffic
   * - ``lnd_evict_tb`` (``evict_slice0``, ``evict_slice1``,
       ``evict_slice3``)
     - Random allocation, reservations and allocations of reserved entries,
       data, lookups, pins and copies in busy and sparse phases against a
       memory model with 60 to 200 cycles of latency, random
       ready signals, 1 in 30 error responses and a 1,500-cycle AR stall. It
       checks same-line write order in the memory image, copy data, lookups
       around each B, error reports, fills, and a reset in mid-traffic
       followed by an allocation in the first cycle

Limits
~~~~~~

A poisoned granule that takes one further bit flip has a syndrome of weight 7,
5 or 3. For 16 of the 72 bit positions that syndrome is a valid column, so the
granule reads as corrected with wrong data. This is a triple error for the
code, beyond what SECDED guarantees.

The copy data leaves the line store's read port without a register, so the
MSHR's line buffer sees the RAM access time in the same cycle.
