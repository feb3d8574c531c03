Slice tag pipeline and MSHRs
============================

Every access to the tags, state and data of a slice goes through its tag
pipeline (``lnd_tag_pipe``), one slot per cycle. The pipeline looks up the
line, decides what the request does and drives the data array, the eviction
buffer and the 32 MSHRs (``lnd_mshr``). ``lnd_slice`` holds these units and
the memory side described in the memory side note. This note describes the
pipeline and the MSHRs as you see them from the crossbar and from the other
units of the slice.

``lnd_tag_pipe`` holds the RAMs and the stage registers. Its parts are in
files of their own: ``lnd_tag_pipe_issue`` chooses the slot at S0,
``lnd_tag_pipe_lookup`` does the S1 lookups with ``lnd_tag_pipe_victim``,
``lnd_tag_pipe_decide`` makes the S2 decision, ``lnd_tag_pipe_data`` runs S3 to
S6, and ``lnd_tag_pipe_flow`` keeps the queue holds and the response credits.
``lnd_tag_pipe_report`` registers the reports to the walker, the prefill queue
and the counters, and ``lnd_tag_pipe_readout`` writes back the further dirty
lines of walk slots.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - S0
     - Choose the slot. Read the state RAM and the 16 tag RAMs for its set, or
       write the tag of an install
   * - S1
     - Take the forwarded state if the slot two ahead wrote this set. Compare
       tags, look up the MSHRs and the eviction buffer, choose the victim, and
       find the lines a walk slot covers. Read the MSHR of an install or of a
       replay answered from the line buffer. Every way's tag and owner go on
       to S2
   * - S2
     - Decide: hit, merge, allocate, write around, replay, install, walk,
       prefill or reject. Update the MSHR, allocate an eviction entry, write
       the state RAM
   * - S3
     - Present the data array access: a read, a whole-granule write, or the
       read of a read-modify-write
   * - S4
     - Data array read and SECDED correction
   * - S5
     - Merge a partial write into the line read at S3, form the response
   * - S6
     - First response beat, write ack, write of a read-modify-write, line data
       into the eviction buffer. A second response beat follows one cycle later

The slot sources, in priority order, are MSHR installs, MSHR target replays, the
maintenance source (the walker, and ahead of it the read-out lane's requests
for an empty slot), the prefill queue and the four port input queues in
round-robin order. The source list is a vector in ``lnd_slice_pkg``. A source is
eligible only if none of the holds below applies to it. The walker takes a slot
only when no port queue is eligible, except that a walker which has offered a
slot for three cycles without a grant goes ahead of every other source. It
therefore has one slot in four while the ports are busy, and every slot they
leave.

Round-robin alone does not bound a port's wait when other ports keep its set
busy, because a port that is not eligible in its turn loses the turn. The
arbiter therefore counts, for each port queue, the cycles in which it offers a
request with enough response credit and is not granted. The count is cleared
by a grant, so a request that a reject rewinds waits anew. A queue that has waited 4 such cycles
may become urgent. One queue is urgent at a time, and the waiting queues take
that turn in round-robin order. While a queue is urgent, the other queues'
requests to its set and their partial writes to its bank are not eligible, and
the urgent queue is granted ahead of the other queues whenever it is eligible
(the grant also counts as its round-robin turn). Partial writes are held off
the whole bank because a partial write in S3 keeps every slot to its bank from
issuing, so that no S3 access meets its S6 write. The arbiter takes the
partial bit from the request header (``hdr.partial`` of a write), before the
hit is known, so a partial write that will miss is held too. Reads and
whole-granule writes use the bank in their S3 cycle only and stay eligible.
The urgent turn ends when the queue is granted or stops offering its request,
a credit shortage included.
Installs, replays, prefill and an urgent walker still go first. The set of the
urgent queue is registered, so the compare sits beside the other set compares
at S0. The bounds this gives are proved in :doc:`formal` (Port slot). The
read-out lane asks for its empty slots on the walker's source (see Read-out
lane), so they count against the walker's one slot in four and the bounds
hold during a maintenance command.

The set compares at S0 read copies of the S1 and S2 sets that are kept for
them alone. The MSHR and eviction buffer lookups, the state write and the
decision load each bit of the slots' line addresses with 40 to 100 pins, and
the path from these compares runs through the grant into the MSHR install and
replay offers. The tag pipeline checker compares each copy with its slot's
set.

Tables
~~~~~~

