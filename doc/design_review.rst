Design review
=============

The architecture plan was reviewed before design work from the requirements
and the plan alone, and read a second time later. The restructuring for area
(queues and counters in memories, written drops, marker credits, unit port
budgets) was reviewed in the same way before its release. Each finding below
came with a failing case, and the design takes the fix in the fourth
column. The last column names the checks that show the fix at work, each with
the make target that runs it: tests of the test list and the assertions they
run into (``make test``), proofs of the proof list (``make formal``), cover
points of the cover point list (``make coverage``) and synthesis (``make
synth``). A cover point shows only that the top-level tests reach the case,
and the model and the test check the outcome.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Check (make target)
   * - R1
     - Core 0 is granted, then core 1 a cycle later, each seeing an empty
       output register. ``i_m_tready`` falls and core 1's beat has nowhere to
       go after its credit was spent.
     - High
     - A four-beat output buffer, and a grant only while its free places
       exceed the beats granted and not yet in it.
     - ``output_buffer``, ``arbitration`` (``make test``),
       ``c_out_buffer_full_stalled`` (``make coverage``)
   * - R2
     - A job writes seq 200 for slot S in the cycle that S's staged record is
       granted. A same-cycle bypass gives the beat seq 200 without batch 200's
       levels, and the next beat repeats seq 200.
     - High
     - A job commits every core's state and the record store in one cycle,
       and the grant reads both as they stood before it, through a write
       buffer with no same-cycle bypass.
     - ``grant_commit_same_slot``, ``qm_unit_1`` (``make test``),
       ``queue_mgr`` proof (``make formal``), ``c_conflate_on_dequeue``
       (``make coverage``)
   * - R3
     - The old instrument's closing event and the new instrument's first event
       meet on slot 41 in consecutive cycles. Forwarding hands the old row to
       the new instrument.
     - High
     - The first event on a slot after an enter carries a fresh bit, which
       makes the shadow use empty rows, take no forwarding and write both
       sides.
     - ``remap_back_to_back`` (``make test``)
   * - R4
     - X moves from slot 41 to 42 while slot 41 stays live. A core gets seq 300
       from one slot and then seq 200 from the other, and a later map of slot
       41 unmaps X.
     - High
     - A map of an instrument held elsewhere frees its old slot (leave
       marker), and the old occupant's forward entry is cleared only if it
       still names the slot.
     - ``remap_move``, ``remap_cases`` (``make test``), ``c_remap_move``,
       ``c_remap_replace`` (``make coverage``)
   * - R5
     - At full rate with one-event batches on new slots, the descriptor queue
       fills while three accepted events are still in the map and shadow
       stages.
     - Medium
     - ``o_s_tready`` falls while the free entries do not exceed the events in
       flight plus one for a split.
     - ``overload`` with the ``tio_coalescer`` assertions
       ``a_ring_overflow`` and ``a_desc_overflow``, and ``map_ring_full``
       with ``a_alloc_checked``, which holds beats of markers alone to the
       same check (``make test``), ``c_marker_space_wait``
       (``make coverage``)
   * - R6
     - A core with no credit and a full ring drops in every period while a
       subscribe waits for the same state memory port, and a core that
       restages every period starves register accesses.
     - High
     - Subscriptions live in their own memory with a fixed cycle for register
       accesses, so the state memories carry no register traffic.
     - ``sub_under_drops`` (``make test``)
   * - R7
     - Two-event batches on new slots keep the drain busy at the legal bound.
       Each remap marker that takes a job period leaves a job behind for good,
       and about 128 remaps fill the ring.
     - High
     - Markers take no job period and empty batches release nothing.
     - ``throughput`` (``make test``)
   * - R8
     - A job with mask 0x4 meets a staged record of mask 0x1 and is folded into
       both the staged record and the state row, so the next record repeats
       level 2.
     - Medium
     - A job on the staged slot folds into the staged record only.
     - ``conflation`` (``make test``)
   * - R9
     - A batch lists 64 slots early and closes late, then two batches of 64
       slots follow. About 130 entries are live, and ``o_s_tready`` would fall
       under a legal stream.
     - High
     - 160 entries in the operand ring and the batch queue, with the headroom
       of R5.
     - ``throughput`` (``make test``)
   * - R10
     - Fourteen 24x14 multipliers with the pre-sum table and stage registers do
       not fit the kernel's share of the cell budget.
     - High
     - Radix-4 Booth multipliers with the reduction on full-adder cells.
     - Cell count of the synthesis summary (``make synth``), which is still
       above its target (Tioga-OBT, section Known issues), ``kernel_mult``
       proof (``make formal``), ``kernel_unit`` (``make test``)
   * - R11
     - With staging only in the other half of the two-cycle schedule, a
       one-event batch reaches its beat in 17 or 18 cycles.
     - Medium
     - A hitting job loads the staged record directly when the core's ring is
       empty and nothing is staged.
     - ``latency``, both phases (``make test``), ``c_direct_load``,
       ``c_latency_even``, ``c_latency_odd`` (``make coverage``)
   * - R12
     - An enter marker that queued a record itself would give a moved
       instrument the closing batch's seq a second time.
     - High
     - Markers only set state. The new instrument's first job queues the
       resync record with its own, later seq.
     - ``remap_closing_touch`` (``make test``)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Check (make target)
   * - S1
     - Drop writes take the free half of every state period while a core
       rotates over 64 dropped slots, so a subscribe waits as long as the
       traffic lasts, and credit returns on the same bus stop.
     - High
     - As R6, subscriptions in a memory of their own.
     - ``sub_under_drops`` (``make test``)
   * - S2
     - B's first job meets the enter marker of its slot in one period. The
       job's drop write outranks the marker, and the marker later clears the
       row that the job had used, so B's resync record is lost.
     - High
     - Markers are held in registers from their place in job order, and every
       access to their slot sees the state after the marker until it lands.
     - ``remap_full_queue``, ``qm_unit_long`` (``make test``),
       ``c_marker_and_job_same_slot`` (``make coverage``)
   * - S3
     - A map call made while no batch is open waits for a tlast. Maps cannot be
       loaded before traffic, and the first batch of a new instrument is
       dropped as unmapped.
     - High
     - A call made while no batch is open applies at once, and ``MAP_BUSY``
       tells software when it has.
     - ``map_idle`` (``make test``)
   * - S4
     - A ring entry left behind by a remap is later dropped as the oldest and
       marks the slot as resync and not pending, so the new instrument's live
       record behind it is lost.
     - High
     - Removing a dead entry changes no live record and counts as no drop.
     - ``remap_full_queue``, ``qm_unit_long`` (``make test``)
   * - S5
     - Core 3 is unsubscribed, a batch changes bid level 5, core 3 subscribes
       again, and its next record shows only level 0.
     - High
     - Every job folds into every core's state, and the subscription only
       decides whether a record is queued.
     - ``resubscribe`` (``make test``)

