DRAM controller DFI and maintenance units
=========================================

Each channel of the DRAM controller has one DFI unit (``lnd_dmc_dfi``) and one
maintenance unit (``lnd_dmc_maint``). The DFI unit turns the scheduler's
commands into the four DFI phases, sends write data from the write data
buffer, enables and collects read data, and returns lines to the ports' return
buffers. The maintenance unit keeps the refresh debt and asks the scheduler for
refresh, ZQ calibration and mode-register commands. This note describes both
units as you see them from the scheduler, the queue, the dispatcher, the
sequencer and the registers. The pins follow :doc:`dmc_interface`.

All timing below is in DFI clocks (``core_clk`` cycles). A command that the
scheduler presents in clock ``c`` is on the DFI pins in clock ``t = c + 1``,
and the data rules of the interface count from ``t``.

DFI unit
--------

The unit holds a command stage, a write data path and a read path. The read
path (tags, line assembly, time-out) is the submodule ``lnd_dmc_dfi_rd``.

.. list-table:: Core-side signals of the DFI unit
   :header-rows: 1

   * - Signal
     - Direction
     - Description
   * - ``sched_dfi_cmd_valid``, ``sched_dfi_cmd``
     - in
     - One command a clock, taken without back-pressure
   * - ``dfi_queue_wdb_rd_en``, ``dfi_queue_wdb_rd_index``
     - out
     - Write data buffer read; the line is expected on
       ``queue_dfi_wdb_rd_data`` in the next clock only
   * - ``dfi_queue_wdb_release_valid``, ``dfi_queue_wdb_release_index``
     - out
     - Pulse with the last data word of a command that has ``last`` set
   * - ``dfi_disp_ret_valid``, ``dfi_disp_ret``
     - out
     - One line a clock: port, ID, response and 512 data bits
   * - ``dfi_maint_mrr_valid``, ``dfi_maint_mrr_data``
     - out
     - Value of an MRR, DQ[7:0] of its first beat
   * - ``dfi_stopped``
     - out
     - Set by a read-data time-out, cleared by ``seq_dfi_recover``
   * - ``dfi_regs_timeout_valid``, ``dfi_regs_timeout``
     - out
     - Pulse with the port, ID and place of the first late read
   * - ``dfi_seq_idle``
     - out
     - No command in the output stage, no write data to send, no read
       outstanding and no discard window running

Commands
~~~~~~~~

The command stage encodes the command into CS and CA of the four phases as
the command encoding table of the interface gives it and registers them, so
every DFI command output is a flop. A BL16 RD, WR or MWR carries its half in
C4, and a BL32 command has C4 zero. The bank bits of PRE and REF all banks are
driven from the command's bank field. The MPC operand comes from the command
kind (``0x4F`` for ``CmdZqStart``, ``0x51`` for ``CmdZqLatch``). Phases
without a command are deselects with CA zero.

CKE is low after reset. ``CmdPdx`` raises it and ``CmdPde`` lowers it, in all
four phases of the clock in which the command would be on the pins. SRE and
SRX are commands only, so the sequencer sends ``CmdPde`` after ``CmdSre`` and
``CmdPdx`` before ``CmdSrx``. ``CmdNop`` is a deselect, and ``CmdDrop`` drives
nothing.

Write data
~~~~~~~~~~

Each WR or MWR waits in a 16-entry queue with the clock at which its data is
due. In clock ``c + WL - 1`` the unit reads the write data buffer at the
command's slot. The buffer's output goes straight into the first data word
(clock ``t + WL``), and the words that follow are taken from a copy of the line
made in the same clock. So the buffer output need hold for one clock only, and
the next write's buffer read may come in the clock after. The words are the
line's 128-bit slices in order: all four for BL32, words 0 and 1 or 2 and 3
for BL16. For MWR the mask of each word is the inverse of its 16 strobes, and
for every other write it is zero. ``dfi_wrdata_mask`` is zero whenever
``dfi_wrdata_en`` is low.

The buffer slot is released with the last data word of the command marked
``last``, so the queue can reuse it from the next clock.

Reads and returns
~~~~~~~~~~~~~~~~~

Every RD, MRR and ``CmdDrop`` pushes a tag onto a 32-entry FIFO in command
order. A tag holds its kind, the port, the ID and the bank, row and column.
RD and MRR also wait in a 16-entry queue for their read data enable, which is
high from ``t + RL`` for four clocks (RD) or two (MRR).

The PHY returns the words in command order, so the tag at the head of the FIFO
owns the next word. A line tag takes four words into the return register at
their places and leaves with the fourth. The line goes to
``dfi_disp_ret`` in the next clock with OKAY. An MRR tag takes two words, keeps
bits [7:0] of the first, and its value goes to the maintenance unit. A drop
tag at the head is answered in one clock with SLVERR and data zero. At most
one tag leaves per clock.

Every read and drop has a line of its port's return buffer, reserved since the
read was queued, so the unit never waits to return a line.