A slice has one single-port tag RAM per way (``SetsPerSlice`` entries of tag
and owner partition) and one 1R1W state RAM. A state entry holds, per way, the
valid, dirty and reserved bits and a 2-bit RRPV. Only install slots write the
tag RAMs. Every slot reads the state at S0 and writes the whole entry at S2.
After reset the state RAM is cleared one set per cycle, and no slot issues
before ``slice_ctrl_clear_done`` rises, ``SetsPerSlice`` cycles after the
release of reset.

Replacement
~~~~~~~~~~~

A lookup hits in any way, whatever the partition that owns it. A miss chooses
its victim at S1 among the ways of the request's mask that are not reserved.
Invalid ways go first (lowest way), then the lowest way with the highest RRPV.
When no candidate has RRPV 3, every candidate is aged by the same step at S2,
so ways outside the mask keep their RRPV. A hit sets the RRPV to 0 and an
install sets it to 2. A miss whose mask has no candidate is rejected.

Reserved ways
~~~~~~~~~~~~~

An allocating miss reserves its victim way in the same state write that
invalidates the victim. The way stays reserved through the install and until
the MSHR has served its last target that needs a slot, so a line whose MSHR
still has reads to replay is never chosen as a victim. The slot that serves
that target clears the bit, which is the install itself when no read is left
to replay.

Requests and outcomes
---------------------

.. list-table:: Outcome at S2 of a port request
   :header-rows: 1

   * - Case
     - Outcome
   * - An MSHR holds the line, is still fetching or ready, and has not
       offered its install
     - Merge: a read appends a target, a write merges its bytes into the line
       buffer and appends an ack target. A full target list rejects
   * - An MSHR holds the installed line and replays its read targets, none
       of them of the request's port, and the line hits
     - Hit, as below
   * - An MSHR holds the line in any other case, or is non-allocating
     - Reject
   * - Read hit
     - Response, RRPV 0. A consume-once read also invalidates the line, dirty
       or not, without write-back
   * - Write hit
     - Whole granules written at S3, or a read-modify-write of the partly
       written granules (read at S3, written at S6). Line dirty, RRPV 0, ack at
       S6
   * - Miss, eviction entry of the line partly written
     - Reject until that entry retires
   * - Write miss, empty mask
     - Eviction entry with the write's bytes and strobes, ack at S6
   * - Read miss, empty mask or consume-once
     - Non-allocating MSHR: the line is fetched for this read only and
       answered from the MSHR's line buffer
   * - Other misses
     - MSHR, victim reserved, eviction entry and victim read at S3 if the
       victim is dirty. A full-line write with the stash bit reads nothing
       from DRAM
   * - No MSHR, eviction entry or victim available
     - Reject

A miss that matches a full-line eviction entry copies the line from the
youngest such entry instead of reading DRAM. The entry is pinned at S2 and
unpinned by the copy. The lookup passes over an entry that has its B, because
DRAM already holds its line, and such a miss reads DRAM. An entry the lookup
matches has no B yet, so it cannot retire before the S3 of the slot.

MSHRs
-----

An MSHR holds the line address, the reserved way, the owner partition, its
phase, up to eight targets in arrival order and a line buffer with a byte mask.

.. list-table:: MSHR phases
   :header-rows: 1

   * - Phase
     - Meaning
   * - Fetch
     - AR waiting to be sent (ARID is the MSHR index), then both R beats
   * - Copy
     - Copy request to the eviction buffer, then the copied line
   * - Ready
     - Line complete, install offered to the pipeline
   * - Install
     - Install slot between S0 and S2
   * - Replay
     - Read targets served one slot each, oldest first. After a failed fill
       every target, write targets included, takes a slot
   * - Ack
     - Only write acknowledgements left to send. The MSHR takes no part in
       lookups and holds no line and no way

Fill data merge under the bytes already written. A fill with an error on
either beat installs nothing. Its MSHR goes to Replay, and every target,
write targets included, takes a replay slot in order. A read target gets
SLVERR on its beats, a write target gets an SLVERR ack, and the last target
releases the way. A non-allocating MSHR goes to Replay as soon as its
line is complete.

