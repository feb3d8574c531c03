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

## Using it

The ports, ordering rules, errors, reset and registers are specified in
`doc/interface.rst`. The C register header is `sw/lnd_llc_regs.h`. The RTL
file list is `rtl/lnd_llc.f` with top module `lnd_llc`. A simulation also
needs the RAM macro models in `rtl/macros.f`. Design notes for each unit are
in `doc/`, and `doc/design_review.rst` lists the review findings with the test
that covers each one.

## Building and testing

The test command is `bash .ci/run`, which runs `make lint test elab coverage formal mutants`
and prints the wall and CPU time of each step. `JOBS` sets the parallel jobs (all cores by
default).

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` at 1024 and 16 sets, slang `-Weverything`, and the Verible formatting check |
| `make test` | Every `sim` and `both` test in `dv/tests.list`, under the simulator |
| `make coverage` | Every `both` and `vlt` test under Verilator, one coverage build per model, then line and branch coverage of the shipped RTL (`dv/coverage/report.py`, target 90% each) and the test plan's cover points |
| `make elab` | Elaborates the block and refuses latches, loops, and undriven or multiply driven nets |
| `make mutants` | Runs the planted faults of `dv/mutants/mutants.tsv`. These are deliberate test bugs, each applied to a copy |
| `make synth` | Synthesizes the block at full size at the ASAP7 slow corner (`SYNTH_TOP=lnd_slice` for one slice) |
| `make model` | Runs the Murphi protocol models (outside CI, needs the Debian package rumur) |

The tools each step uses, and their versions, are listed in
`tools/README.rst`.

## Measured results

Each figure below was printed by a test of `make test` (test name in
parentheses) or by `make synth`, on the RTL of this release.

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Unloaded read-hit latency, AR handshake to first R beat, 32 and 64 bytes | at most 14 cycles | 11 cycles at 16 and 1024 sets (`top_latency`, `top_latency_1024`) | `make test` |
| Line lookups per cycle, uniform random single-beat hits on all four ports, no backpressure | at least 3.6 | 3.83 in the simulator, 3.77 in Verilator, with 16-entry queues and 4 write-data slots per half (`top_throughput`) | `make test` |
| Longest address-handshake wait across 14 commits under hit traffic | at most 16 cycles | 4 cycles (`top_commit_traffic`) | `make test` |
| Flush of one partition with every slice idle, 1024 sets, no dirty lines, command to done | at most 1,200 cycles | 1,034 cycles (`top_maint_perf`) | `make test` |
| Flush of a partition of four dirty ways (16,384 write-backs), 1024 sets | at most 1,200 cycles plus the write-back drain | 19,043 cycles, of which 19,026 are the drain from the first AW to the last B (`top_maint_perf`) | `make test` |
| Other partitions' hit throughput during that flush, uniform random hits on all four ports | at least 0.75 of the rate without the flush | 3.014 against 3.832 lines per cycle, 0.787 (`top_maint_perf`) | `make test` |
| Write-back rate of a flush, 16 dirty lines per set, every slot taken, 60-cycle entry hold | reported | 0.492 lines per cycle per slice, against 0.516 that the eviction buffer retires (`maint_walk_rate`) | `make test` |
| Prefill lines per cycle, memory latency 60 to 200 cycles | reported | 0.205 (0.415 at 60 cycles, 0.147 at 200) (`top_prefill_rate`) | `make test` |
| Lines per cycle of ports 1 to 3 with random misses while port 0 holds RREADY low for 20,000 cycles | reported | 0.580, against 0.617 without the hold (`top_rready_hold`) | `make test` |
| Share of completed lines per port, all ports missing into one-way and two-way masks | each port at least half of the mean | 61.1%, 66.0%, 137.3% and 135.7% of the mean, worst address wait 383 cycles (`top_fairness`) | `make test` |
| Worst setup slack of one slice at 1024 sets, slow corner, 2.604 ns, ideal clock without buffering | at least 0 | +34.8 ps (was -34.8 ps) | `make synth SYNTH_TOP=lnd_slice` |
| Worst setup slack of one port, same conditions | at least 0 | +236 ps (was +31 ps) | `make synth SYNTH_TOP=lnd_port SYNTH_PARAMS=` |
| Worst setup slack of the whole block at 1024 sets, same conditions | at least 0 | -62.9 ps, total -524 ps, all on APB input paths; every internal path meets it, the worst by +70 ps (was -507 ps). By the synthesis layout estimate +9.7 ps | `make synth` |

The protocol models (`make model`) explore 1,132,334 states (message
model), 5,237,257 states (pipeline model) and 3,868,617 and 3,978,229 states
(walk model, by partition and by range) without error, each in under three
minutes on two threads, and each of the 21 copies with one rule left out finds
its counterexample.

`make lint test elab` ran 171 tests without a failure, and `make mutants`
killed 35 of 37 rows, with m18 proved equivalent and m35 waived. On a clean
clone with an empty HOME, on a machine shared with other work, `make lint test
elab` took about 50 minutes, most of it building the two Verilator models of
the top-level testbench, and `make mutants` about 11.

## Known issues

Not built yet:

- The `coverage`, `formal` and `pnr` make targets, and the SymbiYosys proofs
  of the epoch commit and the MSHR and eviction hazards.

Weaknesses found and left open:

- The whole block misses 2.604 ns with ideal clocks by 62.9 ps on paths
  from the APB inputs: `pwdata` through the descriptor pulse of partition
  control into the prefill engine's range registers, and `paddr` into the
  read data register. The descriptor and command pulses should be
  registered in partition control before they fan out. Every internal path
  meets the clock.
- Only the first write target of an MSHR is acknowledged by its install
  slot. Each later write target merged into the same MSHR takes a replay slot
  (540 such replays against 21,092 reads in one random slice run).
- The crossbar input queues are built in flops: the synthesized crossbar
  grows by 44% in cell area, while its placed footprint with macro halos
  shrinks by 14%. About 20,000 of the flops repeat what the head register
  already holds.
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
- The Murphi models leave out the data-array stages S3 to S6, interleaved
  sets, masks wider than one way, errors, commits, prefill and fairness, and
  the walk model has one set and at most two requests (see
  `doc/protocol_model.rst`).
- Mutant m18 survives its test. It was proved equivalent with eqy
  (`dv/mutants/equiv/m18`), a proof that takes about 40 minutes and is not
  part of `make mutants`.
- Mutant m35 survives its test and is waived: it changes only a reset value
  that every walk start overwrites, which eqy cannot show equal.
