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
environment variables and the build folder described in Protocol models. The
full runs are named ``dmc_pipe``, ``dmc_pipe_one_line`` and ``dmc_seq``, and the
copies with one rule switched off ``dmc_pipe_no_...`` and ``dmc_seq_no_...``.
``dmc_seq_long_tail`` runs the sequencer model with a longer switch after a PHY
update and must fail. You select only these runs with ``MODEL_ONLY='dmc_*'``.

Queue model
-----------

``lnd_dmc_pipe.m`` holds channel A of the controller. It has two ports, two
lines of channel A and one line of channel B, a read queue of two entries and a
write queue of two entries, and three requests in all. A request is a read of
a line of either channel or a write of a line of channel A. Each port has one
read ID, so every two reads of a port are same-ID reads, and a return buffer
of two lines in channel A. Two lines is the smallest buffer with which two
reads of one port meet in the queue. ``dmc_pipe_one_line`` runs the same model
with one line, the size at which the fault of D15 shows. A third port streams
row-hit reads of a line of its own, so a ready read is always queued and the
direction switch is never helped by an empty read queue. The write queue's high watermark is two entries and its low
watermark zero, a write batch lasts two DFI clocks, the age limit is three DFI
clocks, and each direction switch leaves one DFI clock idle.

Ports accept requests at any time. A read of channel B is answered by the
other channel at any time, oldest first per port, and R and B leave a port at
any time. The master of one port may also hold RREADY low for good, from any
state, and its port then takes no more R. One rule is the DFI clock. In each
clock the command picked in the last clock issues, the pick takes one ready
entry of the current direction, the dispatcher moves at most one read and one
write of the ports' crossings into the queues, and the direction for the next
clock is chosen, all from the state at the start of the clock. The dispatcher
takes a read only while its port has a free line in the return buffer, and the
read reserves that line until its R leaves the port or its data is dropped.
The pick may take any ready entry, an aged one first, which covers every row
and bank state of the scheduler. An ``aclk`` reset of one port may come once,
at any time.

The model holds the state that the design keeps. Each queued entry has the set
of older entries it waits for, captured when it enters, an age counter and an urgent
bit. The scheduler has its direction, the write batch counter, the entry that
holds the direction, and the picked command. Each port has its per-ID channel
and count of outstanding reads, its reserved return lines and return buffer,
its B queue and its purge state. An observer holds the data version of each
line in DRAM and the version of the last write accepted by the channel queue.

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
PHY update acknowledge or its end, the end of a handshake, MR4 data) and no
short device wait runs. The blocked steps of a switch (steps 4 to 8) may take two
intervals, and an abandoned switch one more, which is about 1.95 µs and
0.98 µs at the highest MR4 rate.

An acknowledged PHY update lasts up to four intervals (32 eighths), in any
state. Where the debt counts, which is everywhere except Reset, the
initialization steps and self-refresh, the acknowledge waits until the debt is
+3 intervals or below (24 eighths, the design's +23 rounded up to the model's
unit). To get there the sequencer precharges and issues REF all banks. In power-down it first leaves
power-down, and in a switch from the MR13 write that moves FSP-OP to the end
of the FC wait, or on the abandon path, it runs on to the end of that wait. A
request after FSP-OP moved and before ``dfi_init_start`` rises abandons the
switch before the acknowledge. The blocked steps of a switch left after an
update that ends in them take at most one more interval. Paying down, running
on and ending an update are urgent, so no interval passes meanwhile.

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
       ``aclk`` reset of its port reaches the port after the reset. No read
       returns data to a full return buffer, and the reserved lines of a port
       always include every line in its buffer.
   * - Progress (queue)
     - From every reachable state every request can still complete (a Rumur
       liveness property), with the streaming port's reads always ready. Only
       the reads of a port whose master holds RREADY low are exempt. A state
       with nothing enabled is a deadlock.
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
shared with other jobs at a load average of 9 to 18. Every run finished
within five minutes, the longest in 228 s, and the 31 runs took 17 minutes.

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
       read and 2 write entries, 3 requests, 2 return lines per port, 1
       ``aclk`` reset, 1 master that may hold RREADY low
     - 1,033,239
     - 135 s
     - No error
   * - Queue (``dmc_pipe_one_line``)
     - As ``dmc_pipe`` with 1 return line per port
     - 992,172
     - 134 s
     - No error
   * - Sequencer (``dmc_seq``)
     - 2 frequency sets, 4 operations, 2 PHY updates of up to 4 intervals, 1
       ignored ``dfi_init_start``, either boot set
     - 1,128,730
     - 17 s
     - No error