The install slot writes the tag at S0, the state at S2 (valid, dirty if any
byte was written, RRPV 2) and the whole line at S3. Merges stop when the
install is offered, so at the install every write target already has its
bytes in the line. The install therefore hands all write targets of the MSHR
to its acknowledge queue (see below), and finishes a prefill target at the
head. Each read target then takes a replay slot, oldest first, and waits
while an older write target of its MSHR still has its acknowledgement queued.
That wait is bounded by the acknowledge pick below. With no write hit of the
same port in the way, an MSHR is picked at least once in 32 cycles, so a read
behind seven writes waits up to 7 × 32 = 224 cycles after the install, plus
one cycle for each sent write target to leave the list. A pick lost to an S6
acknowledgement of the same port costs the MSHR one more turn.

A read target is an ordinary lookup that hits the installed line. If the line
has gone (a consume-once read or a walk dropped it), the replay misses and
the MSHR is re-armed with a new fill into its own reserved way,
keeping its remaining targets. The re-arm empties the line buffer, so the new
fill holds none of the bytes that the drop removed, and the next install
hands over only the write targets that merged after the re-arm. A write
target whose acknowledgement was queued or sent before the re-arm is never
handed over again, and it keeps its OKAY even if the new fill fails. Each
MSHR has at most one replay in flight. When no read target is left, at the
install or at the last replay, and acknowledgements are still queued, the
MSHR goes to Ack. It is free again when its last acknowledgement has left.

An MSHR in Ack holds no line and no way, because its line is installed and
its way released. Its line can therefore be evicted, or dropped by a
consume-once read, and a later miss to that line, or a miss that chooses that
way, can take a second MSHR while the first one still sends its
acknowledgements. The rule of one MSHR per line and one per reserved way
applies to MSHRs outside Ack.

Write acknowledgements
~~~~~~~~~~~~~~~~~~~~~~

An MSHR sends the acknowledgements handed over at its install one at a time,
each chosen from registers a cycle ahead, so it sends at most one every other
cycle. Each cycle one MSHR with an acknowledgement waiting is picked,
round robin, into a register. The picked acknowledgement leaves on its port's
acknowledge output unless S6 sends an acknowledgement to the same port in that
cycle, and a new pick is made in every cycle whether it left or not. Every such
acknowledgement is OKAY. With no contention the first one leaves three cycles
after the install's S2, one cycle ahead of the install's S6.

A picked acknowledgement that could not leave marks its port, and S0 holds the
port's write requests (its reads go on) until an MSHR acknowledgement for the
port has left. A port that streams write hits therefore delays the
acknowledgements of its merged writes by a few cycles at most.

The acknowledgements of one port leave the slice in no fixed order. The port
keeps the B responses of one ID in AW order, as it does for write hits.

Hazards
-------

.. list-table::
   :header-rows: 1

   * - Hazard
     - Handling
   * - A slot reads the state of a set written at S2 in the same cycle
     - S0 never issues a slot to the set of the slot in S1. The slot two
       behind takes the S2 write from a forward register at S1
   * - A write merges after the install has taken the line buffer
     - An MSHR takes no merges from the cycle its install is offered. The
       request is rejected, and its retry hits the installed line
   * - A merge meets a fill that fails between S1 and S2
     - The failed MSHR goes to Replay without an install, so S2 checks the
       MSHR's phase again and rejects the merge. Its retry misses and
       allocates a new MSHR once the failed one retires
   * - Partial write followed by another access to the line
     - S0 issues nothing to the set of a marked partial write between S1 and
       S5. No slot whose S3 falls in the cycle of that S6 write uses its bank
   * - Two MSHRs evicting each other's lines with a one-way mask
     - A line stays reserved until its MSHR has served its last read target,
       so it is never a victim before its reads are answered
   * - Reads of one ID seeing data go backwards
     - While an installed MSHR has read targets to replay, a request to its
       line from a port with a read target in it is rejected, and the queue
       is woken when the MSHR serves a target. Requests of other ports hit
       the line like any other request
   * - Request to the line of a failed fill or a non-allocating MSHR
     - Rejected until the MSHR has served its last target. The last replay
       is a wake-up
   * - Replay misses after a consume-once target dropped the line
     - Re-arm into the MSHR's own way, keeping its targets
   * - Eviction entry retires in the cycle it is matched
     - The lookup passes over entries that have their B, which are the only
       ones that can retire by S2. The miss reads DRAM
   * - Second response beat meets the next slot's first beat
     - S0 holds a response to the port of a two-beat read in S1 for one
       cycle
   * - A walk slot has made a line clean or invalid whose data is still in
       the array for the read-out lane. A miss could choose its way as the
       victim or read DRAM before the entry of the line exists, and a write
       could change the line before it is read out
     - S1 leaves the lane's pending ways out of the victim choice and marks
       a slot of a pending way's line. S2 rejects a marked slot unless it is
       a read that hits a valid way, and the read-out's entry allocation
       wakes it (see Read-out lane)
   * - A read-out and the S2 allocation take the same eviction entry
     - The read-out's entry is reserved, so at least two are free. S2 takes
       the lowest free entry and the read-out the highest

