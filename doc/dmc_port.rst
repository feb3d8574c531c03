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
   R crossing --> line register --> R beat walk --> R register --> R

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
   * - ``lnd_cdc_fifo``, ``lnd_cdc_sync``, ``lnd_cdc_handshake``,
       ``lnd_cdc_reset``
     - Crossing wrappers and the crossing reset handshake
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
     - Both sides of the crossings are out of reset and open. It comes from
       ``aclk`` flops and falls two to three ``aclk`` cycles after
       ``core_clk`` resets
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
       and low while ``core_up`` is low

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
behind it waits too. A read counts as returned when its line starts on R,
because the R crossing is a FIFO that both channels' lines share.

The slots of one ID form a list in AR order, kept with a head and tail per ID
and a next pointer per slot. Only the head of an ID's list may start on R.
Because all outstanding reads of an ID are in one channel, and each channel
returns the lines of one port and ID in order, the line at the head of the R
crossing always belongs to the oldest DRAM read of its ID.

The head of the R crossing is first copied into the line register, which is
loaded whenever it is empty or its line starts in the same cycle. The
crossing's storage is written on ``core_clk``, so its read data ends in this
register and the per-ID lookup below starts from a flop. The register adds
one ``aclk`` cycle to every DRAM read and still passes one line per cycle.
The R beat walk starts one of two candidates:

* the line in the line register, if the head slot of its ID is that read
  (no error burst of the ID is ahead of it), or
* a slot at the head of its ID's list that is answered without data, the
  lowest such slot.

When both wait they take turns. A starting burst copies its walk fields and
the 512-bit line into registers, leaves its ID's list and frees its slot, and
the line register takes the next line from the crossing. The walk sends one
beat per cycle into the R register while it is free or being taken, and a new
burst starts in the cycle of the previous burst's last beat, so two-beat line
reads run at one beat per ``aclk`` cycle. Each beat carries the 256-bit half
of the line that its address selects, with the response of the line, and
``s_axi_rlast`` on beat ``len + 1``. Error bursts send ``len + 1`` beats of data zero with their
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

When ``core_up`` falls, the core side has lost everything of the port, and
the port's side of every crossing is closed and then cleared. While
``core_up`` is low, no read or write enters a crossing and no line or B
leaves one. The port then does the following:

* Every read slot that waits for a line is turned into an SLVERR error slot
  and the per-ID channel counts are cleared. These bursts are answered in
  their ID order as above, ``len + 1`` beats of data zero.
* The port counts the DRAM writes in its write order FIFO. That many of the
  oldest DRAM writes are answered SLVERR without waiting for the B crossing.
* A burst that has already started on R finishes with the line it copied.
  A line waiting in the line register is dropped.
* Address handshakes already taken, a DRAM read at the head of the AR FIFO,
  a write whose beats are not all in and a DRAM write in the packet register
  wait, with the readies low, and go on normally once ``core_up`` and
  ``cfg_valid`` are high again.

Because nothing enters a crossing while ``core_up`` is low, every read and
write that the port answers SLVERR itself had crossed before the reset, and
every one sent after it is answered by the core side.

Purge after an ``aclk`` reset
-----------------------------

``port_disp_purge_req`` resets to 1. The port lowers it once
``disp_port_purge_done`` is high, and opens once ``disp_port_purge_done`` has
fallen again. Until then every line and B that arrives from the core side is
dropped, so no read of the time before the reset answers a new AR. The
handshake takes a few tens of ``aclk`` cycles plus the time the core side
needs to issue the port's queued reads.

Both flags cross like the rest of the crossing state. The request reaches
the dispatcher from an ``aclk`` flop that the ``aclk`` side's crossing
clear sets and that takes ``port_disp_purge_req`` while ``core_up`` is
high. Done reaches the port from a ``core_clk`` flop that the core side's
clear resets and that takes the dispatcher's done while ``aclk_up`` is
high. The dispatcher sees the request only while ``aclk_up`` is high, and
the port sees done only while ``core_up`` is high. The core side therefore
purges every port from the cycle it opens after a crossing reset until the
port's own request has crossed, and it never offers a line or B that it
then drops. After a ``core_clk`` reset alone this purge finds nothing, and
it ends a register round trip before any port can open. A port that reads
done low because ``core_up`` fell has nothing left to purge either,
because the core side has been reset.

