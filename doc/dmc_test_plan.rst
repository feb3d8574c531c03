DRAM controller test plan
=========================

The DRAM controller ``lnd_dmc`` is verified at its pins by one module-based
testbench, ``dv/dmc/top/tb_dmc.sv``. Four copies of the cache's AXI4 master
model drive the ports on ``aclk``, the APB master model programs the
registers, and a PHY model and two LPDDR4 channel models sit behind the DFI.
Expected values come from the specification (``doc/dmc_interface.rst``) and
from the testbench's own reference model, never from the design. Each test is
chosen with ``+test=NAME``, runs on a fixed seed, prints its progress and ends
with ``tb_dmc: N passed, N failed``. The tests are rows of ``dv/tests.list``
whose names begin with ``dmc_``.

You run one test in the simulator with the file list ``dv/dmc/top/tb_dmc.f``,
top ``tb_dmc`` and the plusarg, for example ``+test=smoke``, as
``dv/regress.py`` does. Verilator 5.052 builds the same testbench with
``--binary --timing --assert``. The timing option is needed because the PHY
model changes the period of ``core_clk`` during a frequency switch. Note that
Verilator stops a run at its first ``$error``, so a failing test there shows
only its first fault. The file list also holds the units' bound checkers from
``dv/dmc/chk``.

The testbench hands every burst to one process per port and every register
access to one process, and initialization runs in a process of its own.
Verilator inlines each task at every call, so this keeps its model to a size
that builds in a few minutes.

Models
------

.. list-table::
   :header-rows: 1

   * - File
     - Role
   * - ``dv/dmc/model/lnd_lpddr4_model.sv``
     - One LPDDR4 channel and its DFI data path. It decodes the CA phases of
       every DFI clock by the command table, keeps the state of each bank
       (idle, active row, refreshing), power-down, self-refresh, both set
       points with their mode registers, FSP-OP, FSP-WR and VRCG. It checks
       every rule of the timing table against the register values of the set
       whose clock runs, the bank state each command needs, the chip-select
       and V bits, CKE, and the data enables at ``WL`` and ``RL``. It keeps
       the refresh debt as the specification counts it and flags it outside
       -64 to +64. It refuses any command at a clock whose set does not match
       the MR2 of the operating set point, except the MR13 write that moves
       it, and checks every mode register of that set point at each clock
       change and at the end of initialization.
   * - ``dv/dmc/model/lnd_dmc_phy_clock.sv``
     - Generates ``core_clk``, answers ``dfi_init_start`` by dropping and
       raising ``dfi_init_complete`` and changing the clock to the period of
       the requested ``dfi_frequency``, raises PHY updates on request and
       checks that the acknowledge comes within ``RL + RDLAT_MAX + 8`` plus
       the longer of ``RFC_AB`` and ``FC``, and answers controller updates.
       It can ignore ``dfi_init_start`` or answer after a set delay. Between
       an update request and its acknowledge it lets only the PRE all banks
       and REF all banks of a debt pay-down go, at most nine refreshes, and
       adds ``RAS + RP_AB`` and ``RFC_AB + 8`` for each refresh to the bound,
       which leaves out the 8 clocks of the pay-down's own steps that the
       specification adds to the precharge.
   * - ``dv/dmc/model/lnd_dmc_ref_model_pkg.sv``
     - The reference model. It holds every write of a line as seen at the
       pins, with the time of its last W beat and of its B. A read may
       return, for each byte, the value of any write that reached the pins
       before the byte is checked and that no other write is known to follow
       before the read's AR handshake, or the initial value if no write had
       its B before the handshake. A write is known to follow another when it
       comes later from the same port, or when its data arrived after the
       other's B.
   * - ``dv/dmc/top/lnd_dmc_axi_monitor.sv``
     - One per port. It computes the response of each burst from the burst
       and window rules, checks RRESP, BRESP, RLAST, same-ID read order and B
       order, and passes every read byte to the reference model.

