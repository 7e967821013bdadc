Queue manager
=============

The queue manager (``tio_queue_mgr``) keeps, for every strategy core, the
records that wait for the arbiter. It applies each job to every core, folds
levels into records that are already pending, queues new records, drops the
oldest one when a core's queue is full, and hands the staged record of a
granted core to the egress. The rules are in the Tioga-OBT interface
specification, section Per-core records. This page explains how the logic is
built to follow them at one job every two cycles and one grant every cycle.

The unit has eight core lanes (``tio_qm_lane``) and a shared part. Each lane
holds the core's state memory, its ring of pending slots and its staged
record. The shared part holds the job register, the subscription memory, the
record store, the marker bank and the grant path.

.. list-table::
   :header-rows: 1

   * - Storage
     - Size
     - Kind
   * - State memory, per core
     - 512 x 40
     - ``tio_ram_1r1w``, on macros
   * - Ring, per core
     - 32 x 9
     - flops
   * - Staged record, per core
     - slot, mask, two flags
     - flops
   * - Subscription memory
     - 512 x 8
     - ``tio_ram_1rw``, on a macro
   * - Record store
     - 512 x 220 (instrument, seq, d0 to d4)
     - ``tio_ram_1r1w``, on macros
   * - Marker bank
     - two markers
     - flops

State rows
----------

Every core has one row per slot. A slot is pending for a core when its row
says so and the row still owns its ring place, or when it is the core's staged
record. The staged record's row is always clear.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 39:8
     - ``mask``
     - Levels changed since the core's last record of the slot
   * - 7
     - ``resync``
     - The next record carries resync
   * - 6
     - ``conflated``
     - A job was folded in while the record was queued
   * - 5
     - ``pending``
     - A ring place was given to the slot
   * - 4:0
     - ``pos``
     - That ring place

Subscriptions live in their own memory, not in the state rows. A job folds its
mask into every core's row, subscribed or not, and the subscription bit only
decides whether a record is queued. A core that unsubscribes and subscribes
again therefore still finds the levels changed in between.

Job schedule
------------

A job arrives from the matcher as a one-cycle pulse, at least two cycles after
the previous one. We read the job's row in every lane and the subscription
byte in the arrival cycle (A). In the next cycle (C) each lane decides and
writes the row, updates its ring and staged record, and the job is committed.
The record store is written one cycle after that, from the job register.

Every cycle without a job arrival reads the state row of the lane's ring head,
for a staging or for counting a drop. Every cycle without a job commit can
write one row for the other side, a staging clear or a marker. So each period
of two cycles around a job has one read and one write for the job and one read
and one write for the other side, and idle cycles give the other side more.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Read port
     - Write port
     - Subscription memory
   * - A (job arrives)
     - job slot
     - staging clear or marker
     - job read
   * - C (job commits)
     - ring head
     - job row
     - register access
   * - no job
     - ring head
     - staging clear or marker
     - register access

The schedule follows the jobs rather than a free-running phase, so a job is
never delayed for alignment. A job that arrives in cycle 11 of the latency
budget makes an idle core's ``o_staged`` rise in cycle 13.

A register access to ``SUB`` is held in ``i_sub_req`` until ``o_sub_ack``. It
is performed in the first cycle without a job arrival, and acknowledged in the
next one, so it completes within three cycles of the request whatever the
traffic. During the reset sweep it waits.

Per-job decision
----------------

For each core, the committing job finds one of these cases. The row is taken
from the memory, from the other-side write that overlapped the read, or from a
marker that is not written yet (see Markers).

.. list-table::
   :header-rows: 1

   * - Case
     - Action
     - Row written
   * - Slot is the staged record (and not granted in this cycle)
     - OR the mask into the staged record, set conflated, count a conflation
     - none
   * - Row pending and owns its place
     - OR the mask, set conflated, count a conflation
     - same place
   * - Otherwise, subscribed and (hit or resync)
     - queue the record
     - pending, new place
   * - Otherwise
     - OR the mask only
     - not pending

A new record goes straight into the staged record when the core has nothing
staged and its ring is empty. Otherwise it takes the ring's tail place. If the
ring is full, the head place is popped first, and the head's record is dropped.

Drops and lost places
---------------------

A drop pops the ring head and writes nothing. The dropped slot's row still
says pending with the old place, but that place has been popped or now holds
another slot. When a later job reads the row, the lane compares the slot in
the row's ring place with the job's slot and checks that the place lies
between head and tail. A row that fails the check is read as dropped, with an
all-ones mask and resync, and the job's write fixes it. The compare cannot be
fooled by an old place that holds the same slot again, because pushing the
slot again would have rewritten its row.

