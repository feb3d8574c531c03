Port front end
==============

The port front end (``lnd_port``) turns the AXI4 bursts of one slave port
into line requests for the slices and puts the answers back into AXI4 order.
There is one port front end for each slave port. It takes a snapshot of the
partition's way mask at each address handshake, splits each burst into
64-byte line requests, gathers write data per line, keeps a 64-entry read
reorder buffer (ROB) and tracks up to 32 write bursts until their B.

.. code-block:: text

   AR --> skid --> read splitter ----+                    +--> request link
                                     +--> link register --+    (one flit per cycle)
   AW --> skid --> write splitter ---+
   W  -----------> line gather ---> line queue (2)

   response link --> ROB (64 lines, RAM) --> R buffer (3) --> R
   write acks (4 per cycle) --> burst trackers (32) --> B

The unit is built from these modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lnd_port``
     - Submodules, read and write arbitration, link register
   * - ``lnd_port_skid``
     - Two-entry address buffer with a registered ready
   * - ``lnd_port_rsplit``
     - AR skid buffer, mask snapshot, read burst splitter
   * - ``lnd_port_wsplit``
     - AW skid buffer, mask snapshot, W beat walk, line gather, line queue
   * - ``lnd_port_wtrack``
     - Write burst trackers, ack counting, B register
   * - ``lnd_port_rob``
     - ROB entries, line data RAM, R beat sequencer, R buffer
   * - ``lnd_port_order``
     - Per-ID order lists used by the ROB and the trackers
   * - ``lnd_port_pkg``
     - Types and the burst walk functions

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - Clock and active-low asynchronous reset
   * - ``ctrl_port_enable``
     - in
     - High once every slice has cleared its state after reset
   * - ``ctrl_port_masks``
     - in
     - Active way mask of each partition
   * - ``s_axi_*``
     - in, out
     - AXI4 slave port, the scalar form of the top level's ``s_axi_*``
   * - ``port_xbar_req_valid``, ``port_xbar_req_slice``, ``port_xbar_req_flit``
     - out
     - Request link, one flit per cycle to one slice
   * - ``xbar_port_req_ready``
     - in
     - Ready of each slice's input queue for this port
   * - ``xbar_port_rsp_valid``, ``xbar_port_rsp_beat``
     - in
     - Response link, one beat per cycle, never held back
   * - ``xbar_port_wack_valid``, ``xbar_port_wack``
     - in
     - Write acks, up to one per slice per cycle, never held back

The parameter ``PortIndex`` names the port and does not change its behavior.

Address channels
----------------

AR and AW each enter a skid buffer whose ready is a register. An address
offered to an empty buffer goes straight to its splitter, so the buffer adds
no cycle to an unloaded request. ``s_axi_arready``, ``s_axi_awready`` and
``s_axi_wready`` are low while ``ctrl_port_enable`` is low and while
``rst_n`` is low. After reset the address readies rise one cycle after
``rst_n``, and the first transfer offered is accepted in that cycle.

At the address handshake the port copies ``ctrl_port_masks[AxUSER[2:0]]``
into the transaction. Every line request of the burst carries this copy in
``hdr.mask``, together with the partition, stash and consume-once bits of
the same AxUSER. AxLOCK, AxCACHE, AxPROT, AxQOS and AxREGION are ignored, and
an exclusive access is answered OKAY.

Burst splitting
---------------

A burst is walked beat by beat in AXI4 address order. Consecutive beats in
the same 64-byte line form one line request. A new line request starts when
the next beat lies in another line, and every beat of a FIXED burst makes a
line request of its own.

.. list-table::
   :header-rows: 1

   * - Burst
     - Line requests
   * - INCR
     - One per line touched, in address order. The walk stays inside the 4 KiB
       page of the start address, as AXI4 requires of the master.
   * - WRAP within one line (total size up to 64 bytes)
     - One, carrying every beat
   * - WRAP over several lines
     - One per line in wrap order. A burst that starts inside a line comes
       back to that line after the wrap, which makes a second line request
       for it.
   * - FIXED
     - One per beat

The read splitter keeps, next to its walk position, the number of beats from
that position to the end of the line. It is worked out from the start address
when a burst is taken and set to a whole line of beats when the walk moves to
the next line, so the beats of a line request and the end of the burst follow
from one compare at the take. A read line request names the 32-byte halves
that its beats touch in ``hdr.halves``. A write line request names the halves
that hold at least one strobe, and a line whose beats carry no strobe at all
is not sent. Strobes outside the byte lanes of a beat are ignored.
``hdr.partial`` is set when some 64-bit granule of the line has some but not
all of its strobes set.

Write data is gathered per line. W beats are taken only for the burst at the
head of the write splitter, so W data offered before its AW waits for it. A
line enters the two-entry line queue when its last beat arrives, and only a
complete line is sent on the request link.

Request link
------------

