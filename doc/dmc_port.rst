DRAM controller port, crossings and registers
=============================================

Each of the four AXI4 slave ports of the DRAM controller has a port front end
(``lnd_dmc_port``) on ``aclk``. It checks every burst, sends each read line to
the AR crossing of its channel, gathers each write burst into one line packet,
and puts the lines and write responses that come back from ``core_clk`` into
AXI4 order. Registers live on ``core_clk`` and are reached from APB through a
bridge on ``aclk`` and a handshake crossing.

.. code-block:: text

   AR --> decode --> AR FIFO (2) --> read slots (64) ----> AR crossing, channel A or B
   AW --> decode --> AW FIFO (2) --+
   W  --------------------------> line gather -----------> write crossing
                                       |
                                       +--> write order (16) <-- B crossing --> B
   R crossing --> R beat walk --> R register --> R

The unit is built from these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lnd_dmc_port``
     - Burst decode, AR and AW FIFOs, ready gating, purge handshake
   * - ``lnd_dmc_port_rd``
     - Read slots, per-ID order lists and channel counts, R beat walk and R
       register
   * - ``lnd_dmc_port_wr``
     - W beat walk, line gather, write order FIFO, B register
   * - ``lnd_dmc_port_pkg``
     - Burst types, the burst decode and the beat walk functions
   * - ``lnd_cdc_fifo``, ``lnd_cdc_sync``, ``lnd_cdc_handshake``
     - Crossing wrappers
   * - ``lnd_dmc_apb``
     - APB bridge and the ``CONFIG`` mirror, on ``aclk``
   * - ``lnd_dmc_regs``
     - Register file, counters, error log and interrupt, on ``core_clk``

Port interface
--------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``aclk``, ``rst_n``
     - in
     - Clock and the synchronized ``aresetn``
   * - ``core_up``
     - in
     - The core side is out of reset. It falls at once when ``core_clk``
       resets
   * - ``cfg_window_base``, ``cfg_row17``, ``cfg_valid``
     - in
     - ``CONFIG`` fields from the bridge's mirror, and that the mirror is
       current
   * - ``s_axi_*``
     - in, out
     - AXI4 slave port without the ignored fields
   * - ``port_xing_ar_valid``, ``port_xing_ar``, ``xing_port_ar_ready``
     - out, out, in
     - One read line request (``ar_req_t``) to the AR crossing of each channel
   * - ``port_xing_wr_valid``, ``port_xing_wr``, ``xing_port_wr_ready``
     - out, out, in
     - Write line packet (``wr_pkt_t``) to the write crossing
   * - ``xing_port_rd_valid``, ``xing_port_rd``, ``port_xing_rd_ready``
     - in, in, out
     - Returned line (``rd_line_t``) from the R crossing
   * - ``xing_port_b_valid``, ``xing_port_b``, ``port_xing_b_ready``
     - in, in, out
     - Write response (``wr_resp_t``) from the B crossing
   * - ``port_disp_purge_req``, ``disp_port_purge_done``
     - out, in
     - Purge handshake with the dispatcher, ``done`` already synchronized

The parameter ``PortIndex`` names the port and does not change its behavior.

Address handshakes
------------------

``s_axi_arready`` and ``s_axi_awready`` are high while the port is open and
the two-entry FIFO of that channel has room. The port is open while
``core_up`` and ``cfg_valid`` are high and the purge after the last ``aclk``
reset has ended. ``s_axi_wready`` follows the same gate. At the handshake
the burst is decoded with the window of ``CONFIG`` as it is then, in the
specification's order: DECERR for an address outside the window, then
SLVERR for a size above 256 bits, a FIXED burst of more than one beat, a
WRAP burst whose length is not 2, 4, 8 or 16 or that spans more than 64
bytes, an INCR burst that leaves its line, and the reserved burst type. The
decoded burst keeps its line address, channel, first byte offset, length,
size and wrap mask. A FIXED burst of one beat is walked like INCR.

Reads
-----

A read leaves the AR FIFO when it gets one of 64 read slots. A burst that is
answered without DRAM access needs only the slot. A DRAM read also needs the
AR crossing of its channel to be ready and no read of the same ID outstanding
in the other channel. The port counts, per ID, the reads sent and not yet
returned and the channel they went to. While that count is not zero and the
channel differs, the read waits at the head of the AR FIFO, and every read
behind it waits too. A read counts as returned when its line leaves the R
crossing, because the R crossing is a FIFO that both channels' lines share.

