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
                         +-----------+  responses      +-----------------------------+
                              ^ way masks
  APB, frame_sync -----> lnd_part_ctrl ------> irq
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

The test command is `bash .ci/run`, which runs `make lint test elab mutants`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` at 1024 and 16 sets, slang `-Weverything`, and the Verible formatting check |
| `make test` | Every testbench in `dv/tests.list`, under the simulator and Verilator |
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
| Line lookups per cycle, uniform random single-beat hits on all four ports, no backpressure | at least 3.6 | 3.92 in the simulator, 3.94 in Verilator, with 16-deep queues (`top_throughput`) | `make test` |
| Lines per cycle, read stream over a fully dirty cache | reported | 0.336, with 1,024 write-backs (`top_dirty_stream`) | `make test` |
| Longest address-handshake wait across 14 commits under hit traffic | at most 16 cycles | 4 cycles (`top_commit_traffic`) | `make test` |
| Hit throughput of one port while three ports keep the eviction buffer full | reported | 0.63 per cycle, against 0.997 alone (`slice_1`, test `hits_under_writebacks`) | `make test` |
| Worst setup slack of one slice at 1024 sets, slow corner, 2.604 ns, by the synthesis layout estimate | at least 0 | +0.1 ps (ideal clock without buffering: -34.8 ps) | `make synth SYNTH_TOP=lnd_slice` |
| Worst setup slack of the whole block at 1024 sets, same conditions | at least 0 | +16 ps (ideal clock without buffering: -507 ps) | `make synth` |

The protocol models (`make model`) explore 1,132,334 states (message model,
107 s) and 5,237,257 states (pipeline model, 78 s) without error, and each of
the 13 copies with one rule left out finds its counterexample. `bash .ci/run`
took 23 minutes on 8 cores from a clean clone, of which `make lint test elab`
took 13 (most of it building the Verilator models of the top-level
testbench) and `make mutants` the rest, with 29 mutants killed and m18 proved
equivalent.

## Known issues

Features of later releases, not yet built:

- The maintenance engine (clean and invalidate by partition or range), the
  reclaim of lost ways at a commit, and flush-by-partition. The flush targets
  (1,200 cycles plus write-back drain, and 75% of other partitions' hit
  throughput) are therefore not measured.
- The stash prefill engine. Full-line stash writes and consume-once reads are
  built.
- ECC error logging and its interrupt. Correction, SLVERR on uncorrectable
  reads and poisoning of read-modify-writes are built.
- The per-partition occupancy and hit counters.
- The `coverage`, `formal` and `pnr` make targets.

Weaknesses found and left open:

- The ideal-clock timing report (no buffering) of the full block fails by
  507 ps, with the worst paths in the tag pipeline (victim choice into the S2
  tag register, the response-credit update, the S0 RAM enables fanned out to
  64 tag macros, the S2 decision into the MSHR byte merge) and in the port's
  read splitter, write tracker and 64-way ROB pick. The synthesis layout
  estimate meets 2.604 ns with almost no margin. These paths must be
  shortened before layout.
- Every crossbar input-queue entry holds a whole 641-bit line, also for
  reads. The 16 queues of 16 entries take 224 register-file macros, about
  half of whose words are unused.
- While three ports keep the eviction buffer full with dirty misses, a
  fourth port's hits run at 0.63 of their rate alone, because each miss costs
  about two pipeline slots.
- Only the first write target of an MSHR is acknowledged by its install slot.
  Later write targets take a replay slot each, and an offered replay short of
  response credits holds back the replays of other MSHRs.
- A full-line write without the stash bit still reads DRAM on a miss.
- A poisoned granule that takes one more bit flip is a triple error for the
  code, and for 16 of the 72 bit positions it reads as corrected with wrong
  data.
- Under random miss traffic into small partition masks, address handshakes
  wait up to about 1,000 cycles because the slices' input queues fill. This
  is not caused by commits, but no test bounds it.
- The reference model gives up on a read whose search needs more than
  200,000 steps or 32 alternative choices, and reports it as a failure. This
  has not happened in any run.
- The Murphi models leave out the data-array stages S3 to S6, interleaved
  sets, masks wider than one way, errors, ECC, commits, prefill and fairness
  (see `doc/protocol_model.rst`). Under heavy machine load each model takes
  close to the five-minute limit.
- Mutant m18 survives its test. It was proved equivalent with eqy
  (`dv/mutants/equiv/m18`), a proof that takes 21 minutes and is not part of
  `make mutants`.