Crossings
---------

Every signal between ``aclk`` and ``core_clk`` passes one of three wrappers.
The first flop of every synchronizer is named ``sync_meta_q`` (inside
``lnd_cdc_sync``, which the other three wrappers instantiate), so that the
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

``lnd_cdc_fifo`` takes an open input for each side (``wr_open``,
``rd_open``). While a side is closed, ``wr_ready`` or ``rd_valid`` is low,
so that side neither pushes nor pops. ``lnd_cdc_handshake`` takes
``src_open`` and ``dst_open`` in the same way, and a closed side ignores an
arriving toggle.

Crossing resets
---------------

Each clock domain sees the other domain's reset only through synchronizers
on its own clock. ``lnd_cdc_reset`` runs a reset handshake between the
``aclk`` side (the lead) and the ``core_clk`` side (the follower), and gives
each side a crossing reset (``xing_aclk_rst_n``, ``xing_core_rst_n``) and an
open signal (``core_up`` on ``aclk``, ``aclk_up`` on ``core_clk``). Every
FIFO, the register handshake, the purge flags and their checkers take these.
A side's crossing state changes only while that side is open or while the
other side is closed. A domain's own reset closes its side at once and
leaves its crossing flops as they are, so the other side goes on seeing
pointers and toggles that were really written until it has seen the reset
and closed. Crossing resets and open signals come straight from flops, so
nothing of one domain moves between the edges of its clock unless that
domain itself is in reset, and a crossing reset is asserted only at an edge
of its own clock.

.. list-table::
   :header-rows: 1

   * - Signal
     - Direction
     - Meaning
   * - ``lead_req_q``
     - ``aclk`` to ``core_clk``
     - The lead is closed and asks the follower to close and clear its side.
       It resets to 1.
   * - ``follow_down_q``
     - ``core_clk`` to ``aclk``
     - The follower is closed, from its own reset or a request until the
       request is withdrawn. It resets to 1.
   * - ``follow_ack_q``
     - ``core_clk`` to ``aclk``
     - The follower has seen the request and holds its crossings in reset.
   * - ``follow_alive_q``
     - ``core_clk`` to ``aclk``
     - The ``core_clk`` domain is out of reset. Its synchronizer resets to 1,
       so the lead reports ``lead_peer_in_reset`` only from a sampled 0.
   * - ``lead_echo_q``, ``follow_beat_q``
     - both
     - Beat ring. The follower flips its beat whenever it sees the lead's
       echo equal to it, and the lead echoes the beat while it is not open.

The lead's states are Start, Request, Clear, Wait and Open. Its own reset
puts it in Start, and it enters Request from Open or Wait when it sees the
follower down and not acknowledging. In Start and Request it is closed,
holds ``lead_req_q`` high and leaves its crossing flops as they are. Once it
sees ``follow_down_q`` and ``follow_ack_q`` high it holds its side in reset
for one cycle (Clear), then lowers the request (Wait), and once it sees both
low it opens. The follower's states are Down, Ack and Up. Its own reset puts
it in Down, where it is closed and leaves its crossing flops as they are.
From Down or Up it goes to Ack when it sees the request, and holds its side
in reset there. It goes from Ack to Up when the request has been withdrawn.

The follower's state reaches the lead two to three ``aclk`` cycles late, and
a reset of either domain can leave an older value on its way in either
synchronizer. The lead therefore acts in Start, Request and Wait only once
it has seen the follower's beat change twice in that state, and one cycle
after that. The second change answers an echo the lead sent in the state,
so the follower had then seen the current request, and the extra cycle
covers a state bit that resolves a cycle later than the beat. The request
is held until the follower acknowledges it, and the follower stays down
until it sees a request, so a reset pulse of either domain is never missed,
however short it is and whatever the clock ratio. The lead clears its side
while the follower holds its own in reset, and the follower leaves Ack only
after that, so both pointers of every FIFO start from zero.