Reject and retry
~~~~~~~~~~~~~~~~

A rejected port request rewinds its input queue, and the younger slots of that
queue in S0 and S1 are squashed, so the order of requests from one port is
kept. After a reject on a line hazard the queue issues nothing until a
wake-up: an MSHR installs or serves a target, an eviction entry retires, or
the read-out lane allocates the entry of a line it read. A
wake-up in the cycle of the reject (S2) or the one before it counts, so none is
missed. Port requests reserve no MSHR or eviction entry at issue, which keeps
hits flowing while the pools are empty. Instead, the first request rejected
for want of an MSHR or an eviction entry becomes the holder, and other queues
may take an entry only while more than one is free. The holder keeps its claim
until it passes S2, so it makes progress whatever the other queues do. It then
hands the claim to the next queue in turn that waits for a pool, so a queue
whose requests follow each other closely cannot take every entry that frees
while the others wait. A queue
rejected for want of an MSHR or an eviction entry is held at S0 until that
pool has an entry it may take, judged by the same free counts and holder
claim as S2, so its retries do not spend slots that hits of other queues could
use.

A replay rejected on a line hazard (a partly written eviction entry of its
line, or a line pending in the read-out lane) keeps its target, and its MSHR
offers no replay until a wake-up. As for a queue, a wake-up in the replay's S2
cycle or the one before it counts.

Port promises
-------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Promise
   * - ``slice_xbar_req_issue``
     - Only while ``xbar_slice_req_valid`` is high, at most one queue per
       cycle, and not before ``slice_ctrl_clear_done``
   * - ``slice_xbar_req_commit``
     - The oldest issued entry of the queue passed S2, in issue order
   * - ``slice_xbar_req_rewind``
     - The oldest issued entry was rejected. Never in the same cycle as a
       commit of that queue
   * - ``slice_xbar_rsp_valid``
     - Only the halves the read asked for, beat 0 first, ``last`` on the final
       beat, at most one beat per port and cycle, never beyond the credits
   * - ``slice_xbar_wack_valid``
     - Exactly one ack per write line request: a hit at S6 after it passed
       S2, a miss after its MSHR installed the line (or at its replay after a
       failed fill), a write around the cache once its eviction entry has the
       data. At most one ack per port and cycle
   * - ``slverr``
     - A read beat whose granules could not be corrected or whose fill
       failed, a write merged into a failed fill, or a partial write over a
       granule that could not be corrected (written back poisoned)

The first beat of an unloaded read hit is pushed six cycles after its S0 cycle.

Walk slots
----------

A walk slot names a set, a way mask and whether it is a later visit. It is
never rejected and never squashed, and its result (``tag_walk_rsp``) is
registered one cycle after its S2, three cycles after the take. The result
gives the dirty ways left and whether the slot found any matching dirty line.

At S1 a way matches when it is valid, in the slot's mask and in the scope of
the command: owned by the partition, with a line address inside the range
rebuilt from tag, set and slice, or in the reclaim ways of its owner. A
reserved way whose fill is not installed is not valid, so it never matches.

.. list-table:: Walk slot at S2
   :header-rows: 1

   * - Lines of the slot
     - First visit
     - Later visit
   * - Matching clean lines
     - Invalidated by an invalidating command, kept otherwise
     - Left alone
   * - Lowest matching dirty line
     - Written back like a dirty victim if an eviction entry can be had
       (allocated at S2, read at S3, into the entry at S6), then clean, or
       invalid for an invalidating command
     - The same
   * - Further matching dirty lines, lowest first, one for each further
       entry the slot may take, while the read-out lane has room
     - Clean, or invalid for an invalidating command, in the same state
       write. Each reserves an eviction entry at S2 and goes to the read-out
       lane
     - The same
   * - Other matching dirty lines
     - Returned in ``dirty_left`` for a later visit
     - The same