Every copy with a rule switched off found its counterexample, and so did
``dmc_seq_long_tail``. The last column names the violation that the run
reported.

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
     - 1,052
     - 0 s
     - Read data
   * - ``dmc_pipe_no_write_hazard``
     - Write waits for an older read of its line
     - 27,714
     - 0 s
     - Read data
   * - ``dmc_pipe_no_write_order``
     - Writes of one line in age order
     - 10,334
     - 1 s
     - DRAM write order
   * - ``dmc_pipe_no_merge_ban``
     - No replacement or merging of queued writes (D4)
     - 154,282
     - 8 s
     - Read data
   * - ``dmc_pipe_no_pick_clear``
     - Entry picked in the clock another enters is not matched
     - 1,106,187
     - 228 s
     - Liveness
   * - ``dmc_pipe_no_early_b``
     - B when the channel queue accepts the write
     - 5,165
     - 0 s
     - B order
   * - ``dmc_pipe_no_force``
     - Urgent or aged entry forces and holds its direction (D3)
     - 577,575
     - 172 s
     - Liveness
   * - ``dmc_pipe_no_force_ready``
     - Only an entry with no wait outstanding forces
     - 1,031,295
     - 73 s
     - Liveness
   * - ``dmc_pipe_no_id_order``
     - Same-ID reads never reorder in a channel
     - 53,912
     - 1 s
     - R order
   * - ``dmc_pipe_no_id_hold``
     - AR held while its ID has reads in the other channel
     - 1,403
     - 0 s
     - R order
   * - ``dmc_pipe_no_count_at_r``
     - Per-ID count falls at the R handshake
     - 11,422
     - 0 s
     - R order
   * - ``dmc_pipe_no_return_line``
     - Read dispatched only with a free return line
     - 120,152
     - 2 s
     - Return line
   * - ``dmc_pipe_no_dispatch_reserve``
     - Return line reserved at dispatch, not taken at the pick (D15), with 1
       line
     - 1,031,373
     - 80 s
     - Liveness
   * - ``dmc_pipe_no_purge``
     - Purge after an ``aclk`` reset (D7)
     - 6,545
     - 0 s
     - R after reset
   * - ``dmc_seq_no_fsp_before_clock``
     - FSP-OP moves before the clock (D8)
     - 11,797
     - 0 s
     - Clock change outside tFC
   * - ``dmc_seq_no_vrcg``
     - VRCG at high current when FSP-OP moves
     - 5,490
     - 0 s
     - FSP-OP without VRCG
   * - ``dmc_seq_no_fsp_wr``
     - MR13 FSP-WR before the target set's registers
     - 2,206
     - 0 s
     - Operating set point written
   * - ``dmc_seq_no_paydown``
     - Debt paid before the blocked steps (D10)
     - 83,907
     - 0 s
     - Debt beyond +8
   * - ``dmc_seq_no_fc_wait``
     - Only deselects during ``FC``
     - 37,847
     - 1 s
     - Command during tFC
   * - ``dmc_seq_no_reselect``
     - Abandoned switch selects the old set point again
     - 19,997
     - 0 s
     - Clock and set point differ
   * - ``dmc_seq_no_init_timeout``
     - ``dfi_init_start`` without answer is given up (D9)
     - 2,303
     - 0 s
     - Deadlock
   * - ``dmc_seq_no_update_any_state``
     - PHY update acknowledged in every state (D9)
     - 80
     - 0 s
     - Deadlock
   * - ``dmc_seq_no_init_update``
     - No ``dfi_init_start`` while an update is open (D9)
     - 13
     - 0 s
     - ``dfi_init_start`` during an update
   * - ``dmc_seq_no_pd_wake``
     - Refresh debt wakes power-down
     - 20,833
     - 0 s
     - Debt beyond +8
   * - ``dmc_seq_no_refuse``
     - Operations refused outside their states
     - 16
     - 0 s
     - Command in reset
   * - ``dmc_seq_no_mrr_state``
     - MR4 read only in Normal
     - 1,575
     - 0 s
     - Command in power-down
   * - ``dmc_seq_no_update_paydown``
     - Debt paid down to +23 before a PHY update's acknowledge (D16)
     - 29,764
     - 0 s
     - Debt beyond +8
   * - ``dmc_seq_long_tail``
     - Blocked steps after an update take at most one interval (two allowed)
     - 164,747
     - 1 s
     - Debt beyond +8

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
  for no other entry, and a read also has no older read of its ID queued. An
  aged read that waits for a write, or an aged write that waits for a read,
  would otherwise hold a direction in which the entry it waits for can never
  issue. The first entry that forces holds the direction until it is picked.
  Writes are considered before reads, and an aged ready entry of the current
  direction is picked before any other.

