Tioga-OBB design review
=======================

The first review of the builder's plan (B1 to B5) came before design work and
read only the requirements, the plan and the trigger's level-event format.
When the specification and the design outline had turned
the plan into slots, credits, a clear list of 16 entries and a sweep in idle
bank tiles, they were reviewed again in the same way, without the RTL (second
review, R1 to R10). Each finding came with a failing case, and the design
takes the fix in the fourth column. The last column names the checks that
show the fix at work, each with the make target that runs it: tests of the
test list and the assertions they run into (``make test``), proofs of the
proof list (``make formal``) and cover points (``make coverage``).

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
   * - B1
     - A reset in mid-traffic clears every header to an empty, trusted book.
       The next ADD at the old best price leaves as insert 0 with q = 10
       while the market holds 510 lots there, and the trigger's row shows the
       price twice, unflagged.
     - High
     - Every instrument leaves reset and CLEAR_ALL unbuilt. Its events are
       suppressed until its first PUBLISH, and its errors are counted but not
       posted.
     - ``obb_reset_traffic``, ``obb_unbuilt_errors``, ``obb_clear_all``
       (``make test``)
   * - B2
     - Seventeen instruments fail within a few microseconds. Sixteen are
       posted, the seventeenth is only counted as FIFO overflow and, once
       "posted", is never posted again, so it sends resync events for good
       and software cannot find it.
     - High
     - Marked and posted are separate bits. A marked, unposted instrument
       is posted at its next slot that finds room, and its state is in the
       book window.
     - ``obb_recovery_overflow``, ``obb_recovery_burst`` (``make test``)
   * - B3
     - Reading sixteen levels through a one-level window takes about 540
       cycles under load. An insert at level 0 lands between two reads, and
       software holds one price twice and misses the new best.
     - High
     - One maintenance slot copies levels 0 to 15, N, D and the state bits
       of the side into the window, and the reads drain that copy.
     - ``obb_windows_traffic`` (``make test``), where each copy is checked
       against the model's book at a message boundary
   * - B4
     - Nine CLEARs fill an eight-entry clear list. With the sweep at one
       slot in 16 a round takes 131,072 cycles, and the ninth CLEAR holds the
       input for up to 8,192 cycles. A retried snapshot of a listed
       instrument cannot tell which older epochs remain.
     - Medium
     - The sweep runs in the bank tiles that a slot leaves idle and in every
       maintenance slot, the list has 16 entries, each with its oldest stale
       epoch, and a held CLEAR turns every slot into a maintenance slot.
     - ``obb_throughput`` (a CLEAR every 512 slots, no hold),
       ``obb_recovery_burst`` and ``obb_clear_list`` (hold against
       2 x ``BUCKETS`` + 64 cycles, retried CLEARs) (``make test``)
   * - B5
     - A bid side holds 16 levels and deep orders. A MODIFY moves the only
       order of level 3 from 97 to 96. The remove step leaves 15 levels, so
       the side is judged exhausted and marked, although the add step makes
       the top sixteen exact again.
     - Medium
     - Exhaustion is judged after the whole message. The remove step's
       delete carries q = 0, and when the side stays exhausted the
       message's events leave as resync.
     - ``obb_modify_exhaustion`` (``make test``), and the B5 case of
       ``chain_feed_1`` and ``chain_feed_2``, which compare the trigger's
       row with the builder's book (``make test``)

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
   * - R1
     - With the output stalled and one credit left, a MODIFY takes it with
       its first slot. A maintenance slot starts before the MOVE, which
       then learns "same price" from the wrong slot and drops the add step.
     - High
     - A MODIFY or PUBLISH starts only with two credits, and its two slots
       are always consecutive.
     - The ingress assertions on the pair slots, in every test, with
       ``obb_backpressure_long`` and ``obb_backpressure_random``
       (``make test``)
   * - R2
     - A maintenance slot's sweep step reads the bucket that the ADD of the
       slot before writes one cycle later, and writes the old bucket back.
       The new order disappears from the table.
     - High
     - Every sweep step takes the previous slot's message write by
       forwarding.
     - ``orders_unit`` and ``orders_unit_small`` (``make test``)
   * - R3
     - An order window lookup and a sweep step in one maintenance slot read
       two buckets of one tile in one cycle.
     - High
     - A sweep step never uses the tiles of its own slot's lookup or message.
     - ``orders_unit`` (``make test``)
   * - R4
     - A message slot reads the bucket that the sweep step of the slot before
       writes back later, and writes a stale way of a cleared instrument back
       after the list entry has left, so the old order is live again.
     - High
     - Message slots take the sweep's write by forwarding as well, and a
       list entry leaves only after the write-back of its round's last step.
     - ``orders_unit`` and ``orders_unit_small`` (``make test``)
   * - R5
     - Back-to-back CLEARs pass the list check before the first one's entry
       is in the list, so a 17th entry or a fourth epoch step follows, and
       a re-ADD right after a CLEAR finds the old order live.
     - High
     - The ingress asks for the clear check in the cycle before the slot,
       the check counts a CLEAR in flight, and a way of the slot's own
       instrument with an old epoch is dead.
     - ``orders_unit`` (``make test``), ``obb_clear_list`` (``make test``)
   * - R6
     - Maintenance slots between a CLEAR_ALL's close slot and its memory
       sweep let a sweep step write an old bucket back after the sweep has
       cleared it.
     - High
     - No slot starts from the close slot until the sweep ends, and window
       writes that wait meanwhile complete after the sweep.
     - ``obb_clear_all`` (``make test``)
   * - R7
     - The 32 events of a PUBLISH hold the output for 32 cycles, and the
       slots behind it wait for output room with the output ready.
     - Medium
     - The specification states the stall (up to eight slots for each
       PUBLISH). The throughput target is measured as the plan states it,
       with CLEARs and without PUBLISH.
     - ``obb_throughput`` (``make test``)
   * - R8
     - The stated round bound of 32 x ``BUCKETS`` cycles does not follow from
       the maintenance rule, and the CLEAR hold bound is looser than the
       design gives.
     - Medium
     - The specification states a hold of at most 2 x ``BUCKETS`` + 64 cycles,
       because every slot is a maintenance slot while a CLEAR waits, and a
       round of at most 64 x ``BUCKETS`` cycles.
     - ``obb_recovery_burst``, ``obb_clear_list`` (``make test``)
   * - R9
     - An unbuilt side is exhausted when its PUBLISH arrives. It becomes built
       and unmarked, and the trigger takes level 15 as 0 while deep orders
       exist.
     - Medium
     - PUBLISH judges exhaustion of each side in its own slot, counts and
       marks.
     - ``levels_unit`` (``make test``), the reference model's self-test
       (``make test``)
   * - R10
     - A post try in the cycle of a pop of a full FIFO, and a RECOVERY read in
       the cycle of a CLEAR_ALL's flush, have no stated outcome.
     - Low
     - The specification states that the try sees the FIFO before the pop,
       and that the order is free for the read in the flush cycle.
     - The reference model's self-test (``make test``)

