DRAM controller interface
=========================

The DRAM controller ``lnd_dmc`` takes the four memory-side AXI4 masters of the
cache and drives two 16-bit LPDDR4/LPDDR4X channels (A and B) through one DFI
interface per channel at a 1:4 clock ratio. Each 64-byte line is one BL32
access on one channel. Software programs up to four frequency sets (F0 to F3)
and switches between them while traffic runs.

This document specifies what you see at the ports and registers. Every number
that a testbench needs is given here once.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Description
   * - ``aclk``
     - AXI ports, APB and ``irq``. 384 MHz in the reference flow.
   * - ``aresetn``
     - Active-low asynchronous reset of the ``aclk`` domain, released
       synchronously inside the block.
   * - ``core_clk``
     - DFI clock of both channels, one quarter of the DRAM clock (533 MHz at
       LPDDR4X-4266). The PHY changes its period during a frequency switch.
   * - ``core_rst_n``
     - Active-low asynchronous reset of the ``core_clk`` domain.

The two clocks are asynchronous. Every signal between them passes one of four
crossing wrappers: an asynchronous FIFO (``lnd_cdc_fifo``), a two-flop
synchronizer (``lnd_cdc_sync``), a request and acknowledge handshake
(``lnd_cdc_handshake``) or the crossing reset handshake (``lnd_cdc_reset``).
Each domain sees the other domain's reset only through synchronizers on its
own clock. A reset of either domain doubles no request or response and takes
none from stale storage, whichever of these synchronizers resolves first.

.. list-table:: Crossings
   :header-rows: 1

   * - Group
     - Direction
     - Wrapper
     - Depth
   * - Read address of a port, one per port and channel
     - ``aclk`` to ``core_clk``
     - FIFO
     - 8
   * - Write line packet of a port (512 data bits, 64 strobes, header)
     - ``aclk`` to ``core_clk``
     - FIFO
     - 4
   * - Read line of a port
     - ``core_clk`` to ``aclk``
     - FIFO
     - 4
   * - Write response of a port
     - ``core_clk`` to ``aclk``
     - FIFO
     - 8
   * - Register access
     - both
     - handshake
     - 1
   * - ``irq``, port purge request and done
     - one way each
     - synchronizer
     - 1
   * - Crossing reset request, acknowledge and ``core_clk`` reset state
     - both
     - reset handshake
     - 1

AXI4 slave ports
----------------

The four ports are identical. Each signal of the table is an array indexed by
port (``s_axi_awvalid[port]``).

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``s_axi_aw*``: ``valid``, ``ready``, ``id``, ``addr``, ``len``,
       ``size``, ``burst``, ``lock``, ``cache``, ``prot``, ``qos``, ``region``
     - ``id`` 6, ``addr`` 40
     - Write address
   * - ``s_axi_w*``: ``valid``, ``ready``, ``data``, ``strb``, ``last``
     - ``data`` 256
     - Write data
   * - ``s_axi_b*``: ``valid``, ``ready``, ``id``, ``resp``
     -
     - Write response
   * - ``s_axi_ar*``: as ``aw``
     -
     - Read address
   * - ``s_axi_r*``: ``valid``, ``ready``, ``id``, ``data``, ``resp``, ``last``
     -
     - Read data

``AxCACHE``, ``AxPROT``, ``AxQOS`` and ``AxREGION`` are ignored. An exclusive
access (``AxLOCK`` set) is treated as a normal access and answered OKAY, never
EXOKAY. There are no user signals.

Bursts
~~~~~~

A burst is served when every byte it addresses lies in one 64-byte line. INCR
and WRAP bursts of any size up to 256 bits and any length that keeps them in
their line are served. A FIXED burst of one beat is served like INCR, and a
longer FIXED burst is refused. Reads return the addressed byte lanes of each
beat as AXI4 defines them for narrow and unaligned transfers. Writes take
the byte strobes of each beat as given, and a burst whose strobes are all zero
is still a write of the line with no byte changed.

A burst is answered without any DRAM access in these cases, checked in this
order:

.. list-table::
   :header-rows: 1

   * - Case
     - Response
   * - First address outside the DRAM window
     - DECERR
   * - Burst that leaves its line, a FIXED burst of more than one beat, or a
       WRAP burst whose length is not 2, 4, 8 or 16
     - SLVERR
   * - Request to a channel stopped by a read-data time-out
     - SLVERR

A refused read returns ``len + 1`` beats with the error response and RLAST on
the last. A refused write takes all its W beats and returns one B. The error
answer of a read waits until every earlier read of its ID has returned, and
the error answer of a write waits until every earlier write of the port has
its B.

Address mapping
~~~~~~~~~~~~~~~

The DRAM window starts at a base address aligned to its size. ``CONFIG.ROW17``
selects 2 GiB per channel (17 row bits, window of 4 GiB) or 1 GiB per channel
(16 row bits, window of 2 GiB). ``CONFIG.WINDOW_BASE`` holds address bits
``[39:31]`` of the base. With 16-bit rows an address is in the window when
``a[39:31] == WINDOW_BASE``. With 17-bit rows it is in the window when
``a[39:32] == WINDOW_BASE[8:1]``.

