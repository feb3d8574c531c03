Hazard proofs
=============

The MSHRs and the eviction buffer keep the slice coherent with DRAM while
lines are fetched and written back. Their hazard rules are proved with
SymbiYosys on small copies of the real units, and each rule is also written as
a concurrent assertion in the bound checkers, so that every simulation checks
it at full size.

A harness wraps one or two real units. It gives the units a reduced copy of
``lnd_pkg`` and drives their inputs freely, apart from the assumptions listed
for it. The reduced package is written at run time by
``dv/formal/mshr/reduce_pkg.py``, which stops the proof when a named figure is
no longer in the package. Each property is one immediate assertion, because
Yosys through ``read_slang`` takes no implication or delay. History that a
property needs is kept in registers of the harness.

Run a proof from its folder with ``TMPDIR=/tmp sby -j 2 -f mshr.sby`` or
``TMPDIR=/tmp sby -j 2 -f evict.sby``. The MSHR proof has the tasks ``prove``
(k-induction) and ``bmc`` (a bounded check from reset, which the planted
faults use), and the eviction buffer proof has the tasks ``read``, ``copy``,
``order`` and ``retire``. With ``-j 2`` sby runs two tasks at a time. Name a
task after the file to run it alone.

MSHR hazards
------------

The harness ``dv/formal/mshr/lnd_mshr_formal.sv`` holds ``lnd_mshr`` with its
entries, the S2 decision ``lnd_tag_pipe_decide`` and the victim choice
``lnd_tag_pipe_victim``. Around them it rebuilds the parts of
``lnd_tag_pipe`` that link them: the S0 slot built from an install, a replay or
a port or prefill request, the S1 and S2 registers, the S1 lookup that closes
an MSHR whose install is offered, the S2 check of the MSHR's open flag, the
take of the offered write acknowledgement, and the set state (valid, dirty,
reserved and RRPV of each way), read at S1 and written at S2. The restated
lines follow ``lnd_tag_pipe.sv`` and ``lnd_tag_pipe_issue.sv`` as they stand
after the install took over the write acknowledgements: an install slot is
planned as ``MshrOpInstallAck`` only when the head target is a prefill, and an
acknowledgement is taken unless S6 acknowledges on its port in that cycle. The
S1 lookup hands the decision the installed flag of the matching MSHR and the
ports that have a read target in it, so that a port without one hits a line
whose MSHR is replaying.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Assertion
     - Rule
   * - ``mshr_one_per_line``
     - No two live MSHRs hold the same line. An MSHR in the Ack phase is not
       live in this sense (see below).
   * - ``mshr_alloc_fresh``
     - An allocation goes to an MSHR in the Free phase, for a line that no
       live MSHR holds.
   * - ``mshr_lookup_live``
     - A port slot of a line with a live MSHR merges into that MSHR, is
       rejected, or hits the line. It hits only when the MSHR has installed
       its line and is replaying (allocating, fill without error) and the
       slot's port has no read target in it.
   * - ``mshr_hit_no_reader``
     - A port slot served as a hit never has a read target of its own port
       in a live MSHR of its line.
   * - ``mshr_merge_open``
     - A merge goes to an open MSHR of its own line, and never after the
       cycle in which that MSHR's install slot was taken (review finding 2).
   * - ``mshr_install_once``
     - An MSHR's install slot is taken once per fill.
   * - ``mshr_victim_guard``
     - An allocating miss never takes as its victim the way of a live MSHR,
       which still has targets to serve in that way (review finding R1).
   * - ``mshr_ack_once``, ``mshr_ack_target``
     - A write target handed to the acknowledge queue at the install gets
       exactly one acknowledgement, with its own port and tag, and none
       before the install.
   * - ``mshr_ack_kept``
     - An MSHR does not go to Free while it owes an acknowledgement.
   * - ``mshr_ack_no_replay``, ``mshr_write_replay_failed``
     - A write target handed over at the install never takes a replay slot,
       and a write target takes one only after a failed fill.
   * - ``mshr_ack_idle``
     - An MSHR in the Ack phase takes no update from S2.