The slots of one ID form a list in AR order, kept with a head and tail per ID
and a next pointer per slot. Only the head of an ID's list may start on R.
Because all outstanding reads of an ID are in one channel, and each channel
returns the lines of one port and ID in order, the line at the head of the R
crossing always belongs to the oldest DRAM read of its ID. The R beat walk
starts one of two candidates:

* the line at the R crossing head, if the head slot of its ID is that read
  (no error burst of the ID is ahead of it), or
* a slot at the head of its ID's list that is answered without data, the
  lowest such slot.

When both wait they take turns. A starting burst copies its walk fields and
the 512-bit line into registers, leaves its ID's list and frees its slot, and
the line is popped from the crossing. The walk sends one beat per cycle into
the R register while it is free or being taken, and a new burst starts in the
cycle of the previous burst's last beat, so two-beat line reads run at one
beat per ``aclk`` cycle. Each beat carries the 256-bit half of the line that
its address selects, with the response of the line, and ``s_axi_rlast`` on
beat ``len + 1``. Error bursts send ``len + 1`` beats of data zero with their
DECERR or SLVERR.

Writes
------

The W beat walk takes the beats of the burst at the head of the AW FIFO and
counts them from AWLEN. WLAST is not used. Each beat is written into the half
of the line that its address selects. A byte whose strobe is set takes the
beat's data, the first beat clears every other byte and strobe, and later
beats of the burst leave the bytes they do not strobe alone. The gather
register is also the packet register. With the last beat the packet is
complete, and no W beat is taken until it has left, which it can do in the
same cycle as the next burst's first beat.

A packet leaves when the write order FIFO has room, and for a DRAM write also
when the write crossing is ready. The write order FIFO holds one entry per
burst in W order (16 entries): its ID, whether it went to the DRAM, and its
error answer. The B register takes the head entry. An error entry is answered
at once with its DECERR or SLVERR, so it waits only for the writes ahead of
it. A DRAM write takes the next B from the B crossing, which returns the
responses of the port's DRAM writes in W order.

Core-side reset
---------------

While ``core_up`` is low, every crossing of the port is held in reset and
the core side keeps nothing of the port. The port then does the following:

* Every read slot that waits for a line is turned into an SLVERR error slot
  and the per-ID channel counts are cleared. These bursts are answered in
  their ID order as above, ``len + 1`` beats of data zero.
* The port counts the DRAM writes in its write order FIFO. That many of the
  oldest DRAM writes are answered SLVERR without waiting for the B crossing.
* A burst that has already started on R finishes with the line it copied.
* Address handshakes already taken and a write whose beats are not all in
  wait, with the readies low, and go on normally once ``core_up`` and
  ``cfg_valid`` are high again.

Purge after an ``aclk`` reset
-----------------------------

``port_disp_purge_req`` resets to 1. The port lowers it once
``disp_port_purge_done`` is high, and opens once ``disp_port_purge_done`` has
fallen again. Until then every line and B that arrives from the core side is
dropped, so no read of the time before the reset answers a new AR. The
handshake takes a few tens of ``aclk`` cycles plus the time the core side
needs to issue the port's queued reads.

Crossings
---------

Every signal between ``aclk`` and ``core_clk`` passes one of three wrappers.
The first flop of every synchronizer is named ``sync_meta_q`` (inside
``lnd_cdc_sync``, which the other two wrappers instantiate), so that the
constraints can name it.

.. list-table::
   :header-rows: 1

   * - Wrapper
     - Design
   * - ``lnd_cdc_sync``
     - Two flops per bit, ``sync_meta_q`` then ``sync_q``, reset to
       ``ResetValue``. The bits are independent signals.
   * - ``lnd_cdc_fifo``
     - Binary and Gray pointers one bit wider than the address, each Gray
       pointer crossing through an ``lnd_cdc_sync``. Storage is in flops
       written on ``wr_clk`` and read on ``rd_clk`` only at entries that the
       synchronized write pointer has passed. ``wr_ready`` is low in reset
       and in the cycle after it. ``Depth`` must be a power of two.
   * - ``lnd_cdc_handshake``
     - A toggle per direction. The request data is held in a source flop
       from ``src_req_valid`` on and copied on the destination side when the
       toggle arrives, one cycle before ``dst_req_valid``. The response goes
       back the same way. ``src_req_busy`` is high from the request to the
       cycle of ``src_rsp_valid``.

