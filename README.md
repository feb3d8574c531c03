# Lindy-LLC

Lindy-LLC is a 4 MiB memory-side last-level cache for a smart camera SoC. It
sits between the SoC interconnect and the DRAM controller and serves the image
signal processor, two NPU DMA ports and the CPU cluster through four 256-bit
AXI4 slave ports. Every DRAM access passes through it, so it needs no snooping.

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

## Using it

The ports, ordering rules, errors, reset and registers are specified in
`doc/interface.rst`. The C register header is `sw/lnd_llc_regs.h`. The RTL
file list is `rtl/lnd_llc.f` with top module `lnd_llc`. A simulation also
needs the RAM macro models in `rtl/macros.f`. Design notes for each unit are
in `doc/` (start at `doc/index.rst`), and `doc/design_review.rst` lists the
review findings with the test or proof that covers each one.

## Building and testing

The test command is `bash .ci/run`. It runs `make lint test elab coverage
formal mutants`, lets every step run after a failure, and ends with a table of
the wall and CPU time of each step. `JOBS` sets the parallel jobs (all cores
by default).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` at 1024 and 16 sets, slang `-Weverything`, and the Verible formatting check, side by side |
| `make test` | Every `sim` and `both` test of `dv/tests.list`, under the simulator, the top-level and slice tests first |
| `make elab` | Elaborates the block and refuses latches, loops, and undriven or multiply driven nets |
| `make coverage` | Every `both` and `vlt` test under Verilator, one coverage build per testbench and parameter set, the longest builds first, then line and branch coverage of the shipped RTL against 90% each (`dv/coverage/report.py`, exclusions with their reasons in `dv/coverage/exclusions`) and the test plan's cover points (`dv/coverage/check_points.py`) |
| `make formal` | The SymbiYosys proofs of `dv/formal` (`doc/formal.rst`). `make formal-faults` shows that each proof fails on its planted fault |
| `make mutants` | Runs the planted faults of `dv/mutants/mutants.tsv`. These are deliberate test bugs, each applied to a copy |
| `make synth` | Synthesizes the block at full size at the ASAP7 slow corner (`SYNTH_TOP=lnd_slice` for one slice) |
| `make pnr` | Layout of each unit at 16 sets per slice through OpenROAD-flow-scripts, its equivalence proof, and the gate-level tests (outside CI, see `syn/README.rst`) |
| `make model` | Runs the Murphi protocol models (outside CI, needs the Debian package rumur) |

The tools each step uses, and their versions, are listed in
`tools/README.rst`.

The tools column of `dv/tests.list` says where each test runs, and every
test runs in CI at least once. Most tests run twice, once under the
simulator in `make test` and once under Verilator in `make coverage`. The
slice tests, the crossbar sizes of `xbar_odd` and `xbar_one_slot`, and the
walk tests `maint_walk_1024`, `maint_walk_rate` and `maint_walk_queue2` run
under the simulator only, with all their checks, so that CI fits its two
hours on a 2-core machine. Their Verilator builds and runs took more than a
third of the coverage step's CPU time in the 6-core run below. Without them,
line and branch coverage and the cover points still meet their targets. Note
that the multi-row read path of the RAM wrapper (two lines and two branches
of `rtl/common/lnd_ram_1r1w.sv`) is then no longer measured, because only
the slice testbench's 1024-set slice instantiates it in a Verilator model.

The coverage builds instrument `rtl/` only. `dv/coverage/verilator.vlt`
turns coverage off for the testbenches, models and checkers, and leaves the
covergroups of `dv/cov` on. On the crossbar model this cut the build's CPU
time by a fifth (185 against 230 seconds) and left every point of the RTL
and its hit or miss unchanged.

`.ci/run` was timed on a clean clone with an empty HOME on two cores of this
8-core machine (`taskset -c 0,1`, `JOBS=2`), with the tests split as above
except that `maint_walk_queue2` still ran in both simulators. Other runs
shared the machine, at a load of up to 56 on its eight cores, so the figures
are upper bounds. The 6-core figures are from an earlier commit, before the
split, when every test of the table ran in both simulators.

| Step | 6 cores, wall min | 6 cores, CPU min | 2 cores, wall min | 2 cores, CPU min |
|---|---|---|---|---|
| `make lint` | 2.3 | 2.3 | 1.4 | 2.3 |
| `make test` | 18.2 | 93.6 | 27.1 | 53.9 |
| `make elab` | 0.0 | 0.0 | 0.0 | 0.0 |
| `make coverage` | 28.2 | 149.0 | 66.9 | 108.7 |
| `make formal` | 3.0 | 6.1 | 5.1 | 7.3 |
| `make mutants` | 8.7 | 46.7 | 16.9 | 33.2 |
| all steps | 60.4 | 297.7 | 117.4 | 205.4 |

On two cores the Verilator build of the top-level testbench is the longest
path of the coverage step. It took 43 minutes (33 CPU minutes), and its 53
tests can only start after it. The walk model with a 2-entry queue took 12
CPU minutes to build, which is why it now runs in the simulator only.

In the 6-core run mutant m29 ended as an error, not a kill. Its test printed
15 GB of error messages before the watchdog ended it, and the runner ran out
of memory reading that log. The runner now keeps only the start and the end
of a test's output, and m29 run again alone on this commit was killed.

## Measured results

Each figure below was printed by a test of `make test` (test name in
parentheses) or by `make synth`, on the RTL of this commit.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Unloaded read-hit latency, AR handshake to first R beat, 32 and 64 bytes | at most 14 cycles | 11 cycles at 16 and 1024 sets (`top_latency`, `top_latency_1024`) | `make test` |
| Line lookups per cycle, uniform random single-beat hits on all four ports, no backpressure | at least 3.6 | 3.827 (`top_throughput`) | `make test` |
| Longest address-handshake wait across 13 commits under hit traffic | at most 16 cycles | 10 cycles (`top_commit_traffic`) | `make test` |
| Flush of one partition with every slice idle, 1024 sets, no dirty lines, command to done | at most 1,200 cycles | 1,034 cycles (`top_maint_perf`) | `make test` |
| Flush of a partition of four dirty ways (16,384 write-backs), 1024 sets | at most 1,200 cycles plus the write-back drain | 19,170 cycles, of which 19,153 are the drain from the first AW to the last B (`top_maint_perf`) | `make test` |
| Other partitions' hit throughput during that flush, uniform random hits on all four ports | at least 0.75 of the rate without the flush | 3.008 against 3.832 lines per cycle, 0.785 (`top_maint_perf`) | `make test` |
| Write-back rate of a flush, 16 dirty lines per set, every slot taken, 60-cycle entry hold | reported | 0.492 lines per cycle per slice, against 0.516 that the eviction buffer retires (`maint_walk_rate`) | `make test` |
| Prefill lines per cycle, memory latency 60 to 200 cycles | reported | 0.205 (0.415 at 60 cycles, 0.147 at 200) (`top_prefill_rate`) | `make test` |
| Lines per cycle of ports 1 to 3 with random misses while port 0 holds RREADY low | reported | 0.686, against 0.695 without the hold (`top_rready_hold`) | `make test` |
| Share of completed lines per port, all ports missing into one-way and two-way masks | each port at least half of the mean | 59.3%, 67.2%, 138.0% and 135.6% of the mean, worst address wait 510 cycles (`top_fairness`) | `make test` |
| Worst setup slack of one slice at 1024 sets, slow corner, 2.604 ns, ideal clock without buffering | at least 0 | +16.4 ps | `make synth SYNTH_TOP=lnd_slice` |
| Worst setup slack of one port, same conditions | at least 0 | +236 ps | `make synth SYNTH_TOP=lnd_port SYNTH_PARAMS=` |
| Worst setup slack of the crossbar, same conditions | at least 0 | +548 ps, 239,045 cells and 65,228 flops (322,425 and 85,964 before its write data was read from the slots) | `make synth SYNTH_TOP=lnd_xbar SYNTH_PARAMS=` |
| Worst setup slack of the whole block at 1024 sets, same conditions | at least 0 | -129.9 ps on the latest run, in the eviction buffer's same-line order chain, and -98.3 ps on the run before. Best +97.3 ps, before the MSHR changes. By the layout estimate -0.1 ps. See `syn/README.rst` | `make synth` |

## Verification results

`make coverage` measured 99.4% of the lines (1,305 of 1,313) and 99.9% of the
branches (825 of 826) of the shipped RTL, with 44 points excluded by four
exclusions, and every one of the 67 cover points of the test plan was hit.
Verilator counts lines in procedural code only, so continuous assignments are
not in the line figure.

`make formal` proved the properties below (`doc/formal.rst`). Each proof
failed on its planted fault in `make formal-faults` or in the MSHR and
eviction fault tables.

| Proof | Kind | Time |
|---|---|---|
| Epoch commit: masks change together, from the armed shadow set, on a commit only; every request carries the mask of its address handshake | unbounded (PDR) | 44 s |
| MSHR hazards: one MSHR per line, no second allocation, no merge after the install slot, victim guard, every merged write acknowledged once, only ports without a read target hit a replaying line | k-induction, depth 14, and BMC | 150 s and 13 s |
| Eviction buffer: no DRAM read before B, forwarded data, same-line AW order, no retirement during a copy | unbounded (PDR), four tasks | 12 to 45 s |
| Crossbar input queue: every request delivered once, in order, whole, through issue, commit and rewind | bounded, depth 11 | 10 s |
| Reorder buffer: every line returned once, in same-ID order | bounded, depth 9 | 19 s |
| Walk slot granted within 9 cycles; port request issued within 11 cycles with no other source in its bank | k-induction, depth 16 | 3 s and 8 s |

`make mutants` killed 35 of its 37 rows. m18 survives and was proved
equivalent, and m35 is waived. `make test` ran 106 tests without a failure, and `make coverage`
ran 94 under Verilator without a failure.

The protocol models (`make model`) explore 1,112,175 states (message
model), 5,402,803 states (pipeline model) and 3,868,617 and 3,978,229 states
(walk model, by partition and by range) without error. Each of the 21
copies with one rule left out found its counterexample before the rule that
holds off only the ports with a read waiting in a replaying MSHR. With that
rule, the two copies without the replay block were run again and find
theirs, and the others were not run again.

## Known issues

Not finished:

- `make pnr` passes for partition control with its engines and for the port,
  each proved equal to its RTL. The slice at 16 sets routes without a DRC
  violation and meets setup at both corners, but misses hold at BC by 2.5 ps
  on 15 endpoints into an eviction-buffer RAM's data pins. The crossbar has
  not been laid out. `make pnr` has not run end to end, only unit by unit.
  The block is therefore not released.
- The layout reads copies of the PDK's RAM abstracts whose supply rails end
  96 nm short of the macro edge (`syn/pnr/macro_abstracts.py`), because the
  stock abstracts put the M4 rails 24 nm from the signal pins, closer than
  the M4 spacing rule, and every route to those pins is a DRC violation.
- The whole block misses 2.604 ns with ideal clocks: -129.9 ps on the
  latest `make synth`, in the eviction buffer's same-line order chain, which
  met the clock by 6.6 ps on the run before. That run missed by 98.3 ps in the
  prefill cursors, which now keep their own copy of the range. The best run
  gave +97.3 ps, before the MSHR changes, and runs of an unchanged unit
  differ by about 100 ps. By the layout estimate the latest run misses by
  0.1 ps on the APB read data.
- On two cores of a shared machine, `.ci/run` took 117.4 minutes
  (205.4 CPU minutes), against CI's limit of 120. The coverage step
  takes 67 of them, 43 of which are the Verilator build of the top-level
  testbench, so a loaded 2-core machine leaves little margin. The run on
  eight cores has not been timed since the tests were split.

Weaknesses found and left open:

- A port request can wait without bound under same-set contention: a port
  that writes one set every other cycle, with another port sending to other
  sets in between, keeps a third port's request to that set from issuing.
  The counterexample is kept as `dv/formal/slot/contended.sby` and runs as an
  expected failure. `top_fairness` measures the shares under miss traffic.
- The input queue proof (depth 11) and the reorder buffer proof (depth 9)
  are bounded, and the port progress bound of 11 cycles holds only with no
  other source in the request's bank (`doc/formal.rst`).
- A read waiting to replay in an MSHR waits for the MSHR's older write
  acknowledgements, at worst about 224 cycles when every MSHR of the slice
  installs with seven merged writes. No test measures it.
- Failed fills still answer their write targets in replay slots.
- A prefill descriptor's lines in one slice start only after that slice has
  finished every line of the previous descriptor, so short descriptors run
  at about 0.18 lines per cycle against 0.24 for long ones.
- A port that streams reads into a slice while its own read waits to replay
  holds back its reads only while its response credit is short, so the
  replay wins the slot by its priority.
- A full-line write without the stash bit still reads DRAM on a miss.
- A poisoned granule that takes one more bit flip is a triple error for the
  code, and for 16 of the 72 bit positions it reads as corrected with wrong
  data.
- The reference model gives up on a read whose search needs more than
  200,000 steps or 32 alternative choices, and reports it as a failure.
- The `top_rready_hold` ratio with and without the hold varies by about 6%
  from seed to seed at 500 bursts per port.
- The Murphi models leave out the data-array stages S3 to S6, interleaved
  sets, masks wider than one way, errors, commits, prefill and fairness, and
  the walk model has one set and at most two requests (see
  `doc/protocol_model.rst`). With the per-port replay rule, the pipeline and
  message models took 366 s and 1,596 s on a machine shared with other work,
  over their five-minute budget. They took 172 s and 143 s before the rule on
  a quieter machine, and their state counts grew by less than 4%.
- Verilator places line points only in procedural code and case items and
  branch points only on `if` and `?:`, so the line figure of `make coverage`
  leaves out continuous assignments.
- The response queues of the crossbar cannot fill at the top level, because a
  slice takes the credits of a line when it issues it and the port's arbiter
  pops a busy queue within four cycles. Their full-queue cover point is taken
  in the crossbar testbench (`xbar_16`).
- Mutant m18 survives its test. It was proved equivalent with eqy
  (`dv/mutants/equiv/m18`), a proof that takes about 40 minutes and is not
  part of `make mutants`. The proof has not been run again since the reorder
  buffer's entry count became a parameter.
- Mutant m35 survives its test and is waived: it changes only a reset value
  that every walk start overwrites, which eqy cannot show equal.
