DRAM controller protocol models
===============================

The ordering rules of the DRAM controller's channel queues and the
sequencer's protocol with the device and the PHY are checked with two Murphi
models in ``dv/murphi``, next to the cache models. The queue model steps one
channel's read and write queues, its scheduler and the port logic around them
cycle by cycle. The sequencer model is a message model of the sequencer, the
LPDDR4 device and the PHY, in which every message or command that a state does
not expect is an error.

``make model`` runs both after the cache models, with the script, the
environment variables and the build folder described in Protocol models. Their runs are named ``dmc_pipe`` and ``dmc_seq``, and
the copies with one rule switched off ``dmc_pipe_no_...`` and
``dmc_seq_no_...``. You select only these runs with ``MODEL_ONLY='dmc_*'``.

Queue model
-----------

``lnd_dmc_pipe.m`` holds channel A of the controller. It has two ports, two
lines of channel A and one line of channel B, a read queue of two entries and a
write queue of two entries, and three requests in all. A request is a read of
a line of either channel or a write of a line of channel A. Each port has one
read ID, so every two reads of a port are same-ID reads, and one return slot
in channel A. A third port streams row-hit reads of a line of its own, so a
ready read is always queued and the direction switch is never helped by an
empty read queue. The write queue's high watermark is two entries and its low
watermark zero, a write batch lasts two DFI clocks, the age limit is three DFI
clocks, and each direction switch leaves one DFI clock idle.

Ports accept requests at any time. A read of channel B is answered by the
other channel at any time, oldest first per port, and R and B leave a port at
any time. One rule is the DFI clock. In each clock the command picked in the
last clock issues, the pick takes one ready entry of the current direction,
the dispatcher moves at most one read and one write of the ports' crossings
into the queues, and the direction for the next clock is chosen, all from the
state at the start of the clock. The pick may take any ready entry, an aged
one first, which covers every row and bank state of the scheduler. An
``aclk`` reset of one port may come once, at any time.

The model holds the state that the design keeps. Each queued entry has the set of older
entries it waits for, captured when it enters, an age counter and an urgent
bit. The scheduler has its direction, the write batch counter, the entry that
holds the direction, and the picked command. Each port has its per-ID channel
and count of outstanding reads, its return slot and return buffer, its B queue
and its purge state. An observer holds the data version of each line in DRAM
and the version of the last write accepted by the channel queue.

Sequencer model
---------------

``lnd_dmc_seq.m`` holds the sequencer with its steps of initialization,
power-down, self-refresh and the frequency switch, the DFI init and PHY update
handshakes, and the refresh debt. Two frequency sets are enough, because a
switch always programs the set point that is not in use. The device keeps its
state (reset, idle, banks open, power-down, self-refresh), FSP-OP, FSP-WR,
VRCG, the set programmed into each set point, and the device wait running
(``XP``, ``SR``, ``XSR``, ``ZQCAL``, ``ZQLAT`` or ``FC``). The PHY keeps the
clock it drives, ``dfi_init_complete``, and whether it is changing the clock
or ignoring a handshake.

The environment offers four operations in all (a request that wakes the
channel, idle time that enters power-down, an MR4 poll, a software
self-refresh entry or a switch to either set), two PHY update requests at any
time after initialization starts, one ``dfi_init_start`` that the PHY
ignores, and either set as the boot set. The debt is counted in refresh
intervals at the highest MR4 rate. In Normal a refresh may wait until the
debt reaches +6 intervals (+48 eighths) and may be pulled in down to -7, and
power-down is left when the debt is above zero. A rule that lets one interval
pass is enabled only while no urgent action is waiting (a refresh at +6, a
PHY update acknowledge, the end of a handshake, MR4 data) and no short device
wait runs. The blocked steps of a switch (steps 4 to 8) may take two
intervals, and an abandoned switch one more, which is about 1.95 µs and
0.98 µs at the highest MR4 rate.

