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
holds the core's state memory, its queue of pending slots and its staged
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
   * - Queue of slots, per core
     - 32 x 9
     - ``tio_ram_1r1w``, one 32 x 46 register-file macro
   * - Head slot, per core
     - 9 bits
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

The queue memory is forced onto its macro at the full depth of 32, although
the wrapper's size rule would leave 288 bits in flops. At smaller depths, as
in the proof, the lane parameter ``RING_MACRO`` is clear and the wrapper uses
flops.

State rows
----------

Every core has one row per slot. A slot is pending for a core when its row
says so, or when it is the core's staged record. The staged record's row is
always clear.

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
     - The slot holds a live place in the queue
   * - 4:0
     - ``pos``
     - That place

Every step that takes a record out of the queue writes its row: a staging
clears it, a drop writes the dropped row and a marker writes the marker's row.
The pending bit therefore always tells whether the record is live, and a job
never has to look into the queue. The place number is still needed at the
head, where a place left behind by a marker must be told apart from a newer
place of the same slot (see Capacity and discarded places).

Subscriptions live in their own memory, not in the state rows. A job folds its
mask into every core's row, subscribed or not, and the subscription bit only
decides whether a record is queued. A core that unsubscribes and subscribes
again therefore still finds the levels changed in between.

Job schedule
------------

A job arrives from the matcher as a one-cycle pulse, at least two cycles after
the previous one. We read the job's row in every lane and the subscription
byte in the arrival cycle (A). In the next cycle (C) each lane decides and
writes the row, updates its queue and staged record, and the job is
committed. The record store is written one cycle after that, from the job
register.

Every cycle without a job arrival reads the state row of the lane's queue
head, for a staging or to learn whether a drop took a live record. Every
cycle without a job commit can write one row for the other side: a staging
clear or a drop (never both in one cycle), and otherwise a marker.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Read port
     - Write port
     - Subscription memory
   * - A (job arrives)
     - job slot
     - drop, staging clear or marker
     - job read
   * - C (job commits)
     - queue head
     - job row
     - register access
   * - no job
     - queue head
     - drop, staging clear or marker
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
from the memory, from the other-side write of the arrival cycle, which the
read missed, or from a marker that is not written yet (see Markers). The
missed write is rebuilt from one bit, because a staging clear and a leave
marker both write a clear row, and a drop and an enter marker both write the
all-ones row with resync.

.. list-table::
   :header-rows: 1

   * - Case
     - Action
     - Row written
   * - Slot is the staged record (and not granted in this cycle)
     - OR the mask into the staged record, set conflated, count a conflation
     - none
   * - Row pending
     - OR the mask, set conflated, count a conflation
     - same place
   * - Otherwise, subscribed and (hit or resync)
     - queue the record
     - pending, new place
   * - Otherwise
     - OR the mask only
     - not pending

A new record goes straight into the staged record when the core has nothing
staged and its queue is empty. Otherwise it takes the queue's tail place. If
the queue is full, the head place is popped first.

Queue memory
------------

Each lane's queue is a FIFO of slot numbers with a head pointer and a count.
A push writes the tail place, and nothing else ever reads or writes the
middle of the queue. The head slot addresses the state memory and is compared
with the committing job's slot in the same cycle, so we keep it in a register
and fill that register ahead of the memory.

* The memory reads the place after the head in every cycle in which the queue
  holds two or more slots. The address comes from the registered head
  pointer, so the read of cycle t is ready in cycle t+1.
* A pop loads the head register from that read.
* A push into an empty queue loads the head register with the pushed slot.
  A push into the place after the head, which happens when one slot is
  queued, cannot be read back in the next cycle, so a pop in that cycle
  takes the slot from the job register, which still holds it.
* A pop never follows a pop. Drops come with commits, which are two cycles
  apart, and a staging waits a cycle after any pop. The read is therefore
  always one place ahead of the head that needs it.