Each violation is reported with ``$error`` and its DFI clock, and the models
print their counts of checks at the end of every test. The memory of a
channel holds, for an unwritten byte, a hash of its channel, bank, row,
column and byte, so the reference model also checks the address map.

The device model has its own self-test, ``dv/dmc/model/tb_lpddr4_model.sv``.
It drives a legal initialization, a write and read back, a mask write, and
then one illegal case at a time, and checks that each step raises exactly the
flags it expects.

Register settings
-----------------

The testbench programs four sets from nanosecond figures rounded up to DFI
clocks of each set. ``INIT_WAIT`` is one unit of 64 DFI clocks for both
waits, and ``INIT_RESPONSE`` is 24 DFI clocks, below ``FC`` of every set.

.. list-table::
   :header-rows: 1

   * - Set
     - Data rate
     - DFI clock
     - RL, WL (DFI clocks)
     - tRRD, tFAW
   * - F0
     - 4266
     - 1.876 ns
     - 9, 5
     - 7.5 ns, 30 ns
   * - F1
     - 3200
     - 2.5 ns
     - 7, 4
     - 10 ns, 40 ns
   * - F2
     - 1600
     - 5 ns
     - 4, 2
     - 10 ns, 40 ns
   * - F3
     - 1066
     - 7.504 ns
     - 3, 2
     - 10 ns, 40 ns

Every set has its own MR2. ``aclk`` runs at 2.604 ns.

``MR4_INTERVAL`` is 0 in every test except ``random_mr4``, ``mr4`` and
``switch_debt``, which poll MR4 every 1,024 and 128 DFI clocks, so that a
fault of MR4 polling shows in those tests and leaves the others to their own
subject. ``ZQ_INTERVAL`` is 200 units (12,800 DFI clocks) and
``CTRLUPD_INTERVAL`` is 0. The plusargs ``+mr4_interval=N`` and
``+zq_interval=N`` override the intervals, ``+trace_line=HEX`` traces one
line in the reference model, ``+dram_trace=N`` prints 2,000 DFI clocks of
commands from clock N, and ``+debt_trace=N`` prints both debts every N
``aclk`` cycles.

The models check the DFI only from the fourth DFI clock of the first reset,
so the test also runs from a random start state of the controller (in
Verilator always, and in the simulator with its two-state random option on
``lnd_dmc``).

A channel stopped by a read-data time-out still drives ``dfi_rddata_en`` for
every read it had issued and ignores their data, so the channel models check
the enables in every test, ``dropped_word`` and ``switch_dropped`` included.

Data path tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Review rows
   * - ``smoke``
     - ID and VERSION, initialization, one line written and read back, the
       read counters
     -
   * - ``random``
     - Narrow, unaligned, wrapping and line bursts on four ports with R and B
       ready 70% of the time, against the reference model
     - D2
   * - ``random_mr4``
     - ``random`` with MR4 polled every 1,024 DFI clocks, so MRR meets reads
     -
   * - ``same_line``
     - Reads and full and partial writes of four ports meeting on four lines
     - D4
   * - ``rows``
     - Row hits and row conflicts in two banks of each channel
     - D2
   * - ``partial``
     - Writes with one half masked, both halves, one full half, and no
       strobes, read back; a partial write followed at once by a full-line
       write of the same line
     - D12
   * - ``burst_errors``
     - DECERR outside the window, SLVERR for bursts that leave their line,
       FIXED bursts of several beats and WRAP bursts over a line, served
       narrow and wrapping bursts, all of one ID so that an early error answer
       shows as an order fault; an exclusive read answered OKAY
     -
   * - ``same_id``
     - Reads of one ID that alternate channels while both channels refresh
     -
   * - ``credits``
     - One port holds RREADY low with 60 reads outstanding while three others
       stream; their rate is printed with and without the hold
     - D5
   * - ``rready_shared_line``
     - One port holds RREADY low with reads waiting in channel B, one of them
       to a line that three other ports then write and read with seven other
       lines. Each of the three keeps at least 75% of the read beats it moves
       in 20,000 ``aclk`` cycles without the hold, and every read is checked
       once the port takes R again. Reads that wait for their own port take
       no bus time, so the quarter left covers the spread of random windows
     - D15
   * - ``writeback_reread``
     - A line written and read again at once on one port while three ports
       keep reads ready; the re-read returns the written data, and the
       longest wait is printed
     - D3
   * - ``w1r1w2``
     - W1 to a line, R1 of it from another port, then a full-line W2: R1
       returns W1's data
     - D4
   * - ``aclk_reset``
     - ``aresetn`` alone pulsed with reads of ID 0 queued and issued and
       writes in flight, then an AR of ID 0 in the first cycle after: it
       returns its own line
     - D7
   * - ``core_reset``
     - ``core_rst_n`` alone with writes and reads queued: requests answered,
       PSLVERR during the reset, a read issued in the first cycle after waits
       for the new initialization and returns the data written before. The
       read's address lies in the window of CONFIG's reset value, which the
       port uses until CONFIG is written again. Because queued writes that
       already had their B are lost with the queues, the reference model
       treats every write before the reset as possible afterwards
     -
   * - ``dropped_word``
     - The channel model drops one read word, then delays a line: no wrong
       data, RD_TIMEOUT, STATUS.STOPPED, ERR_LOG0, RECOVER and traffic after
     - D6
   * - ``refresh_pb``, ``refresh_ab``
     - Traffic over several refresh intervals in per-bank and all-bank mode;
       the debt stays in range, and the REFRESHES counters equal the device's
       count
     - D10