.. list-table:: Place of line address ``a[39:6]`` in the DRAM
   :header-rows: 1

   * - Field
     - Bits
   * - Channel (0 is A)
     - ``a[6] ^ a[12] ^ a[17] ^ a[22]``
   * - Column of the line (BL32 column ``C[9:5]``)
     - ``a[11:7]``
   * - Row
     - ``a[30:15]``, or ``a[31:15]`` with ``ROW17``
   * - Bank
     - ``a[14:12] ^ row[2:0]``

Within a line, byte ``k`` (0 to 63) is carried in BL32 beat ``k / 2`` on byte
lane ``k % 2`` of the channel. A BL16 access moves the half ``C[4]`` of the
line: bytes 0 to 31 (``C[4] = 0``) or 32 to 63. The lowest column bits
``C[3:0]`` are zero in every command.

Ordering
~~~~~~~~

Each channel queue is the point at which requests to its lines are ordered.
A read returns, for each byte, the data of the last write to that byte that
the same channel queue accepted before it accepted the read. The channel
queue accepts a write before it returns the write's B (early B), so a read
whose AR handshake comes after the B of a write to the same bytes returns
that write's data or a later one.

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Reads of one port and one ID
     - R returns whole bursts in AR order, also when they go to different
       channels. A read waits at the AR handshake while its ID has reads
       outstanding in the other channel
   * - Writes of one port
     - B returns in the order of the write bursts (W order)
   * - Writes of one port to one line
     - Applied in W order, whatever their IDs
   * - Reads and writes of different IDs of one port, and requests of
       different ports
     - Order is free, except as the next rows state
   * - Write, then read of the same line, the read's AR after the write's B
     - The read returns the write's data, or that of a later write
   * - Two writes to one line, the second AW after the first's B, any ports
     - The second write's bytes win
   * - A read and a write to one line in flight together
     - The read returns either the old or the new data of each byte, decided
       by the order in which the channel queue accepts them
   * - A partial write followed by a full-line write to the same line
     - Both are written in that order; a queued write is never replaced or
       merged
   * - A read and a write to one line accepted by one channel queue in the
       same clock
     - The write is taken first, so the read returns its data

Responses
~~~~~~~~~

R returns each line read as two beats with RLAST on the second, for a burst of
two full beats. Read data the DRAM could not deliver (see Errors) returns
SLVERR with data zero. Writes return OKAY, or SLVERR as stated under Errors.

Every port can have up to 64 reads and 16 writes outstanding. Each port has
its own return buffer of 10 lines in each channel. A read enters its channel
queue only with a line of that buffer reserved for it, and it waits in the
port's AR crossing of that channel until a line is free. A port whose master
holds RREADY low therefore stalls only its own reads. Every read that a
channel queue holds can issue as the DRAM timing allows, so no request of
another port waits for the held port's master.

DFI
---

Each channel has its own DFI interface on ``core_clk``, indexed by channel.
A DFI clock carries four DRAM clock phases (0 to 3).

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Description
   * - ``dfi_reset_n``
     - 1
     - DRAM RESET_n
   * - ``dfi_cke``
     - 4
     - CKE of each phase
   * - ``dfi_cs``
     - 4
     - CS of each phase
   * - ``dfi_address``
     - 4 x 6
     - CA[5:0] of each phase
   * - ``dfi_wrdata_en``
     - 1
     - Write data word valid in this DFI clock
   * - ``dfi_wrdata``
     - 128
     - Eight beats of 16 bits, beat 0 in bits ``[15:0]``
   * - ``dfi_wrdata_mask``
     - 16
     - One bit per byte, set to mask the byte (DM); zero except for MASK
       WRITE
   * - ``dfi_rddata_en``
     - 1
     - A read data word is due from the DRAM in this DFI clock
   * - ``dfi_rddata``, ``dfi_rddata_valid``
     - 128, 1
     - Read data word from the PHY
   * - ``dfi_init_start``, ``dfi_frequency``
     - 1, 5
     - Start of the PHY's initialization or frequency change, and the
       frequency code of the target set
   * - ``dfi_init_complete``
     - 1
     - PHY ready; the PHY drops it to answer ``dfi_init_start`` and raises it
       when the new clock runs
   * - ``dfi_phyupd_req``, ``dfi_phyupd_ack``
     - 1, 1
     - PHY update request and its acknowledge
   * - ``dfi_ctrlupd_req``, ``dfi_ctrlupd_ack``
     - 1, 1
     - Controller update request and its acknowledge

Commands
~~~~~~~~

The controller issues at most one command per DFI clock and per channel, always
starting at phase 0. A command of two DRAM clocks uses phases 0 and 1, and one
of four clocks uses phases 0 to 3. Every other phase is a deselect (CS low).
In the first clock of each pair CS is high, in the second it is low. A bit
marked V is driven low.