A walk slot may take every free eviction entry, less the one kept back for a
port queue's claim. A walk slot that finds a dirty line and no eviction entry
it may take claims the next entry that frees, ahead of the holder among the
port queues, which then need one more free entry. The claim ends when a
walk slot takes an entry, or when a later visit finds nothing left to write
back. A first visit of
a set without matching dirty lines leaves the claim as it is, so the walk keeps
its turn while it passes clean sets. Without the claim, a walk slot takes an
entry only while more than one is free if a port queue holds the claim. When the
walk and refused port misses both wait, the entries that free therefore go to
them in turn. An invalidated way that is still reserved keeps its reserved bit, so
its MSHR re-arms at its next replay and fetches the line again. Walk slots leave
the RRPV unchanged, take no response credit, and obey the same-set gap and the
partial-write holds like every slot.

Read-out lane
~~~~~~~~~~~~~

The read-out lane (``lnd_tag_pipe_readout``) writes back the further lines of
a walk slot without a pipeline slot of their own. It holds the set of one
walk slot, the ways still to read out (the pending ways) and the tags of its
ways, loaded in the cycle after the walk slot's S2. One cycle ahead it
chooses the lowest pending way and rebuilds its line address, so that the
data array and the eviction buffer see only registers. The chosen way is
offered to its bank in every cycle, and a bank that no other access uses
reads it. The lane takes the line (a read-out) in a cycle in which

- neither the S3 access nor the S6 write uses the set's bank,
- the slot in S3 puts no line into the eviction buffer, because the line read
  out takes the buffer's line port three cycles later, and
- the error reports of every read-out in flight fit in the lane's report
  queue.

A read-out reads all eight columns of the way and allocates its reserved
eviction entry in the next cycle. The data array checks and corrects the line
with decoders of its own, and the line goes into its entry at the S6 port with
all strobes set, three cycles after the read.
The entry sends AW only once the line is in, like every entry. A line with an
uncorrectable granule is written back as read.

A walk slot hands over its further lines only while the lane is empty.
Otherwise it writes back its lowest dirty line alone, as a later visit does
when no further entry is free. The walker paces its first visits to find the
lane empty (see the maintenance note).

Other slots go on using the set while its lines wait. A way stays pending
until its read-out's entry is allocated, and from the next cycle the eviction
buffer lookup finds the line, so S1 sees every handed-over line either as
pending or in the eviction buffer. At S1 a slot of the lane's set leaves the
pending ways out of its victim choice, and a slot whose tag equals the tag of
a pending way is marked. At S2 a marked slot is rejected as a line hazard
unless it is a read that hits a valid way. Writes (hits, misses, writes around
the cache and full-line stash writes), read misses, prefills and replays that
would re-arm therefore wait, so the line is written back exactly as the walk
slot left it. A read hit is served as usual, which happens only when the
command kept the line valid. A consume-once read hit invalidates the line, and
the way stays pending, so it is still read out and is not chosen as a victim
first. Because the read-out takes the bank only in a cycle without an S3
access or an S6 write, it sees the line whole.

A rejected slot waits for a wake-up, and the allocation of a read-out's entry
is one. A way is pending at S1 for the last time in the cycle of that
allocation, which is also the cycle of the wake-up, and from the next cycle
the S1 lookup finds the entry. A slot marked at S1 therefore reaches S2 no
later than the cycle after the wake-up. A rejected port queue and a rejected
replay both count a wake-up in their S2 cycle or the one before it (see Reject
and retry), so none of them sleeps through the allocation.

An install never writes a pending way. From the allocation or re-arm that
starts its fill until its install, an MSHR's way is reserved and not valid,
so no walk slot matches it. No miss reserves a pending way either, because S1
leaves pending ways out of the victim choice. A way can therefore be pending
and reserved only when its MSHR has installed the line and still has reads to
replay, and a walk slot has then handed the line over. Only a replay that
misses re-arms the MSHR for a second install. A replay that misses a pending
line is rejected at S2 without a re-arm and waits for a wake-up, so the
re-arm comes from a later lookup, made once the read-out's entry is
allocated. The new fill copies the line from that entry, or reads DRAM once
the entry has its B. The way stays invalid until that install, so no walk slot can hand
it over again in between. The tag pipeline checker asserts that no install
writes a pending way, and the walk protocol model checks the same rule in
every state it reaches.

The lane takes a new set only while it has no way to read out, no entry
allocation and no slot offer outstanding. The walker paces its first visits
to find the lane empty (see the maintenance note), and a walk slot of the
lane's set hands nothing over.