The acknowledgement rules follow one write target, chosen freely by the
solver when an allocation or merge brings it into an MSHR, through its
hand-over at the install, its acknowledgement and its exit from the target
list. The target is named by its MSHR and list slot, and invariants check that
the slot holds it until then, so the choice covers every write target of every
run within the proof's reach. The replay check compares the slot with the
MSHR's head pointer when a replay slot is taken.

An MSHR in the Ack phase has installed its line and released its way (the
install or last replay S2 clears the reserved bit), and it only sends the
acknowledgements of its write targets, whose bytes are already in the
installed line. It takes no part in lookups, so a later miss on the same line
allocates a second MSHR while the first still owes acknowledgements. This is
safe because the older MSHR reads nothing of its line, way or data again: it
takes no update (``mshr_ack_idle``), it offers no install, replay or fill
read, and an acknowledgement carries only the port and tag of its target. A
new allocation never takes it, because ``mshr_alloc_fresh`` and the free count
use the Free phase, not the lookup flag. ``mshr_one_per_line``,
``mshr_alloc_fresh``, ``mshr_victim_guard`` and the one-MSHR-per-way invariant
are therefore stated over the MSHRs that take part in lookups.

The two lookup rules are checked at S2 against the target lists themselves,
not against the read-target ports that the MSHRs report, so a fault in that
report or in its use at S1 is seen. Because the tag hit is a free input of
the harness, the proof also covers a replaying MSHR whose line a consume-once
read has dropped. Such a lookup misses in the tags and is rejected.

The ``prove`` task is k-induction over 14 cycles with smtbmc. The ``bmc``
task checks the same assertions from reset over the same 14 cycles with ABC's
``bmc3``, which reaches that depth far sooner than the base case of
``prove``, so the planted faults below are run with it. The assertions under "Check the invariants the induction needs" make the
proof inductive: the free count, the install, replay,
acknowledgement and fill offers against their entries, the install and replay
slots in S1 and S2 against their MSHRs, one live MSHR per way, the reserved bit
of every way an allocating MSHR holds, the state that S2 writes back, the
target counts and acknowledgement flags of every list, and the followed write
target against its slot.

The sizes are 4 MSHRs of 2 targets, 2 ports, 4 ways in 4 sets, 8-bit line
addresses and 128-bit lines (``NumMshrs=4``, ``MaxTargets=2``,
``NumPorts=2``, ``NumWays=4``, ``MaxSetsPerSlice=4``, ``AddrWidth=12``,
``LineBytes=16``, ``DataWidth=64``).

The harness assumes that a slot at S0 is in a different set from the slot at
S1, as the S0 arbiter ensures, so that same-set slots are two cycles apart.
It leaves out the walker (no walk slots), the tag compare (the hit and its way
are free inputs), the eviction buffer (its lookup, free count and entry index
are free inputs) and the data array. The fill data, copies, credits and
wake-ups reach the MSHRs as free inputs, and so does an S6 acknowledgement on
the port of the offered MSHR acknowledgement, which holds that one back. The
S0 holds of a port's reads while a replay waits for its credit, and of its
writes while an MSHR acknowledgement waits, are not restated. They only remove
port slots, which the harness issues freely. Without walk slots the read-out
lane is never given a way, so it is left out as well. The state RAM with its
registered forward is modelled as one register per set, read in the S1 cycle.
Because the harness restates the S1 and S2 lines of ``lnd_tag_pipe``, a fault
in those lines of the RTL is not seen by the proof.

Eviction buffer hazards
-----------------------

The harness ``dv/formal/evict/lnd_evict_formal.sv`` holds ``lnd_evict`` with
its line store ``lnd_evict_wdata``. It keeps a shadow of every entry (line,
data, allocation order, AW sent and B received) and matches each B to the
oldest write-back of its ID in AW order, as AXI requires, so that the read
proof does not rest on the unit's own B state. It models the MSHR side: a fill
read for a line whose S1 lookup missed, sent into the unit and followed
through the AR queue, and one copy per MSHR, pinned at S2 on a full-line match
and asked for once from a later cycle. Like the tag pipeline, the harness drops a match on
an entry that retires in the S1 cycle.