The link register sends at most one flit per cycle and holds it until the
ready of its slice is high. Read line requests leave in AR order and write
line requests in AW order, each burst's lines in the order of its beats. When a read and a write line request both wait,
they take turns. A read is one flit with ``beat`` set to its lowest half and
``last`` set. A write sends one flit for each half it carries, beat 0 first,
and its flits leave back to back with no other flit between them.
``hdr.tag`` holds the ROB entry of a read and the tracker of a write.

A read line request is sent only with a free ROB entry, which it takes when
it enters the link register. A write burst takes a tracker when its address
enters the write splitter, and waits there while all 32 are busy.

The ROB and the trackers offer a free entry from a register, chosen a cycle
ahead. In every cycle the lowest free entry is searched twice, once over all
free entries and once without the entry on offer, and the allocation only
selects which result is loaded. Each search has two levels: the lowest free
entry within each group of eight, and the lowest group with a free entry.
The index and its one-hot form are both held, so the allocation and its
per-entry decode start from flops and the ready is a flop. An entry released
in one cycle can be taken two cycles later, one cycle after it is free.

Read reorder buffer
-------------------

An ROB entry holds the R beats of one line request: the ID, the offset and
size of its first beat, the wrap of a WRAP burst inside one line, its beat
count and whether it ends the burst. Entries of one ID are linked in AR
order, and only the oldest entry of an ID may start on R. Response beats are
written into a 128 × 256-bit two-port RAM by entry and half, and a flag per
half records that the half is in and whether it came with ``slverr``.

The R beat sequencer starts an entry when it is the oldest of its ID and the
half of its first beat is in or arriving on the response link. Among the
entries whose first half is already in the RAM, one is picked a cycle ahead
and held until it starts, which keeps the 64-way choice off the RAM read port.
A flag for each entry is set when the half of its first beat arrives, and the
entry held is kept as a one-hot vector, so every entry's readiness is a few
flops. The pick is made in two levels, round robin among the 16 entries of
each of four groups and round robin over the groups. A line whose first half
arrives while no pick is held starts from the response link. The sequencer
then sends the entry's beats one per cycle, each as soon as its half is in,
and does not start another entry until the last one. When R is not held back,
a line whose first half is already in the RAM is sent in the cycle after the
last beat of the line before it. Beats of different IDs therefore interleave
only at line boundaries, and one burst's lines leave in order. A beat whose
half is in the RAM is read from it and reaches the R buffer one cycle later. A
beat whose half arrives in the same cycle goes from the response link straight
into the R buffer, so an unloaded read does not wait for a RAM read. Every
beat is written into the RAM as well.

A few choices keep the late arrival of a beat on the response link off wide
logic. Each entry notes at allocation whether its line is one beat, so the
release of a line that starts and ends in one cycle reads a flop. Whether each
entry would start on each half is formed from flops before the arriving index
selects it. The R buffer writes the slots after its held beats in every cycle,
and its count alone tells which slots hold beats. In the order lists a
leaving entry only drops its valid bit, and the flags it leaves behind are
read only together with that bit. Each entry of an order list keeps the
index of the entry ahead of it in its ID, so a leaving index is compared
once in each entry to find the entry that becomes the oldest.

Each R beat carries the whole 32-byte half that its address falls in, so
every byte lane that AXI4 assigns to the beat holds its byte. ``s_axi_rresp``
is SLVERR on a beat whose half came back with ``slverr``, and ``s_axi_rlast``
marks the last beat of the burst. The R buffer holds three beats and drives R
from its head register. An entry is freed when its last beat is sent to the
R buffer, and the sequencer only sends a beat when the buffer has room for it,
so R backpressure never reaches the response link.

Write responses
---------------

Each write burst has a tracker that counts its line requests and their acks.
Acks are registered on entry, and up to four arrive per cycle. A burst is
ready for its B when its last W beat has been taken, every line request it
made has its ack and it is the oldest burst of its ID. A ready burst stays
ready until its B, so one of them is picked round robin a cycle ahead and held
until it is loaded into the B register. This adds one cycle between the last
ack of a burst and its B, and with B not held back one burst still leaves each
cycle. Bursts of one ID are linked in AW order, so their B follow that order.
``s_axi_bresp`` is SLVERR if any ack of the burst had ``slverr``. A burst
whose lines carry no strobe makes no line request and gets an OKAY B in its
turn.

Latency
-------

The testbench measures the port's share of the read hit latency with an idle
port and an immediate responder, in its Latency step (``port_1`` to ``port_3``
in ``make test``):

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - Budget
   * - AR handshake to the line request in the link register
     - 2
     - 2 (skid 1, split 1)
   * - Response beat on the link to RVALID
     - 1
     - 1 (R register)

Synthesis of ``lnd_port`` alone (``make synth SYNTH_TOP=lnd_port
SYNTH_PARAMS=``, constraints in ``syn/lnd_port.sdc``) at the ASAP7 slow
corner, with the ROB RAM kept as a black box, the link times of the crossbar
and partition control at those ports and a fifth of the period at the AXI4
ports, gave these worst setup slacks at 2,604 ps:

.. list-table::
   :header-rows: 1

   * - Paths ending in
     - Ideal clocks, unbuffered nets
   * - Write trackers (the worst, from ``ctrl_port_enable`` through
       ``s_axi_wready`` to a tracker's line count)
     - +94.0 ps
   * - ROB order lists (from the entry index of a response beat through the
       release to the oldest flag of the next entry)
     - +96.3 ps
   * - Every other path
     - more than +140 ps

The run has 32,926 cells and 7,525 register bits, with no negative slack. By
the estimate of the layout the port meets the clock with 41 ps to spare, on
the path from the link register to ``port_xbar_req_slice``.
This is an estimate by synthesis, not a routed result.

Reset
-----

``rst_n`` clears every register of control state at once. Transactions in
flight are dropped, and beats or acks for them must not arrive after the
reset. Line data, the skid data and the RAM are not reset.

Checker
-------

``lnd_port_chk`` is bound to every ``lnd_port`` by ``lnd_port_bind``. It
asserts:

* on AR, AW, W, R and B, that VALID stays high and the payload stays stable
  until READY;
* that the readies are low while ``ctrl_port_enable`` or ``rst_n`` is low,
  and every VALID output is low in reset;
* that a request flit stays stable until taken, goes to the slice of its
  line, and follows the read and write flit formats above, with the two flits
  of a write back to back;
* that an ROB entry or tracker is never allocated twice or freed while free,
  and that responses and acks name a live entry;
* that the ROB entry held for the next start is live, the oldest of its ID
  and has its first half in, and that the burst held for the next B is live,
  the oldest of its ID, done and fully acked, and is the one released;
* that the R buffer never overflows or underflows;
* that every line request of one burst carries the same mask;
* that ``s_axi_rlast`` comes on exactly the last beat of each burst, per ID
  in AR order.

Testbench
---------

``dv/port/tb_port.sv`` drives one port with random bursts and answers its
line requests with a responder of its own. It runs under the simulator and
under Verilator 5.052 (``verilator --binary --timing --assert -f
dv/port/tb_port.f --top tb_port``), with ``+seed=N`` selecting the seed. It
ends with the line ``N passed, N failed`` and stops with ``$fatal`` on any
failure.

The bursts are INCR, WRAP and FIXED of every size from 1 to 32 bytes, aligned
and unaligned, up to 256 beats within a 4 KiB page, on random IDs with random
AxUSER and random valid gaps. W beats may lead their AW. R, B and the slice
readies are held back at random, and the way masks change at random during
the run. The responder applies line requests per slice in random order and
delay, keeping the order of requests to one line, reads its own memory image
and acks writes. Read halves and write lines whose address hashes to an
error get ``slverr``.

Expected values come from the testbench's own model of AXI4: beat addresses,
byte lanes, the line requests of each burst, and a byte image updated by each
write. A read is issued only to lines with no write in flight, and a write
only to lines with nothing in flight, so each read has one correct answer.
The testbench checks every line request (line, halves, mask snapshot,
partition bits, write data and strobes, partial flag, one tag per burst),
every R beat (ID, order per ID, data on its lanes, RRESP, RLAST,
interleaving only at line boundaries) and every B (ID, AW order per ID,
BRESP), and that nothing is left over at the end.

.. list-table::
   :header-rows: 1

   * - Step
     - Stimulus
   * - Start
     - Reset, then ``ctrl_port_enable`` low for 60 cycles with a read and a
       write offered, which must not be accepted
   * - Latency
     - One 32-byte and one 64-byte read on an idle port
   * - Phase 1
     - 3,000 reads and 3,000 writes with mixed backpressure, and a reset in
       the middle with a read offered in the first cycle after it
   * - Phase 2
     - Short bursts with R and B mostly held back, which fills the ROB and
       the trackers
   * - Phase 3
     - No backpressure and no responder delay, with ``ctrl_port_enable``
       dropped for 40 cycles in mid-traffic
   * - Drain rates
     - R and B held back while 64 one-beat reads and 32 one-line writes, each
       of its own ID, fill the ROB and the trackers and are answered. Once R
       and B open, the 64 lines must leave in 64 consecutive cycles and the 32
       B in 32 consecutive cycles
   * - Back to back
     - A 64-beat read of one line, then a one-beat read of another ID issued
       0 to 7 cycles after its first R beat. The short line must leave in the
       cycle after the long line's last beat

The entries ``port_1``, ``port_2`` and ``port_3`` of ``dv/tests.list`` run
seeds 1, 2 and 3, under the simulator in ``make test`` and under Verilator in
``make coverage``.

Each seed runs in a few seconds under either simulator and passes under
both. The simulator gives other counts for the same seed, because its random
sequence differs. The run also reports how often the ROB was full, all 32
trackers were busy, a line started from the response link and bursts of
different IDs interleaved, and fails if any of these never happened.

Known limits
------------

* A WRAP burst over several lines that starts inside a line makes two line
  requests for that line.
* The testbench keeps reads and writes of one port off each other's lines
  while in flight, so it does not check the order of a read against a
  younger write to the same line.