When the chosen way has waited ``OutOfferWait`` cycles (4, in
``lnd_slice_pkg``) and is not read out in that cycle, the lane asks S0 for an
empty slot. It raises its offer
on the walker's source, with its set, in a cycle in which that source has no
offer waiting (none in the cycle before, or one granted then), and it holds
the offer and its set until the offer is granted, so every offer the arbiter
sees on that source keeps its set until its grant. A walker offer made
meanwhile is hidden and is seen as a new offer after the lane's grant. The
arbiter treats the lane's offer exactly as a walker offer, with the
partial-write bank hold, the urgency after three cycles without a grant and
one slot in four while ports wait. Nothing enters S1 for a granted lane slot,
and the walker is not told of the grant. In the slot's S3 cycle no S3 access
uses the bank, the partial-write hold has kept S6 writes out of it, and the S3
slot puts no line into the eviction buffer. The lane then reads its chosen
way, even with its report queue full, because the empty slot's S5 cycle
passes one report on before the read-out's own report reaches the queue. No
new offer is raised while a granted slot is on its way to S3, and a way read
out in a free cycle before the grant leaves the slot to the next chosen way.

A chosen way is therefore read out within ``OutOfferWait`` + 20 cycles of the
cycle in which it is chosen. After ``OutOfferWait`` cycles the lane raises its
offer at most 9 cycles later, once a walker offer then waiting has been
granted, the source is granted within 9 cycles of each offer (see
:doc:`formal`, Walk slot), and the granted slot reaches S3 three cycles after
its grant. :doc:`formal` (Read-out lane) proves this bound and shows that it
is exact. The wait is kept short so that this bound, and the wait of a
request refused on a pending line, stay low. The hit share that other
partitions keep during a flush is given in the maintenance note (Limits).

Prefill slots
-------------

The head of the slice's prefill queue issues at most one slot at a time. At S2
a line that hits, or that an MSHR holds, is finished at once and leaves the
state and the RRPV unchanged. A line that matches a partly written eviction
entry, or that finds no MSHR, eviction entry or victim, is rejected and stays
at the head. It waits for a wake-up or for its pool, like a rejected port
request. Any other line is allocated like a read miss in the mask it carries,
with one MSHR target marked prefill, and leaves the queue.

The install of an MSHR whose head target is a prefill pops that target without
a write ack and finishes the line. When the fill fails, the replay of the
prefill target pops it and finishes the line with an error. A prefill slot
takes no response credit and is never counted as a hit.

Counters and data errors
------------------------

Every event below is registered one cycle after the S2 of its slot.

.. list-table::
   :header-rows: 1

   * - Output
     - Raised by
   * - ``tag_count_hit_valid``
     - A port slot served by a tag hit, read or write, with the requester's
       partition. Merges, replays, prefills and walks are not counted
   * - ``tag_count_inc_valid``
     - An install, with the MSHR's partition
   * - ``tag_count_dec_ways``
     - Every way whose valid line leaves at the S2 state write: the valid
       victim of an allocating miss, the line a consume-once read drops, and
       each line a walk invalidates. The owners come from the tag RAMs

Data errors are reported one cycle after S5. A report of the read-out lane
waits in a queue of four until the pipeline reports nothing of its kind in a
cycle.

.. list-table::
   :header-rows: 1

   * - Access
     - Report
   * - A read, hit or replay, with an uncorrectable granule among those read
     - ``EccKindRead`` with the slot's line
   * - A victim or walk read-out into the eviction buffer with an
       uncorrectable granule, at S3 or in the read-out lane
     - ``EccKindWriteBack`` with the line written back
   * - A partial write that poisons a granule (its B is SLVERR)
     - ``EccKindPartial`` with the written line
   * - Any data array read with a corrected granule
     - ``tag_ctrl_ecc_corr_valid``

Response credits
----------------

A read takes its beats from its port's credit count when it issues. A slot
squashed at S0 or S1, and a read that ends at S2 without a response, return
their beats one cycle later, so the S2 decision does not reach the counters.
``tag_mshr_credit_ok`` tells the MSHRs, from a register, which ports have credit
for a two-beat read. The MSHRs offer a read replay only for such a port, so a
port that holds its response queue full does not hold back the replays of the
other ports.

