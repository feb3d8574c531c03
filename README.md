# Lindy-LLC

This repository holds two blocks of a smart camera SoC: the last-level cache
below, at release 1.0, and the DRAM controller below it, which is in
development (see [DRAM controller](#dram-controller)). Both share the
build, the test runner and CI.

Lindy-LLC is a 4 MiB memory-side last-level cache for a smart camera SoC. It
sits between the SoC interconnect and the DRAM controller and serves the image
signal processor, two NPU DMA ports and the CPU cluster through four 256-bit
AXI4 slave ports. Every DRAM access passes through it, so it needs no snooping.

This is release 1.0. The `VERSION` register reads `0x00010000`.

```
  AXI4 slave x4          +-----------+  request links  +-----------------------------+  AXI4 master x4
 ------------------------| lnd_port  |==+=============>| lnd_slice x4                |---------------->
  (ISP, NPU0, NPU1, CPU) | x4, ROB   |  |  lnd_xbar    |  tag pipe S0..S6, data array|  DRAM controller
                         |           |<=+==============|  32 MSHRs, 32 evict entries |
                         +-----------+  responses      |  set walker, prefill queue  |
                              ^ way masks              +-----------------------------+
                              |                              ^ walks        ^ prefill lines
  APB, frame_sync -----> lnd_part_ctrl ----------------> lnd_maint      lnd_stash
                         (registers, commit, counters) --> irq
```

## Features

- Four slices of 1 MiB, each with 1024 sets of 16 ways of 64-byte lines. Lines
  are spread over the slices by `a[7:6]^a[9:8]^a[11:10]^a[13:12]`.
- Four AXI4 slave ports (256-bit data, 40-bit address, 8-bit ID) taking INCR,
  WRAP and FIXED bursts of every size. Each port has a 64-entry read reorder
  buffer that keeps same-ID order across slices and 32 write-burst trackers.
- In each slice, a seven-stage tag pipeline does one lookup per cycle with
  2-bit RRIP victim choice inside the requester's way mask. Each slice also
  has 32 MSHRs with secondary-miss merging and a 32-entry eviction buffer
  that forwards to later reads. Its AXI4 master never makes write-backs wait
  behind fills, and a port that stops taking R data holds back only its own
  reads.
- The data array is built from four banks of single-port RAM with SECDED
  (72,64) and read-modify-write for partial writes. Uncorrectable errors
  answer SLVERR, are logged with their address and kind, and raise the
  interrupt. Corrected errors are counted.
- Eight way partitions. Each transaction carries a snapshot of its mask taken
  at its address handshake. Shadow masks written over APB are committed on
  the next `frame_sync` pulse, or by software, in one cycle. A reclaim bit
  per partition writes back and invalidates the ways a commit takes away.
- Maintenance commands (clean, invalidate or both, by partition or by
  address range) walk all four slices while traffic continues, taking at
  most one pipeline slot in four, and signal done by status and interrupt.
- A stash prefill engine fetches descriptor ranges into a partition, with at
  most 8 lines in flight per slice and the active mask taken line by line.
  Full-line stash writes allocate without a DRAM read, and consume-once reads
  drop their lines without write-back.
- Per-partition occupancy and hit counters, and a write-back error log.
- Every write merged into an MSHR is acknowledged when the MSHR installs its
  line, and only reads take replay slots. While an MSHR replays, only the
  ports with a read waiting in it are held off its line.
- A port request that has waited four cycles for its slice's pipeline becomes
  urgent and holds the other ports off its set, and their partial writes off
  its bank, so it issues within a bounded time whatever the other ports send.

## Using it

The ports, ordering rules, errors, reset and registers are specified in
`doc/interface.rst`. The C register header is `sw/lnd_llc_regs.h`. The RTL
file list is `rtl/lnd_llc.f` with top module `lnd_llc`. A simulation also
needs the RAM macro models in `rtl/macros.f`. Design notes for each unit are
in `doc/` (start at `doc/index.rst`). `doc/integration.rst` covers clock,
reset, parameters, RAM macros and constraints, and `doc/design_review.rst`
lists the review findings with the test or proof that covers each one.

## Building and testing

The test command is `bash .ci/run`. It runs `make lint test elab coverage
formal mutants`, lets every step run after a failure, and ends with a table of
the wall and CPU time of each step. `JOBS` sets the parallel jobs (all cores
by default).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` on the cache at 1024 and 16 sets and on the controller, slang `-Weverything` on both, and the Verible formatting check, side by side |
| `make test` | Every `sim` and `both` test of `dv/tests.list`, both blocks and the system test, under the simulator, the largest testbenches first |
| `make elab` | Elaborates both blocks and refuses latches, loops, and undriven or multiply driven nets |
| `make coverage` | Every `both` and `vlt` test under Verilator, one coverage build per testbench and parameter set, the longest builds first, then line and branch coverage of the shipped RTL against 90% each (`dv/coverage/report.py`, exclusions with their reasons in `dv/coverage/exclusions`) and the test plan's cover points (`dv/coverage/check_points.py`) |
| `make formal` | The SymbiYosys proofs of `dv/formal` (`doc/formal.rst`). `make formal-faults` shows that each proof fails on its planted fault |
| `make mutants` | Runs the planted faults of `dv/mutants/mutants.tsv`, then those of `dv/mutants/dmc_mutants.tsv` for the controller's units that have joined. These are deliberate test bugs, each applied to a copy |
| `make synth` | Synthesizes the cache at full size at the ASAP7 slow corner (`SYNTH_TOP=lnd_slice` for one slice, `SYNTH_TOP=lnd_dmc` for the controller) |
| `make pnr` | Layout of each unit at 16 sets per slice through OpenROAD-flow-scripts, its equivalence proof, and the gate-level tests (outside CI, see `syn/README.rst`) |
| `make model` | Runs the Murphi protocol models of both blocks (outside CI, needs the Debian package rumur) |

The tools each step uses, and their versions, are listed in
`tools/README.rst`.

The tools column of `dv/tests.list` says where each test runs, and every
test runs in CI at least once. Most tests run twice, once under the
simulator in `make test` and once under Verilator in `make coverage`. The
slice tests, the crossbar sizes of `xbar_odd` and `xbar_one_slot`, and the
walk tests `maint_walk_1024`, `maint_walk_rate` and `maint_walk_queue2` run
under the simulator only, with all their checks, so that CI fits its two
hours on a 2-core machine. Their Verilator builds and runs took more than a
third of the coverage step's CPU time before the split. Without them,
line and branch coverage and the cover points still meet their targets. Note
that the multi-row read path of the RAM wrapper (two lines and two branches
of `rtl/common/lnd_ram_1r1w.sv`) is then no longer measured, because only
the slice testbench's 1024-set slice instantiates it in a Verilator model.

The coverage builds instrument `rtl/` only. `dv/coverage/verilator.vlt`
turns coverage off for the testbenches, models and checkers, and leaves the
covergroups of `dv/cov` on. On the crossbar model this cut the build's CPU
time by a fifth (185 against 230 seconds) and left every point of the RTL
and its hit or miss unchanged.

`.ci/run` was timed once on a clean clone with an empty HOME, on this 8-core
machine with nothing else running. Every step passed. It was not timed on two
cores for this release (see known issues).

| Step | 8 cores, wall min | 8 cores, CPU min |
|---|---|---|
| `make lint` | 0.9 | 1.9 |
| `make test` | 10.9 | 78.3 |
| `make elab` | 0.0 | 0.0 |
| `make coverage` | 25.8 | 126.7 |
| `make formal` | 2.9 | 11.0 |
| `make mutants` | 2.0 | 10.1 |
| all steps | 42.5 | 228.0 |

The simulator runs each test on one thread and keeps its compiled work in a
cache under the run's folder (`build/regress/sim_cache`, about 1.1 GB), and
a test that has failed stops at its twentieth error. Both mutant tables run in
one pool, the mutants with the longest tests first, and the long proofs of
`make formal` start first. In `make coverage` the Verilator build of the
cache's top-level testbench is the longest chain (about 12 to 15 CPU
minutes); one of its files, the testbench's test code as one function,
compiles for about four CPU minutes at `-O1`, and a build wholly at `-O0`
ran its tests three to four times slower.

## Measured results

Each figure below was printed by a test of `make test` (test name in
parentheses) in the final `.ci/run` on the RTL of this release, or by the
make target named in its row.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Unloaded read-hit latency, AR handshake to first R beat, 32 and 64 bytes | at most 14 cycles | 11 cycles at 16 and 1024 sets (`top_latency`, `top_latency_1024`) | `make test` |
| Line lookups per cycle, uniform random single-beat hits on all four ports, no backpressure | at least 3.6 | 3.832 (`top_throughput`) | `make test` |
| Longest address-handshake wait across 14 commits under hit traffic | at most 16 cycles | 15 cycles (`top_commit_traffic`) | `make test` |
| Flush of one partition with every slice idle, 1024 sets, no dirty lines, command to done | at most 1,200 cycles | 1,034 cycles (`top_maint_perf`) | `make test` |
| Flush of a partition of four dirty ways (16,384 write-backs), 1024 sets | at most 1,200 cycles plus the write-back drain | 19,129 cycles (`top_maint_perf`) | `make test` |
| Other partitions' hit throughput during that flush, uniform random hits on all four ports | at least 0.75 of the rate without the flush | 0.908 (`top_maint_perf`) | `make test` |
| The same with 2,048 hit lines, 48 reads outstanding per port, memory latency 60 cycles and B 30 cycles after the data, eight draws of the hit lines | at least 0.75 on every draw | 0.8286 to 0.8478, mean 0.8414, flushes of 10,041 to 10,176 cycles (`top_maint_hit_share`) | `make test` |
| Worst read of port 3, AR handshake to first R beat, to a set whose 15 dirty lines a flush reads out while ports 0 to 2 keep its data bank busy | at most 58 cycles (the 14-cycle hit plus the 44-cycle issue bound) | 14 cycles at 16 sets, 15 at 1024 sets (`top_readout_bound`, `top_readout_bound_1024`) | `make test` |
| Write-back rate of a flush, 16 dirty lines per set, every slot taken, 60-cycle entry hold | reported | 0.491 lines per cycle per slice, against 0.516 that the eviction buffer retires (`maint_walk_rate`) | `make test` |
| Prefill lines per cycle, memory latency 60 to 200 cycles | reported | 0.205 (0.415 at 60 cycles, 0.147 at 200) (`top_prefill_rate`) | `make test` |
| Lines per cycle of ports 1 to 3 with random misses while port 0 holds RREADY low | reported | 0.657, against 0.681 without the hold (`top_rready_hold`) | `make test` |
| Share of completed lines per port, all ports missing into one-way and two-way masks | each port at least half of the mean | 60.2%, 66.2%, 136.8% and 136.8% of the mean, worst address wait 441 cycles (`top_fairness`) | `make test` |
| Worst read time of a port whose set two other ports keep busy, AR handshake to last R beat, eight patterns | at most 256 cycles (the test's own bound) | 23 cycles (`top_set_contention`) | `make test` |
| Time that six more merged writes per MSHR add to the worst read replay, all 32 MSHRs of a slice | reported | 160 cycles (530 against 370 from AR to first R) (`top_replay_wait`) | `make test` |
| Worst setup slack of the whole block at 1024 sets, slow corner, 2.604 ns, ideal clock without buffering | at least 0 | +58.8 ps, total negative slack 0, layout estimate +24 ps (1,201,296 cells) | `make synth` |
| Worst setup slack of one slice at 1024 sets, same conditions, with the link times of `syn/lnd_slice.sdc` on every input and output | at least 0 | +37.3 ps, total negative slack 0, layout estimate -31 ps (208,613 cells, see known issues) | `make synth SYNTH_TOP=lnd_slice` |
| Worst setup slack of the crossbar, same conditions and link times | at least 0 | -229.0 ps, layout estimate -64 ps (251,063 cells, see known issues) | `make synth SYNTH_TOP=lnd_xbar SYNTH_PARAMS=` |
| Worst setup slack of one port, same conditions and link times | at least 0 | +94.0 ps, total negative slack 0, layout estimate +41 ps (32,926 cells) | `make synth SYNTH_TOP=lnd_port SYNTH_PARAMS=` |

## Layout results

`make pnr` lays out the block unit by unit at 16 sets per slice, where the
data array columns still use RAM macros (`syn/README.rst`, Layout). Every
link between two units has one time in the period: the driving unit's output
delay and the receiving unit's input delay add up to one period, with the
split taken from the worst paths of each link in a synthesis of the whole
block with its unit borders kept (`make pnr-links`). Each unit was laid out
once on the RTL of this release, by its own target (`make pnr-<unit>
PNR_THREADS=4`), one after another on an 8-core machine that ran synthesis,
proofs and simulations at the same time, and the routed netlist of every unit
was proved equal to its RTL by the equivalence checker, with the macros
compared at their pins. Every unit routed every net with no router DRC
violation.

| Unit | Cells | Macros | Area (um²) | Utilization | WC setup / hold | BC setup / hold | Flow time | Equivalence |
|---|---|---|---|---|---|---|---|---|
| Partition control with engines | 12,898 | 0 | 1,711 | 45.4% | +206.8 / +43.2 ps | +746.2 / +34.6 ps | 0.7 min | proved, 4 s |
| Port | 40,086 | 4 | 6,568 | 43.0% | +277.8 / +47.3 ps | +370.2 / +31.1 ps | 1.5 min | proved, 17 s |
| Crossbar | 311,102 | 96 | 50,763 | 44.4% | +71.0 / +29.6 ps | +326.0 / +33.2 ps | 8.8 min | proved, 60 s |
| Slice, 16 sets | 281,406 | 110 | 46,311 | 42.8% | +168.8 / +45.5 ps | +240.6 / +19.6 ps | 9.1 min | proved, 131 s |

The gate-level steps (`make pnr-gate-reset pnr-gate-random PNR_THREADS=4`),
run on the same RTL, synthesized the whole block at 16 sets (1,312,272 cells,
-23.3 ps with ideal clocks, which the gate-level tests do not need). Started
from unknown values, the netlist left reset with every AXI valid and ready
signal of the slave and master ports, PREADY, PSLVERR and the interrupt known
in all 130 cycles checked from two cycles into reset (`tb_gate_reset`, 3
checks passed). The top-level `random` test with 40 bursts per port then
passed on the netlist, with 1,590 reads checked against the reference model
and no error (8 checks passed).

## Verification results

In the final `.ci/run`, `make coverage` measured 99.6% of the lines (1,464 of
1,470) and 99.9% of the branches (909 of 910) of the cache's RTL, with 44
points excluded by four exclusions, and every one of the 80 cover points of
the test plan was hit.
Verilator counts lines in procedural code only, so continuous assignments are
not in the line figure.

`make formal` proved the properties below (`doc/formal.rst`), with the
times of the final `.ci/run`, four proofs at a time. Each proof failed on its
planted fault in `make formal-faults` or in the MSHR and eviction fault
tables.

| Proof | Kind | Time |
|---|---|---|
| Epoch commit: masks change together, from the armed shadow set, on a commit only; every request carries the mask of its address handshake | unbounded (PDR) | 32 s |
| MSHR hazards: one MSHR per line, no second allocation, no merge after the install slot, victim guard, every merged write acknowledged once, only ports without a read target hit a replaying line | k-induction, depth 14, and BMC | 172 s and 14 s |
| Eviction buffer: no DRAM read before B, forwarded data, same-line AW order, no retirement during a copy | unbounded (PDR), four tasks | 8 to 41 s |
| Crossbar input queue: every request delivered once, in order, whole, through issue, commit and rewind | bounded, depth 11 | 11 s |
| Reorder buffer: every line returned once, in same-ID order | bounded, depth 9 | 18 s |
| Walk slot granted within 9 cycles; port request issued within 13 cycles with no other source in its bank | k-induction, depth 16 and 20 | 4 s and 173 s |
| Port request issued within 44 cycles while other ports send to its set and bank, other ports' partial writes held off its bank | k-induction, depth 20 | 21 s |
| Read-out lane: a chosen way read out within 24 cycles (exact), the slot offer raised over no waiting offer and held with its set until its grant, the granted slot reads out even with a full report queue, pending ways at S1 exactly those whose entry is not yet live | k-induction, depth 20, and a cover run | 30 s and 7 s |

In the final `.ci/run`, `make mutants` killed 35 of the cache's 37 rows, and
m18 and m35 survive and are proved equivalent (`dv/mutants/README.rst`).
`make test` ran 192 tests of both blocks and the system test without a
failure, and no test is listed as known to fail. `make coverage` ran 155
under Verilator without a failure.

The protocol models (`make model`) explore 819,788 states (message
model) and 2,852,238 states (pipeline model) without error, in 149 s and
100 s with two verifier threads, and each of their 13 copies with one rule
left out found its counterexample. These two were not run again after the
read-out lane, which they do not model. The walk model, which holds the
lane, explores 1,626,466 and 2,992,362 states for the clean and the
invalidate of a partition and 4,285,077 for the range commands, without
error, in 123 s, 279 s and 158 s with two threads each on a shared machine,
and each of its 14 copies with one rule left out finds its counterexample.

## Known issues

Release 1.0 has no known case of data corruption or of a hang. The items
below are open.

Targets missed or not fully shown:

- `.ci/run` took 42.5 minutes on this 8-core machine, against the aim of half
  an hour, and 228 CPU-minutes, so two cores of the same speed would need
  close to two hours, the limit of a CI run. It was not timed on two cores.
  The Verilator builds and runs of `make coverage` (127 CPU-minutes) and the
  simulator runs of `make test` (78 CPU-minutes, of which the eight seeds of
  the slice testbench take 18) take most of it.
- Synthesized alone with the link times of its constraints, the crossbar
  misses its 745 ps request link by 229.0 ps (layout estimate -64 ps), on
  the queue bypass from the link register through a net of 124 loads. The
  slice's layout estimate misses by 31 ps on its corrected-error flag output,
  which has 320 ps of its link. Each unit's layout meets these paths.
- The layout was made unit by unit, because the whole block at 16 sets has
  1.31 million cells. The wires between units and a block-level clock tree
  are not timed. The units' ports are timed against the clock at each unit's
  median flip-flop, which assumes that the block's tree gives the partners a
  latency close to it. The link times come from a synthesis with the unit
  borders kept, not from the flat netlist, and for three links (the port's
  requests into the crossbar, the way masks and the reset-clear signal into
  partition control) none of the 400 worst paths crossed the border, so the
  receiver's share there is a bound taken from the slack range.
- The layout reads copies of the PDK's RAM abstracts whose supply rails end
  96 nm short of the macro edge (`syn/pnr/macro_abstracts.py`), because the
  stock abstracts put the M4 rails 24 nm from the signal pins, closer than
  the M4 spacing rule, and every route to those pins is a DRC violation.

Weaknesses found and left open:

- The longest address-handshake wait across the 14 commits under hit traffic
  of `top_commit_traffic` is 15 cycles, one cycle inside its target of 16.
  The registered free-entry offer of the port's order lists lengthens this
  wait by about 9 cycles in that test, and why was not studied.
- The input queue proof (depth 11) and the reorder buffer proof (depth 9)
  are bounded. The slot proofs leave out installs, replays and prefill, which
  go ahead of ports by design. The bound of 44 cycles for a contended port
  request may be one cycle loose, and it assumes that another port presents
  the same request until it is granted unless it had a grant in the last
  three cycles, which rests on the input queue's rewind timing and is not
  proved (`doc/formal.rst`).
- The read-out lane proof assumes that a granted lane slot's S3 cycle finds
  no slot in S3 and no S6 write in the lane's bank, and that the walker holds
  its offer until it is taken. The tag pipeline checker asserts both in
  simulation only. The proof's data array returns no data, so line contents
  are not checked there, and the checker's own rule for the granted slot
  excuses a slot after a read-out in the 3 cycles before it, which is weaker
  than what the proof shows.
- Under hits a flush is paced by the read-out lane, which takes one set at a
  time: the flush of `top_maint_hit_share` takes about 10,000 to 10,200
  cycles.
- A request refused because its line waits in the read-out lane retries at
  every wake-up of its queue, and each retry takes a slot.
- The walker's unit testbench models a pipeline that writes back one line
  per slot, so the lane's path is tested only in the slice and top-level
  tests and the walk model. The eviction buffer proof does not cover
  reserved entries or the lane's allocation port. The slice test
  `hits_under_walk` passes with 0.744 against its own bound of 0.74.
- While a port is urgent, the partial writes of the other ports to its bank
  are held back even when they will miss and never hold the bank, because
  the arbiter sees the request's partial bit but not yet its hit.
- A read waiting to replay in an MSHR waits for the MSHR's older write
  acknowledgements. With seven merged writes in each of a slice's 32 MSHRs
  the worst read took 160 cycles longer than with one (`top_replay_wait`).
- Failed fills still answer their write targets in replay slots.
- A prefill descriptor's lines in one slice start only after that slice has
  finished every line of the previous descriptor, so short descriptors run
  at about 0.18 lines per cycle against 0.24 for long ones.
- A port that streams reads into a slice while its own read waits to replay
  holds back its reads only while its response credit is short, so the
  replay wins the slot by its priority.
- A full-line write without the stash bit still reads DRAM on a miss.
- A poisoned granule that takes one more bit flip holds a triple error,
  which SECDED cannot detect in every case: for 16 of the 72 bit positions it
  reads as corrected with wrong data.
- The reference model gives up on a read whose search needs more than
  200,000 steps or 32 alternative choices, and reports it as a failure.
- The `top_rready_hold` ratio with and without the hold varies by about 6%
  from seed to seed at 500 bursts per port.
- The Murphi models leave out the data-array stages S3 to S6, interleaved
  sets, masks wider than one way, errors, commits, prefill, the slot
  arbiter's urgent turn and fairness, and the walk model has one set and at
  most two requests (see `doc/protocol_model.rst`). The message and pipeline
  models now store each state once up to a renaming of MSHRs, eviction
  entries and ports, and took 149 s and 100 s with two verifier threads on
  an 8-core machine shared with other work (load average 6 to 15), within
  their five-minute budget. A more heavily loaded machine can still take
  longer.
- Verilator places line points only in procedural code and case items and
  branch points only on `if` and `?:`, so the line figure of `make coverage`
  leaves out continuous assignments.
- The response queues of the crossbar cannot fill at the top level, because a
  slice takes the credits of a line when it issues it and the port's arbiter
  pops a busy queue within four cycles. Their full-queue cover point is taken
  in the crossbar testbench (`xbar_16`).
- The equivalence proofs of the surviving mutants are not part of
  `make mutants` and must be run again by hand after a change to their unit
  (`dv/mutants/README.rst`). The eqy proof of m18 took 34 minutes with two
  jobs, and the SymbiYosys proof of m35 under a minute per task.

# DRAM controller

The DRAM controller `lnd_dmc` sits below the cache. It takes the cache's four
memory-side AXI4 masters and drives two 16-bit LPDDR4/LPDDR4X channels through
one DFI interface each at a 1:4 clock ratio, with four frequency sets that
software switches while traffic runs. It is in development: every unit is
written and runs at its own top level, and the items of its known-issues list
below are open. Its coverage run and proofs have not joined CI yet.

```
 AXI4 slave x4   +--------------+ crossings +-------------+   +----------------------------+  DFI A
 ----------------| lnd_dmc_port |==========>| dispatch    |==>| queue -> sched -> dfi  (A) |------->
 (cache slices)  | x4 (aclk)    |<==========| (core_clk)  |   | maint (A)                  |
                 +--------------+  R, B     +-------------+   +----------------------------+  DFI B
                                                          \==>| queue -> sched -> dfi  (B) |------->
 APB --> bridge (aclk) ==> lnd_dmc_regs (core_clk) --> lnd_dmc_seq (init, PD, SR, frequency, updates)
```

## Features

- Four AXI4 slave ports (256-bit data, 40-bit address, 6-bit ID) on `aclk`,
  taking INCR and WRAP bursts inside one 64-byte line. Bursts that leave their
  line are answered SLVERR and addresses outside the DRAM window DECERR.
- Lines map to channel, column, bank and row by a fixed hash that spreads
  power-of-two strides over both channels and eight banks, with 1 GiB or
  2 GiB per channel.
- Each port sends reads through one crossing per channel, gathers each write
  burst into one line packet, and keeps same-ID read order across channels.
  B returns when the channel queue accepts the write.
- Per channel, 32 read and 32 write entries with age matrices, read-after-
  write, write-after-read and write-after-write hazards without merging, and
  urgent writes. Each port owns a 10-line return buffer in each channel, and
  a read enters the channel queue only with a line of it reserved.
- A first-ready first-come scheduler per channel, with timers for every rule
  of the active set, write watermarks and a batch budget, an age limit, urgent
  and aged entries that force their direction, open pages with an idle close,
  and WR BL32, WR BL16 or MASK WRITE by halves.
- Per-bank or all-bank refresh with a debt of eight intervals either way,
  scaled by the MR4 rate, ZQ calibration, MR4 polling and software mode
  register reads and writes.
- Initialization, power-down, self-refresh, frequency switching between four
  register sets with the DFI init handshake and both LPDDR4 set points, PHY
  update acknowledge from every state, controller updates, and a read-data
  time-out that stops the channel and answers its reads SLVERR.
- Register accesses cross one at a time on a handshake; counters, an error
  log and an interrupt.

## Using it

The ports, clocks, address map, ordering rules, DFI commands, timing rules,
operations, errors, resets and registers are specified in
`doc/dmc_interface.rst`. The C register header is `sw/lnd_dmc_regs.h`. The
RTL file list is `rtl/lnd_dmc.f` with top module `lnd_dmc`, and a simulation
also needs `rtl/macros.f`. The design notes of its units are listed in
`doc/index.rst`, and `doc/design_review.rst` holds its review rows D1 to D17
with the test or run that covers each.

## Measured results

Each figure below was printed by a test of `make test` (test name in
parentheses) at the LPDDR4X-4266 set, in the final `.ci/run`, or by the make
target named in its row. Bus use is the share of the data bus's peak, one line
per four DFI clocks, given for channel A and channel B.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Sequential reads on all four ports, per-bank refresh | at least 85% | 99.0% and 99.0% (`dmc_perf_seq`) | `make test` |
| Uniform random reads | at least 55% | 68.8% and 70.5% (`dmc_perf_random`) | `make test` |
| Random reads and full-line writes, two to one | at least 45% | 58.6% and 59.0% (`dmc_perf_mix`) | `make test` |
| Unloaded read to an idle bank that meets no refresh of that bank, AR handshake to first R beat | at most 12 DFI clocks and 8 `aclk` cycles beyond RCD, RL, the burst and the PHY latency (92.1 ns here) | worst 83.3 ns (32 aclk cycles) of 32 reads, 5 reads that met a refresh left out (`dmc_perf_latency`) | `make test` |
| Frequency switch, DFI clocks beyond the drain, the device's waits and the PHY handshake, every ordered pair of sets | at most 200 | 18 to 131 (`dmc_switch_pairs`) | `make test` |
| One port alone streaming reads over both channels | reported | 11.80 GB/s, 69.3% and 69.3%, against the 12.3 GB/s of its R channel (`dmc_perf_one_port`) | `make test` |
| Uniform random reads at the 3200 set | reported | 79.5% and 81.1% (`dmc_perf_slow`) | `make test` |
| Partial-write streams with reads waiting, one half masked and both | reported | 57.6% and 50.9% of channel A, worst read wait 632 and 752 `aclk` cycles (`dmc_perf_partial`) | `make test` |
| Sequential reads in all-bank refresh mode | reported | 99.4% and 99.3% (`dmc_perf_allbank`) | `make test` |
| Lines per microsecond of three ports while the fourth holds RREADY low, against without the hold | reported | 250.0 against 249.6 (`dmc_credits`) | `make test` |
| Read beats of each of ports 1 to 3 in 20,000 `aclk` cycles while port 0 holds RREADY low with a read of a line they write and read, against the same traffic without the hold | at least 75% (the test's bound for "only its own reads stall") | 2,774 to 3,368 against 2,710 to 3,130 on three seeds (`dmc_rready_shared_line`) | `make test` |
| PHY update held 32 eighths of the interval in force after the acknowledge, MR4 at rate 7, requested near +48: acknowledge delay, debt at the acknowledge and largest debt | acknowledge within 1,638 DFI clocks, debt at most +24 at it and +64 throughout | 495 to 676 DFI clocks, 18.1 to 24.5, largest 51.2 to 56.6 on three seeds (`dmc_phyupd_long`) | `make test` |
| Largest refresh debt seen, eighths of tREFI | at most 64 | 48 and 50 with MR4 at its highest rate (`dmc_mr4`), and 51 at the LPDDR4-800 sets with MR4 rates 6 and 7 and short ZQ and MR4 intervals (`dmc_rule_debt`, `dmc_rule_debt_hot`) | `make test` |
| Worst setup slack at the slow corner, `core_clk` 1.875 ns, ideal clocks | at least 0 | -105.4 ps, on the read pointer of the DFI unit's write-data wait queue, before buffering; the layout estimate meets the clock by 8 ps (355,103 cells, 80,826 flip-flops, total negative slack -4.5 ns over both clocks) | `make synth SYNTH_TOP=lnd_dmc` |
| Worst setup slack at the slow corner, `aclk` 2.604 ns, ideal clocks | at least 0 | -86.0 ps, from a port's read slot free flags into the per-ID slot heads | `make synth SYNTH_TOP=lnd_dmc` |
| Worst slack of the paths between the clocks, each bounded to 1.875 ns (Gray pointer bits to 0.9375 ns) | at least 0 | `aclk` to `core_clk` +496.5 ps, `core_clk` to `aclk` +745.2 ps, Gray pointers +745.2 ps | `make synth SYNTH_TOP=lnd_dmc` |

The device model checks every timing rule of the active set on every command
in every test, and the frequency-switch figure counts the time a channel that
drained first waits for the other. The protocol models of `make model` pass
(1,033,239 states in 135 s for the queue model, 992,172 states in 134 s for
the same with one return line, 1,128,730 states in 17 s for the sequencer
model, two verifier threads on a machine shared with other work), and each of
their 28 copies with one rule left out finds its counterexample
(`doc/dmc_protocol_model.rst`).

## Known issues

The controller is not released. These items are open.

Targets missed or not yet measured:

- Synthesis at full size misses both clocks with ideal clocks before
  buffering (`make synth SYNTH_TOP=lnd_dmc`): `core_clk` by 105.4 ps and
  `aclk` by 86.0 ps, on the paths in the table above, with a total negative
  slack of 4.5 ns. The layout estimate meets `core_clk` by 8 ps. The `aclk`
  path became the worst when the R crossing's head got its own register so
  that every path between the clocks meets its 1.875 ns bound; two attempts
  (the register alone gave -188.0 ps, a search of the read slots in groups of
  eight -77.5 ps in a run before the last dispatcher change) did not close
  it. The scheduler's pick is deeper than the plan's 13 gate levels. No
  layout has been made.
- Line and branch coverage, cover points and formal proofs of the controller
  have not been run. Its RTL is built without coverage, and `make coverage`
  reports the cache only.
- Of the 30 mutants of `dv/mutants/dmc_mutants.tsv`, 26 are killed by their
  tests and 3 are proved equivalent. d20 is waived: the bank mask already
  covers its change by an argument read from the RTL that no proof backs
  (`dv/mutants/README.rst`).

Weaknesses found and left open:

- The read-data time-out finds a lost word at the next word only because the
  PHY's read latency is programmed exactly. A read whose data words share
  `dfi_rddata_en` clocks with another command's, which only a scheduler fault
  can cause, never times out.
- A PHY that drops `dfi_init_complete` and never raises it again leaves the
  sequencer waiting, because `INIT_RESPONSE` bounds only the drop.
- After a read-data time-out an MRR is answered 0, which the maintenance unit
  takes as the normal refresh rate until the next MR4 read.
- A PHY or controller update that finds a channel's debt above +23 first
  pays it down with a precharge and up to five rounds of REF all banks,
  about 500 to 800 DFI clocks in which no traffic moves. In per-bank mode
  at MR4 rate 7, normal traffic does not bring the debt back down between
  updates, so later updates of `dmc_phyupd_long` start at +53 to +55.
- The debt stays in range after an update that ends inside a switch's
  blocked steps only while `FC` of every set keeps those steps within 7
  eighths of the interval in force. The controller does not check the
  programmed `FC` against it.
- A read holds its return line from dispatch to the R handshake, so one
  port streaming alone lost about 1% of its rate against a reservation at
  the pick.
- An own reset that lands in a crossing side's Clear or acknowledge cycle
  releases that side's crossing reset between clock edges. The side is
  closed and clears again before it opens, so nothing is taken from it.
  After `core_rst_n` alone the dispatcher sees a purge request from every
  port until each port's low request crosses, which finds nothing only
  because a port opens a register round trip after `core_up` at the
  earliest, an order no assertion checks.
- A software mode-register command accepted just before an operation starts
  is issued after it, after a switch on the new set point. A ZQCAL START
  withdrawn at a switch or self-refresh entry still runs once after it. MRW,
  ZQCAL and SRE also wait for `RFC_PB` of a refreshing bank, which the timing
  table does not ask for.
- `dfi_init_start` is gated by `dfi_phyupd_req` without a flop, so the PHY
  never sees both high, and the sequencer's request valid to the schedulers
  is combinational in the clock of an acknowledge that follows a withdrawal
  for a PHY update. Synthesis times both with the rest, and neither was
  looked at on its own.
- After `aresetn`, an APB access waits until the bridge knows the state of
  the core side, up to about 50 `aclk` cycles at the 4266 set, and after
  either reset ARREADY rises about 28 to 31 `aclk` cycles after the release.
- The switch times of `dmc_switch_pairs` move with the start time of the
  traffic: a variant of the crossing reset that only moved the traffic start
  gave 230 DFI clocks for F0 to F3 against the target of 200.
- The channel model cannot see the phase of the controller's refresh interval
  counter at the pins, so it allows the debt one eighth beyond -64 to +64;
  the controller's own checker holds the exact range.
- ZQ calibration, MR4 reads and software mode-register commands that fall due
  in power-down wait until the channels leave it.
- A read waits at its port while its ID has reads in the other channel. With
  IDs reused at random from eight, one port's read rate fell to about a third
  of its peak. The cache gives each MSHR its own ID, so this is rare there.
- Commands that share a bank, the column bus or the activate window go out
  at least three DFI clocks apart, which slows streams of BL16 halves and
  short rules of slow sets.
- The longest wait of a request that the scheduler's note states
  (`doc/dmc_sched.rst`) is about ten times the longest wait measured.
- The testbench's checks start at the first `core_clk` edge, so the system
  test holds the DFI control outputs at their reset values across that edge
  to start from a random state.
- Not tested at the top level yet: software MRR and MRW through the
  registers beyond `dmc_mr_cmd`, the `irq` pin, `ERR_LOG1`, the counters other
  than reads and refreshes, 17-bit rows, WRAP bursts of an illegal length, PHY
  updates during initialization and self-refresh, a debt pay-down that first
  leaves power-down or finishes a switch's FC wait (the sequencer's unit
  testbench covers both), the register handshake and the purge flags with a
  synchronizer forced to resolve early (the crossing testbench covers the
  handshake), and a frequency switch under cache traffic in the system test.
- Elaboration warns that an array read in the register file and one in the
  DFI unit can index past the end of their arrays, which would read X in
  simulation. No test has seen such a read, and the code was not changed.
