DRAM controller sequencer
=========================

The sequencer (``lnd_dmc_seq``) runs the operations of the DRAM controller
that involve both channels at once: initialization, power-down, self-refresh,
the frequency switch, PHY updates, controller updates and channel recovery. It
drives both channels in step, because they share the PHY and ``core_clk``. It
never drives a DFI command pin itself. Every DRAM command it needs goes as a
request to each channel's scheduler (``seq_sched_req``), which issues it once
the active set's timing rules allow and acknowledges it in the clock the
command goes to the DFI unit. The behaviour at the pins is given in the
interface specification, sections Operations, PHY and controller updates,
Errors and Refresh. This note describes how the unit meets it and the choices
the specification leaves open.

Structure
---------

The unit has three modules. The state unit decides which operation runs next,
takes or refuses software requests, times idle periods and answers PHY
updates. The step engine runs one program at a time out of a constant step
table, issuing requests, timing waits and running the DFI handshakes. The
pay-down unit inside it issues the precharges and refreshes that bring the
debt down to a limit.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lnd_dmc_seq``
     - Operation intake and refusals, state, scheduler hold, power-down,
       self-refresh and controller-update timers, PHY update pause, pay-down
       and acknowledge, events
   * - ``lnd_dmc_seq_step``
     - Step table and program counter, scheduler requests, wait and FC timers,
       ``dfi_init_start`` handshake, controller-update handshake,
       ``dfi_reset_n``, set point and active set
   * - ``lnd_dmc_seq_pay``
     - Debt pay-down: precharge all and REF all banks of the channels above
       the limit, and the settle time of the debt
   * - ``lnd_dmc_seq_pkg``
     - Programs, end codes, step kinds, mode-register operands, wait lengths
       and the first step of each program

Every output except ``dfi_init_start``, ``seq_sched_req_valid`` and
``seq_sched_req``, which chooses between the step engine's and the pay-down's
request flops, is a flop. The step table is read
through the registered program counter, so a step costs one clock to enter.
Timers count down, and every compare against a register field is either on a
flop or feeds a flop, which keeps the unit within the ``core_clk`` budget of
1.875 ns at the ASAP7 slow corner.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``cfg``, ``timing``, ``regs_set_mrs``
     - in
     - Configuration, timing of the active set, mode registers and
       ``DFI_FREQ`` of all four sets
   * - ``regs_seq_op``
     - in
     - One-clock operation pulses from ``CTRL`` and ``SWITCH``; the target
       (or boot) set travels with every pulse
   * - ``seq_state``, ``seq_active_set``, ``seq_regs_event``
     - out
     - ``STATUS.STATE``, ``STATUS.ACTIVE_SET`` and the event pulses
       (``init_done``, ``switch_done``, ``phy_fail``, ``refused``,
       ``sr_entered``)
   * - ``seq_sched_req_valid``, ``seq_sched_req``, ``sched_seq_req_ack``
     - out, out, in
     - Command request to each scheduler, held with its payload until that
       scheduler's acknowledge and dropped in the clock after it, or withdrawn
       while a PHY update is open
   * - ``seq_sched_hold``
     - out
     - High whenever the state is not Normal, while an accepted operation
       waits to start, and from the clock after a PHY update request is seen
       until the update ends
   * - ``sched_seq_banks_closed``
     - in
     - All banks precharged; a precharge-all step ends only when it is seen
   * - ``maint_sched_req_valid``
     - in
     - An open maintenance request, which keeps power-down off
   * - ``dfi_seq_idle``, ``dfi_stopped``, ``seq_dfi_recover``
     - in, in, out
     - DFI unit idle and stopped, and the recovery pulse
   * - ``maint_seq_debt``, ``maint_seq_ref_due``
     - in
     - Refresh debt of each channel, and debt above zero
   * - ``queue_seq_empty``, ``disp_seq_pending``
     - in
     - No queued entry, and a request on its way into a queue
   * - ``dfi_reset_n``, ``dfi_init_start``, ``dfi_frequency``,
       ``dfi_init_complete``, ``dfi_phyupd_req``, ``dfi_phyupd_ack``,
       ``dfi_ctrlupd_req``, ``dfi_ctrlupd_ack``
     - out and in
     - DFI control signals of both channels