.. list-table:: Command encoding, CA[5:0] with CA0 first
   :header-rows: 1

   * - Command
     - Clock 1 (CS high)
     - Clock 2 (CS low)
     - Clocks 3 and 4
   * - ACT (activate)
     - 1, 0, R12, R13, R14, R15
     - BA0, BA1, BA2, R16, R10, R11
     - 1, 1, R6, R7, R8, R9 and R0 to R5
   * - RD (read)
     - 0, 1, 0, 0, 0, BL
     - BA0, BA1, BA2, V, C9, AP=0
     - CAS-2: 0, 1, 0, 0, 1, C8 and C2 to C7
   * - WR (write)
     - 0, 0, 1, 0, 0, BL
     - BA0, BA1, BA2, V, C9, AP=0
     - CAS-2 as for RD
   * - MWR (mask write, BL16)
     - 0, 0, 1, 1, 0, 0
     - BA0, BA1, BA2, V, C9, AP=0
     - CAS-2 as for RD
   * - MRW (mode-register write)
     - 0, 1, 1, 0, 0, OP7
     - MA0 to MA5
     - MRW-2: 0, 1, 1, 0, 1, OP6 and OP0 to OP5
   * - MRR (mode-register read)
     - 0, 1, 1, 1, 0, V
     - MA0 to MA5
     - CAS-2 with C8 to C2 zero
   * - PRE (precharge)
     - 0, 0, 0, 0, 1, AB
     - BA0, BA1, BA2, V, V, V
     - none
   * - REF (refresh)
     - 0, 0, 0, 1, 0, AB
     - BA0, BA1, BA2, V, V, V
     - none
   * - SRE (self-refresh entry)
     - 0, 0, 0, 1, 1, V
     - V
     - none
   * - SRX (self-refresh exit)
     - 0, 0, 1, 0, 1, V
     - V
     - none
   * - MPC (ZQCAL START or LATCH)
     - 0, 0, 0, 0, 0, OP6
     - OP0 to OP5
     - none

BL is 1 for BL32 and 0 for BL16. AB is 1 for all banks. The MPC operands are
``0x4F`` for ZQCAL START and ``0x51`` for ZQCAL LATCH.

CKE is held at one value in all four phases of a DFI clock. It falls in the
DFI clock after a power-down entry is decided, and at most four DFI clocks
after the later SRE of the two channels, with only deselects in between. It
rises in the DFI clock of a power-down exit, before any further command.

Data
~~~~

For a write command in DFI clock ``t``, ``dfi_wrdata_en`` is high from DFI
clock ``t + WL`` for four clocks (BL32) or two (BL16), with the data of the
line in beat order. For a read or MRR command in clock ``t``, ``dfi_rddata_en``
is high from clock ``t + RL`` for four clocks (BL32) or two (BL16 and MRR).
The PHY returns the data words in the order of the read commands at its own
fixed read latency, which you program as ``RDLAT_MAX``: each word comes
``RDLAT_MAX`` DFI clocks after the clock of its ``dfi_rddata_en``. DFI read
data carries no tag, so the latency must be exact. A word that comes later,
or not at all, is a read-data time-out (see Errors), and the next word is then
never taken in its place. An MRR returns the register value on DQ[7:0] of its
first beat, and the controller ignores the rest of its data.

``WL`` is 2 to 30, ``RL`` is 1 to 30, and ``RL + RDLAT_MAX`` is at most 120.

MASK WRITE sends the whole half with ``dfi_wrdata_mask`` set on the bytes whose
strobe is clear.

Writes are sent as follows:

.. list-table::
   :header-rows: 1

   * - Strobes of the line
     - Commands
   * - All 64 set
     - One WR BL32
   * - A half with all 32 set
     - WR BL16 of that half
   * - A half with some set
     - MWR of that half
   * - A half with none set
     - nothing for that half

Timing rules
------------

The scheduler keeps the rules below, each a minimum distance in DFI clocks from
the clock of the first command to the clock of the second. Every value comes
from the active frequency set's registers (see Registers). A command outside
this table needs no spacing beyond one command per DFI clock.

.. list-table::
   :header-rows: 1

   * - Field
     - From
     - To
   * - ``RCD``
     - ACT
     - RD, WR, MWR of the same bank
   * - ``RP_PB``
     - PRE of a bank
     - ACT or REF per bank of that bank, and SRE, MRW and MPC
   * - ``RP_AB``
     - PRE all banks
     - ACT, REF, SRE, MRW and MPC
   * - ``RAS``
     - ACT
     - PRE of the same bank, or PRE all banks
   * - ``RC``
     - ACT
     - ACT of the same bank
   * - ``RRD``
     - ACT or REF per bank
     - ACT of another bank
   * - ``FAW``
     - the fourth-last ACT
     - ACT
   * - ``CCD``
     - RD, WR, MWR or MRR of BL16 (twice ``CCD`` after BL32)
     - RD, WR, MWR or MRR
   * - ``CCDMW``
     - MWR
     - MWR of the same bank
   * - ``RTW``
     - RD, MRR
     - WR, MWR
   * - ``WTR``
     - WR, MWR
     - RD, MRR
   * - ``RTP``
     - RD
     - PRE of the same bank, or PRE all banks
   * - ``WR_PRE``
     - WR, MWR
     - PRE of the same bank, or PRE all banks
   * - ``RFC_AB``
     - REF all banks
     - any command
   * - ``RFC_PB``
     - REF per bank
     - ACT of the same bank
   * - ``PBR2PBR``
     - REF per bank
     - REF per bank
   * - ``MRW``
     - MRW
     - any command
   * - ``MRR``
     - MRR
     - any command
   * - ``XP``
     - power-down exit (CKE rises)
     - any command
   * - ``CKE``
     - CKE change
     - the next CKE change
   * - ``SR``
     - SRE
     - SRX (its CKE rise counts from SRE too)
   * - ``XSR``
     - SRX
     - any command
   * - ``ZQCAL``
     - ZQCAL START
     - ZQCAL LATCH
   * - ``ZQLAT``
     - ZQCAL LATCH
     - any command
   * - ``FC``
     - MRW of MR13 that changes FSP-OP
     - any command; counted in clocks of the target set from the rise of
       ``dfi_init_complete``, or in clocks of the active set from the MRW if
       the switch is abandoned