The read port never meets the write port, because the tail is the place after
the head only when one slot is queued, and then the memory is not read.

Drops
-----

A drop is decided in the commit cycle C of a job that pushes into a full
queue. C is never an arrival cycle, so the lane reads the victim's row at the
head in C, and in C+1 it knows whether the victim was live. It was if its row
is pending with the head place, no marker older than the job was pending on
it, and it is not the committing job's own slot. A live victim on the job's
own slot would have taken the job as a conflation, so such a victim is
always a place left by a marker.

A live victim's row is written in C+1 with an all-ones mask, resync set,
conflated clear and not pending, and the core's drop pulse follows in C+2.
C+1 is never a commit cycle and never a staging load, because a staging pop
in C rules the drop out, so the drop always gets the write port. A victim
with a marker from cycle C pending is counted but not written, because that
marker's own write follows and every read of the slot sees the marker until
then.

A job that arrives in C+1 on the victim slot reads the row in the cycle in
which it is written. The other-side write bypass covers this case, and the job
sees the dropped row. When a drop and a new record meet in one core, the new
record's row is written in C and the dropped row in C+1. This is the intended
order and not a hazard, since the two rows belong to different slots.

Staging
-------

A lane pops its head for staging when nothing is staged (or the staged record
is granted in this cycle), no pop happened in the previous cycle, and the
cycle has no job arrival. The head row arrives in the next cycle. If the row
owns the head place and no marker is pending on the slot, it becomes the
staged record and the row is cleared with the other-side write. If not, the
place held a discarded record and is skipped. A lane stages at most once every
two cycles, so one core gets at most one beat every two cycles.

A job that commits on the head slot while nothing is staged pops the head
itself. If the head place is the job's live record, the job folds its mask in
and loads the staged record directly, with the conflated flag set, and writes
the row clear. If the place was left by a discarded record, the job drops the
place and carries on as usual. The pop happens in the commit cycle and needs
no write of its own, so a job stream on the head slot cannot hold the lane's
stagings. For a job on any other slot, the staging comes first and the job
sees the freed place.

The job only stages into an empty staged register, not into one that is
granted in the same cycle, so the grant does not reach the staged record's
load. A grant in a commit cycle on the head slot therefore lets the staging
wait for the next commit or free cycle. A place left by a discarded record is
dropped in that cycle all the same, because that needs no load.

With nothing staged, a live record at the head is staged within four cycles
whatever the jobs do, leaving out cycles in which a marker holds the lane (see
Markers). The four cycles are reached after a pop of a discarded place: the
pop blocks the next cycle, a job arrival the one after, and a staging pop in
the commit cycle loads the record one cycle later. A discarded place at the
head costs up to three cycles in the same way.

For example, core 3 has slot 41 queued at its head behind a staged slot 12 and
gets a job on slot 41 every two cycles. Slot 12 is granted in cycle g. The
next job commits in g+1 or g+2, finds nothing staged and slot 41 at the head,
and stages slot 41 with its own mask folded in, so ``o_staged`` is set again
one cycle later.

Outside commit cycles a staging also waits while a marker is unwritten in its
lane, because the marker takes that cycle's write. In a commit cycle no marker
can be written, and the staging goes ahead, so markers arriving in a steady
stream cannot hold stagings up.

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
* the lane writes the marker's row in its next cycle without a job commit,
  drop or staging load.

The pending bit of a lane clears when the lane writes the marker's row, or
when a job writes the same slot in that lane, because that job already saw the
marker. An entry leaves the bank once no lane has it pending, and
``o_mark_free`` pulses in the next cycle. The pulse leaves from a register
because the retire can follow a grant in the same cycle, and the egress, the
queue manager and the drain's credit register would otherwise form one
path. Queue places of the slot stay in the
queue, and they are skipped at staging or popped silently as described below.

