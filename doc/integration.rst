Integration
===========

Lindy-LLC is one synchronous block with a single clock and a single reset.
You instantiate ``lnd_llc``, connect its four AXI4 slave ports to the
interconnect, its four AXI4 master ports (one for each slice) to the DRAM
controller, and its APB port, ``frame_sync`` and ``irq`` to the SoC. The pins
are specified in the interface specification and the registers in its
section Registers. Software uses the C header ``sw/lnd_llc_regs.h``.

Clock and reset
---------------

Every flop of the block is clocked by ``clk``, 384 MHz (2.604 ns) in the
reference flow. There is no other clock domain, no clock gate and no
synchronizer on a data path. ``frame_sync`` is sampled on ``clk`` like any
other input. If the image signal processor runs on another clock, its frame
pulse must reach the block through a pulse synchronizer in the SoC, as a
single-cycle pulse.

``rst_n`` is asserted asynchronously and released through ``lnd_rst_sync``
(two flops) in ``lnd_llc``. The synchronizer's output is the asynchronous
reset of every control flop in the block, so the reset tree has the fan-out
of the whole block and is built by the layout. Line data, RAM contents and
datapath registers are not reset. After the release each slice clears its
state RAM, one set per cycle, and the AXI4 ports stay closed until every
slice is clear. The cycle counts are in the interface specification, section
Reset. The test ``top_random_init`` and the ``_rand`` entries of
``dv/tests.list`` start the block from random initial values, so that a
dependence on values before reset would show. Dirty lines are lost at reset,
so you must reset the DRAM controller together with the cache.

File lists
----------

Every path in the file lists is relative to the repository root, so you run
the tools from there.

.. list-table::
   :header-rows: 1

   * - File list
     - Contents
     - Used by
   * - ``rtl/lnd_llc.f``
     - The RTL of the block in compile order: the packages ``lnd_pkg``,
       ``lnd_port_pkg`` and ``lnd_slice_pkg``, the common units, the port,
       crossbar, slice and control units, and the top ``lnd_llc``
     - Every build
   * - ``rtl/macros.f``
     - Simulation models of the twelve ASAP7 RAM macros that the wrappers
       instantiate
     - Simulation and lint only. Synthesis takes the macros as black boxes
       from their Liberty files and never reads these models
   * - ``dv/chk/lnd_chk.f``
     - The checker modules and the files that bind them into the RTL
     - Every simulation that should run the assertions
   * - ``dv/cov/lnd_cov.f``
     - The covergroups of the test plan, bound into ``lnd_llc``
     - The top-level testbench

A simulation of the block therefore reads ``rtl/macros.f``, ``rtl/lnd_llc.f``
and ``dv/chk/lnd_chk.f``, as ``dv/top/tb_top.f`` does.

Parameters
----------

``lnd_llc`` has three parameters, listed in the interface specification,
section Parameters. ``SetsPerSlice`` sets the capacity (4 × ``SetsPerSlice``
× 16 lines of 64 bytes) and must be a power of two from 16 to 1024. The
product uses 1024. Smaller values exist for tests and for the layout build,
and they change the RAM macros (see below). ``InQueueDepth`` and
``RspQueueDepth`` were set to 16 by the throughput test (see the crossbar
note), and the figures of the README were measured at those depths.

The figures in ``lnd_pkg`` (ports, slices, ways, partitions, MSHRs,
eviction entries, reorder buffer entries, write-burst trackers, targets per
MSHR and the bus widths) are the specification's and are not parameters.
Several units depend on them, for example the slice hash on four slices and
the stash engine's cursors on one line of each slice in every group of four.
A few unit parameters are fixed by ``lnd_llc`` and take other values only in
unit tests and proofs.

.. list-table::
   :header-rows: 1

   * - Unit parameter
     - Value in the block
     - Other values used
   * - ``lnd_xbar.WriteDataDepth``
     - 4
     - 1, 2 and 3 in the crossbar tests
   * - ``lnd_maint_walk.QueueDepth``
     - 8
     - 2 in ``maint_walk_queue2``
   * - ``lnd_port_rob.Entries``
     - 64 (``RobEntries``)
     - 8 in the reorder buffer proof
   * - ``lnd_port_wsplit.QueueDepth``
     - 2
     - None

Common units
------------

The units in ``rtl/common`` are used throughout the block.

.. list-table::
   :header-rows: 1

   * - Module
     - Function
   * - ``lnd_pkg``
     - Block figures, widths, AXI codes and the packed structs that cross
       unit boundaries (``req_hdr_t``, ``req_flit_t``, ``line_req_t``,
       ``rsp_beat_t``, ``wack_t`` and the control types).
       ``lnd_port_pkg`` and ``lnd_slice_pkg`` hold the types that stay inside
       one unit
   * - ``lnd_fifo``
     - Synchronous FIFO of any depth of one or more, in flops. The head is
       read from the storage without a register, and ``full``, ``empty`` and
       ``count`` come from a count register. A push into an empty FIFO is seen
       at the head in the next cycle. A push and a pop may share a cycle
   * - ``lnd_arb_rr``
     - Round-robin arbiter. The one-hot grant goes to the lowest request at
       or above the pointer, else to the lowest request, and is formed
       without a register from the requests by a prefix OR of log depth. The
       pointer moves past the grant in a cycle with ``advance`` high
   * - ``lnd_ram_sp``
     - Single-port RAM wrapper. A read (``en`` without ``we``) returns its
       data one cycle later, and the output holds until the next read
   * - ``lnd_ram_1r1w``
     - RAM wrapper with one write port and one read port on the same clock. A
       read of the word written in the same cycle returns the old data, and
       the users that need the new data forward it themselves
   * - ``lnd_rst_sync``
     - Reset synchronizer, asynchronous assertion and release on the second
       clock edge