We made drops free of writes so that markers always find a write slot. With a
write per drop, a core without credit under full job traffic drops on every
job, which fills both writes of every period, and a marker could then wait
without limit.

The drop is counted once the head row has been read, in the cycle after the
pop. A head place whose row no longer owns it (a record discarded by a marker)
leaves silently and is not counted.

Staging
-------

A lane pops its head for staging when nothing is staged (or the staged record
is granted in this cycle), no staging is in flight, no marker waits in this
lane, and the cycle has no job arrival. The head row arrives in the next cycle.
If the row owns the head place, it becomes the staged record and the row is
cleared with the other-side write. If not, the place held a discarded record
and is skipped. A lane stages at most once every two cycles, so one core gets
at most one beat every two cycles.

A staging pop waits one cycle when the job committing in the same cycle is on
the head slot. The job then folds into the row, and the staging takes the
folded record in a later cycle. For a job on any other slot, the staging comes
first and the job sees the freed ring place.

Markers
-------

A marker arrives on the job timeline and applies before a job that arrives in
the same cycle. It is stored in the marker bank, which holds up to two
markers, each with an enter and a leave slot and one pending bit per core and
slot. From the cycle after its arrival:

* a staged record of the slot is discarded, unless it is granted in that same
  cycle,
* every read of the slot in a lane where the bit is still set returns the row
  after the marker (all ones and resync for enter, clear for leave, not
  pending in both cases),
* the lane's stagings wait, so that the next other-side write goes to the
  marker.

The pending bit of a lane clears when the lane writes the marker's row, or
when a job writes the same slot in that lane, because that job already saw the
marker. An entry leaves the bank once no lane has it pending. Ring places of
the slot stay in the ring, and they are skipped at staging or popped silently
as described above.

The bank does not fill as long as markers are at least four cycles apart,
which the testbench checks with markers at that spacing while every core
restages at full rate.

Capacity and discarded places
-----------------------------

A ring place that held a record discarded by a marker stays in the ring until
it reaches the head. Until then it counts toward the 32 places of the queue,
so a full ring with a discarded place in its middle drops its oldest record
one push earlier than a queue that removed the place at once. A discarded place
at the head never causes a drop, because a push that finds it there pops it
silently. We keep this behaviour because removing a place from the middle of
the ring would need a search of all 32 places in every lane.

Ordering
--------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Order
   * - Grant and job commit of the same slot, one cycle
     - Grant first. The record leaves with the mask it had, and the job
       starts a new record, which goes to the ring because the staged record
       was full at the start of the cycle.
   * - Grant and marker of the same slot, one cycle
     - Grant first, the record is delivered.
   * - Marker and job arriving in one cycle
     - Marker first, the job sees the row after the marker.
   * - Staging pop and job commit on another slot, one cycle
     - Staging first, the job sees the freed place.
   * - Staging and job on the head slot
     - Job first, the staging waits a cycle and takes the folded record.
   * - Drop and new record in one core, one cycle
     - Drop first, then the record takes the tail place.

Examples:

* Core 3 has slot 41 staged with mask 0x1 and no credit. A job on slot 41
  with mask 0x4 arrives. The staged record becomes 0x5 and conflated, and the
  row stays clear, so a later level-0 change starts a record with mask 0x1
  alone.
* Core 3 is granted slot 41 in cycle g, and a job on slot 41 with mask 0x4
  commits in cycle g. The beat carries the old mask and the old seq, because
  the record store is written one cycle after the commit. The job's record is
  queued with mask 0x4 and a later seq.
* Slot 41 waits in the middle of core 3's full ring when instrument B is
  mapped to it. The enter marker clears nothing in the ring, but the row now
  says all ones and resync, not pending. B's first job queues slot 41 again at
  the tail, with B's seq, and the old place is later popped without a drop.

Record store and grants
-----------------------

A grant arrives combinationally in cycle g. We read the record store at the
granted core's staged slot and capture the staged mask, flags and the core's
``J`` in the same cycle. In cycle g+1 the record leaves on ``o_rec`` with
``o_rec_valid``. A job's record store entry is written in the cycle after its
commit, from the job register. A grant in that write cycle takes instrument,
seq and d_J from the job register instead of the memory, and a grant in the
commit cycle reads the old entry. Both halves of the record therefore stand as
they were before any commit of cycle g.

Interface
---------

