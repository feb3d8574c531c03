DRAM controller scheduler
=========================

Each channel has one scheduler (``lnd_dmc_sched``). It keeps the state and the
timing of the channel's eight banks, chooses one command per DFI clock from the
channel queue, the maintenance unit and the sequencer, and hands it to the DFI
unit. Queue work goes first ready, first come, in one direction at a time,
with pages left open until a conflict, a refresh or an idle time closes them.
Every timing rule of the active frequency set is kept by a down-counter whose
zero compare is registered, so the choice works on ready bits and never on
arithmetic. Everything described here runs on ``core_clk``.

The parts are in files of their own. ``lnd_dmc_sched_bank`` holds one bank's
state, its timers and its idle count, ``lnd_dmc_sched_chan`` the channel
timers, ``lnd_dmc_sched_cand`` the candidate stage, ``lnd_dmc_sched_req`` the
readiness of maintenance and sequencer requests and of idle closes,
``lnd_dmc_sched_dir`` the direction, the write batches and the forced entry,
and ``lnd_dmc_sched_pick`` the choice itself. ``lnd_dmc_sched_timer`` is the
down-counter, and ``lnd_dmc_sched_pkg`` holds the types they share.

Pipeline
--------

A command passes three registered stages.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - Candidate
     - For every queue entry, register whether its column command, or its
       activate or precharge, could go now. This takes the queue's view, the
       bank state and the ready bits of the timers. Register the readiness of
       the maintenance and sequencer requests and of idle closes in the same
       way
   * - Pick
     - Take out what the picks of the last two clocks affect, then choose one
       command. Update the open row of a bank at the end of this clock
   * - Issue
     - Drive ``sched_dfi_cmd``, the issue report to the queue and the
       acknowledge of a request from these flops. Load the timers from them

The first pick that sees the timers loaded by a command is the third pick
after that command's own, and the command goes out one clock after its pick.
Each timer therefore starts at its rule's value less 3 (and never below 0), and
the pick masks everything that the commands picked in the two clocks before it
affect:

.. list-table:: What a pick masks for the next two picks
   :header-rows: 1

   * - Command picked
     - Masked
   * - RD, WR or MASK WRITE
     - Its entry, its bank and every column command and MRR
   * - ACT
     - Its entry, its bank and every ACT
   * - PRE of a bank
     - Its entry (if any) and its bank
   * - CmdDrop
     - Its entry
   * - Any other command
     - Everything. Such a command goes only when nothing was picked in the two
       clocks before it

Two commands can therefore be no closer than 3 DFI clocks when they share a
bank, the column bus or the activate window. A rule shorter than that costs
nothing at the 4266 set, where a BL32 access holds the data bus for 4 clocks,
and it slows a stream of BL16 halves only.

The scheduler does not count return lines. The dispatcher reserves a line of
the port's return buffer for every read before the read is queued, so a read
or CmdDrop can be picked whether or not its port takes its read data.

Bank state and timers
---------------------

A bank is open or closed, with its row. The state changes when an ACT or PRE is
picked, one clock before the command goes out, so the queue's registered
``row_hit`` follows the change before the bank's masks end. The state is shown
to the queue on ``sched_queue_bank_open`` and ``sched_queue_bank_row``, and
``sched_seq_banks_closed`` is high while every bank is closed.

.. list-table:: Timers and what loads them
   :header-rows: 1

   * - Timer
     - Loaded by
     - Holds back
   * - ``RCD`` per bank
     - ACT
     - RD, WR, MASK WRITE of the bank
   * - ``RP_PB`` per bank
     - PRE of the bank
     - ACT and REF per bank of the bank, and REF all banks, MRW, ZQCAL and
       SRE
   * - ``RAS``, ``RC`` per bank
     - ACT
     - PRE and PRE all, ACT of the bank
   * - ``RTP``, ``WR_PRE`` per bank
     - RD, WR or MASK WRITE of the bank
     - PRE of the bank and PRE all
   * - ``CCDMW`` per bank
     - MASK WRITE
     - MASK WRITE of the bank
   * - ``RFC_PB`` per bank
     - REF per bank
     - ACT and REF per bank of the bank, and REF all banks, MRW, ZQCAL and
       SRE
   * - ``RRD``
     - ACT, REF per bank
     - ACT
   * - ``FAW``, four timers in turn
     - ACT, into the timer of the fourth-last ACT
     - ACT while that timer runs
   * - ``CCD``, and ``2 x CCD`` after BL32
     - RD, WR, MASK WRITE
     - RD, WR, MASK WRITE
   * - ``RTW``, ``WTR``
     - RD, and WR or MASK WRITE
     - WR and MASK WRITE, and RD and MRR
   * - ``RP_AB``
     - PRE all
     - ACT, both REF, MRW, ZQCAL and SRE
   * - ``PBR2PBR``
     - REF per bank
     - REF per bank
   * - Command spacing
     - REF all banks (``RFC_AB``), MRW, MRR, power-down exit (``XP``), SRX
       (``XSR``), ZQCAL LATCH (``ZQLAT``)
     - Every command
   * - ``CKE``
     - Power-down entry or exit
     - Power-down entry or exit
   * - ``SR``
     - SRE
     - SRX and power-down exit
   * - ``ZQCAL`` (16 bits)
     - ZQCAL START
     - ZQCAL LATCH