The follower clears its side only after it has seen a request, which the
lead sends only while it is closed, and the lead clears only after it has
seen the follower acknowledge. Neither side therefore acts on a pointer or
toggle that the other side has cleared, whichever of its synchronizers
resolves first. The crossing flops are reset only by these clears. Every way
to an open side passes its clear, so they need no value at power-up. A
domain's own reset in the cycle of a clear ends the clear between edges.
That side stays closed and clears again before it opens.

A beat takes one trip around the ring, three to four cycles of each clock.
After the release of either reset the lead passes two states that each wait
for two beats, with the Clear cycle between them, so ``core_up`` rises about
four ring trips later, plus the follower's own reset synchronizer after
``core_rst_n``. The ports open after ``core_up`` once the bridge has read
``CONFIG``, which is one round trip of the register handshake more.

Register bridge
---------------

The APB bridge answers every access with at least one wait state. With
``core_up`` high it sends one request through the handshake crossing (bit 44
write, bits 43:32 offset, bits 31:0 write data) and returns the response
(bit 32 PSLVERR, bits 31:0 PRDATA) with PREADY. An access that finds
``core_up`` low is answered PSLVERR with PRDATA zero in the next cycle only
while the ``core_clk`` domain is seen in reset (``core_in_reset``).
Otherwise it waits, for example in the first cycles after ``aresetn`` or
while the reset handshake runs, and is taken once ``core_up`` is high. An
access that was waiting for the crossing when ``core_up`` fell is answered
PSLVERR.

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
order bookkeeping. It also checks that no crossing is used while
``core_up`` is low, and that READY and ``core_up`` change only at ``aclk``
edges unless the port is in reset. ``lnd_cdc_bind.sv`` binds the FIFO and
handshake checkers into every crossing wrapper. They check that a closed
side neither pushes nor pops, that each side's ``wr_ready`` and
``rd_valid`` rise only at its own clock edges and fall between them only as
the side closes, that pointers and toggles change only by a push, pop,
request or response, and that a side is cleared only while the other side
is closed. The crossing flops take no value at power-up, so these checks
start at a side's first clear. ``lnd_cdc_reset_bind.sv`` binds the reset
handshake checker, which checks that a crossing reset follows a closed cycle
and is asserted only at an edge of its own clock, that crossing resets and
open signals move only at their clock's edges unless the domain is in
reset, that each side is cleared and released only while the other side is
closed, and that a side opens only after its first clear.

The crossing testbench (``dv/dmc/cdc/tb_dmc_cdc``) runs two FIFOs of depth 4
and 8 in opposite directions, the handshake and a synchronizer under two
clocks whose periods change every phase, with random valid and ready. The
crossings are reset as in the controller, by ``lnd_cdc_reset`` from two
domain resets, and each domain's reset is asserted at a point spread over
the other clock's cycle. A quarter of the phases reset about once every 50
write clocks, so that resets also land inside the handshake of the last
one. Each FIFO output is compared with a scoreboard
queue of the values written, which loses its entries only when a side is
cleared. Each handshake request carries a sequence number and is checked
for delivery once, and each response against the request the testbench
sent. Each synchronizer output is compared with its input two clocks
earlier. The testbench also checks that each side's outputs move only at
its clock's edges unless its domain is in reset, that a closed side moves
nothing, that the follower's reset is reported on the lead's clock within a
synchronizer delay, and prints the most cycles a reopening took.

After the random phases, four directed cases each reset one side with the
crossings idle and a pointer or toggle away from zero, while one
synchronizer of the other side resolves a cycle early. Its ``out_sync`` is
forced to its first stage from before the reset until that side has seen
the reset and closed. The cases cover the write pointer of each FIFO and
both handshake toggles, and check that no entry, request or response comes
out meanwhile. Zero-delay simulation resolves every synchronizer in the
same cycle, so only the forcing shows this case. Run the testbench with the
simulator or Verilator from the repository root, with
``dv/dmc/cdc/tb_dmc_cdc.f`` and top ``tb_dmc_cdc``. It ends with
``tb_dmc_cdc: N passed, 0 failed``.