A bank is precharged before ACT of another row, before REF per bank of it and
before SRE, MRW, MPC and REF all banks. MRR is legal in any bank state.

Refresh
-------

The refresh debt counts refresh intervals owed to a channel, in eighths of
tREFI. It rises by one every ``REFI / 8`` DFI clocks of the active set, scaled
by the rate that MR4 reports, and falls by one for each REF per bank and by
eight for each REF all banks. It never leaves the range -64 to +64 (eight
intervals either way), through power-down, self-refresh and frequency
switches. It does not rise in self-refresh, where the device refreshes
itself. The eighth in progress when the active set or the MR4 rate changes, or
when self-refresh starts, may be counted in either set's terms or dropped.

The refreshes, ZQ calibrations and MR4 reads that the debt and the intervals
call for, and ``MR_CMD`` commands, are issued only in Normal. None is issued
from the start or acceptance of an operation, or the sight of a PHY update
request, until Normal resumes. One that falls due meanwhile waits, and the debt
still stays in range, because power-down is entered only with no refresh due
and left when one falls due, a switch and an update pay the debt themselves,
the PHY keeps updates within the length given under PHY and controller
updates, and the debt does not rise in self-refresh.

``CONFIG.REFRESH_ALL_BANK`` chooses REF all banks. Otherwise the controller
refreshes one bank at a time in bank order. A refresh waits while its bank
has queued work and the debt is below +48, and is pulled in while the channel
is idle and the debt is above -56. At +48 it goes ahead of all traffic to its
bank.

.. list-table:: Refresh interval against MR4 OP[2:0]
   :header-rows: 1

   * - MR4 rate
     - Interval
   * - 0 to 3
     - ``REFI``
   * - 4
     - ``REFI / 2``
   * - 5 to 7
     - ``REFI / 4``

Each channel reads MR4 by MRR every ``MR4_INTERVAL`` x 64 DFI clocks. A poll
that still waits when the next one falls due is not repeated. A rate
above ``MR4_LIMIT`` sets ``IRQ_STATUS.MR4_HOT``. MRR data never reaches a
port.

Operations
----------

The sequencer runs both channels together. Its state is in ``STATUS.STATE``.

.. list-table::
   :header-rows: 1

   * - State
     - Code
     - Meaning
   * - Reset
     - 0
     - After ``core_rst_n``; RESET_n and CKE low, requests wait in the queues
   * - Init
     - 1
     - Initialization running
   * - Normal
     - 2
     - Traffic runs
   * - PowerDown
     - 3
     - CKE low, banks as they were
   * - SelfRefresh
     - 4
     - SRE issued, CKE low
   * - Switch
     - 5
     - Frequency switch running
   * - PhyUpdate
     - 6
     - PHY update, controller update or channel recovery running

Initialization
~~~~~~~~~~~~~~

You program the boot frequency set and ``CONFIG``, then write
``CTRL.INIT_START``. The boot set is the set named by ``SWITCH.TARGET``. The
sequencer then takes these steps in order, each wait from the registers:

1. Drive ``dfi_init_start`` with the boot set's ``DFI_FREQ`` until the PHY
   drops and raises ``dfi_init_complete``. The PHY must drop it within
   ``INIT_RESPONSE`` DFI clocks; without that answer ``IRQ_STATUS.PHY_FAIL``
   is set and the state goes back to Reset. A ``dfi_init_complete`` that is
   already low counts as dropped. The boot set becomes active when the PHY
   raises ``dfi_init_complete``, so the later steps run on its timing.
2. Hold RESET_n low for ``INIT_WAIT.RESET`` x 64 DFI clocks, then raise it.
3. Wait ``INIT_WAIT.CKE`` x 64 DFI clocks, then raise CKE, then wait ``XSR``.
4. MRW MR13 with FSP-OP and FSP-WR 0 and VRCG 0, then MR1, MR2, MR3, MR11,
   MR12, MR14 and MR22 of the boot set.
5. ZQCAL START, wait ``ZQCAL``, ZQCAL LATCH.
6. Enter Normal and set ``IRQ_STATUS.INIT_DONE``.