Same-ID reads across channels
  A port counts a read outstanding until the R beat with RLAST of its line is
  handshaken. A count that falls when the line reaches the return buffer lets
  a younger read of the ID in the other channel return first.

Port reset
  After an ``aclk`` reset the core side still issues the port's queued reads,
  which keep their place in the hazard order, but drops their data and frees
  their return lines. The purge ends when no read of the port is queued, picked or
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
  SelfRefresh included, once ``dfi_init_start`` is low, any clock change has
  finished and, where the debt counts, the debt is paid down to +23. A
  request after the PHY dropped ``dfi_init_complete`` is therefore
  acknowledged only after the PHY's own clock change, which the
  specification's acknowledge limit (at most ``FC`` during a switch) does not
  count. The limit must add the PHY's change time, or the PHY must not
  request an update during its change.

A switch after an update
  An update taken in the blocked steps of a switch (steps 4 to 8, or the
  abandon path) is acknowledged at up to +24 and can end at +57, and the
  switch then goes on through steps 6 to 8 or the abandon path, where no
  refresh can go, before it pays the debt again. The specification therefore
  bounds the time from the end of such an update to the end of the FC wait
  (or of the abandon path) to 7 eighths of the interval in force (PHY and
  controller updates). With ``FC`` at 250 ns, two ``FC`` waits and the MRW
  commands take about 5 eighths of the shortest interval. The model allows
  one interval, and ``dmc_seq_long_tail`` shows that two take the debt to +9
  intervals.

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
  (any port may be chosen), the read stage in front of the queue, and the
  crossings' depths. A read of channel B is answered at any time, and a port
  holds no return line of channel B.
* The R crossing between a return buffer and its port. The model counts it
  as part of the buffer, so a line stays reserved until its R handshake,
  which holds reservations longer than the design does.
* The read-data time-out, SLVERR and DECERR answers, and ``core_rst_n``.
* Refresh per bank. The debt is counted in all-bank intervals at the highest
  MR4 rate, and MR4 data does not change the rate in the model. The update
  length of 32 eighths and the pay-down limit of +23 are counted as four
  intervals and +3.
