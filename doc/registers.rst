Registers
---------

You control the partitions through 32-bit registers on the APB port. Every
register sits on a word-aligned offset in the 4 KiB window. Bits that a table
below does not list read as zero and ignore what you write. The C header
``sw/lnd_llc_regs.h`` holds the same offsets, fields and reset values.

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Meaning
   * - ``0x000``
     - ``ID``
     - RO
     - ``0x4C4E4459``
     - Identifies the block
   * - ``0x004``
     - ``VERSION``
     - RO
     - ``0x00010000``
     - Major version in [31:16], minor version in [15:0]
   * - ``0x008``
     - ``STATUS``
     - RO
     - ``0x00000000``
     - Reset clear, maintenance and prefill state
   * - ``0x010``
     - ``COMMIT_CTRL``
     - RW
     - ``0x00000000``
     - Arms the shadow masks for the next frame sync, or commits them at once
   * - ``0x014``
     - ``SHADOW_RECLAIM``
     - RW
     - ``0x00000000``
     - Reclaim bit of each partition, used at the next commit
   * - ``0x020``
     - ``IRQ_STATUS``
     - W1C
     - ``0x00000000``
     - Interrupt status
   * - ``0x024``
     - ``IRQ_ENABLE``
     - RW
     - ``0x00000000``
     - Interrupt enables, one for each status bit
   * - ``0x030``
     - ``WB_ERR_ADDR_LO``
     - RO
     - ``0x00000000``
     - Address bits [31:6] of the first logged write-back error
   * - ``0x034``
     - ``WB_ERR_ADDR_HI``
     - RO
     - ``0x00000000``
     - Address bits [39:32] of the first logged write-back error
   * - ``0x038``
     - ``WB_ERR_COUNT``
     - RO
     - ``0x00000000``
     - Write-back errors since the log was last cleared
   * - ``0x040`` + 4 × *n*
     - ``SHADOW_MASK``\ *n*
     - RW
     - ``0x0000FFFF``
     - Shadow way mask of partition *n* (0 to 7)
   * - ``0x060``
     - ``MAINT_CMD``
     - RW
     - ``0x00000000``
     - Starts a maintenance command
   * - ``0x064``
     - ``MAINT_LO_LO``
     - RW
     - ``0x00000000``
     - Address bits [31:6] of the first line of a range command
   * - ``0x068``
     - ``MAINT_LO_HI``
     - RW
     - ``0x00000000``
     - Address bits [39:32] of the first line of a range command
   * - ``0x06C``
     - ``MAINT_HI_LO``
     - RW
     - ``0x00000000``
     - Address bits [31:6] of the last line of a range command
   * - ``0x070``
     - ``MAINT_HI_HI``
     - RW
     - ``0x00000000``
     - Address bits [39:32] of the last line of a range command
   * - ``0x074``
     - ``PF_BASE_LO``
     - RW
     - ``0x00000000``
     - Address bits [31:6] of the first line of the next prefill descriptor
   * - ``0x078``
     - ``PF_BASE_HI``
     - RW
     - ``0x00000000``
     - Address bits [39:32] of the first line of the next prefill descriptor
   * - ``0x07C``
     - ``PF_CTRL``
     - WO
     - ``0x00000000``
     - Queues a prefill descriptor
   * - ``0x080`` + 4 × *n*
     - ``ACTIVE_MASK``\ *n*
     - RO
     - ``0x0000FFFF``
     - Active way mask of partition *n* (0 to 7)
   * - ``0x0C0``
     - ``ECC_ERR_ADDR_LO``
     - RO
     - ``0x00000000``
     - Address bits [31:6] of the first logged uncorrectable data error
   * - ``0x0C4``
     - ``ECC_ERR_ADDR_HI``
     - RO
     - ``0x00000000``
     - Address bits [39:32] and the kind of access of that error
   * - ``0x0C8``
     - ``ECC_ERR_COUNT``
     - RO
     - ``0x00000000``
     - Uncorrectable data errors since the log was last cleared
   * - ``0x0CC``
     - ``ECC_CORR_COUNT``
     - RO
     - ``0x00000000``
     - Data array reads with a corrected single-bit error
   * - ``0x0D0``
     - ``COUNTER_CTRL``
     - WO
     - ``0x00000000``
     - Clears the hit counters or the corrected-error counter
   * - ``0x100`` + 4 × *n*
     - ``OCCUPANCY``\ *n*
     - RO
     - ``0x00000000``
     - Lines owned by partition *n* in the whole cache
   * - ``0x120`` + 4 × *n*
     - ``HIT_COUNT``\ *n*
     - RO
     - ``0x00000000``
     - Line requests of partition *n* served by a hit