Third review
------------

Before the first release the RTL of every unit was read against the
specification, looking for data corruption, waits without a bound, missing
features and state read before it is written. No data corruption and no
hang was found. Three rates and bounds did not match the specification, and
each got a directed test.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Check (make target)
   * - R11
     - Three CLEARs of one instrument put three stale epochs on the list, and
       a fourth waits with ADDs behind it while software reads one order
       through the order window in a loop. Each maintenance slot that
       carries the lookup keeps the sweep off its tile, and the input is
       held 8,539 cycles against the stated 8,256.
     - Medium
     - While a CLEAR waits, an order lookup gives its slot to the sweep for
       up to 56 cycles, so the window write still completes within 64
       cycles. A read served meanwhile still costs the sweep two cycles, and
       the specification now states the hold with such reads, at most
       (2 x ``BUCKETS`` + 64) x 32/31 + 2 cycles (8,525), and 8,256 without
       them.
     - ``obb_review_clear_hold_polls`` (8,231 cycles with 134 reads served),
       ``obb_clear_list``, ``obb_recovery_burst`` (``make test``), the
       ingress assertions ``a_lookup_bound`` and ``a_lookup_after_clear``
   * - R12
     - Software reads the order window in a loop while every message reads
       the sweep's tile. The sweep's own maintenance slot carries the lookup
       and cannot step, so the stated round of at most 64 x ``BUCKETS``
       cycles does not hold.
     - Low
     - Not fixed. Giving the sweep that slot makes the lookup wait a second
       maintenance slot, past the bound of one maintenance slot in 16 that
       every request has. The specification states the exception. A CLEAR
       that needs such an entry to leave is held within the bound of R11.
     - ``obb_sched_prove`` (``make formal``) for the request bound,
       ``obb_review_clear_hold_polls`` (``make test``) for the hold
   * - R13
     - Twelve CLEARs of different instruments back to back with the list
       empty take 38 cycles against 21 for twelve ADDs, because the clear
       check refused a CLEAR while another was in flight.
     - Low
     - The clear check counts the CLEAR in flight as listed, so CLEARs start
       one a slot while the list has room.
     - ``obb_review_clear_burst`` (20 cycles), ``orders_unit_small``
       (``make test``)