.. list-table::
   :header-rows: 1
   :widths: 15 30 55

   * - Task
     - Assertion
     - Rule
   * - ``read``
     - ``evict_read_after_b``, ``evict_retire_after_b``
     - An AR is never sent for a line that has a live entry without its B,
       and an entry retires only after its B.
   * - ``copy``
     - ``evict_match_line``, ``evict_pin_line``, ``evict_copy_data``
     - A lookup match names a live entry of the line, a pin lands on it, and
       the copy returns exactly the data the entry was given.
   * - ``order``
     - ``evict_aw_order``
     - Same-line entries send AW in allocation order, and an AW carries the
       line of its entry (review finding 3).
   * - ``retire``
     - ``evict_retire_copy``
     - No entry retires from its pin until its copy has been delivered to
       the MSHR (review finding 5).

The sizes are 2 entries, 2 MSHRs, 4 memory IDs, 8-bit line addresses and
32-bit lines (``NumEvict=2``, ``NumMshrs=2``, ``MemIdWidth=2``,
``AddrWidth=10``, ``LineBytes=4``, ``DataWidth=16``), for slice 0. With two
entries a line has at most two write-backs at once, so chains of three
same-line entries, which the unit tests reach, are not covered by the proof.

The harness assumes that the tag pipeline allocates only while an entry is
free, only lines of its slice, and never a line that is being fetched: such a
line is neither cached nor taken by a write, which merges into its MSHR or is
rejected. It also assumes that an allocation at S2 is not for the line looked
up at S1, which lies in another set, that line data arrive once per entry,
and that a B comes only for an ID with a write-back in flight. The memory may
send that B before the write data, and may hold AWREADY, WREADY and ARREADY
low for any time. The harness leaves out the tag pipeline's timing between S2
and S6, the fill data and the write-back error report.

Assertions in simulation
------------------------

The same rules are checked at full size in every simulation by the bound
checkers. Those that span the tag pipeline and a unit sit in the slice
checker, because the unit testbenches drive the units without the tag
pipeline's rules.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Rules
   * - ``lnd_mshr_chk``
     - one MSHR per line, no allocation for a line with a live MSHR, no merge
       after the install slot was taken, one install slot per fill, an
       install offer that names its MSHR's line and way, an acknowledgement
       only where the install handed one over and none left when the MSHR
       frees, a replay slot for a write target only after a failed fill and
       only for one not handed over, and no update of an MSHR in the Ack
       phase
   * - ``lnd_slice_chk``
     - no victim way held by a live allocating MSHR, no hit served to a port
       that has a read target in a live MSHR of the line, and no DRAM read of
       a line that has a live eviction entry without its B
   * - ``lnd_evict_chk``
     - a copy reads a live full entry that has its data and returns that
       data, no retirement of a pinned entry or one with a copy pending, and
       AWs of one line in allocation order

Run times and results
---------------------

The times below were measured with ``/usr/bin/time`` around ``sby`` for the
MSHR tasks and around ``python3 dv/formal/run.py --only '^evict/' -j 2`` for
the eviction buffer, on the shared build machine, whose load average stood
between 22 and 53 on 8 cores during these runs, so the wall times are several
times longer than on an idle machine. Each eviction buffer task ran in its own
``sby`` call, two at a time, and its processor time is the one sby reports for
it.

.. list-table::
   :header-rows: 1
   :widths: 22 18 30 30

   * - Proof
     - Engine
     - Result
     - Time (wall, processor)
   * - ``mshr.sby``, ``prove``
     - smtbmc yices
     - proved by k-induction, base case and step of 14 cycles
     - 1176 s, 302 s
   * - ``mshr.sby``, ``bmc``
     - abc bmc3
     - no failure in 14 cycles
     - 46 s, 22 s
   * - ``evict.sby``, ``read``
     - abc pdr
     - proved
     - 106 s, 50 s
   * - ``evict.sby``, ``copy``
     - abc pdr
     - proved
     - 91 s, 41 s
   * - ``evict.sby``, ``order``
     - abc pdr
     - proved
     - 31 s, 16 s
   * - ``evict.sby``, ``retire``
     - abc pdr
     - proved
     - 20 s, 9 s

Planted faults
--------------