Properties
----------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Property
     - Check
   * - Data (queue)
     - A read of channel A returns the version of the last write that the
       channel queue accepted before it. Writes of one line reach DRAM in
       acceptance order, and once the queues are empty DRAM holds the last
       accepted write of every line.
   * - Order (queue)
     - R of one port and ID leaves the port in AR order, across both channels.
       B of one port leaves in write order. No R of a read accepted before an
       ``aclk`` reset of its port reaches the port after the reset. A return
       slot is never taken twice.
   * - Progress (queue)
     - From every reachable state every request can still complete (a Rumur
       liveness property), with the streaming port's reads always ready. A
       state with nothing enabled is a deadlock.
   * - Device (sequencer)
     - Every command is legal in the device state, comes after the device's
       wait, and runs at the clock of the set in the operating set point,
       except the MR13 write that moves FSP-OP. No command comes during tFC, a
       PHY update or a clock change. The clock changes only inside tFC or in
       self-refresh, and only to the set in the operating set point. FSP-OP moves only with VRCG
       at high current. The mode registers of the operating set point are
       written only for the set whose clock runs.
   * - Refresh (sequencer)
     - The debt stays within eight intervals either way after every step.
   * - PHY (sequencer)
     - ``dfi_init_start`` never rises while a PHY update is requested or
       acknowledged. An update request is acknowledged before an interval
       passes. ``dfi_init_complete`` and MR4 data arrive only in states that
       expect them.
   * - Progress (sequencer)
     - From every reachable state the sequencer can reach Normal, Reset,
       PowerDown or SelfRefresh, and no state is stuck. In Normal the active
       set is the running clock, and so is the set of the operating set point.

Results
-------

The figures below were measured with ``dv/murphi/run.sh`` and two verifier
threads (``MODEL_THREADS=2``), one run after another, on an 8-core machine
shared with other jobs at a load average of 6 to 15.

.. list-table::
   :header-rows: 1
   :widths: 14 50 14 10 12

   * - Model
     - Size
     - States
     - Time
     - Result
   * - Queue (``dmc_pipe``)
     - 2 ports and a streaming port, 2 lines of channel A and 1 of channel B, 2
       read and 2 write entries, 3 requests, 1 return slot per port, 1
       ``aclk`` reset
     - 343,791
     - 30 s
     - No error
   * - Sequencer (``dmc_seq``)
     - 2 frequency sets, 4 operations, 2 PHY updates, 1 ignored
       ``dfi_init_start``, either boot set
     - 327,242
     - 3 s
     - No error

Every copy with a rule switched off found its counterexample. The last column
names the violation that the run reported.

