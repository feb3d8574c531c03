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
| `make lint` | Verilator `-Wall` at 1024 and 16 sets, slang `-Weverything`, and the Verible formatting check |
| `make test` | Every `sim` and `both` test of `dv/tests.list`, under the simulator |
| `make elab` | Elaborates the block and refuses latches, loops, and undriven or multiply driven nets |
| `make coverage` | Every `both` and `vlt` test under Verilator, one coverage build per testbench and parameter set, then line and branch coverage of the shipped RTL against 90% each (`dv/coverage/report.py`, exclusions with their reasons in `dv/coverage/exclusions`) and the test plan's cover points (`dv/coverage/check_points.py`) |
| `make formal` | The SymbiYosys proofs of `dv/formal` (`doc/formal.rst`). `make formal-faults` shows that each proof fails on its planted fault |
| `make mutants` | Runs the planted faults of `dv/mutants/mutants.tsv`. These are deliberate test bugs, each applied to a copy |
| `make synth` | Synthesizes the block at full size at the ASAP7 slow corner (`SYNTH_TOP=lnd_slice` for one slice) |
| `make pnr` | Layout of each unit at 16 sets per slice through OpenROAD-flow-scripts, its equivalence proof, and the gate-level tests (outside CI, see `syn/README.rst`) |
| `make model` | Runs the Murphi protocol models (outside CI, needs the Debian package rumur) |

The tools each step uses, and their versions, are listed in
`tools/README.rst`.

@@CITIME@@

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
@@SYNTHROWS@@

@@VERIF@@

## Known issues

@@KNOWN@@