The rules that hold off every command share one timer, because nothing issues
while it runs and a later load never meets an earlier one. Note that ``FC`` is
not kept here. It is counted from the rise of ``dfi_init_complete``, which only
the sequencer sees, so the sequencer waits it before its next request.

Choosing a command
------------------

The pick goes through these sources in order and takes the first that can go:

1. A sequencer request. It is issued as it is, once its timing and its bank
   state allow.
2. A forced maintenance request (``force_issue``, or a request that has waited
   256 clocks), or the precharge it needs first. Queue work waits while one is
   pending.
3. Queue work of the current direction: the forced entry if there is one, else
   the oldest entry whose column command can go, else the oldest entry whose
   activate or precharge can go.
4. A normal maintenance request, or the precharge it needs first.
5. The precharge of an idle bank, lowest bank first.

A REF per bank needs its bank closed, and REF all banks, MRW and ZQCAL need
every bank closed and past its precharge and refresh times. The scheduler
precharges what the request needs, acknowledges the request with its own
command only, and keeps the banks it closed from being opened again until
then. ``sched_maint_ref_done`` pulses with every REF, with
``sched_maint_ref_all_bank`` for REF all banks.

While ``seq_sched_hold`` is high no queue work, no maintenance request and no
idle close is picked.
After a power-down entry and until its exit (CKE low) only sequencer requests
are picked. CKE is taken as low after reset, so the sequencer's first request is
the power-down exit that raises it.

Queue work
~~~~~~~~~~

An entry can go only when the queue shows it ``valid`` and ``ready``. Its
column command needs ``row_hit`` and the bank's open state. A precharge for an
entry that misses the open row waits while a ready entry of the same direction
hits that row, unless the entry is forced.

The direction (reads or writes) changes on these conditions, evaluated every
clock with registered compares:

.. list-table::
   :header-rows: 1

   * - From
     - To
     - When
   * - Reads
     - Writes
     - A write is ready, and either no read is ready or the write queue holds
       at least ``WR_MARKS.HIGH`` entries. After a write batch that its budget
       ended, the reads first keep the bus for one budget
   * - Writes
     - Reads
     - A read is ready, and either no write is ready, the write queue holds at
       most ``WR_MARKS.LOW`` entries or the batch has used
       ``WR_MARKS.BATCH_BUDGET`` DFI clocks (0 turns the budget off)

An entry that is ready and aged, or a ready write that is urgent, can be
forced. One entry is forced at a time: the oldest such read or the oldest such
write, taking turns between the two when both exist. The forced entry sets the
direction and holds it, over every rule above, until its last command is
reported. Its commands go ahead of all other queue work, and no other entry
may use its bank meanwhile. Only ready entries are forced, so a forced write
never waits for a read that the forced direction keeps out.

Writes are sent as follows, one command per pick:

.. list-table::
   :header-rows: 1

   * - ``halves`` of the entry
     - Next command
   * - Both ``HalfFull``
     - WR BL32, the last
   * - The lowest half that is not ``HalfNone`` is ``HalfFull``
     - WR BL16 of that half
   * - That half is ``HalfPartial``
     - MASK WRITE of that half
   * - Both ``HalfNone``
     - MASK WRITE of half 0 with every byte masked, the last

A half command is the last when the other half is ``HalfNone``. The last
command carries ``last`` to the queue and to the DFI unit, which then frees the
entry's slot in the write data buffer.

Pages stay open. A bank that has been open for ``PAGE_IDLE`` DFI clocks with no
queued entry for it is precharged when nothing else goes (0 keeps it open).

Stopped channel
~~~~~~~~~~~~~~~

While ``dfi_stopped`` is high no command is picked for a queue entry. Instead,
the oldest queued read is answered with CmdDrop, whatever its hazards. A read still masked by one of the last two picks (its
ACT picked as the channel stopped) is not in the drop set, so a younger read of
its port and ID waits for it, which keeps the order of each port and ID. A read
that was already picked when the channel stopped goes out as CmdDrop too. Writes
stay queued and are written after recovery. Maintenance and sequencer requests
are still served.

Longest wait
------------

With ``SCHED_LIMITS.AGE_LIMIT`` set to a value ``A`` other than 0, every queued
entry issues its last command at most ``W`` DFI clocks after it was queued,
where

.. code-block:: text

   W       = 8 (A + 1) + 64 T_serve
   T_serve = T_pre + T_act + T_col + 9
   T_pre   = max(RAS, RTP, WR_PRE, 3)
   T_act   = max(RP_PB, RP_AB, RC, RFC_PB, 3) + max(RRD, FAW, 3)
   T_col   = max(RCD, 3) + max(2 CCD, RTW, WTR, 3) + max(CCD, CCDMW, 3)