The sender keeps two credits, one per bank entry. It spends one on each
marker and gets one back with each ``o_mark_free`` pulse, from the cycle
after the pulse, so markers can arrive in consecutive cycles and never find
the bank full.

A marker can find no free write in a lane for as long as every cycle of that
lane writes a job, a drop or a staging load. This needs jobs at the full rate
of one every two cycles together with a drop or a restaging after every job,
for example in a core without credit whose queue is full. The bank therefore
counts how long its oldest entry has waited. After ``MARK_GAP_WAIT`` (16)
cycles it pulses ``o_mark_gap``, and the drain holds its next job for
``MARK_GAP_CYCLES`` (3) cycles. The gap reaches the lanes ``MARK_GAP_DELAY``
(8) cycles after the pulse, through the drain's counter, the kernel and the
matcher. The last job before the gap commits in the first cycle of the gap and
its drop or staging load takes the second. The third cycle and the arrival
cycle of the next job are then free for writes, enough for both items of the
oldest entry in every lane. No new request follows for ``MARK_GAP_DELAY +
MARK_GAP_CYCLES + 1`` (12) cycles, the time the gap needs to take effect.

An entry that arrives as the oldest is applied within 16 + 13 = 29 cycles of
its arrival. An entry behind another can also wait for that one's gap, and
every marker is applied within ``MARK_GAP_WAIT + 2 x (MARK_GAP_DELAY + 5)`` =
42 cycles. A gap costs the drain at most three cycles, once per map call made
under such traffic. ``tio_queue_mgr`` asserts that the job stream keeps each
gap clear (``a_gap_kept``).

Capacity and discarded places
-----------------------------

A queue place that held a record discarded by a marker stays in the queue until
it reaches the head. Until then it counts toward the 32 places of the queue,
so a full queue with a discarded place in its middle drops its oldest record
one push earlier than a queue that removed the place at once. A discarded
place at the head never causes a drop, because a push that finds it there pops
it silently, without a drop count or a row write. We keep this behaviour
because removing a place from the middle of the queue would need a search of
all 32 places in every lane.

A discarded place can hold a slot that was queued again later. Its row then
says pending with the newer place, and the compare of ``pos`` with the head
place tells the two apart.

Ordering
--------

.. list-table::
   :header-rows: 1

   * - Meeting
     - Order
   * - Grant and job commit of the same slot, one cycle
     - Grant first. The record leaves with the mask it had, and the job
       starts a new record, which goes to the queue because the staged record
       was full at the start of the cycle.
   * - Grant and marker of the same slot, one cycle
     - Grant first, the record is delivered.
   * - Marker and job arriving in one cycle
     - Marker first, the job sees the row after the marker.
   * - Staging pop and job commit on another slot, one cycle
     - Staging first, the job sees the freed place.
   * - Staging and job on the head slot, nothing staged
     - Job first, then the job stages the folded record itself.
   * - Drop and new record in one core, one cycle
     - Drop first, then the record takes the tail place. The rows are
       written in C (new record) and C+1 (dropped record).
   * - Drop in C and marker arriving in C, on the victim
     - Drop first and counted, then the marker.
   * - Drop in C and job arriving in C+1, on the victim
     - Drop first, the job sees the dropped row through the bypass.

Examples:

* Core 3 has slot 41 staged with mask 0x1 and no credit. A job on slot 41
  with mask 0x4 arrives. The staged record becomes 0x5 and conflated, and the
  row stays clear, so a later level-0 change starts a record with mask 0x1
  alone.
* Core 3 is granted slot 41 in cycle g, and a job on slot 41 with mask 0x4
  commits in cycle g. The beat carries the old mask and the old seq, because
  the record store is written one cycle after the commit. The job's record is
  queued with mask 0x4 and a later seq.
* Core 3's queue is full and slot 41 is at its head. A job on slot 57 commits
  in cycle C and drops slot 41, whose row is written in C+1. A job on slot 41
  with mask 0x2 arrives in C+1, sees the dropped row through the bypass, and
  queues a record with an all-ones mask and resync.