Every other offset, and every address whose two low bits are not zero, is
reserved. An access to it answers PSLVERR, reads zero and changes nothing.
A write to a read-only register also answers PSLVERR and changes nothing.
A write-only register reads as zero without an error. ``MAINT_CMD`` and
``PF_CTRL`` also refuse some writes with PSLVERR, as their fields below say.
A refusal is decided by ``STATUS`` as it reads in the setup cycle of the
write, so a write whose access phase falls in the cycle that
``MAINT_BUSY`` clears is refused. A ``MAINT_CMD`` write is also refused when
a commit in its setup cycle queues a reclaim.

Fields
~~~~~~

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``STATUS``
     - [0]
     - ``CLEAR_DONE``
     - 1 once every slice has cleared its state after reset. The slave
       ports accept requests from then on.
   * - ``STATUS``
     - [1]
     - ``MAINT_BUSY``
     - 1 while a maintenance command or a reclaim is accepted or queued and
       not yet done
   * - ``STATUS``
     - [2]
     - ``PREFILL_BUSY``
     - 1 while a prefill descriptor is queued or running
   * - ``STATUS``
     - [3]
     - ``PREFILL_FULL``
     - 1 while the descriptor queue holds four descriptors
   * - ``COMMIT_CTRL``
     - [0]
     - ``ARM``
     - Write 1 to commit the shadow masks at the next ``frame_sync`` pulse.
       The block clears it when it commits. Write 0 to withdraw the request.
   * - ``COMMIT_CTRL``
     - [1]
     - ``COMMIT``
     - Write 1 to commit the shadow masks at once, whether or not ``ARM`` is
       set. It clears ``ARM``. A write with both ``COMMIT`` and ``ARM`` set
       commits at once and leaves ``ARM`` clear. Reads as zero.
   * - ``SHADOW_RECLAIM``
     - [7:0]
     - ``RECLAIM``
     - Bit *n* set makes the next commit reclaim the ways that partition *n*
       loses. The bits stay as written across commits.
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - [0]
     - ``COMMIT_DONE``
     - Set when the shadow masks are copied to the active masks
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - [1]
     - ``WB_ERR``
     - Set when a write-back to DRAM gets a BRESP other than OKAY. Writing 1
       to this status bit also clears the error log.
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - [2]
     - ``MAINT_DONE``
     - Set when a maintenance command is done
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - [3]
     - ``MAINT_ERR``
     - Set together with ``MAINT_DONE`` or ``RECLAIM_DONE`` when a
       write-back got an error response while the command or reclaim ran
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - [4]
     - ``RECLAIM_DONE``
     - Set when a reclaim is done
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - [5]
     - ``PREFILL_DONE``
     - Set when a prefill descriptor is done
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - [6]
     - ``PREFILL_ERR``
     - Set together with ``PREFILL_DONE`` when a fill of that descriptor
       got an error response
   * - ``IRQ_STATUS``, ``IRQ_ENABLE``
     - [7]
     - ``ECC_ERR``
     - Set when a data array read finds an uncorrectable error. Writing 1 to
       this status bit also clears the ECC error log.
   * - ``WB_ERR_ADDR_LO``
     - [31:6]
     - ``ADDR``
     - Bits [31:6] of the line address of the first error in the log.
       Bits [5:0] read as zero.
   * - ``WB_ERR_ADDR_HI``
     - [7:0]
     - ``ADDR``
     - Bits [39:32] of that line address
   * - ``WB_ERR_COUNT``
     - [15:0]
     - ``COUNT``
     - Number of errors in the log. It stops at 65535.
   * - ``SHADOW_MASK``\ *n*, ``ACTIVE_MASK``\ *n*
     - [15:0]
     - ``WAYS``
     - Bit *w* set allows partition *n* to allocate in way *w*
   * - ``MAINT_CMD``
     - [0]
     - ``CLEAN``
     - Write dirty lines of the scope back to DRAM and keep them, clean
   * - ``MAINT_CMD``
     - [1]
     - ``INVALIDATE``
     - Remove every line of the scope, writing dirty ones back first.
       ``CLEAN`` and ``INVALIDATE`` together act as ``INVALIDATE``. A
       write with both bits clear is refused with PSLVERR and starts
       nothing.
   * - ``MAINT_CMD``
     - [2]
     - ``BY_RANGE``
     - 0: the scope is every line owned by ``PART``. 1: the scope is every
       line whose address lies between ``MAINT_LO`` and ``MAINT_HI``,
       both included.
   * - ``MAINT_CMD``
     - [6:4]
     - ``PART``
     - Partition of a command with ``BY_RANGE`` clear
   * - ``MAINT_LO_LO``, ``MAINT_HI_LO``
     - [31:6]
     - ``ADDR``
     - Address bits [31:6] of the first and last line of the range. Bits
       [5:0] read as zero.
   * - ``MAINT_LO_HI``, ``MAINT_HI_HI``
     - [7:0]
     - ``ADDR``
     - Address bits [39:32] of those lines
   * - ``PF_BASE_LO``
     - [31:6]
     - ``ADDR``
     - Address bits [31:6] of the first line. Bits [5:0] read as zero.
   * - ``PF_BASE_HI``
     - [7:0]
     - ``ADDR``
     - Address bits [39:32] of the first line
   * - ``PF_CTRL``
     - [15:0]
     - ``LINES``
     - Number of lines of the descriptor, 1 to 65535
   * - ``PF_CTRL``
     - [18:16]
     - ``PART``
     - Partition the lines are fetched into
   * - ``ECC_ERR_ADDR_LO``
     - [31:6]
     - ``ADDR``
     - Bits [31:6] of the line address of the first error in the log. Bits
       [5:0] read as zero.
   * - ``ECC_ERR_ADDR_HI``
     - [7:0]
     - ``ADDR``
     - Bits [39:32] of that line address
   * - ``ECC_ERR_ADDR_HI``
     - [17:16]
     - ``KIND``
     - Access that found the error: 0 a read, 1 a write-back of a dirty
       line (eviction or maintenance), 2 a partial write
   * - ``ECC_ERR_COUNT``
     - [15:0]
     - ``COUNT``
     - Number of uncorrectable errors in the log. It stops at 65535.
   * - ``ECC_CORR_COUNT``
     - [31:0]
     - ``COUNT``
     - Data array reads in which at least one 64-bit granule was corrected.
       It stops at ``0xFFFFFFFF``.
   * - ``COUNTER_CTRL``
     - [0]
     - ``CLEAR_HITS``
     - Write 1 to clear every ``HIT_COUNT``\ *n*. Hits reported in the
       cycle of the write count after the clear.
   * - ``COUNTER_CTRL``
     - [1]
     - ``CLEAR_CORR``
     - Write 1 to clear ``ECC_CORR_COUNT``. Corrections reported in the
       cycle of the write count after the clear.
   * - ``OCCUPANCY``\ *n*
     - [16:0]
     - ``LINES``
     - Lines in the cache owned by partition *n*, summed over the slices in
       the cycle of the read
   * - ``HIT_COUNT``\ *n*
     - [31:0]
     - ``COUNT``
     - Port line requests of partition *n* that were served by a hit. It
       wraps to zero after ``0xFFFFFFFF``.