A new initialization keeps the refresh debt. ``INIT_RESPONSE`` bounds only
the drop of ``dfi_init_complete``. A PHY that
drops it and never raises it again leaves the sequencer waiting.

Power-down and self-refresh
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The channels enter power-down after ``POWER_IDLE.PD`` DFI clocks with every
queue empty and nothing in flight (0 disables it), and leave it when a request
arrives or the refresh debt is above zero. ``CKE`` and ``XP`` hold across
it. ZQ calibration, MR4 reads and software mode-register commands that fall
due in power-down wait until the channels leave it.

Self-refresh is entered after ``POWER_IDLE.SR`` x 256 idle DFI clocks (0
disables it) or by ``CTRL.SR_ENTER``, and left when a request arrives or by
``CTRL.SR_EXIT``. Entry precharges all banks and issues SRE, then lowers CKE.
Exit raises CKE, waits ``XP``, issues SRX, waits ``XSR``, and calibrates ZQ.
``STATUS.STATE`` reads SelfRefresh from the start of the entry to the end of
the exit's ZQ calibration, and the refresh debt does not rise in that time.

Frequency switch
~~~~~~~~~~~~~~~~

You write ``SWITCH.TARGET`` and ``SWITCH.START``. A switch to the active set
completes at once (``IRQ_STATUS.SWITCH_DONE``). A switch that cannot start is
refused (see Refused operations). A switch requested during a PHY update
taken in PowerDown starts when the update ends. During one taken in Normal
(state PhyUpdate) it is refused. Otherwise the sequencer takes these steps,
with the AXI ports accepting requests into the queues throughout:

1. Stop taking queued work, let issued commands and their data finish.
2. Precharge all banks.
3. Issue REF all banks until the debt is zero or below.
4. MRW MR13 with FSP-WR the inactive set point, FSP-OP unchanged and VRCG 1.
5. MRW MR1, MR2, MR3, MR11, MR12, MR14 and MR22 of the target set.
6. MRW MR13 with FSP-OP and FSP-WR the new set point and VRCG 1. tFC starts.
7. Drive ``dfi_init_start`` with the target's ``DFI_FREQ``. The PHY drops
   ``dfi_init_complete`` (limit ``INIT_RESPONSE``), changes the clock and
   raises it. The target set becomes active with the new clock.
8. Wait ``FC`` DFI clocks of the target set from the rise, issuing only
   deselects.
9. Issue REF all banks on each channel whose debt is above zero, until it is
   zero or below.
10. MRW MR13 with VRCG 0.
11. ZQCAL START, wait ``ZQCAL``, ZQCAL LATCH, wait ``ZQLAT``.
12. Resume traffic and set ``IRQ_STATUS.SWITCH_DONE``.

CKE stays high with deselects while the clock changes. The PHY must finish
the clock change within the device's tFC, counted from the MR13 write of step
6. A switch or self-refresh entry requested in PowerDown first leaves
power-down (CKE high, then ``XP``). The device never runs a
clock on a set point programmed for another set, because FSP-OP moves in step
6 before the clock moves in step 7.

If the PHY does not drop ``dfi_init_complete`` within ``INIT_RESPONSE`` DFI
clocks, the switch is abandoned: ``dfi_init_start`` falls, and after ``FC`` of
the active set from step 6 the sequencer writes MR13 with FSP-OP and FSP-WR
the old set point and VRCG 1, waits ``FC`` of the active set, writes MR13 with
VRCG 0 and resumes on the old set, with ``IRQ_STATUS.PHY_FAIL`` set. An
abandoned switch sets ``PHY_FAIL`` and leaves ``SWITCH_DONE`` clear, whether
the PHY did not answer or a PHY update abandoned it. ``INIT_RESPONSE`` must be below ``FC`` of
the active set.

MR13 is written with FSP-OP in OP[7], FSP-WR in OP[6] and VRCG in OP[3], all
other bits zero. The two set points alternate: each switch writes the set
point that is not in use. The device tells the set points apart by their MR2
value, so every set must have its own MR2.

PHY and controller updates
~~~~~~~~~~~~~~~~~~~~~~~~~~

When the PHY raises ``dfi_phyupd_req`` on either channel, the sequencer stops
issuing on both channels. Commands picked before the request is seen still go,
at most two DFI clocks after it. After that, until the update ends, only the
commands of the debt pay-down below are issued. The sequencer waits until no
read data is due and no write data is left to send, pays down the refresh
debt, and raises ``dfi_phyupd_ack`` of that channel. It holds acknowledge until the PHY
drops the request, then resumes. It does this from every state. From the clock
in which a request is seen until the update ends, ``dfi_init_start`` stays
low. ``STATUS.STATE`` shows PhyUpdate for an update taken in Normal, and keeps
the running operation's state for one taken during it.