.. list-table::
   :header-rows: 1
   :widths: 30 34 12 8 16

   * - Run
     - Rule left out
     - States
     - Time
     - Violation
   * - ``dmc_pipe_no_read_hazard``
     - Read waits for an older write of its line
     - 3,182
     - 0 s
     - Read data
   * - ``dmc_pipe_no_write_hazard``
     - Write waits for an older read of its line
     - 45,196
     - 1 s
     - Read data
   * - ``dmc_pipe_no_write_order``
     - Writes of one line in age order
     - 8,486
     - 0 s
     - DRAM write order
   * - ``dmc_pipe_no_merge_ban``
     - No replacement or merging of queued writes (D4)
     - 44,832
     - 1 s
     - Read data
   * - ``dmc_pipe_no_pick_clear``
     - Entry picked in the clock another enters is not matched
     - 367,813
     - 49 s
     - Liveness
   * - ``dmc_pipe_no_early_b``
     - B when the channel queue accepts the write
     - 4,488
     - 0 s
     - B order
   * - ``dmc_pipe_no_force``
     - Urgent or aged entry forces and holds its direction (D3)
     - 191,238
     - 71 s
     - Liveness
   * - ``dmc_pipe_no_force_ready``
     - Only an entry with no wait outstanding forces
     - 341,987
     - 34 s
     - Liveness
   * - ``dmc_pipe_no_id_order``
     - Same-ID reads never reorder in a channel
     - 30,129
     - 1 s
     - R order
   * - ``dmc_pipe_no_id_hold``
     - AR held while its ID has reads in the other channel
     - 1,278
     - 0 s
     - R order
   * - ``dmc_pipe_no_count_at_r``
     - Per-ID count falls at the R handshake
     - 13,897
     - 0 s
     - R order
   * - ``dmc_pipe_no_return_slot``
     - Read picked only with a free return slot
     - 2,901
     - 0 s
     - Return slot
   * - ``dmc_pipe_no_purge``
     - Purge after an ``aclk`` reset (D7)
     - 2,790
     - 0 s
     - R after reset
   * - ``dmc_seq_no_fsp_before_clock``
     - FSP-OP moves before the clock (D8)
     - 9,267
     - 0 s
     - Clock change outside tFC
   * - ``dmc_seq_no_vrcg``
     - VRCG at high current when FSP-OP moves
     - 5,092
     - 0 s
     - FSP-OP without VRCG
   * - ``dmc_seq_no_fsp_wr``
     - MR13 FSP-WR before the target set's registers
     - 2,241
     - 0 s
     - Operating set point written
   * - ``dmc_seq_no_paydown``
     - Debt paid before the blocked steps (D10)
     - 62,779
     - 0 s
     - Debt beyond +8
   * - ``dmc_seq_no_fc_wait``
     - Only deselects during ``FC``
     - 24,032
     - 0 s
     - Command during tFC
   * - ``dmc_seq_no_reselect``
     - Abandoned switch selects the old set point again
     - 16,680
     - 0 s
     - Clock and set point differ
   * - ``dmc_seq_no_init_timeout``
     - ``dfi_init_start`` without answer is given up (D9)
     - 1,776
     - 0 s
     - Deadlock
   * - ``dmc_seq_no_update_any_state``
     - PHY update acknowledged in every state (D9)
     - 105
     - 0 s
     - Deadlock
   * - ``dmc_seq_no_init_update``
     - No ``dfi_init_start`` while an update is open (D9)
     - 13
     - 0 s
     - ``dfi_init_start`` during an update
   * - ``dmc_seq_no_pd_wake``
     - Refresh debt wakes power-down
     - 16,255
     - 0 s
     - Debt beyond +8
   * - ``dmc_seq_no_refuse``
     - Operations refused outside their states
     - 16
     - 0 s
     - Command in reset
   * - ``dmc_seq_no_mrr_state``
     - MR4 read only in Normal
     - 1,157
     - 0 s
     - Command in power-down

Rules for the specification
---------------------------

The models needed the decisions below. The specification must state each of
them, or replace it with a rule that the models are then changed to follow.

Acceptance order
  A write and a read that enter a channel queue in the same DFI clock are
  ordered write first, so the read waits for the write when both are to one
  line and returns its data.

Hazards
  An entry waits for every older entry it matches, captured when it enters,
  and each wait ends when that entry is picked. An entry picked in the clock
  another enters is not matched by it, because the picked command issues in
  the next clock ahead of every later pick. A read marks every older write of
  its line urgent.

Forced direction
  Only an entry that could be picked at once forces its direction: it waits
  for no other entry, and a read also has a free return slot and no older
  read of its ID queued. An aged read that waits for a write, or an aged write
  that waits for a read, would otherwise hold a direction in which the entry
  it waits for can never issue. The first
  entry that forces holds the direction until it is picked. Writes are
  considered before reads, and an aged ready entry of the current direction
  is picked before any other.

Same-ID reads across channels
  A port counts a read outstanding until the R beat with RLAST of its line is
  handshaken. A count that falls when the line reaches the return buffer lets
  a younger read of the ID in the other channel return first.

Port reset
  After an ``aclk`` reset the core side still issues the port's queued reads,
  which keep their place in the hazard order, but drops their data and frees
  their slots. The purge ends when no read of the port is queued, picked or
  buffered. Writes do not hold the purge, because their B was sent when they
  were accepted. A write still in the port's crossing is dropped with the
  crossing, and a B still in the B crossing is lost. Both sides of the port's
  crossings must reset together, because a crossing whose ``aclk`` side alone
  resets compares a fresh write pointer with an old read pointer.

Initialization
  The device takes the commands of initialization steps 2 to 4 at the boot
  set's clock while its set points hold their reset values, so the device
  model's clock check starts once the boot set's mode registers are written
  in step 4. A PHY update
  request in step 1 before the PHY drops ``dfi_init_complete`` lowers
  ``dfi_init_start``, is acknowledged, and the handshake starts again when the
  update ends, with no PHY_FAIL. The specification gives this rule for a
  switch only.