Performance tests
-----------------

Bus use is measured at the device models as data words moved per DFI clock
over a window of 12,000 DFI clocks after 2,000 of warm-up, so peak is 100%.
Targets are the specification's, at the 4266 set.

.. list-table::
   :header-rows: 1

   * - Test
     - What it measures
     - Target
     - Review rows
   * - ``perf_seq``
     - Sequential reads on all four ports, each port two banks from the next
     - 85% per channel
     - D2
   * - ``perf_random``
     - Uniform random reads over 256 MiB
     - 55%
     - D14
   * - ``perf_mix``
     - Random reads and full-line writes, two to one
     - 45%
     -
   * - ``perf_latency``
     - AR handshake to first R beat of a read to an idle bank, PHY latency
       fixed at 3 DFI clocks, the worst of the reads that meet no REF of
       their bank at the pins
     - ``RCD + RL + 4 + 3`` plus 12 DFI clocks and 8 ``aclk`` cycles
     -
   * - ``perf_one_port``
     - One port alone streaming over both channels; rate printed against
       its R channel's 12.3 GB/s, every line checked
     - printed
     - D1, D11
   * - ``perf_slow``
     - Uniform random reads at the 3200 set
     - printed
     - D14
   * - ``perf_partial``
     - Streams of partial writes into sequential lines with one half and
       with both halves masked, while two ports read; bus use and the worst
       read wait printed
     - printed
     - D12
   * - ``perf_allbank``
     - Sequential reads on all four ports in all-bank refresh mode
     - 85% per channel
     - D13

Every test also prints the largest refresh debt that the device models saw
and the longest wait of any read.