The PHY must drop ``dfi_phyupd_req`` within 32 eighths of the refresh interval
in force after ``dfi_phyupd_ack`` rises, which is four intervals at any MR4
rate (2,080 DFI clocks at LPDDR4X-4266 with MR4 at rate 5 to 7). The debt then
stays in range through the update, whatever it was when the request came,
because an acknowledge rises only while the debt of both channels is at most
+24. Before it acknowledges, the sequencer precharges all banks of each
channel whose debt is above +23 and issues REF all banks to that channel, in
either refresh mode, until its debt is +23 or below. A request that arrives
while the other channel's update is acknowledged is acknowledged at once if
the debt allows, and otherwise after that update has ended and the debt is
paid. In Reset, Init and SelfRefresh the debt does not rise, and the
acknowledge does not wait for it.

Where no refresh can go, a pay-down first lets the running operation reach a
point where one can. A request in PowerDown is acknowledged there unless the
debt needs paying, in which case the channels first leave power-down and the
state becomes Normal and then PhyUpdate. During a switch, from the MR13 write
of step 6 to the end of the FC wait that follows the clock change, or the end
of the abandon path's second FC wait, the switch or the abandon path runs on
to that point before the debt is paid. An update that ends in those steps can
leave the debt at +57, so the rest of them must take at most 7 eighths of the
interval in force. With ``FC`` at 250 ns, two ``FC`` waits and the mode
register writes take about 5 eighths of the shortest interval (REFI / 4), and
you must keep ``FC`` of every set within that bound.

The acknowledge follows the request within ``RL + RDLAT_MAX + 8`` DFI clocks
of the active set plus the command in progress (at most ``RFC_AB`` in Normal,
at most ``FC`` during a switch). A pay-down adds ``RAS + RP_AB + 8`` for the
precharge and ``RFC_AB + 8`` for each round of REF all banks, which goes to
every channel above +23 in the same DFI clock. Both terms count the pay-down's
own steps as well as the device's waits. Each of its requests is raised a
clock after it may be, the refresh waits until the banks read closed, and the
debt is read again four clocks after each REF all banks. There are at most nine rounds
while ``RFC_AB + 8`` is at most three eighths of the interval in force. It
also adds the power-down exit, or the rest of a switch's clock change up to the
end of its FC wait (at most two ``FC`` and two ``MRW``). At
LPDDR4X-4266 (``RFC_AB`` 150, ``RAS`` 23, ``RP_AB`` 12, ``RL`` 9,
``RDLAT_MAX`` 6) the acknowledge of a request in Normal or PowerDown
therefore comes within 1,638 DFI clocks of the request.

A request seen during a switch before ``dfi_init_start`` rises pauses it, and
the switch continues at the step where it stopped when the update ends, unless
the MR13 write of step 6 has already gone to either channel, in which case the
switch is abandoned and the update acknowledged as for a request that arrives
before the PHY drops ``dfi_init_complete``. A request that arrives while
``dfi_init_start`` is high and before the PHY has dropped
``dfi_init_complete`` makes the sequencer abandon the switch as above, and it
then acknowledges the update. A request that arrives after the drop also
lowers ``dfi_init_start``. The sequencer waits for the rise of
``dfi_init_complete``, finishes the clock change and then acknowledges, so the
PHY's clock change is added to the acknowledge time.

The controller raises ``dfi_ctrlupd_req`` every ``CTRLUPD_INTERVAL`` x 64 DFI
clocks (0 disables it), after it has stopped issuing, drained the bus and paid
down the debt as for a PHY update, and drops it when the PHY has raised and
dropped ``dfi_ctrlupd_ack``, or after ``INIT_RESPONSE`` DFI clocks without an
acknowledge. The PHY must drop ``dfi_ctrlupd_ack`` within 32 eighths of the
interval in force after ``dfi_ctrlupd_req`` rises. Controller updates do not
run in power-down or self-refresh.

Refused operations
~~~~~~~~~~~~~~~~~~

An operation that cannot start sets ``IRQ_STATUS.REFUSED`` and changes
nothing. The table lists the states in which each operation is taken.

.. list-table::
   :header-rows: 1

   * - Operation
     - Taken in
   * - ``CTRL.INIT_START``
     - Reset, Normal, PowerDown (a new initialization)
   * - ``SWITCH.START``
     - Normal, PowerDown
   * - ``CTRL.SR_ENTER``
     - Normal, PowerDown
   * - ``CTRL.SR_EXIT``
     - SelfRefresh, its entry steps included
   * - ``CTRL.RECOVER``
     - Normal, PowerDown
   * - ``MR_CMD.GO``
     - Normal, while ``STATUS.MR_BUSY`` is clear

An operation is also refused while another accepted operation waits to start.
If one write sets several operation bits, the first of initialization,
switch, recovery, self-refresh entry and self-refresh exit that the state
takes is taken, and the others are refused.