* Slot 41 waits in the middle of core 3's full queue when instrument B is
  mapped to it. The enter marker clears nothing in the queue, but the row now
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
     - Enter and leave markers, each needing a credit
   * - ``o_mark_free``
     - A marker bank entry retired, one credit back to the sender
   * - ``o_mark_gap``
     - A marker has waited ``MARK_GAP_WAIT`` cycles, and the sender keeps
       the job stream clear in cycles ``MARK_GAP_DELAY`` to
       ``MARK_GAP_DELAY + MARK_GAP_CYCLES - 1`` after the pulse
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
   * - ``o_drop_inc``, ``o_conflation_inc``
     - One-cycle pulse per core and event, counted by the register unit. A
       conflation pulses one cycle after its job commits and a drop two.
   * - ``i_init``, ``i_init_addr``
     - Reset sweep, which zeroes one row of every memory per cycle

The parameters ``NUM_CORES``, ``NUM_SLOTS``, ``RING_DEPTH`` and
``MARK_GAP_WAIT`` default to the package values. ``RING_DEPTH`` must be a
power of two and at least 2. The proof sets ``MARK_GAP_WAIT`` to 2 so that a
whole marker wait fits its depth.

Verification
------------

The unit testbench (``dv/unit/queue_mgr``) drives all eight cores and checks
every record against its own model of the per-core record rules, which keeps
a queue of places per core, live or discarded. The model learns when a core
stages from the rise of ``o_staged``, because staging time is the design's
choice. The one staging it cannot see is taken in a job's commit cycle and
discarded by a marker in the next cycle. The job still finds the head's place
free, so when the marker right after a commit names the head of a core with
nothing staged, the model stages that head ahead of the job and lets the
marker clear it. It checks everything else: masks, flags, instrument, seq
and d_J of every beat, the staged flags, the counters, ``SUB`` reads, the
three-cycle bound on ``SUB`` accesses and a bound of 200 cycles on how long a
core may hold records without staging one. It also checks that no changed level is
lost without resync and that seq increases per core and instrument. Its
marker driver keeps two credits, sends a marker only with a credit and
counts ``o_mark_free`` pulses, and at the end every credit must be back.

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
   * - Discarded place in a full queue, then drops
     - drop with a discarded place inside, silent pop in the design
   * - Unsubscribe, jobs, subscribe again
     - delivered record holds levels folded while unsubscribed
   * - ``SUB`` accesses while a core drops on every job
     - at least 50 accesses, each within three cycles
   * - Enter marker in the cycle of a dropping job, new job right after
     - a job reads the marker from the bank
   * - Latency of an idle core, both cycle parities
     - ``o_staged`` two cycles after the job
   * - Drop, then a job on the victim slot in the next cycle
     - the job arrives in the cycle of the drop's row write
   * - Core dropping on every job at full rate, with markers waiting
     - two markers applied through gaps while the 40 jobs go on
   * - Jobs on the head slot at full rate, core held and then granted
     - jobs stage their head record, no core waits 200 cycles
   * - Full queue, a new job, a grant and an enter marker on the head slot,
       swept over 4 grant and 6 marker cycles around the job
     - ``DROPS`` exact at every point, no drop with the grant in the commit
       cycle and the marker right after the job
   * - Markers whenever a credit is free, all cores restaging
     - markers in consecutive cycles, bank never overflows (assertion)
   * - Reset with every queue full and every core staged
     - all cores staged two cycles after the first job after the reset
   * - Reset with a full queue, ``SUB`` access during the sweep
     - access acknowledged only after the sweep

The lane and the top carry these cover properties, which ``make coverage``
lists with their counts over the top-level tests. The unit testbench counts
its directed cases on its own and does not read them.