Review of the restructuring
---------------------------

The review worked cases through the queues in memory, the written drops,
the marker credits, the counter memory, the kernel weight memory, the credit
registers and the port budgets. It found no case that loses, duplicates or
reorders a record or a count, or that hangs, and the three faults below.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Check (make target)
   * - T1
     - The unit budget files put the maximum delays of the block's own ports
       on the virtual clock, which takes the median register latency of the
       unit after the clock tree (about 490 ps in the queue manager). An
       output of the block could then arrive that much later than its 500 ps
       figure and still pass the unit's layout.
     - Medium
     - Both bounds of the block's own ports are on the clock pin, and the
       budget check fails on a bound between units that is not on the
       virtual clock.
     - ``make budgets``, ``make pnr``
   * - T2
     - The specification said that the jobs behind a third marker wait until
       the first two markers are applied, at most six cycles. A third marker
       needs only the oldest bank entry, which is free three cycles after the
       last job, and the wait is shorter.
     - Low
     - The specification states the oldest marker and three cycles, and the
       third marker two cycles later.
     - ``qm_unit_1``, ``qm_unit_2`` (``make test``), which measure the
       landing of held markers
   * - T3
     - The queue manager page gave the drop write priority over a staging
       clear. The two never meet in one cycle, so the order has no effect.
     - Low
     - The page says that they never meet.
     - None, documentation only


Waits without a bound in release 1.0
------------------------------------

Release 1.0 listed two waits of the queue manager among its known issues.
Each failing case below is a test that fails on that release.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Check (make target)
   * - W1
     - Two-event batches on one instrument give a job every two cycles on the
       slot at the head of a core's queue. Every other cycle is an arrival
       and every commit is on the head slot, so the core stages nothing while
       the stream lasts, although it has credit.
     - High
     - A job on the head slot with nothing staged stages the record it folds
       into, in its own commit cycle.
     - ``head_stream``, ``qm_unit_1`` (``make test``), ``p_head_staged``
       (``make formal``), ``c_job_stages_head`` (``make coverage``)
   * - W2
     - A core without credit drops on every job at the full job rate, so its
       lane writes a job row or a dropped row in every cycle and a marker
       never gets its write. Every second map call then finds no marker
       credit and holds the drain until the jobs already past it have been
       applied, and 64 calls under the stream make ``o_s_tready`` fall.
     - Medium
     - A marker that has waited 16 cycles asks the drain for a gap of three
       cycles, and every marker is applied within 42 cycles.
     - ``marker_drops``, ``qm_unit_1`` (``make test``), ``p_mark_applied``
       (``make formal``), ``c_marker_gap`` (``make coverage``)