Errors
------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Burst that leaves its line
     - SLVERR, no DRAM access
   * - Address outside the DRAM window
     - DECERR, no DRAM access
   * - A read data word not returned ``RDLAT_MAX`` DFI clocks after its
       ``dfi_rddata_en`` clock (late or lost)
     - The channel stops issuing, ignores read data for ``RL + RDLAT_MAX + 8``
       DFI clocks, answers every outstanding and queued read SLVERR, and logs
       the first in ``ERR_LOG``. ``STATUS.STOPPED`` and
       ``IRQ_STATUS.RD_TIMEOUT`` are set. New requests to the channel are
       answered SLVERR until ``CTRL.RECOVER`` (a controller update) or a new
       initialization. Writes queued before the stop stay queued and are
       written after recovery. A write that waits for room in the queue when
       the channel stops is a new request and is answered SLVERR
   * - PHY does not answer ``dfi_init_start``
     - ``IRQ_STATUS.PHY_FAIL``; a switch is abandoned with the old set kept
   * - Register access while ``core_clk`` is in reset
     - PSLVERR, PRDATA zero
   * - Write to a register of the active frequency set outside the Reset
       state, or of the set being started during Init or Switch
     - PSLVERR, no change
   * - Write to ``CONFIG`` outside the Reset state
     - PSLVERR, no change
   * - Read or write of an unmapped offset
     - PSLVERR, PRDATA zero
   * - MR4 rate above ``MR4_LIMIT``
     - ``IRQ_STATUS.MR4_HOT``; refresh follows MR4

Resets
------

.. list-table::
   :header-rows: 1

   * - Reset
     - Outcome
   * - ``aresetn`` alone
     - The ports, the APB bridge and every crossing reset, the crossings on
       both sides so that no pointer survives. The ``core_clk`` side finishes every write that its queues have
       accepted, and drops the data of every queued or issued read of the
       ports. Registers, DRAM state and the active set are kept. After the
       reset ends, each port holds AWREADY, WREADY and ARREADY low until the
       core side reports that it holds nothing of the port and the bridge has
       read ``CONFIG`` again, which takes a few tens of ``aclk`` cycles plus
       the time to issue the port's queued reads. An APB access after the
       reset waits until the bridge knows the state of the ``core_clk``
       side, and is then taken
   * - ``core_rst_n`` alone
     - Queues, registers and the sequencer reset, and the DRAM needs
       initialization again. From the second or third ``aclk`` edge after
       ``core_rst_n`` falls, the ports hold AWREADY, WREADY and ARREADY low,
       answer every read and write that had crossed with SLVERR, and the
       bridge answers PSLVERR while ``core_clk`` is in reset. After the reset
       ends, once both sides of the crossings have been reset and the bridge
       has read ``CONFIG`` again, the ports accept requests again, and they
       wait in the queues until initialization is done. Requests accepted
       before ``CONFIG`` is written again are decoded with its reset value

No port accepts a transfer while the logic behind it is in reset.

Registers
---------

All registers are 32 bits wide at the offsets below from the block's APB
base. A read of a write-only bit returns zero. Bits that the tables do not
list read as zero. Writes to them and to read-only registers are ignored and
answered OKAY. ``sw/lnd_dmc_regs.h`` gives the
same map for C. Access kinds: RW, RO, W1 (write one to act, reads zero) and
W1C (write one to clear). A static register is written only in the Reset
state. A quasi-static register is written at any time and is used from its
next use on.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x000
     - ``ID`` (RO)
     - ``0x4C4E444D``
   * - 0x004
     - ``VERSION`` (RO)
     - ``0x00000100``
   * - 0x008
     - ``STATUS`` (RO)
     - [2:0] STATE, [5:4] ACTIVE_SET, [8] INITIALIZED, [9] SWITCH_BUSY,
       [13:12] STOPPED (one bit a channel), [16] MR_BUSY
   * - 0x00C
     - ``CTRL``
     - [0] INIT_START (W1), [1] SR_ENTER (W1), [2] SR_EXIT (W1),
       [3] RECOVER (W1)
   * - 0x010
     - ``SWITCH``
     - [1:0] TARGET (RW), [8] START (W1)
   * - 0x014
     - ``IRQ_STATUS`` (W1C)
     - [0] INIT_DONE, [1] SWITCH_DONE, [2] PHY_FAIL, [3] REFUSED,
       [4] RD_TIMEOUT, [5] MR4_HOT, [6] MR_DONE
   * - 0x018
     - ``IRQ_ENABLE`` (RW)
     - same bits; ``irq`` is high while any enabled status bit is set
   * - 0x020
     - ``CONFIG`` (RW, static)
     - [8:0] WINDOW_BASE, [12] ROW17, [13] REFRESH_ALL_BANK
   * - 0x024
     - ``WR_MARKS`` (RW, quasi-static)
     - [5:0] HIGH, [13:8] LOW (write queue entries), [25:16] BATCH_BUDGET
       (DFI clocks)
   * - 0x028
     - ``SCHED_LIMITS`` (RW, quasi-static)
     - [9:0] AGE_LIMIT, in units of 8 DFI clocks
   * - 0x02C
     - ``PAGE_IDLE`` (RW, quasi-static)
     - [9:0] DFI clocks a bank stays open with no queued entry for it; 0
       keeps pages open until a conflict or refresh
   * - 0x030
     - ``POWER_IDLE`` (RW, quasi-static)
     - [15:0] PD (DFI clocks), [31:16] SR (units of 256 DFI clocks)
   * - 0x034
     - ``ZQ_INTERVAL`` (RW, quasi-static)
     - [23:0] units of 64 DFI clocks, 0 disables
   * - 0x038
     - ``MR4_INTERVAL`` (RW, quasi-static)
     - [23:0] units of 64 DFI clocks, 0 disables
   * - 0x03C
     - ``CTRLUPD_INTERVAL`` (RW, quasi-static)
     - [23:0] units of 64 DFI clocks, 0 disables
   * - 0x040
     - ``INIT_WAIT`` (RW, quasi-static)
     - [15:0] RESET, [31:16] CKE, units of 64 DFI clocks
   * - 0x044
     - ``PHY_LIMITS`` (RW, quasi-static)
     - [15:0] INIT_RESPONSE (DFI clocks)
   * - 0x048
     - ``MR4_LIMIT`` (RW, quasi-static)
     - [2:0] highest MR4 rate that is not hot; resets to 6
   * - 0x050
     - ``MR_CMD``
     - [5:0] MA, [15:8] OP, [16] WRITE (1 for MRW), [17] CHANNEL, [31] GO
       (W1); refused with REFUSED while MR_BUSY or outside Normal
   * - 0x054
     - ``MR_DATA`` (RO)
     - [7:0] data of the last software MRR
   * - 0x058
     - ``MR4_STATUS`` (RO)
     - [7:0] last MR4 of channel A, [15:8] of channel B
   * - 0x060
     - ``ERR_LOG0`` (RO, bit 31 W1C)
     - [4:0] COLUMN, [7:5] BANK, [24:8] ROW, [28] CHANNEL, [31] VALID
   * - 0x064
     - ``ERR_LOG1`` (RO)
     - [5:0] ID, [9:8] PORT
   * - 0x068
     - ``REFRESH_DEBT`` (RO)
     - [7:0] channel A, [15:8] channel B, signed, in eighths of tREFI
   * - 0x070
     - ``SWITCH_COUNT`` (RO)
     - completed switches
   * - 0x074
     - ``SR_COUNT`` (RO)
     - self-refresh entries
   * - 0x080 + 0x20 x channel
     - ``READS``, ``WRITES``, ``ACTIVATES``, ``ROW_HITS``, ``REFRESHES`` (RO)
     - at +0x0, +0x4, +0x8, +0xC, +0x10; 32-bit counts that wrap. A row hit
       is a RD, WR or MWR whose row was already open when it was picked
   * - 0x100 + 0x40 x set
     - frequency set (RW)
     - see the next table