.. list-table::
   :header-rows: 1

   * - Port
     - Meaning
   * - ``i_job_valid``, ``i_job``, ``i_hit``
     - Job and per-core hits, one cycle, at least two cycles apart
   * - ``i_mark_valid``, ``i_mark``
     - Enter and leave markers, at least four cycles apart
   * - ``i_jsel``
     - Output select per core, used at grant
   * - ``i_sub_req`` ... ``o_sub_rdata``
     - ``SUB`` access, held until the one-cycle acknowledge
   * - ``o_staged``
     - Cores with a staged record, from flops
   * - ``i_grant_valid``, ``i_grant_core``
     - Grant of a staged core
   * - ``o_rec_valid``, ``o_rec``
     - The granted record, one cycle after the grant
   * - ``o_drop_count``, ``o_conflation_count``
     - Per-core counters, wrapping at 2^32. A conflation shows two cycles
       after its job commits and a drop three.
   * - ``i_init``, ``i_init_addr``
     - Reset sweep, which zeroes one row of every memory per cycle

The parameters ``NUM_CORES``, ``NUM_SLOTS`` and ``RING_DEPTH`` default to the
package values. ``RING_DEPTH`` must be a power of two.

Verification
------------

The unit testbench (``dv/unit/queue_mgr``) drives all eight cores and checks
every record against its own model of the per-core record rules, which keeps
a queue of places per core, live or discarded. The model learns when a core
stages from the rise of ``o_staged``, because staging time is the design's
choice, and checks everything else: masks, flags, instrument, seq and d_J of
every beat, the staged flags, the counters, ``SUB`` reads, the three-cycle
bound on ``SUB`` accesses and a bound on how long a core may hold records
without staging one. It also checks that no changed level is lost without
resync and that seq increases per core and instrument.

The test runs directed cases first and then random traffic with remaps,
subscription changes, per-core back-pressure and a reset with a full queue in
the middle. Each directed case is counted when its cycle is reached, and the
test fails if one was not.

.. list-table::
   :header-rows: 1

   * - Directed case
     - Evidence
   * - Job and grant of one slot in one cycle
     - model sees both in one cycle
   * - Job on a staged record held without credit
     - conflation into the staged record
   * - Drop and new record in one core
     - model drops, counters match
   * - Marker and job on one slot in one cycle
     - model sees both in one cycle
   * - Discarded place in a full ring, then drops
     - drop with a discarded place inside, silent pop in the design
   * - Unsubscribe, jobs, subscribe again
     - delivered record holds levels folded while unsubscribed
   * - ``SUB`` accesses while a core drops on every job
     - at least 50 accesses, each within three cycles
   * - Enter marker in the cycle of a dropping job, new job right after
     - a job reads the marker from the bank
   * - Latency of an idle core, both cycle parities
     - ``o_staged`` two cycles after the job
   * - Markers every four cycles with all cores restaging
     - bank never overflows (assertion)
   * - Reset with a full queue, ``SUB`` access during the sweep
     - access acknowledged only after the sweep

Seeds 1 to 200 at 100,000 random cycles in Verilator and the four listed tests
in the simulator have passed, with about 7,000 records checked per run at the
default length and 29,000 at 100,000 cycles. Mutations of the lane's checks (no lost-place check,
counting silent pops, no marker override, no store bypass, no grant exclusion,
staging without the marker wait) each made the test fail.

Proofs
------

``formal/queue_mgr`` proves, at two cores and four slots and bounded from
reset, that every record covers the levels changed since the core's last
record of its slot or carries resync, that seq strictly increases per core and
slot, and that every record needs a job committed since the slot's previous
grant, which rules out two pending records of one slot. The harness keeps the
unit's contract (jobs two cycles apart, markers four, grants to staged cores)
and lets everything else run free. With a ring of four places and four slots a
ring can only fill with places left by markers, so a second task uses a ring
of two places to reach drops of live records. A cover task shows a drop, a
conflated record and a resync record within the bound.

.. list-table::
   :header-rows: 1

   * - Task
     - Ring
     - Depth
     - Time
   * - ``ring4_prove``
     - 4
     - 24 cycles
     - 12 minutes
   * - ``ring2_prove``
     - 2
     - 24 cycles
     - 13 minutes
   * - ``ring2_cover``
     - 2
     - 24 cycles
     - under a minute

The properties are about records that are delivered. A record that is never
delivered breaks none of them within the bound, so starvation is left to the
testbench's bound on how long a core may hold records without staging one. For
example, a lane that took a dropped row for a live one would conflate into a
record that no longer exists, and the proof at depth 22 does not see it while
the testbench fails at once.

Run it from the repository root with
``sby -f formal/queue_mgr/qm.sby --prefix build/formal/qm``.

Synthesis
---------

Synthesis of the unit alone on ASAP7 at the slow corner gives about 21,900
cells (4,100 of them flops), of which each lane takes about 2,400, and meets
2.56 ns by the layout estimate with some 70 ps to spare. The rings and
counters alone hold 2,800 flops. The tightest path runs from the marker bank
through the job's row selection and ring check to the ring count.