Both sides of every crossing are reset together whenever either clock domain
resets, and each side is released on its own clock. A side released early
may already write into a FIFO or raise a request, which the other side takes
once it is released.

Register bridge
---------------

The APB bridge answers every access with at least one wait state. While
``core_up`` is low it answers PSLVERR with PRDATA zero in the next cycle,
also for an access that was waiting for the crossing when ``core_up`` fell.
Otherwise it sends one request through the handshake crossing (bit 44 write,
bits 43:32 offset, bits 31:0 write data) and returns the response (bit 32
PSLVERR, bits 31:0 PRDATA) with PREADY.

The bridge mirrors ``CONFIG.WINDOW_BASE`` and ``CONFIG.ROW17`` on ``aclk``
for the ports. The mirror takes the data of every APB write of ``CONFIG``
that is answered without PSLVERR. After the bridge's reset and whenever
``core_up`` rises, the bridge reads ``CONFIG`` on its own, ahead of any
waiting APB access, and then raises ``cfg_valid``. ``cfg_valid`` is low while
``core_up`` is low.

Register file
-------------

``lnd_dmc_regs`` answers each request one ``core_clk`` cycle after it
arrives and holds the map of the interface specification. The points below
are where the specification leaves a choice.

.. list-table::
   :header-rows: 1

   * - Case
     - Behavior
   * - Offset not in the map, or not a multiple of 4
     - PSLVERR, PRDATA zero
   * - Write to a read-only register or field
     - Ignored, OKAY
   * - Write to a frequency set
     - PSLVERR outside the Reset state if the set is ``STATUS.ACTIVE_SET``,
       and during Init or Switch if it is the set that the last accepted
       ``CTRL.INIT_START`` or ``SWITCH.START`` named. Every set is writable
       in the Reset state.
   * - ``STATUS.INITIALIZED``
     - Set by the sequencer's init-done event, cleared while the state is
       Init
   * - ``STATUS.SWITCH_BUSY``
     - The state is Switch
   * - ``CTRL.INIT_START``
     - Starts initialization with the set in ``SWITCH.TARGET``
   * - ``MR_CMD`` with GO
     - Sent to the maintenance units as one command with the written fields,
       refused (``IRQ_STATUS.REFUSED``) while ``STATUS.MR_BUSY`` is set or the
       state is not Normal. ``MR_BUSY`` clears on the command's done event,
       and ``MR_DATA`` takes the data of a completed MRR
   * - ``ERR_LOG0`` and ``ERR_LOG1``
     - Loaded from the first read-data time-out while VALID is clear, from
       channel A if both channels report one in the same cycle
   * - ``IRQ_STATUS``
     - A new event wins over a clear in the same cycle

The timing of the active set is registered, so a change of
``seq_active_set`` or of a set register reaches the scheduler one cycle
later. ``irq`` is the registered OR of ``IRQ_STATUS & IRQ_ENABLE``,
synchronized to ``aclk``.

Checkers and tests
------------------

``dv/dmc/chk/lnd_dmc_port_chk.sv`` is bound into every port by
``lnd_dmc_port_bind.sv``. It checks the AXI4 handshakes of both sides, the
ready gating, the crossing offers, the channel of every read and write, the
same-ID rule across channels, ``len + 1`` beats with RLAST for every read
burst in AR order per ID, one B per write burst in W order, the error answers
the specification requires, the purge handshake and the port's slot and
order bookkeeping. ``lnd_cdc_bind.sv`` binds the FIFO and handshake checkers
into every crossing wrapper.

The crossing testbench (``dv/dmc/cdc/tb_dmc_cdc``) runs two FIFOs of depth 4
and 8 in opposite directions, the handshake and a synchronizer under two
clocks whose periods change every phase, with random valid and ready, and
resets of either side at times unrelated to the clocks. Each FIFO output is
compared with a scoreboard queue of the values written, each handshake
response with the request the testbench sent, and each synchronizer output
with its input two clocks earlier. Run it with the simulator or Verilator
from the repository root, with ``dv/dmc/cdc/tb_dmc_cdc.f`` and top
``tb_dmc_cdc``. It ends with ``tb_dmc_cdc: N passed, 0 failed``.