The bound holds in Normal operation with ``seq_sched_hold`` low and the
channel not stopped, whether or not the ports take their read data.
Each maintenance or sequencer command issued during the wait adds its own time
to it.

The reasoning is as follows. An entry is aged at most ``8 (A + 1)`` clocks after
it was queued. From then on it is, or it waits only on, older entries that are
aged too and become ready in their turn. Forced entries alternate between reads
and writes and are taken oldest first in each direction, so at most 31 older
entries of the entry's own direction and 32 of the other are forced before it.
A forced entry has its bank to itself and goes ahead of all other queue work,
so it needs at most a precharge (``T_pre``), an activate after the bank and
activate window timers (``T_act``), and one or two column commands after
``RCD`` and the column spacing (``T_col``), each with the pipeline's 3 clocks.

At the 4266 set of the testbench (``RAS`` 23, ``RC`` 32, ``RFC_PB`` 75, ``FAW``
22, ``RCD`` 10, ``WTR`` 15, ``CCDMW`` 8) with ``A`` = 8, ``W`` is 10,440 DFI
clocks. The longest wait measured in the testbench's saturated random traffic
at that set was about 1,000 clocks.

Note that a small ``AGE_LIMIT`` costs bandwidth. When most queued entries are
aged, the forced entries take turns between reads and writes one at a time and
each turn pays a bus turnaround, so ``AGE_LIMIT`` is best set well above the
waits of normal traffic (the two-to-one figure below uses 64).

An urgent write needs no age. It is forced as soon as it is ready, so a read
that waits on it is not held up by the watermarks or by reads that are always
ready.

Events and status
-----------------

.. list-table::
   :header-rows: 1

   * - Output
     - Meaning
   * - ``sched_regs_event.read``, ``.write``, ``.activate``
     - Pulse with each RD, each WR or MASK WRITE (one per command), each ACT
   * - ``sched_regs_event.row_hit``
     - Pulse with each column command of an entry whose row this scheduler did
       not open for it
   * - ``sched_regs_event.refresh``
     - Pulse with each REF
   * - ``sched_maint_bank_pending``
     - A queued entry targets the bank, registered
   * - ``sched_maint_busy``
     - A queued entry exists, registered

Verification
------------

The unit testbench (``dv/dmc/sched/tb_dmc_sched.sv``) feeds the scheduler from
a behavioural stand-in of the channel queue. The stand-in keeps its entries
with their hazards against older entries of the same line (and of the same
port and ID for reads), clears a hazard when the entry depended on sends its
last command, and registers the view as the queue does. Like the dispatcher,
it queues a read only while the read's port holds fewer than 10 return lines
(its queued reads and the issued reads whose line it has not taken), and each
port takes the line of a read 20 to 40 clocks after the read. Stand-ins of the
maintenance unit and the sequencer hold their requests until the acknowledge.

An independent checker in the testbench keeps the time of every command and
checks every rule of the specification's timing table, the bank state each
command needs, the command and fields of every issue report, the write forms
above, the order of reads of one port and ID, the return lines of each port
and the event pulses. The bound checker (``lnd_dmc_sched_chk``, bound by
``lnd_dmc_sched_bind``) checks the same timing rules from its own timestamps,
one command per clock, acknowledges only with their command, nothing but
sequencer requests picked while held, and a forced entry held with its
direction until its last command is reported.

The run covers random traffic with maintenance at the 4266 set, a slow set and
four random sets (every field between 1 and a few times its usual value,
without the relations of a real part), the longest wait against ``W`` at three
sets, an urgent write below the low watermark under reads that are always
ready, back-to-back row hits and activates, partial writes, a stopped channel,
the sequencer's commands with hold and power-down, maintenance requests of
every kind raised while held, MRW, ZQCAL and SRE straight after the precharge
of open pages, idle closes, a normal refresh that row hits to its bank keep
back until it is late, against its bound, and a port that takes no read data
while its queued reads, the other ports and the writes go on and the queues
drain. It
prints these figures for information (seeds 1 to 5):

.. list-table::
   :header-rows: 1

   * - Traffic, 4 ports, lines taken 20 to 30 clocks after the read
     - Data-bus use
   * - Sequential row-hit reads, 4266 set, no refresh
     - 100% of peak
   * - Uniform random reads over 8 banks, 4266 set
     - 68% to 70% of peak
   * - Uniform random reads, slow set
     - 99.8% of peak
   * - Random reads and full-line writes, two to one, 4266 set,
       ``AGE_LIMIT`` 64
     - 47% to 52% of peak

Synthesis of ``lnd_dmc_sched`` alone at the ASAP7 slow corner with a 1.875 ns
clock, inputs arriving 150 ps after the edge and outputs needed 375 ps before
it, meets timing with 14 ps to spare (about 20,200 cells and 2,890 square
micrometres). The longest paths run from the queue's view through the choice
to the open row of a bank, at about 32 cells, so the pick is deeper than 13
gate levels and is the first place to cut if the layout falls short.