Read-data time-out
~~~~~~~~~~~~~~~~~~

When a read data enable is driven in clock ``e``, the unit marks clock
``e + RDLAT_MAX`` in a 256-clock ring, with ``RDLAT_MAX`` as it is at that
moment. A counter adds the marks as their clocks come and subtracts every
word received. When the counter is above zero in a clock, a word was due by
the clock before and has not come, and the unit:

1. stops: ``dfi_stopped`` rises one clock later and stays high until
   ``seq_dfi_recover``,
2. pulses ``dfi_regs_timeout_valid`` with the head tag, which is the read that
   owns the missing word,
3. ignores ``dfi_rddata_valid`` for ``RL + RDLAT_MAX + 8`` clocks, and in
   every clock while stopped,
4. answers every tag in the FIFO, one a clock, in order: lines and drops
   SLVERR with data zero, MRRs with value zero.

A late word that arrives in the clock of the time-out is ignored too. The
read data enables of every read already on the pins are still driven at
``t + RL``, because the DRAM answers those reads whatever the controller does
with the data. The same holds for an MRR sent while stopped (the scheduler
answers queued reads by drops then), whose tag is answered as in step 4.
Enables of a stopped channel are not timed, and each one holds the discard
window open for ``RDLAT_MAX + 8`` clocks, so that its data has passed before
the unit can be idle. Writes already issued send their data.
``dfi_seq_idle`` stays low until the window has run out and the FIFO is
empty. The sequencer must see it high before it pulses ``seq_dfi_recover``,
because the unit accepts read data again from the clock after the pulse.

Note that the PHY returns no tag with its data, so a dropped word is found by
its time alone. When the PHY's latency is within one clock of ``RDLAT_MAX``,
the next word is already late and the dropped one is reported at once. With a
looser limit, the words of the following reads move up one place until the
stream has a gap longer than the slack, and lines between the drop and the
report can carry shifted data with OKAY. Program ``RDLAT_MAX`` close to the
PHY's read latency for this reason.

Limits
~~~~~~

.. list-table::
   :header-rows: 1

   * - Figure
     - Limit
   * - ``WL``
     - 2 to 30, so writes at one every two clocks fit the 16-entry queue
   * - ``RL``
     - 1 to 30
   * - ``RDLAT_MAX``
     - 1 to 255; ``RL + RDLAT_MAX`` at most 120, so that 32 tags cover reads
       at the full data rate
   * - Commands
     - The scheduler keeps the data bursts of writes apart and those of reads
       and MRRs apart; a burst that overlaps the one before restarts the count

Idle
~~~~

``dfi_seq_idle`` is registered. It is high when, in the clock before, no
command came from the scheduler or sat in the output stage, no write waited
for or sent its data, no read enable was due or driven, no tag was
outstanding and no discard window ran.

Maintenance unit
----------------

Refresh debt
~~~~~~~~~~~~

The debt (``maint_seq_debt``, signed, in eighths of tREFI) rises by one every
``(REFI >> 3) >> s`` clocks, where ``s`` is 0 for an MR4 rate of 0 to 3, 1 for
4 and 2 for 5 to 7, taken from the last MR4 reading. It counts in Normal,
PowerDown and Switch, and not in Reset, Init or SelfRefresh. During PhyUpdate
it keeps counting or not as in the state before, because a PHY update can
come from self-refresh. Every ``sched_maint_ref_done`` lowers it by one for
REF per bank and by eight for REF all banks, whoever issued the command.
``maint_seq_ref_due`` is high while the debt is above zero.

Requests
~~~~~~~~

The unit has one request at a time to the scheduler. It raises a request only
in Normal, holds it with a stable payload until ``sched_maint_req_ack``, and
raises the next one at the earliest two clocks after the acknowledge. A job
stays due until its command is acknowledged. A request still open when the
state leaves Normal is withdrawn, which is safe because the scheduler is held
in that clock, and the job is raised again once the state is Normal. When
nothing is pending, it picks the first that applies:

.. list-table::
   :header-rows: 1

   * - Order
     - Job
     - Condition
   * - 1
     - Refresh, ``force_issue`` set
     - Debt at +48 or above
   * - 2
     - ZQCAL LATCH
     - ``ZQCAL`` clocks have passed since ZQCAL START was issued
   * - 3
     - Software MRW or MRR
     - ``MR_CMD`` written for this channel; an MRR waits for the one in flight
   * - 4
     - MR4 poll (MRR of MR4)
     - ``MR4_INTERVAL`` x 64 clocks have passed; waits for an MRR in flight
   * - 5
     - ZQCAL START
     - ``ZQ_INTERVAL`` x 64 clocks have passed and no ZQ calibration is open
   * - 6
     - Refresh
     - Debt above zero and the refresh's bank (any bank for REF all banks) has
       no queued work, or the channel has no queued work and the debt is
       above -56