Frequency, power and mode-register tests
----------------------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
     - Review rows
   * - ``switch_pairs``
     - A switch between every ordered pair of sets under random traffic;
       SWITCH_DONE, STATUS.ACTIVE_SET and SWITCH_COUNT. Each channel model
       sums, from the switch's first all-bank command to the new set's ZQCAL
       LATCH, the DFI clocks by which each command comes later than both the
       timing rules and the previous command allow, and the sum is checked
       against the specification's 200 DFI clocks. The PHY's handshake falls
       inside the ``FC`` rule, which counts from the rise of
       ``dfi_init_complete``. A channel that ends its drain first also counts
       its wait for the other channel's drain, so the figure errs high
     - D8
   * - ``switch_phyupd``
     - A PHY update at 14 points of a switch, 25 DFI clocks apart, on
       alternate channels; the acknowledge bound, no command or data while it
       is high, and the switch either done or abandoned with the old set
     - D9
   * - ``switch_no_answer``
     - A PHY that ignores ``dfi_init_start``, then one that answers after
       ``INIT_RESPONSE``: PHY_FAIL and the old set kept; then a good switch
     - D9
   * - ``switch_debt``
     - MR4 at its highest rate and a switch started once REFRESH_DEBT reaches
       +8, three times
     - D10
   * - ``switch_refused``
     - CONFIG outside Reset, a write to the active set and to the target set
       during a switch, an unmapped offset, a switch to the active set, and a
       second switch and a self-refresh entry during a switch
     -
   * - ``power``
     - Power-down between bursts and across refresh intervals, software
       self-refresh left by a request and by CTRL.SR_EXIT, SR_COUNT
     - D10
   * - ``mr4``
     - MR4 changed under traffic, one rate above MR4_LIMIT; MR4_STATUS and
       MR4_HOT; the device model scales its debt by the rate read
     - D10
   * - ``switch_dropped``
     - A dropped read word in flight when a switch starts
     - D6, D9
   * - ``ctrlupd``
     - ``CTRLUPD_INTERVAL`` of two units, traffic in bursts with idle gaps:
       controller updates requested, acknowledged and released, with no
       command or data fault around them
     -

Rule tests
----------

Each of these drives a case in which a command could break an LPDDR4 or DFI
rule, and the channel and PHY models check the rule at the pins.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``rule_precharge``
     - MRW, ZQCAL and SRE with all eight pages open: ``RP_AB`` after PRE all
       banks and ``RP_PB`` after each bank's last PRE
   * - ``rule_sr_exit``
     - Self-refresh entered from power-down and left by ``CTRL.SR_EXIT`` a few
       clocks later, 24 rounds: only deselects between the CKE rise and SRX
   * - ``rule_switch_hold``
     - A switch that waits for a PHY update taken in power-down: only
       deselects while the clock changes and during the ``FC`` wait
   * - ``rule_phyupd``
     - PHY updates under traffic at the least RL and ``RDLAT_MAX``: no command
       more than the pick pipeline's clocks after the request, and the
       acknowledge bound
   * - ``rule_debt``, ``rule_debt_hot``
     - LPDDR4-800 sets with MR4 at rates 6 and 7, short ZQ and MR4 intervals
       and traffic on every bank: the debt stays within -64 to +64
   * - ``phyupd_long``
     - MR4 at rate 7 at the 4266 set and row conflicts on every bank, then
       three PHY updates, each requested once a channel owes +47 and held
       for the longest update length after the acknowledge. Only PRE all
       banks and REF all banks go between request and acknowledge, the
       acknowledge comes within its bound with the longest pay-down and with
       both debts at most +24, and the debt stays within +64
   * - ``rule_timeout_en``
     - A dropped read word with 24 reads queued: ``dfi_rddata_en`` for every
       read sent, also after the stop
   * - ``rule_drop_order``
     - Chains of 16 reads of one port and ID to closed rows, a word dropped
       at a moving place in each of 64 rounds: drops keep AR order (queue
       checker)
   * - ``rule_second_timeout``
     - Six read-data time-outs with recovery between them under four-port
       traffic to hot lines: every request answered

Reset tests
-----------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``reset_core_queued``
     - ``core_rst_n`` alone while reads wait in the ports and writes in their
       packets, then initialization and reads and writes of every port to
       both channels with their own data
   * - ``reset_apb_early``
     - An APB write and read in each of the first aclk cycles after
       ``aresetn``: taken after wait states, never PSLVERR
   * - ``reset_core_edges``, ``reset_aclk_edges``
     - Each reset alone at 12 offsets over the other clock's cycle under
       traffic: outputs change only at their own clock's edges, every
       handshake answered once, and data checked after each reset
   * - ``reset_split_resolve``
     - Each reset alone under traffic, three times, with the reader of every
       crossing FIFO that the reset clears seeing the cleared write pointer
       one cycle before the reset state: no entry taken that was not written,
       the newest of three ports' writes to a line read back after
       ``aresetn``, and no stale R line or second B after ``core_rst_n``