``READS`` counts RD commands, ``WRITES`` counts WR and MWR commands (a line
sent in halves counts two), and ``REFRESHES`` counts REF commands of either
kind. Counters and the error log reset with ``core_rst_n`` only.

.. list-table:: Frequency set registers, offset from the set's base, DFI clocks
   :header-rows: 1

   * - Offset
     - Name
     - [7:0]
     - [15:8]
     - [23:16]
     - [31:24]
   * - 0x00
     - ``CORE``
     - RCD
     - RP_PB
     - RP_AB
     - RAS
   * - 0x04
     - ``BANK``
     - RC
     - RRD
     - FAW
     - CCD
   * - 0x08
     - ``TURN``
     - CCDMW
     - RTW
     - WTR
     - RTP
   * - 0x0C
     - ``PRECHARGE``
     - WR_PRE
     - RFC_AB
     - RFC_PB
     - PBR2PBR
   * - 0x10
     - ``MISC``
     - MRW
     - MRR
     - XP
     - CKE
   * - 0x14
     - ``POWER``
     - SR
     - XSR
     - ZQLAT
     - RDLAT_MAX
   * - 0x18
     - ``LATENCY``
     - WL
     - RL
     - [20:16] DFI_FREQ
     -
   * - 0x1C
     - ``REFI``
     - [15:0] REFI
     -
     -
     -
   * - 0x20
     - ``ZQ``
     - [15:0] ZQCAL
     -
     - [31:16] FC
     -
   * - 0x24
     - ``MR_A``
     - MR1
     - MR2
     - MR3
     - MR11
   * - 0x28
     - ``MR_B``
     - MR12
     - MR14
     - MR22
     -

Every field resets to zero, so you program a set before you use it. Each
timing field is at least 1. In the Reset state every set can be written,
the boot set included.

Performance
-----------

The figures below are targets at the LPDDR4X-4266 set. Peak data-bus use is
one line per four DFI clocks per channel.

.. list-table::
   :header-rows: 1

   * - Traffic
     - Target
   * - Sequential reads on all four ports, refresh on
     - at least 85% of peak per channel
   * - Uniform random reads
     - at least 55% of peak
   * - Random reads and full-line writes, two to one
     - at least 45% of peak
   * - Unloaded read to an idle bank that meets no refresh of that bank
     - at most 12 DFI clocks and 8 ``aclk`` cycles beyond ``RCD``, ``RL``,
       the burst and the PHY's read latency
   * - Frequency switch
     - at most 200 DFI clocks beyond the drain, the DRAM's waits and the
       PHY's handshake