.. list-table::
   :header-rows: 1

   * - Cover property
     - Event
   * - ``c_conflate_on_dequeue``
     - job commit on the slot granted in the same cycle
   * - ``c_drop_with_enqueue``
     - push into a full queue, then the live victim's row write
   * - ``c_drop_write_bypass``
     - job arriving on the slot of a drop write
   * - ``c_marker_back_to_back``
     - markers in consecutive cycles
   * - ``c_marker_and_job_same_slot``
     - marker and job on one slot in one cycle
   * - ``c_ring_full_push``
     - push into a full queue
   * - ``c_direct_load``
     - new record into an idle core's staged record
   * - ``c_dead_place_at_head``
     - push that pops a discarded head place without a drop
   * - ``c_job_stages_head``
     - job on the head slot stages the record it folds into
   * - ``c_job_pops_dead_head``
     - job on the head slot drops a discarded head place
   * - ``c_marker_gap``
     - a marker asks the drain for a gap

The lane also keeps a simulation-only copy of its queue, against which
assertions check the head register, the read ahead, and that every pending
row a job reads names a place that holds the job's slot.

``qm_unit_1``, ``qm_unit_2``, ``qm_unit_long`` and ``qm_unit_random_init``
pass in both simulators, and seeds 1 to 60 at 100,000 random cycles pass in
the simulator. A run checks about 9,000 to 13,000 records at the default
length and 25,000 to 33,000 at 100,000 cycles. We made five changes to the lane by hand and ran seeds 1 and
2 on each. No drop write, no drop kind in the bypass, stagings that wait for
every marker (which starved the cores while markers came back to back) and a
head check without the place compare failed on both seeds. Prefetch without
the read-back of a push into the place after the head failed on seed 1 only,
because that case needs a staging right after a push into a queue of one.

Proofs
------

``formal/queue_mgr`` runs the unit at two cores and four slots, with queues
of two and of four places, against the properties in
``dv/unit/queue_mgr/qm_props.sv``. The unit testbench binds the same file, so
every property below also runs as a concurrent assertion in the simulator and
in Verilator. The harness keeps the unit's contract (jobs at least two cycles
apart, markers only with one of the two credits, grants to staged cores) and
lets everything else run free. Each job's instrument is its slot and its seq
counts up, so per slot means per instrument here. With four places and four
slots a queue only fills with places left by markers, which is why the queue
of two places is needed to reach drops of live records.

The properties are checked in every cycle after the sweep, for every core and
slot, and not only on delivered records.

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - ``p_one_pending``
     - The staged record and a live queue place never hold the same slot
   * - ``p_live_place``
     - A pending row owns a place between head and tail, or the place popped
       in the last cycle
   * - ``p_marker_discards``
     - No staged record or live place of a slot outlives a marker on it
   * - ``p_levels_kept``
     - Every level changed since the core's last delivered record of the slot
       is in the mask of its next record (the staged mask, or the row with
       unwritten markers and drops applied), or that record carries resync.
       An enter marker counts every level as changed.
   * - ``p_delivered_levels``
     - The same for each delivered record
   * - ``p_row_resync``, ``p_staged_resync``, ``p_resync_mask``
     - Resync always comes with an all-ones mask
   * - ``p_lane_view``
     - A committing job, a staging and a drop act on the rows as they stand
   * - ``p_seq_order``
     - Delivered seq strictly increases per core and slot
   * - ``p_seq_ahead``, ``p_seq_stored``, ``p_store_order``
     - A waiting record has seen a job since the slot's last delivery, and the
       record store only moves forward
   * - ``p_record_after_grant``, ``p_record_seq``, ``p_record_instr``
     - One record follows each grant, with the seq and instrument of its
       slot's latest job before the grant
   * - ``p_record_progress``
     - A live queued record is staged or discarded within 2 x places + 1
       counted cycles (5 at two places, 65 at 32)
   * - ``p_head_staged``
     - A live record at the head, with nothing staged, is staged within four
       counted cycles, whatever the jobs do
   * - ``p_mark_applied``
     - Every marker's bank entry is free within ``MARK_GAP_WAIT + 2 x
       (MARK_GAP_DELAY + 5)`` cycles of its arrival (28 in the proof with
       ``MARK_GAP_WAIT`` at 2, 42 in the block), whatever the jobs do