A port that streams read hits would otherwise take each credit its response
queue returns before the replay can, because a hit issues on the count of the
current cycle and the replay waits for the registered flag. The MSHRs therefore
report in ``mshr_tag_credit_wait``, from a register, each port for which an
MSHR waits to replay a read. S0 holds that port's reads (its writes go on)
until the replay has been taken, so the returned credit collects for the
replay.

Timing structure
----------------

The slice meets its clock with ideal clocks and unbuffered nets. These choices
keep the S0 to S2 paths short:

- S2 only selects among values that S1 registered. Every way's tag and owner
  is registered into S2, and the victim or walked way arrives as a one-hot
  select, so the line written back is a 16-way AND-OR at S2. The kind of the
  slot arrives as one flag per kind, and S1 works out whether a miss
  allocates and whether a write goes around the cache. The accept and the
  valids sent to the MSHRs and the eviction buffer are sums over the cases,
  each formed from the flag of its own kind, so that no case waits for the
  flags of another kind.
- The eviction buffer receives a line address that does not wait for the
  decision: the slot's own line when the slot is a port write with an empty
  mask, else the victim or walked line. Only the allocation valid waits for
  the decision, so the buffer's same-line chaining starts early.
- A new eviction entry that follows an older one of its line waits until the
  older one is loaded into AW, judged from registered state. The AW grant of
  the cycle is not looked at, so the grant does not reach the allocation, and
  the wait ends one cycle after the older entry's load.
- Each eviction entry has a flop that tells whether it may be loaded into AW
  in the next cycle. It is set from the next state of the entry's flags, so
  the AW arbiter starts from these flops, and the flags, which many other
  paths read, stay off its path. An entry allocated in a cycle is not ready in
  the next one, because line data come only to live entries.
- The W channel's queue of entries in AW order is written one cycle after the
  AW load, from a register, so the AW grant does not drive every slot of the
  queue. In that cycle an entry that is still on its way into an empty queue
  is taken as the head. It cannot be popped before its first beat is read.
- The set part of a walked line is compared with the bounds of a range command
  at S0, so that S1 compares only the tags of the ways.
- The read-out lane decides from registers: the S3 access and whether it
  moves a line, the S6 write, its own set and stages and its report queue.
  Its slot offer and set come from registers and join the walker's before
  the set compares at S0. At S1 the lane compares the registered S1 set copy
  and the slot's tag with its own registers, so the pending ways reach the
  victim choice as an early mask beside the RAM outputs. A chosen way is
  offered to its bank from a register, so the bank enables do not wait for
  the lane's decision, and the eviction entry is allocated a cycle after the
  read from registered state. At S2 a walk slot
  ranks its dirty ways from registers against the free entries, so the
  decision of a port slot does not wait for it.
- S1 chooses the victim both from the state RAM and from the forward register,
  and the forward select, registered at S0 from a compare of each candidate's
  set with the S2 set, picks one of the two results last.
- The MSHR operation and index of a slot are formed from registers. The MSHR
  of an install or of a buffered replay is read at S1, because its line, head
  target and target count do not change once the install or replay is
  offered, so the install's state write comes from registers. Only the valid waits for the decision, so the MSHR merge
  decodes its entry early.
- The port grant is gated only by the fixed sources, and the RAM address is
  an AND-OR of the candidates' sets under the one-hot grant. Each tag way keeps
  an enable of its own, so that no one net drives the macros of every way.
- Credits are updated from the one-hot grant and from returns registered a
  cycle earlier.

Structure and sizes
-------------------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``lnd_slice``
     - The units below, the two-entry prefill queue (``lnd_fifo``) and the
       replay credit wiring between the tag pipeline and the MSHRs
   * - ``lnd_tag_pipe``
     - Tag and state RAMs, the state clear after reset, stage registers and
       the instances of its parts
   * - ``lnd_tag_pipe_issue``, ``lnd_tag_pipe_arb``
     - S0: candidates, slot arbiter, RAM address and the squash of younger
       slots of a rejected queue
   * - ``lnd_tag_pipe_lookup``, ``lnd_tag_pipe_victim``
     - S1: state forward, tag compare, walk match and RRIP victim
   * - ``lnd_tag_pipe_decide``
     - S1 case sort and S2 decision, MSHR and eviction updates, state write
   * - ``lnd_tag_pipe_data``
     - S3 to S6: data array access, partial-write merge, response beats and
       write acks
   * - ``lnd_tag_pipe_flow``
     - Queue wake-ups, pool holds and claims, response credits
   * - ``lnd_tag_pipe_report``
     - Registered walk results, prefill outcomes and counter events
   * - ``lnd_tag_pipe_readout``
     - Read-out lane: set and ways to read out, the pending ways and line
       match seen at S1, its empty-slot offer, the stages to the eviction
       buffer and the queue of its error reports
   * - ``lnd_mshr``
     - The 32 entries, the S1 lookup, the free list, and one round-robin
       arbiter each (``lnd_arb_rr``) for installs, replays, write
       acknowledgements, fill reads and eviction-buffer copies
   * - ``lnd_mshr_entry``
     - One MSHR: phase, line address, way, owner, up to eight targets, and a
       line buffer of 64 bytes with a byte mask
   * - ``lnd_evict``, ``lnd_evict_wdata``, ``lnd_data_array``
     - Memory side, described in its own note
   * - ``lnd_maint_walk``
     - Set walker, described in the maintenance note
   * - ``lnd_part_count``
     - Occupancy counts of the slice, described in the partition control
       note

