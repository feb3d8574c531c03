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

- Four slices of 1 MiB, 16 ways of 64-byte lines, 1024 sets each, hashed by
  `a[7:6]^a[9:8]^a[11:10]^a[13:12]`.
- Four AXI4 slave ports (256-bit data, 40-bit address, 8-bit ID, INCR, WRAP
  and FIXED bursts of every size), each with a 64-entry read reorder buffer
  that keeps same-ID order across slices.
- Per slice: a seven-stage tag pipeline doing one lookup per cycle, 2-bit RRIP
  victim choice within the requester's way mask, 32 MSHRs with secondary-miss
  merging, a 32-entry eviction buffer that forwards to later reads, and an
  AXI4 master whose write-backs never wait behind fills.
- Data array in four banks of single-port RAM with SECDED (72,64) and
  read-modify-write for partial writes.
- Eight way partitions with static masks from APB, carried by each
  transaction as a snapshot taken at its address handshake.
- Consume-once reads and full-line stash writes in the slice.

## Using it

The interface, ordering rules and registers are specified in
`doc/interface.rst`. The C register header is `sw/lnd_llc_regs.h`. The RTL
file list of the block is `rtl/lnd_llc.f` with top module `lnd_llc`.

## Building and testing

The test command is `bash .ci/run`, which runs `make lint test elab`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the block at 1024 and 16 sets |
| `make test` | Every testbench of `dv/tests.list` under the simulator and Verilator |
| `make elab` | Elaborates the block and refuses latches, loops, undriven and multiply driven nets |
| `make mutants` | Runs the planted faults of `dv/mutants/mutants.tsv` for the units listed in the Makefile |
| `make model` | Runs the Murphi protocol models (outside CI, needs the Debian package rumur) |

The tools each step uses, and their versions, are listed in
`tools/README.rst`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|

## Known issues