Each proof was run on a copy of the RTL with one line changed, by
``dv/formal/mshr/plant_faults.py``, which takes the tables
``dv/formal/mshr/faults.tsv`` and ``dv/formal/evict/faults.tsv`` (columns
file, old line, new line and proof). A fault counts as caught only when the
proof fails with a counterexample. A proof that ends undecided on a faulty
copy is recorded as not caught. The MSHR faults run the ``bmc`` task, and
the eviction buffer faults the task named in the table. All 14 faults were
caught.

.. list-table::
   :header-rows: 1
   :widths: 6 44 14 36

   * - #
     - Fault
     - Proof
     - Outcome
   * - M1
     - ``lnd_tag_pipe_decide``: a port slot that hits an MSHR is planned as an
       allocation
     - ``mshr``
     - caught, ``mshr_alloc_fresh`` and ``mshr_lookup_live``
   * - M2
     - ``lnd_mshr_entry``: an MSHR stays open for merges in its install and
       replay phases
     - ``mshr``
     - caught, ``replay_offer_line``
   * - M3
     - ``lnd_mshr``: the install arbiter no longer passes over the entry on
       offer
     - ``mshr``
     - caught, ``install_offer_ready``
   * - M4
     - ``lnd_tag_pipe_victim``: reserved ways are victim candidates
     - ``mshr``
     - caught, ``mshr_victim_guard``
   * - M5
     - ``lnd_tag_pipe_decide``: a served replay frees its way before the last
       target
     - ``mshr``
     - caught, the reserved-way invariant
   * - M6
     - ``lnd_mshr_entry``: a head write target already handed over to the
       acknowledge queue may take a replay slot
     - ``mshr``
     - caught, ``mshr_ack_no_replay``
   * - M7
     - ``lnd_mshr_entry``: a sent acknowledgement stays queued
     - ``mshr``
     - caught, the acknowledge queue invariants (the count of
       acknowledgements owed, no queued acknowledgement in a free MSHR, and a
       queued target that is not yet sent)
   * - M8
     - ``lnd_mshr_entry``: an MSHR frees at the install although
       acknowledgements are still queued
     - ``mshr``
     - caught, ``free_count_step`` and no queued acknowledgement in a free
       MSHR (an earlier run of the same fault also failed ``mshr_ack_kept``)
   * - M9
     - ``lnd_tag_pipe_decide``: a port slot hits a replaying MSHR's line
       whether or not its port has a read target there
     - ``mshr``
     - caught, ``mshr_hit_no_reader`` and ``mshr_lookup_live``
   * - M10
     - ``lnd_mshr_entry``: an MSHR whose fill failed reports its line as
       installed
     - ``mshr``
     - caught, ``mshr_lookup_live``
   * - E1
     - ``lnd_evict``: a B may go to an entry that waits for an older B of its
       ID
     - ``read``
     - caught, ``evict_retire_after_b``
   * - E2
     - ``lnd_evict_wdata``: a copy reads the entry at the head of the AW order
     - ``copy``
     - caught, ``evict_copy_data``
   * - E3
     - ``lnd_evict``: an entry waiting for an older same-line AW is an AW
       candidate
     - ``order``
     - caught, ``evict_aw_order``
   * - E4
     - ``lnd_evict``: a pinned entry is a retirement candidate
     - ``retire``
     - caught, ``evict_retire_copy``

Every fault was run against the harness and proof depth given above, after
the change that lets a port without a read target hit a replaying MSHR's line.
Each line that faults M1 to M8, E1, E2 and E4 change is still in the RTL, so
none was moved. Fault E3 now removes the order wait from the next value of
an entry's AW readiness flag, which replaced the AW candidate vector, and it
was caught by ``evict_aw_order`` on that RTL. Faults M9 and M10 were added for that change. The ``bmc`` task
took 43 s to 86 s of wall time on each faulty copy, and each eviction buffer
task 20 s to 63 s. Fault M9 was also run in the simulator on a copy of the
RTL with ``slice_replay_other``, where the slice checker reported the hit of
port 2 on the line of its own waiting read, as did the test. An MSHR kept open in its install phase
alone was tried first and is not a fault the design can show: the install slot
holds S0 in the cycle it is taken, so the next merge candidate reaches S2 only
after the install's own S2, when the MSHR is in its replay phase and the S2
check refuses the merge. The proof found no counterexample within 14 cycles.