A request keeps its payload while it waits, except that a request still
waiting when the debt reaches +48 has ``force_issue`` set from the next clock.
It then goes ahead of all queue work, and so does the forced refresh raised
after its acknowledge. In Normal the debt can therefore pass +48 only by the
forced service of these two commands (each at most a precharge after ``RAS``,
``RTP`` or ``WR_PRE``, then ``RP_AB`` and the spacing after the command
before, about 0.5 µs), while the 16 eighths left to +64 last ``REFI / 2`` even
at the fastest MR4 rate (about 1.95 µs), so the bound holds at every LPDDR4
speed. The scheduler serves requests only while it is not held, and also
forces a request that has waited 256 clocks.

REF per bank walks the banks in order (0 to 7) and moves on at each
acknowledge. With ``CONFIG.REFRESH_ALL_BANK`` every refresh is REF all banks.
The pull-in floor keeps the debt at -63 or above after the last REF all
banks. The ZQ and MR4 timers restart in Reset and Init and while their
interval is zero, so the first calibration and poll come one interval after
initialization.

Mode-register values
~~~~~~~~~~~~~~~~~~~~

At most one MRR of the unit is in flight, and the next value from the DFI
unit belongs to it. An MR4 poll gives ``maint_regs_mr4_valid`` with the whole
MR4 byte and sets the rate. A software MRR gives ``maint_regs_mr_done`` with
the value, and a software MRW gives it at the acknowledge with data zero.
After a time-out the DFI unit answers an MRR with zero, which reads as rate 0
and sets ``s`` to 0 until the next poll.

Checkers
--------

``dv/dmc/chk/lnd_dmc_dfi_bind.sv`` and ``dv/dmc/chk/lnd_dmc_maint_bind.sv``
bind the checkers into every instance.

.. list-table::
   :header-rows: 1

   * - Unit
     - Property
   * - DFI
     - The tag FIFO and the write queue never overflow or underflow
   * - DFI
     - ``dfi_wrdata_en`` is high exactly in the clocks ``t + WL`` to the end of
       each write's burst; write bursts never overlap; a slot is released only
       with write data
   * - DFI
     - ``dfi_rddata_en`` is high exactly RL after each read or MRR, also
       while the channel is stopped, and never without one
   * - DFI
     - One line answer per RD or drop and one value per MRR, never more, and
       all of them once the FIFO is empty
   * - DFI
     - The stop holds until recovery, recovery comes only while idle and at
       least ``RDLAT_MAX`` clocks after the last enable, a
       time-out is reported once per stop, drops come only while stopped,
       chip select is never high in a second clock, and idle means no data
       due
   * - Maintenance
     - Debt inside -64 to +64; requests held with a stable payload until
       acknowledged, raised only in Normal; a waiting request forced from the
       clock after the debt reaches +48 and withdrawn in the clock after the
       state leaves Normal
   * - Maintenance
     - At the raise: refresh forced exactly at +48, no other request forced,
       refresh kind as ``CONFIG``, no pull-in at -56 or below, REF per bank in
       bank order and never to a bank with queued work unless forced

Unit testbench
--------------

``dv/dmc/dfi/tb_dmc_dfi.sv`` drives one DFI unit with random commands under
random ``WL``, ``RL`` and ``RDLAT_MAX`` and checks every pin and every answer.
Run it with the simulator's file list ``dv/dmc/dfi/tb_dmc_dfi.f`` and top
``tb_dmc_dfi``. It also builds in Verilator with ``--binary --timing
--assert``.

.. list-table::
   :header-rows: 1

   * - Part
     - Checks
   * - Phase decoder
     - Written from the command encoding table: every command's CS pattern,
       fixed bits, V bits low, bank, row, column with C4 and C3..C0, burst
       length bit, MA and OP, the MPC operands; no command where none was sent
   * - Write buffer model
     - 32 slots of random lines with full, partial and empty halves sent as
       WR BL32, WR BL16 and MWR; data and mask of every word at ``t + WL``,
       slot release with the last word, junk on the buffer output when it is
       not read
   * - PHY model
     - Read data enables at ``t + RL`` for every read, also while stopped,
       words returned in order at random latencies up to ``RDLAT_MAX`` for
       every read on the pins, line routing, data and OKAY, MRR values
   * - Time-out
     - A dropped word and a late word (PHY latency at ``RDLAT_MAX``): report
       clock and named read, stop, SLVERR with data zero for that read and
       every later one, zero MRR values, drops and MRRs while stopped,
       recovery as soon as the unit is idle and traffic after it
   * - Idle and CKE
     - Idle only with nothing outstanding and no read data still due from
       the PHY, idle reached after every drain; CKE
       from ``CmdPde`` and ``CmdPdx``

It ends with the line ``tb_dmc_dfi: N passed, 0 failed`` and fails on any
error. The maintenance unit has no unit testbench; its checker runs in the
controller's testbench.