The progress count leaves out the cycles in which the lane may not stage by
its own rules: a job arrival, a commit on the head slot while a record is
staged, and a cycle without a commit while a marker is unwritten in the lane.
In the testbench it also leaves out cycles with a staged record, because
grants are held there. The head count of ``p_head_staged`` leaves out only
the marker cycles, which ``p_mark_applied`` bounds. It runs on through a
staging pop until the record is loaded, and starts again when a discarded
place or a dropped record leaves the head. At two places a head bound of three
fails (``-DQM_HEAD_BOUND=3`` on the harness), so four is tight. The harness keeps the job stream clear of each gap that the
design asks for, as the drain does. The
``grant_all`` task grants every staged core without delay (in turns when both
are staged) and counts those cycles too. At two places a bound of four fails
there (``-DQM_RECORD_BOUND=4`` on the harness), so five is tight. The grant is
an input of the unit, so nothing here proves that a staged core with an
accepting output is granted. That is left to the egress.

.. list-table::
   :header-rows: 1

   * - Task
     - Proves
     - Engine
     - Depth
     - Time
   * - ``queue_mgr_ring2_prove``
     - one pending, resync masks, record after grant with its seq, queue of 2
     - ``abc pdr``
     - induction
     - 134 s
   * - ``queue_mgr_ring4_prove``
     - the same, queue of 4
     - ``abc pdr``
     - induction
     - 365 s
   * - ``queue_mgr_ring2_bmc``
     - all properties, queue of 2
     - ``abc bmc3``
     - 40 cycles
     - 512 s
   * - ``queue_mgr_ring4_bmc``
     - all properties, queue of 4
     - ``abc bmc3``
     - 32 cycles
     - 345 s
   * - ``queue_mgr_grant_all``
     - progress with held records counted, queue of 2
     - ``abc bmc3``
     - 64 cycles
     - 21 s
   * - ``queue_mgr_cover``
     - a drop, a conflated record, a resync record, markers in consecutive
       cycles, a job on a drop's victim in the cycle of its write, a job
       that stages its head record, a marker gap
     - ``smtbmc yices``
     - all within 24 cycles
     - 18 s

Depths count from reset, and traffic starts after five cycles of reset and
sweep. The times come from one run of ``make formal`` with the six tasks in
``PROOFS`` and ``NPROC=2`` on the shared machine at a load average of 20 to
40, which took 710 s in all. The release 1.0 design took 175 s in all on a
far lighter load. Run side by side at the same load, its ``ring2_bmc`` task
reached a depth of 17 cycles in 66 s and this design's in 69 s. Each
task takes one core, and ``make formal`` runs tasks side by side up to
``NPROC`` cores, so on eight cores the whole list takes about as long as its
longest task.

Induction closes only for the first group. In runs on earlier versions of the
properties, ``abc pdr`` closed ``p_levels_kept``, ``p_delivered_levels`` and
``p_lane_view`` after 6 to 11 minutes, and ``p_live_place`` of one core, but
not the rest within 15 minutes, and k-induction at depth 6 failed from
unreachable states. These properties are therefore bounded.

Run a task from the repository root with, for example,
``make formal PROOFS=queue_mgr_ring2_bmc``.

Synthesis
---------

``make synth`` gives the unit 8,572 cells outside its 57 macros (21,877 cells
and 49 macros with the queues in flops), about 1,200 of them flops. Of the
macros, 32 hold the state memories, 16 the record store, 8 the queues and
one the subscriptions.