The two RAM wrappers keep an array of at most 4,096 bits in flops. A larger
array is tiled in depth and width with the macro shape of least total area,
counting a placement halo of 2 µm on each side. ``lnd_ram_sp`` uses the
single-port ``fakeram7`` macros and ``lnd_ram_1r1w`` the one-read one-write
``fakeregfile`` macros with the write mask tied high. Both wrappers hold a
``flip_bits`` task, left out of synthesis, through which tests flip stored
bits to exercise SECDED.

The FIFOs and arbiters carry their own checkers, bound to every instance by
``dv/chk/lnd_common_bind.sv``. ``lnd_fifo_chk`` asserts that a FIFO never
overflows or underflows, and ``lnd_arb_rr_chk`` that every grant is one-hot,
goes to a requester and is never missing while a request is present.

RAM macros
----------

These arrays exceed 4,096 bits and are placed on macros. Every other array
of the block, including the MSHR line buffers and the crossbar input queues,
is built in flops. Tiles and unused bits of the full-size mapping are listed
in ``syn/README.rst``.

.. list-table::
   :header-rows: 1

   * - Array
     - Module and wrapper
     - Macro at 1,024 sets
     - Macro at 16 sets
   * - Data array column, one per bank and granule (32 for each slice)
     - ``lnd_data_array``, ``lnd_ram_sp``
     - ``fakeram7_2048x39``, 4 for each column, 512 in the block
     - ``fakeram7_64x25``, 3 for each column, 384 in the block
   * - Tag way, 16 for each slice
     - ``lnd_tag_pipe``, ``lnd_ram_sp``
     - ``fakeram7_256x32``, 4 for each way, 256 in the block
     - Flops
   * - Set state, one for each slice
     - ``lnd_tag_pipe``, ``lnd_ram_1r1w``
     - ``fakeregfile_128x64``, 16 for each slice, 64 in the block
     - Flops
   * - Eviction buffer line store, one for each beat (2 for each slice)
     - ``lnd_evict_wdata``, ``lnd_ram_1r1w``
     - ``fakeregfile_32x46``, 7 for each beat, 56 in the block
     - The same
   * - Crossbar response queue, 16 queues
     - ``lnd_xbar_rsp_queue``, ``lnd_ram_1r1w``
     - ``fakeregfile_32x46``, 6 for each queue, 96 in the block
     - The same
   * - Reorder buffer data, one for each port
     - ``lnd_port_rob``, ``lnd_ram_1r1w``
     - ``fakeregfile_128x64``, 4 for each port, 16 in the block
     - The same

The block uses 1,000 macros at 1,024 sets and 552 at 16 sets. The 16-set
column was found by elaborating the two wrappers with Yosys at the size of
each array. The layout reads copies of the macro abstracts with shortened
supply rails, which ``syn/README.rst`` explains.

Synthesis and layout
--------------------

``make synth`` synthesizes the block at 1,024 sets at the ASAP7 slow corner,
and ``SYNTH_TOP`` selects one slice (``lnd_slice``), one port (``lnd_port``)
or the crossbar (``lnd_xbar``) instead. Each top has its own constraints
(``syn/lnd_llc.sdc``, ``syn/lnd_slice.sdc``, ``syn/lnd_port.sdc``,
``syn/lnd_xbar.sdc``). They set ``clk`` at 2.604 ns and give every port a
maximum and a minimum delay, with the reason for each budget in the file.
Every link between two units has one time by which its driver settles it,
taken from the split of its worst paths in synthesis of the whole block, so
the budgets of the two sides of a link add up to one period.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - Clock
     - ``clk``, 2,604 ps
   * - Input and output maximum delay, ports of the block and the unit ports
       that face its AXI4 and APB partners
     - 20% of the period
   * - Input maximum delay, links between units
     - The link's time after the clock edge, from 320 ps to 2,005 ps (listed
       in ``syn/pnr/constraint.sdc``)
   * - Output maximum delay, links between units
     - The period less the link's time
   * - Input minimum delay
     - 30 ps
   * - Output minimum delay
     - 10 ps
   * - Reset
     - A false path in synthesis. Recovery and removal are timed by the
       layout from the clock tree step on

The budgets assume that every AXI4 and APB partner drives and samples the
block's ports from its own flops. If a partner puts logic between its flops
and the block, that logic must fit in a fifth of the period, or you must
change the budgets and time the block again.

``make pnr`` lays out the units one by one at 16 sets per slice with the
constraints ``syn/pnr/constraint.sdc`` and the settings
``syn/pnr/config.mk``: partition control with the maintenance and stash
engines (``syn/pnr/lnd_ctrl_unit.sv``), one port, the crossbar and one slice.
Up to the clock tree the port delays of a unit refer to an ideal clock.
From the clock tree on they refer to the clock at the unit's median
flip-flop, because the partners sit on the same tree. Each layout must have every net routed, no router DRC violation and no
negative setup or hold slack at the slow and fast corners, and its routed
netlist must be proved equal to its RTL. The block's netlist at 16 sets then
runs the reset test from unknown state and one top-level test in
simulation. Synthesis, its reports and its results are described in
``syn/README.rst``. The state of the layout and the open timing items are
listed in the README's known issues.