* Controller updates (``dfi_ctrlupd_req``) and their pay-down, the
  pay-down's rounds across two channels, periodic ZQ calibration, software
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
outcome. L and M are two lines of channel A. D3 to D16 name rows of the DRAM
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
     - Port 0 writes L, writes M and reads M. The read of M enters the queue a
       clock before the write of M, which waits in its crossing behind the
       write of L. The write of M is picked first, and the read returns its
       data although the queue accepted the read before the write.
     - Port 0 reads L while the channel is busy with row misses of other
       ports, so that the read waits in the queue, and port 1 writes L right
       after the AR. Port 0's read must return the data from before the
       write.
   * - Writes of one line in age order (``dmc_pipe_no_write_order``)
     - Port 0 writes L twice. The second write is picked first, and DRAM ends
       with the first write's data.
     - Two full-line writes of L from one port back to back, then two from two
       ports with the second AW after the first B, each followed by a read of L
       after the last B. The read must return the second write's data
       (``same_line``).
   * - No replacement or merging of queued writes, D4 (``dmc_pipe_no_merge_ban``)
     - Port 0 reads L, writes L (W1) and writes L again (W2). The read and W1
       enter in one clock, W1 first, so the read waits for W1. W2 merges into
       W1, and the read returns W2's data.
     - ``w1r1w2``: W1 to L, R1 of L from another port after W1's B, then a
       full-line W2 of L before R1 returns. R1 must return W1's data.
   * - Entry picked in the clock another enters is not matched (``dmc_pipe_no_pick_clear``)
     - Port 0 reads L, and a write of L from port 1 enters the queue in the
       clock the read is picked. The write waits for the read, which has left,
       and never issues.
     - A read of L from port 0 and a write of L from port 1 on an idle channel,
       the AW swept from 4 ``aclk`` cycles before to 12 after the AR, then a
       read of L from port 2. Every request must complete within the
       specification's bound, and the last read must return the write's data.
   * - B when the channel queue accepts the write (``dmc_pipe_no_early_b``)
     - Port 0 writes L and M with one AWID, and port 1 reads L in between. The
       write of M is picked before the write of L, and with B sent at issue the
       B of M leaves first.
     - One port reads L with RREADY held low, then writes L and M with one AWID.
       B must return in write order (the monitor's B order check in ``random``
       and ``same_line``).
   * - Urgent or aged entry forces its direction, D3 (``dmc_pipe_no_force``)
     - Ports 0 and 1 write L. After one write issues the other stays below the
       high watermark while the streaming port keeps a read ready in every
       clock. The direction never turns to writes again, and the write never
       issues.
     - ``writeback_reread`` with three ports keeping reads ready, and a single
       write below the low watermark under the same load. The write must reach
       the device and the re-read must return, each within the specification's
       bound, and the longest wait is printed.
   * - Only an entry with no wait outstanding forces (``dmc_pipe_no_force_ready``)
     - Port 0 reads L. Port 1 then writes L and reads L, and both enter the
       queue in one clock. The read marks the write urgent, and the write,
       which waits for port 0's read, forces the write direction, in which
       that read can never issue.
     - A read of L from port 0 held in the queue by row misses of its bank,
       then a write and a read of L from port 1 in one cycle, so that the
       write turns urgent while it waits. Every request must complete, and
       port 1's read must return the write's data.
   * - Same-ID reads never reorder in a channel (``dmc_pipe_no_id_order``)
     - Port 1 reads L twice with one ID. The second is picked first, and its R
       leaves first.
     - Reads of one ID from one port to one channel, the first a row miss and
       the second a row hit. R must return in AR order.
   * - Port holds an AR whose ID has reads in the other channel (``dmc_pipe_no_id_hold``)
     - Port 0 reads L in channel A and then a line of channel B with the same
       ID. Channel B answers first.
     - ``same_id``: reads of one ID that alternate channels while one channel is
       slowed by refresh. R must return in AR order.
   * - Count falls at the R handshake (``dmc_pipe_no_count_at_r``)
     - Port 0 reads a line of channel B. When the line reaches the return
       buffer the count falls, the port takes a same-ID read of M in channel A,
       and that read returns first.
     - Port 0 holds RREADY low after a read of channel A has returned to its
       buffer, then reads a line of channel B with the same ID, and releases
       RREADY. R must return in AR order.
   * - Read dispatched only with a free return line (``dmc_pipe_no_return_line``)
     - Port 0 reads L three times with one ID. The dispatcher takes the third
       read while both lines are reserved, and its data finds the buffer full.
     - ``perf_one_port``, and a port that holds RREADY low while it sends more
       reads than its buffers hold. Every line must arrive, and the
       controller's check must find a free return line for every RD and drop.
   * - Return line reserved at dispatch, D15 (``dmc_pipe_no_dispatch_reserve``)
     - With one return line and the slot taken at the pick, as before D15:
       port 0 reads L and M and then holds RREADY low. Both reads enter the
       queue, the read of L takes the slot and its line stays in the buffer.
       Port 1's write of M waits for port 0's read of M, which can never be
       picked, and the write never issues. ``dmc_pipe_one_line`` passes at
       the same size.
     - ``rready_shared_line``: port 0 holds RREADY low with reads of a hot
       line in flight, and ports 1 to 3 write and read that line. The other
       ports must go on completing requests within the specification's bound
       while port 0 holds, and port 0's reads must return in order once
       RREADY rises.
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
     - A switch is requested at +3, and a PHY update acknowledged during its
       drain takes the debt to +7. With no pay-down the blocked steps take it to
       +9.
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
   * - Debt paid down before an update's acknowledge, D16 (``dmc_seq_no_update_paydown``)
     - In Normal the debt rises to +5 intervals, below the urgent level. A PHY
       update is acknowledged at once and lasts four intervals, and the debt
       reaches +9.
     - ``phyupd_long``: MR4 at rate 7 at the 4266 set, an update requested at
       +47.8 and held 2,000 DFI clocks after the acknowledge. The acknowledge
       must come at +24 or below, and the debt must stay within ±64 eighths.
   * - Blocked steps after an update take at most one interval (``dmc_seq_long_tail``)
     - A switch pays the debt to zero. In step 4 a PHY update is acknowledged
       and lasts three intervals, and a second one is acknowledged at +3 and
       lasts four. The blocked steps then take two more intervals, and the
       debt reaches +9.
     - ``switch_phyupd`` at MR4 rate 7 with two updates of 32 eighths in
       steps 4 and 5, the second requested as the first ends. The debt must
       stay within ±64 eighths.

``make model`` prints the rules of every trace and keeps the full trace in the
run's log in ``build/murphi``. With several verifier threads a run may report a
different trace of the same class of violation. For a liveness property the
trace ends in a state from which the property can no longer hold.