Fourth review
-------------

The cell reduction of the order table, the egress and the register unit
(one payload memory per way, no bucket register, a liveness compare shared
by slots and sweep steps, the egress buffer and the event counters in
register-file macros) was reviewed as a plan, against the requirements and
the unit pages, before the RTL was changed. Findings R14 to R19 came with
failing cases.

.. list-table::
   :header-rows: 1
   :widths: 5 37 8 30 20

   * - Id
     - Failing case
     - Severity
     - Fix
     - Check (make target)
   * - R14
     - A CLEAR slot carries the sweep step that closes the round of its own
       instrument's entry. With the step judged in S+2, the judgement and
       the CLEAR's list update fall on one edge. If round-done wins, the
       entry leaves at S+3 and ways of the epoch that the CLEAR has just made
       stale stay valid, live again after three more CLEARs.
     - High
     - A list update in the judging cycle cancels the entry's retirement, so
       the entry restarts its round. An entry that left in the cycle before
       still counts in the sweep's compare, so a step is judged against the
       list of its S+1.
     - ``case_clear_on_closing_step`` in ``orders_unit``, the order table's
       assertions ``a_left_entry_kills_nothing`` and
       ``a_no_leave_before_slot_judge``, ``obb_collide_sweep``
       (``make test``), ``obb_orders_bmc`` (``make formal``)
   * - R15
     - The four measured items of the plan give at most 24,734 cells, so the
       builder cannot reach 45,000 from 80,193 without cuts in the level
       book and the ingress, for which the plan gave no figures. (The plan's bucket register
       was also 2 x 1,056 bits at the default size, not 2 x 1,168.)
     - Medium
     - Not fixed. The level book kept its design in this round, and the
       builder's cell count stays above the aim (see the known issues).
     - ``make synth``
   * - R16
     - Counter reads two cycles apart hold the flush round robin for up to
       35 cycles while ``EVENTS`` or ``MALFORMED`` count every cycle, which
       wraps a 5-bit pre-count. Events keep counting through the memory
       sweep of a CLEAR_ALL, which must not clear the counters.
     - High
     - Pre-counts of 6 bits, sized from the 35-cycle bound. The counter
       memory has no sweep: a written bit per row makes a counter read 0
       until its first flush, and flushing never stops.
     - ``obb_counters_unit_1``, ``obb_counters_unit_2``,
       ``obb_counters_unit_long``, the counter assertion
       ``a_pre_count_room``, ``obb_registers``, ``obb_clear_all``
       (``make test``)
   * - R17
     - A counter read set up in the cycle after a flush of the same counter
       reads its row while the flush writes it, so the register file
       returns an unknown word and the read's own write-back loses the count.
     - High
     - The read cancels the pending write and carries its pre-count.
     - ``obb_counters_unit_1``, the counter assertion
       ``a_no_read_of_write`` (``make test``)
   * - R18
     - With one head register fed from the register file, an item pushed
       while the head is full and the output stalled leaves a cycle late,
       and a pushed item read in its write cycle is unknown. The wrapper
       also keeps arrays of 4,096 bits or less in flops unless asked.
     - Medium
     - Every item is written to the memory and also taken into the head
       register when the FIFO is empty or the head leaves in that cycle.
       Otherwise a pop reads the item behind the head, never the address
       written in the same cycle. Both register files are asked for as
       macros.
     - ``obb_backpressure_random``, ``obb_backpressure_long``,
       ``obb_publish_packets`` (``make test``), the egress assertion
       ``a_fifo_read_apart``, ``obb_egress_prove`` (``make formal``)
   * - R19
     - The liveness decisions moved into S+1 lengthen the order table's
       slowest path. At reduced sizes a payload memory per way takes more
       macros than one bucket word.
     - Low
     - The place mask still comes from registers. The synthesis estimate
       keeps a small positive slack, and the layout of the order table at
       reduced sizes meets timing. The reduced layout has 72 macros in the
       order table against 66 before. The default size keeps its macro
       count and area.
     - ``make synth``, ``make pnr``