Bus timing
~~~~~~~~~~

The port is an APB3 slave. ``pready`` is high in every cycle except while the
block is in reset and in the first cycle after the synchronized release, so a
transfer whose setup phase falls in reset waits until then. A transfer that
starts in the first cycle after the release, or later, has no wait states.

A write takes effect at the end of the cycle in which its access phase
completes. A read returns the register's value in that same cycle, and
``prdata`` is zero outside the access phase of a read. ``pslverr`` is high
only in the access phase, and it is decided in the setup phase. The block
samples ``paddr`` and ``pwdata`` in every cycle of a transfer before the one
in which it completes and acts on the last sample. Without a wait state that
is the setup cycle, and after a wait state it is the last waiting cycle.

Changing the partition configuration
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

You write the new masks into ``SHADOW_MASK0`` to ``SHADOW_MASK7`` while the
old ones stay in force, then write 1 to ``COMMIT_CTRL.ARM``. At the next
``frame_sync`` pulse all eight shadow masks are copied to the active masks in
the cycle of the pulse, ``ARM`` clears and ``IRQ_STATUS.COMMIT_DONE`` is set.
A ``frame_sync`` pulse while ``ARM`` is clear changes nothing. When no frame
sync is running, you write 1 to ``COMMIT_CTRL.COMMIT`` instead, and the copy
happens in the cycle that the write completes.

The copy takes the shadow masks as they are in the commit cycle. A shadow
write that completes in that cycle reaches the active masks only with the
next commit. A later write to ``COMMIT_CTRL`` that completes in the cycle of
a ``frame_sync`` commit sets ``ARM`` as written, so you can arm again for the
following frame without losing the request.

You can read the active masks back from ``ACTIVE_MASK0`` to
``ACTIVE_MASK7``. A mask of zero keeps its partition from allocating.

Interrupts
~~~~~~~~~~

``irq`` is high whenever a bit is set in both ``IRQ_STATUS`` and
``IRQ_ENABLE``. You clear a status bit by writing 1 to it. If its event
happens again in the cycle of the clearing write, the bit stays set.

Write-back error log
~~~~~~~~~~~~~~~~~~~~

The log keeps the line address of the first write-back error since it was
last cleared and counts every error. When several slices report an error in
the same cycle, the lowest-numbered slice's address is kept. To clear the log
you write 1 to ``IRQ_STATUS.WB_ERR``. Errors reported in the cycle of that
write start the new log.