.. list-table:: Queues and pools of one slice
   :header-rows: 1

   * - Resource
     - Size
     - Storage
   * - MSHRs
     - 32, each with 8 targets
     - Flops, line buffers included
   * - Eviction buffer entries
     - 32
     - Line store on macros, the rest in flops
   * - Response credits
     - ``RspQueueDepth`` beats for each port
     - Counters
   * - Prefill queue
     - 2 lines
     - Flops
   * - Walker queue of sets with dirty ways left
     - 8
     - Flops
   * - Read-out lane set, with the tags of its ways
     - 1
     - Flops
   * - Read-out lane error reports
     - 4
     - Flops
   * - Fill read queue to AR, write data buffer to W
     - 2 and 2
     - Flops

Checkers
--------

``dv/chk/lnd_slice_bind.sv`` binds these checkers into every slice.

.. list-table::
   :header-rows: 1

   * - Checker
     - Asserts
   * - ``lnd_slice_chk``
     - At most one live allocation per way, a new allocation's way held by a
       live MSHR, no victim in a way whose MSHR still has targets, no hit for
       a port with a read target in a live MSHR of the line, no DRAM read of
       a line whose write-back has no B, eviction entries free or live, the
       prefill queue protocol, issue only from a queue with an entry, and
       the AXI4 master handshakes
   * - ``lnd_tag_pipe_chk``
     - Only a valid line dirty, no slot before the clear ends, the queue
       protocol and pool holds, the S0 copies of the S1 and S2 sets equal to
       the slots' sets, same-set slots two cycles apart, one hit way
       at most, the victim inside the mask and never reserved, installs and
       replays in their own way, S3 and S6 on different banks, the
       partial-write hold, one response beat per port and cycle, the walk
       and prefill slot rules, occupancy events equal to the state change,
       the credit flag, no grant of the urgent port's set or of a partial
       write in its bank to another port, and the walk and port slot bounds
       of the formal proofs. For the read-out lane: lines handed over only
       with the slot's own write-back and one reserved entry each, dirty
       cleared exactly on the lines written back, each read-out of a
       handed-over way in a bank that no other access uses, with the
       eviction buffer's line port free, and the entry of the line read.
       Every handed-over line pending in what S1 sees until its entry is
       allocated, and found by the eviction buffer lookup in the two cycles
       after. No victim, install or walk write-back in a pending way, and no
       allocation, write around or re-arm for a marked slot that does not
       hit, nor for a marked write or prefill. The maintenance source's offer
       held with its set until its grant, the lane's offer raised only over
       no waiting offer, and no set handed over while it offers. A granted
       lane slot enters no stage, its S3 cycle meets every read-out
       condition, and each chosen way is read out within the bound of
       Read-out lane
   * - ``lnd_mshr_chk``
     - One MSHR per line outside Ack, the free count, updates only to
       entries in a fitting phase, no merge or second install after the
       install slot, held and valid install and replay offers, replays only
       with credit, every handed-over write acknowledged exactly once before
       its MSHR frees, and the fill read handshake
   * - ``lnd_mshr_entry_chk``
     - No replay in flight in a free entry, and the credit port following the
       head target
   * - ``lnd_part_count_chk``
     - Counts never unknown, and no partition's count, nor their sum, below
       zero or above the lines of the slice once the events are applied

The MSHR and eviction-buffer assertions that the hazard proofs also state are
listed in the formal proofs, section Assertions in simulation.