``maint_sched_req_valid`` is an addition to the port set of the first plan.
Power-down idle time counts only while no maintenance request is open.

Operation
---------

After reset the state is Reset, ``dfi_reset_n`` is low, CKE is low and the
schedulers are held. You start the device with ``CTRL.INIT_START``. Once
initialization is done the state is Normal and the schedulers run the queues.
From Normal the sequencer enters PowerDown or SelfRefresh on its own after the
programmed idle times, and leaves them when a request arrives. Software starts
switches, self-refresh entry and exit, and recovery. The state is Init, Switch,
SelfRefresh, PowerDown or PhyUpdate for as long as the matching program runs,
so the maintenance units, which act only in Normal, never mix their commands
into a program.

The sequencer sends every command to both schedulers in the same clock and a
step ends when both have acknowledged it. The one exception is the pay-down,
whose precharges and refreshes go only to the channels whose debt is above its
limit.

Drain
~~~~~

Every program that needs a quiet bus begins with a drain. The schedulers are
held, and after four clocks of hold (the scheduler's pick and issue stages and
the DFI unit's output stage) the drain ends once both DFI units report idle. A
held scheduler picks only the sequencer's requests, so a maintenance request
that is open when the hold rises is not waited for. The maintenance unit
withdraws it when the state leaves Normal and raises it again when Normal
returns, and one left open by a pending operation waits in Normal until the
hold falls. Maintenance commands therefore never run in any step of a program,
and the debt is kept in range by the programs themselves: power-down is entered
with no refresh due and left when one falls due, a switch pays the debt before
and after the clock change, self-refresh does not count it, and PHY and
controller updates begin with the debt at +23 or below.

Programs
~~~~~~~~

The programs below are the exact step lists of the step table. Waits count
DFI clocks of the active set from the clock the preceding command was
acknowledged. The scheduler adds its own timing rules on top.

.. list-table::
   :header-rows: 1

   * - Program
     - State
     - Steps
   * - Initialization
     - Init
     - handshake with the boot set; wait ``INIT_WAIT.RESET`` x 64; RESET_n
       high; wait ``INIT_WAIT.CKE`` x 64; PDX (CKE high); wait ``XSR``; MRW
       MR13 0x00; MRW MR1, MR2, MR3, MR11, MR12, MR14, MR22 of the boot set;
       ZQCAL START; wait ``ZQCAL``; ZQCAL LATCH; wait ``ZQLAT``; recovery
       pulse if a channel is stopped; Normal with ``init_done``
   * - Reinitialization
     - Init
     - drain; PREA; PDE (CKE low); RESET_n low; then Initialization
   * - Power-down entry, exit
     - PowerDown
     - drain; PDE. Exit: PDX
   * - Self-refresh entry
     - SelfRefresh
     - drain; PREA; SRE; PDE; ``sr_entered``
   * - Self-refresh exit
     - SelfRefresh
     - PDX; wait ``XP``; SRX; wait ``XSR``; ZQCAL START; wait ``ZQCAL``;
       ZQCAL LATCH; wait ``ZQLAT``; Normal
   * - Frequency switch
     - Switch
     - drain; PREA; pay-down to zero; MRW MR13 (FSP-WR to the other point,
       VRCG 1); MRW MR1 to MR22 of the target; MRW MR13 (FSP-OP and FSP-WR to
       the other point, VRCG 1), which starts the FC timer; handshake with the
       target; two clocks; wait ``FC`` of the target; pay-down to zero; MRW
       MR13 (VRCG 0); ZQCAL START; wait ``ZQCAL``; ZQCAL LATCH; wait
       ``ZQLAT``; Normal with ``switch_done``
   * - Abandoned switch
     - Switch
     - wait until ``FC`` has passed since the FSP-OP write; MRW MR13 (old
       FSP-OP and FSP-WR, VRCG 1); wait ``FC``; MRW MR13 (VRCG 0); Normal with
       ``phy_fail``
   * - Controller update
     - PhyUpdate
     - drain; pay-down to +23; drain; controller-update handshake; Normal
   * - Recovery
     - PhyUpdate
     - drain; pay-down to +23; drain; controller-update handshake;
       ``seq_dfi_recover``; Normal

The two set points alternate. The unit keeps the FSP-OP in use, sets it to 0
at initialization and flips it when a switch's clock change completes. MR13
holds FSP-OP in OP[7], FSP-WR in OP[6] and VRCG in OP[3].

Initialization and switch handshake
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The handshake raises ``dfi_init_start`` with the set's ``DFI_FREQ`` on
``dfi_frequency`` and holds both until ``dfi_init_complete`` has dropped and
risen again on both channels. A channel whose ``dfi_init_complete`` is already
low counts as dropped. ``INIT_RESPONSE`` limits the drop: if a channel has not
dropped ``dfi_init_complete`` within that many clocks, ``dfi_init_start``
falls. An initialization then ends in Reset with ``phy_fail``, and a switch
takes the abandon path. The rise has no limit. The active set changes in the
clock after both channels show ``dfi_init_complete`` high again, in the
initialization as in a switch, so the boot set's timing is active for every
initialization step after the handshake. ``dfi_frequency`` keeps its last
value after the handshake.

PHY update
~~~~~~~~~~

A PHY update request on either channel stops the step engine where it is. From
the clock after the request is seen, no new request goes to the schedulers, and
a request still waiting in a scheduler for its timing is withdrawn. A scheduler
that picked the request in the clock the update was seen issues it and
acknowledges it a clock later, and ``seq_sched_req_valid`` shows high with that
acknowledge, which is why this output is not a flop. The engine pauses at the
first point with no request showing, no handshake between the rise of
``dfi_init_start`` and the rise of ``dfi_init_complete``, and no controller
update running. From there the sequencer drains, pays the debt down (see Debt
pay-down) and raises ``dfi_phyupd_ack`` on each channel that requests, holds it
until that request falls, and continues the program where it stopped once no
request and no acknowledge is left. A withdrawn request is raised again, with
the same payload, to the channels that have not acknowledged it, except that a
pay-down decides its next command afresh. Timers keep running while the engine
is paused.

A request seen during a switch after the MR13 write that moves FSP-OP has been
acknowledged on either channel, and before ``dfi_init_start`` rises, abandons
the switch, because the clock change could otherwise end more than tFC after
that write. The engine pauses at the abandon path's first step, acknowledges
the update and takes the path once the update ends. A channel whose FSP-OP
write was withdrawn still receives the MR13 writes of the old set point, and
the FC wait counts from the last FSP-OP write acknowledged. A request seen
earlier in a switch only pauses it.

The state becomes PhyUpdate only when the update starts in Normal. In every
other state, Reset included, the state is kept, so that a switch, for example,
still shows Switch and keeps its target set protected.

A request that arrives while ``dfi_init_start`` is high and before both
channels have dropped ``dfi_init_complete`` ends the handshake: a switch is
abandoned and the update is acknowledged at the abandon path's first step, and
an initialization raises ``dfi_init_start`` again once the update is over. A
request that arrives after the drop lowers ``dfi_init_start`` in the same
clock, the engine still waits for the rise, and the update is acknowledged
after it. ``dfi_init_start`` is the flop of the step engine gated by the
requests, so that a start raised in the clock a request arrives never meets it
at the PHY.

The schedulers are held from the clock after the request is seen, also when a
program ends in that clock, so no queue work, maintenance or idle close is
picked after it. The acknowledge comes about seven clocks plus the drain after
the request, plus the command in progress and the pay-down.

Controller update and recovery
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``CTRLUPD_INTERVAL`` x 64 clocks after initialization, and every interval
after that, a controller update falls due. In Normal it starts at once: the
schedulers are held and the bus drains, so an update never waits for traffic to
stop by itself. An update that falls due in PowerDown or SelfRefresh waits for
the next return to Normal. The handshake raises ``dfi_ctrlupd_req`` on both
channels and drops it on each channel once that channel's
``dfi_ctrlupd_ack`` has risen and fallen. A channel that does not raise its
acknowledge within ``INIT_RESPONSE`` clocks has its request dropped, and no
error is reported.

``CTRL.RECOVER`` runs the same handshake and then pulses
``seq_dfi_recover``, which releases every stopped channel.

Power-down and self-refresh
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Power-down is entered after ``POWER_IDLE.PD`` consecutive clocks in Normal
with every queue empty, no request at the dispatcher, both DFI units idle, no
maintenance request open and no refresh due. It is left when a request
arrives, a channel's debt goes above zero, an operation is accepted or the
self-refresh idle time is reached. ZQ calibration and MR4 polls that fall due
in power-down wait for the next exit, because the maintenance units report
only refresh.

Self-refresh on idle time counts clocks with no request in Normal and
PowerDown, in units of 256 clocks, so refresh wake-ups do not restart it. From
PowerDown the sequencer leaves power-down first. Self-refresh is left when a
request arrives or by ``CTRL.SR_EXIT``. The state is SelfRefresh from the start
of the entry drain to the end of the exit's ZQ steps, and the maintenance
units do not count debt in that state, so the debt misses the drain and the
exit steps, a few hundred clocks at most.

Software requests
~~~~~~~~~~~~~~~~~

An accepted request is kept until its program starts. In PowerDown the
sequencer first leaves power-down. Only one request is kept at a time. If
several bits arrive in one write, initialization goes first, then the switch,
recovery and self-refresh entry, and the others are refused.

.. list-table::
   :header-rows: 1

   * - Request
     - Accepted in
     - Otherwise
   * - ``INIT_START``
     - Reset, Normal, PowerDown (reinitialization from the last two)
     - refused
   * - ``SWITCH.START`` to the active set
     - Normal, PowerDown: ``switch_done`` at once, no command
     - refused
   * - ``SWITCH.START`` to another set
     - Normal, PowerDown
     - refused
   * - ``SR_ENTER``, ``RECOVER``
     - Normal, PowerDown
     - refused
   * - ``SR_EXIT``
     - SelfRefresh, including during the entry steps
     - refused

A request is also refused while another accepted request waits to start.

Debt pay-down
~~~~~~~~~~~~~

The pay-down unit lowers the debt of every channel to a limit. In each round it
takes the channels whose debt is above the limit, sends PREA to those of them
with a bank open and waits until their banks show closed, then sends REF all
banks to all of them. It reads the debt again four clocks after the refresh is
acknowledged, which is when the maintenance unit shows it, and stops when no
channel is above the limit. A request of the unit that is withdrawn for an
update is dropped two clocks later, once a late acknowledge can no longer come,
and the next round decides again.

.. list-table::
   :header-rows: 1

   * - User
     - Limit
     - When
   * - Frequency switch
     - 0
     - The pay-down steps before the first MR13 write and after the FC wait
   * - Controller update, recovery
     - +23
     - The pay-down step between the two drains
   * - PHY update
     - +23
     - While the engine is paused and drained, before any acknowledge is
       raised, in Normal, PhyUpdate and Switch

In Normal, PowerDown, Switch and PhyUpdate, the states that count the debt, an
update's acknowledge rises only while the unit is idle and the debt of both
channels is +23 or below. The debt is therefore at most +24 in the clock the
acknowledge shows, and at most +57 at the end of an update of 32 eighths. A
request that arrives while the other channel's update is acknowledged is
acknowledged at once if the debt allows, and otherwise waits for that update
to end and for a pay-down.

No refresh can go in PowerDown, where CKE may be low, or in a switch from the
acknowledge of the MR13 write that moves FSP-OP to the end of the next FC wait.
A request that needs a pay-down there does not pause the engine. The engine
acts through it, and the state unit launches the power-down exit. In
PowerDown a running power-down program finishes, the exit runs, and the
sequencer pauses in Normal, which becomes PhyUpdate. In a switch the abandon
path, or the clock change and its FC wait, run to the end of that wait, and the
engine then pauses at the next step. The acknowledge then waits for that
program time as well.

Verification
------------

The checker ``lnd_dmc_seq_chk`` is bound to the unit. It asserts that both
channels are driven alike, that ``dfi_init_start`` is never high in a clock
after ``dfi_phyupd_req`` was high or while ``dfi_phyupd_ack`` is, that only
deselects are requested while ``dfi_init_start`` is high, that
``dfi_phyupd_ack`` answers a request, holds until it falls and is high only
with both DFI units idle, the schedulers held and no request open, that the
schedulers are held from the clock after a PHY update request until the
acknowledge falls, that requests hold their payload until acknowledged and drop
after unless a PHY update request withdraws them, that from the clock after a
PHY update request a request shows only with its acknowledge or, before the
acknowledge, as a precharge or refresh of the pay-down or while the debt is
above +23 in PowerDown or Switch, that a withdrawn request other than the
pay-down's comes back unchanged, that the debt of both channels is at most +24
when ``dfi_phyupd_ack`` or ``dfi_ctrlupd_req`` rises in a state that counts
it, that the last command before a switch's ``dfi_init_start`` is the MR13
that moves FSP-OP with VRCG high, that the active set changes only in the clock
after ``dfi_init_complete`` rises in Init or Switch, and that the schedulers
are held outside Normal.

The unit testbench (``dv/dmc/seq/tb_dmc_seq.sv``) drives the unit with
scheduler stand-ins that pick a request after a random delay, acknowledge it in
the next clock and record every command, a traffic and DFI idle stand-in that obeys the hold one clock late, a
maintenance stand-in that is served only while not held, a debt stand-in and a
PHY model that answers or ignores ``dfi_init_start``, changes the clock period,
raises update requests and answers controller updates. It compares the command
stream of every initialization and of switches between every ordered pair of
sets with lists written from the specification's steps, and checks the waits
(``XSR``, ``ZQCAL``, ``ZQLAT``, ``FC`` from the rise, ``FC`` on the abandon
path, the ``INIT_WAIT`` times), the debt at each refresh and at the MR13
writes, the abandon path, a PHY update at each step of a switch and in the
clock an FSP-OP write is acknowledged (the switch must be abandoned exactly when
the update is seen after that write and before ``dfi_init_complete`` drops),
updates that need a pay-down (the longest update at +48 and +47 with banks
open, a request while the other channel's update runs, a request in
power-down at +30 and one at +40 after FSP-OP moved, and a controller update at
+40), refusals,
power-down, self-refresh, controller updates, recovery, reinitialization, and a
random run of operations and updates. Run it with ``dv/dmc/seq/tb_dmc_seq.f``
and top ``tb_dmc_seq`` in the simulator, or in Verilator with ``--binary
--timing --assert``.

The testbench measures each switch's overhead: the clocks from the request to
``switch_done`` less the drain, the clocks the schedulers took to acknowledge,
the PHY's handshake, and ``FC``, ``ZQCAL`` and ``ZQLAT`` of the target. With
immediate acknowledges and no debt the overhead is 50 DFI clocks for every
pair of sets. With acknowledges delayed by up to five clocks, traffic and debt
between -30 and +40, it is 46 to 82 clocks, the extra being the four-clock
debt read after each refresh. The specification's target is 200.