tFC and the handshake
  The sequencer raises ``dfi_init_start`` right after the MR13 write of step 6,
  and the device's tFC window stays open until ``FC`` after the rise of
  ``dfi_init_complete``. The standard counts tFC from the MR13 write, so the
  specification must bound the PHY's answer and clock change
  (``INIT_RESPONSE`` plus the PHY's change time) within tFC of the active
  set, not only ``INIT_RESPONSE``.

Refresh in a switch
  Refresh may go during steps 1 and 2 at +6 intervals, step 3 pays the debt to
  zero or below, and steps 4 to 8 are blocked. The specification must give the
  longest time of steps 4 to 8 (and of an abandoned switch) in refresh
  intervals at the highest MR4 rate. The models use two intervals and three.
  A REF may also go between ZQCAL START and ZQCAL LATCH.

PHY updates
  An update request is acknowledged in every state, PowerDown and
  SelfRefresh included, once ``dfi_init_start`` is low and any clock change
  has finished. A request after the PHY dropped ``dfi_init_complete`` is
  therefore acknowledged only after the PHY's own clock change, which the
  specification's acknowledge limit (at most ``FC`` during a switch) does not
  count. The limit must add the PHY's change time, or the PHY must not
  request an update during its change.

Requests in PowerDown
  A switch or self-refresh entry taken in PowerDown first leaves power-down
  (CKE rises, then ``XP``) and then runs its steps, which cannot run with CKE
  low. A switch requested while a PHY update is open waits for the update to
  end.

MR4 in flight
  Self-refresh entry and the switch drain wait for the data of an outstanding
  MRR. MR4 is read only in Normal.

What the models leave out
-------------------------

* The banks, rows and timers of the scheduler. The pick takes any ready entry,
  so every row and bank outcome is covered, but no timing rule is checked.
* More than three requests, one read ID per port, partial writes and byte
  strobes. A line holds one data version.
* The write and read queues of channel B, the dispatcher's round robin
  (any port may be chosen), the per-port read cap of 16 entries, and the
  crossings' depths. A read of channel B is answered at any time.
* The read-data time-out, SLVERR and DECERR answers, and ``core_rst_n``.
* Refresh per bank. The debt is counted in all-bank intervals at the highest
  MR4 rate, and MR4 data does not change the rate in the model.
* Controller updates (``dfi_ctrlupd_req``), periodic ZQ calibration, software
  mode-register reads and writes, channel recovery, a new initialization
  from Normal or PowerDown, the second channel of the sequencer, and the
  register interface.
* The switch's budget of 200 DFI clocks and every other figure in DFI clocks.
* Time within a refresh interval. The waits of the device and the
  sequencer's own steps are taken as short, and only the blocked steps of a
  switch are counted in intervals.

Counterexamples and tests
-------------------------

Each row gives the rule left out, the trace that the model found in short form,
and the top-level test that must cover it, with its stimulus and expected
outcome. L and M are two lines of channel A. D3 to D10 name rows of the DRAM
controller table in Design review.

.. list-table::
   :header-rows: 1
   :widths: 16 42 42

   * - Rule left out
     - Trace
     - Top-level test
   * - Read waits for an older write of its line (``dmc_pipe_no_read_hazard``)
     - Port 0 writes L and reads L, and both enter the queue in one clock. The
       read is picked first and returns the data from before the write.
     - Port 0 writes L. In the cycle its B arrives, port 1 reads L. The read
       must return the write's data. Repeat with the read's AR 0 to 8 cycles
       after the B (``writeback_reread`` covers the one-port case).
   * - Write waits for an older read of its line (``dmc_pipe_no_write_hazard``)
     - Port 0 reads L twice with one ID and then writes L. The second read
       waits behind the first for the port's return slot, the write is picked
       ahead of it, and the second read returns the new data although the queue
       accepted it before the write.
     - Port 0 holds RREADY low and sends reads of L with one ID until its return
       buffer is full and two more wait in the queue. Port 1 then writes L, and
       port 0 releases RREADY after the write's B. Every read of port 0 must
       return the data from before the write.
   * - Writes of one line in age order (``dmc_pipe_no_write_order``)
     - Port 0 writes L twice. The second write is picked first, and DRAM ends
       with the first write's data.
     - Two full-line writes of L from one port back to back, then two from two
       ports with the second AW after the first B, each followed by a read of L
       after the last B. The read must return the second write's data
       (``same_line``).
   * - No replacement or merging of queued writes, D4 (``dmc_pipe_no_merge_ban``)
     - Port 0 writes L (W1), reads L and writes L again (W2). The read waits for
       W1, W2 merges into W1, and the read returns W2's data.
     - ``w1r1w2``: W1 to L, R1 of L from another port after W1's B, then a
       full-line W2 of L before R1 returns. R1 must return W1's data.
   * - Entry picked in the clock another enters is not matched (``dmc_pipe_no_pick_clear``)
     - Port 0 reads L. Its write of L enters the queue in the clock the read is
       picked and waits for the read, which has left. A read of L from port 1
       then waits for the write, and neither ever issues.
     - A read of L from port 0 and a write of L from port 1 on an idle channel,
       the AW swept from 4 ``aclk`` cycles before to 12 after the AR, then a
       read of L from port 2. Every request must complete within the
       specification's bound, and the last read must return the write's data.
   * - B when the channel queue accepts the write (``dmc_pipe_no_early_b``)
     - Port 0 reads L, writes L and writes M with one AWID. The write of M is
       picked before the write of L, which waits for the read, and with B sent at
       issue the B of M leaves first.
     - One port reads L with RREADY held low, then writes L and M with one AWID.
       B must return in write order (the monitor's B order check in ``random``
       and ``same_line``).
   * - Urgent or aged entry forces its direction, D3 (``dmc_pipe_no_force``)
     - Port 1 writes M, below the high watermark, while the streaming port keeps
       a read ready in every clock. The direction never turns to writes, and the
       write never issues.
     - ``writeback_reread`` with three ports keeping reads ready, and a single
       write below the low watermark under the same load. The write must reach
       the device and the re-read must return, each within the specification's
       bound, and the longest wait is printed.
   * - Only an entry with no wait outstanding forces (``dmc_pipe_no_force_ready``)
     - Port 0 reads L twice with one ID and writes L. The second read waits for
       the return slot, the write waits for it and ages, and it forces the write
       direction, in which the read can never issue.
     - Port 0 holds RREADY low with two reads of L of one ID queued behind a
       full return buffer, and port 1 writes L and waits past ``AGE_LIMIT``.
       After RREADY rises every request must complete.
   * - Same-ID reads never reorder in a channel (``dmc_pipe_no_id_order``)
     - Port 0 reads L twice with one ID. The second is picked first, and its R
       leaves first.
     - Reads of one ID from one port to one channel, the first a row miss and
       the second a row hit. R must return in AR order.
   * - Port holds an AR whose ID has reads in the other channel (``dmc_pipe_no_id_hold``)
     - Port 0 reads L in channel A and then a line of channel B with the same
       ID. Channel B answers first.
     - ``same_id``: reads of one ID that alternate channels while one channel is
       slowed by refresh. R must return in AR order.
   * - Count falls at the R handshake (``dmc_pipe_no_count_at_r``)
     - Port 0 reads L. When the line reaches the return buffer the count falls,
       the port takes a same-ID read of channel B, and that read returns first.
     - Port 0 holds RREADY low after a read of channel A has returned to its
       buffer, then reads a line of channel B with the same ID, and releases
       RREADY. R must return in AR order.
   * - Read picked only with a free return slot (``dmc_pipe_no_return_slot``)
     - Port 0 reads L twice, and the second read is picked while the first holds
       the port's only slot.
     - ``perf_one_port`` with the return buffers at their limit. Every line
       must arrive, and the device model must see no read without a slot.
   * - Purge after an ``aclk`` reset, D7 (``dmc_pipe_no_purge``)
     - Port 0 reads L, and ``aclk`` resets while the read is queued. The read
       issues and its R reaches the port after the reset.
     - ``aclk_reset``: reads of ID 0 queued and issued, ``aresetn`` pulsed, and
       an AR of ID 0 in the first cycle after. It must return its own line, and
       no R of an old read may appear.
   * - FSP-OP moves before the clock, D8 (``dmc_seq_no_fsp_before_clock``)
     - A switch from F0 to F1 runs the handshake of step 7 before the MR13 write
       of step 6. The PHY moves the clock outside tFC, with the device still on
       the set point of F0.
     - ``switch_pairs``: a switch between every ordered pair of sets. The device
       model must refuse a clock change outside tFC and any command at a clock
       that does not match its operating set point.
   * - VRCG at high current with FSP-OP (``dmc_seq_no_vrcg``)
     - The MR13 write of step 6 moves FSP-OP with VRCG 0.
     - ``switch_pairs``. The device model must flag an FSP-OP change without
       VRCG 1.
   * - MR13 FSP-WR before the set's registers (``dmc_seq_no_fsp_wr``)
     - The switch skips step 4 and writes the target set's mode registers into
       the operating set point.
     - ``switch_pairs``. After each switch the device model must find the new
       set in the operating set point and the old one untouched in the other.
   * - Debt paid before the blocked steps, D10 (``dmc_seq_no_paydown``)
     - A switch starts with the debt at the urgent level (+6 intervals), the PHY
       ignores ``dfi_init_start``, and the abandoned switch keeps refresh blocked
       for three intervals. The debt reaches +9.
     - ``switch_debt`` with MR4 at its highest rate, once with a PHY that
       ignores ``dfi_init_start``. The device model's debt must stay within
       ±64 eighths.
   * - Only deselects during ``FC`` (``dmc_seq_no_fc_wait``)
     - After the rise of ``dfi_init_complete`` a REF is issued before ``FC`` has
       passed.
     - ``switch_pairs`` with the debt above zero at the clock change. The device
       model must see no command inside ``FC``.
   * - Abandon selects the old set point again (``dmc_seq_no_reselect``)
     - The PHY ignores ``dfi_init_start``, and the abandoned switch writes MR13
       with VRCG 0 and no FSP-OP change, at the old clock on the new set point.
     - ``switch_no_answer``: PHY_FAIL, the old set active, and the device on the
       old set point before any other command.
   * - ``dfi_init_start`` without answer is given up, D9 (``dmc_seq_no_init_timeout``)
     - The PHY ignores ``dfi_init_start`` of initialization, and the sequencer
       waits forever. A switch hangs the same way.
     - ``switch_no_answer``, and an initialization with a PHY that ignores
       ``dfi_init_start``. PHY_FAIL must be set, and the state must go back to
       Reset or keep the old set.
   * - PHY update acknowledged in every state, D9 (``dmc_seq_no_update_any_state``)
     - The PHY requests an update during initialization before step 1. The
       sequencer acknowledges only in Normal and PowerDown and keeps
       ``dfi_init_start`` low for the open update, and both wait forever.
     - ``switch_phyupd``, and a PHY update requested at each step of
       initialization and during self-refresh. Each acknowledge must come
       within the specification's limit.
   * - No ``dfi_init_start`` while an update is open, D9 (``dmc_seq_no_init_update``)
     - The PHY requests an update during initialization, and the sequencer
       raises ``dfi_init_start``.
     - ``switch_phyupd``. The PHY model must flag ``dfi_init_start`` while
       ``dfi_phyupd_req`` or ``dfi_phyupd_ack`` is high.
   * - Refresh wakes power-down (``dmc_seq_no_pd_wake``)
     - The channel stays in power-down while the debt rises past +8.
     - ``power``: an idle channel left in power-down for twenty refresh
       intervals. The debt must stay within ±64 eighths.
   * - Refused operations (``dmc_seq_no_refuse``)
     - A switch is requested during initialization and starts, and its refresh
       reaches a device in reset.
     - ``switch_refused`` with a switch and a self-refresh entry requested in
       each state of initialization. REFUSED must be set and nothing else may
       change.
   * - MR4 read only in Normal (``dmc_seq_no_mrr_state``)
     - The MR4 poll falls due in power-down and its MRR reaches the device.
     - ``power`` with ``MR4_INTERVAL`` shorter than the power-down idle time.
       The device model must see no MRR with CKE low.

``make model`` prints the rules of every trace and keeps the full trace in the
run's log in ``build/murphi``. With several verifier threads a run may report a
different trace of the same class of violation. For a liveness property the
trace ends in a state from which the property can no longer hold.
