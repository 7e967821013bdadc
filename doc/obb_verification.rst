Tioga-OBB verification
======================

Testbench
---------

The top-level testbench ``tb_obb`` drives ``tio_obb`` at its ports with the
default sizes (4,096 instruments, 4,096 buckets per bank) and leaves almost
every expected value to the reference model. It is written from the Tioga-OBB
interface specification and never looks inside the block. The clock runs at
390.625 MHz and ``i_rst_n`` is held low for the first 16 cycles. The test body
starts in the first cycle out of reset, so its first access lands there.

Every input is driven with a nonblocking assignment just after a rising edge,
and one monitor samples all ports at the rising edge. Each cycle it calls the
model in the order of the model's contract: reset while ``i_rst_n`` is low,
then a message handshake, the setup phase of an APB transfer, a completed APB
transfer, an event handshake and ``o_irq``. The model checks every event,
read value, ``PSLVERR`` and ``o_irq`` as they happen and prints an ``ERROR``
line on a mismatch.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Function
   * - ``apb_master``
     - The APB4 master that both blocks' testbenches share (``dv/common/``),
       with no idle cycles between transfers. ``PSTRB``, ``PPROT`` and the
       write data of reads are random, because the block ignores them. A
       reset ends a transfer that waits for ``PREADY``.
   * - ``msg_driver``
     - Messages from a queue, each after zero or more idle cycles. Idle
       cycles carry random ``TDATA`` and ``TLAST``.
   * - ``event_sink``
     - Drives ``i_m_tready``: always high, high with a set probability, or
       low for a set stretch of every period.
   * - ``env``
     - The three above, message builders for every opcode (unused fields
       random), window and counter reads, reset, and ``settle``, which waits
       until every queued message is in and the model owes no event.
   * - ``feed``
     - A stateful order feed: live orders by instrument, prices around a
       best that moves, hot and cold instruments, packets of random length,
       snapshots (CLEAR, the book again, PUBLISH), a CLEAR every N slots and
       injected errors.
   * - monitor
     - Model calls, logs of handshakes and events, slot count by the rate
       rules, input hold and ``o_s_tready`` low runs, APB access times and
       the rise of ``o_s_tready`` after every reset.
   * - ``tio_obb_tb_cover``
     - Cover points at the ports: every opcode, malformed messages with and
       without ``TLAST``, every event opcode, level 15, open packets, long
       stalls and the interrupt.
   * - bound cover modules
     - Cover points inside the units, bound into the RTL: every row of the
       level table, every error kind, full buckets, dead ways, the sweep, the
       clear list, forwarding between slots, MODIFY pairs, packet ends,
       publish stalls, window copies and recovery reads.

A test is one class in ``tio_obb_tb_test_pkg``, selected with
``+TEST=<name>``. At the end the sink is set ready and the testbench waits
until the model owes no event, then calls ``tio_obb_model_final`` with
``drained`` set. ``TEST PASSED`` is printed only when the model and the
testbench found no error, the model made at least one check and the test's
minimum, and the test's minimum of events left the block. A watchdog ends a
hung test with an ``ERROR`` line.

Directed tests also check the values that follow directly from their
stimulus: every field of the events of the level table cases, counter deltas,
N, D and the state bits in the book window, and the order window after
duplicates, FULL and CLEARs. These checks do not depend on the model, so a
fault shared by the model and the RTL is still caught.

The monitor itself checks these rules of the specification:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - ``a_event_hold``
     - ``o_m_tvalid``, ``o_m_tdata`` and ``o_m_tlast`` hold until the
       handshake.
   * - ``a_event_spare_zero``
     - Event bits that the format does not list are zero.
   * - ``a_event_known``, ``a_controls_known``
     - No unknown bits on an event, or on the handshake outputs and
       ``o_irq``.
   * - ``a_apb_`` checks of the bus interface
     - The same APB4 checks as in the trigger's testbench, since both bus
       interfaces are built from one body. ``PENABLE`` follows a setup
       phase, the transfer holds until ``PREADY``, no sampled signal is
       unknown, and ``PSLVERR`` is high only in the last cycle of a
       transfer. The chained testbenches leave the bus reset open, so there
       the checks also run in reset.
   * - ``a_reset_idle``
     - ``o_s_tready``, ``o_m_tvalid`` and ``o_pready`` are low in reset.
   * - access time
     - Every access other than a window write completes within four cycles.
   * - sweep
     - After each reset ``o_s_tready`` stays low for at least 4,096 cycles
       and is high again within 16 cycles after that.

Model hookup
------------

The model is linked into both simulators through DPI-C, with the imports of
``dv/obb/tb/tio_obb_model_dpi.svh``. Its helpers (live orders, the bucket of
an id, the count of a bucket, the recovery level) only build stimulus and
are never an expected value. The FULL case needs ids whose buckets match in
both banks. The testbench keeps its own copy of the hash mix, checked
against the example of the specification, builds an x with the wanted bank
0 fold, undoes the four Feistel rounds of bank 0 to get the id, and keeps
the id when its bank 1 bucket matches as well (one try in 4,096). The
model's bucket helper must give the same buckets for every id.

Chained test with the trigger
-----------------------------

The builder's output is meant to be the trigger's input, so the chained
testbench ``tb_chain`` connects them directly. ``o_m_tvalid``, ``o_m_tdata``
and ``o_m_tlast`` of ``tio_obb`` drive the trigger's ``i_s_tvalid``,
``i_s_tdata`` and ``i_s_tlast``, and the trigger's ``o_s_tready`` drives the
builder's ``i_m_tready``. Nothing else sits on the link, so the builder's
output stalls only when the trigger holds it. Both blocks use their default
sizes and share one clock and one reset. The testbench reuses the builder's
``env`` for its bus master, message driver and message builders (its event
sink is never started), and the trigger's ``apb_master`` and ``beat_sink``.

One monitor calls both reference models, each in the order of its own
contract. A handshake on the link is passed to ``tio_obb_model_beat`` and to
``tio_model_event`` in the same cycle. The builder's model then checks every
event the builder sends, and the trigger's model checks every delivery beat
the trigger makes from those events. Neither model knows of the other.

The stimulus is chosen with ``+TEST``.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - ``+TEST``
     - Tests
     - Stimulus
   * - ``books`` (default)
     - ``chain_feed_1``, ``chain_feed_2``
     - The chained feed on 16 instruments with book comparisons, moves to
       fresh slots and the MODIFY across a level
   * - ``hold``
     - ``chain_hold``
     - The same in 500 steps, with a stretch of 4,000 messages in which the
       trigger holds the link
   * - ``errors``
     - ``obb_chain``
     - The random feed of the builder's testbench with injected errors on
       eight instruments, then recovery and a book comparison

Book comparison
~~~~~~~~~~~~~~~

Both models can pass while the trigger still misreads the builder, for
example when an event is valid on its own but leaves a different row in the
trigger. To catch that, the test compares the books at quiet points. All
queued messages are in, the builder's model owes no event, and 200 more
cycles have passed. For every side of every instrument the test writes
``BOOK_SEL``, reads ``BOOK_INFO`` and ``BOOK_QTY`` 0 to 15, and compares each
quantity, saturated to 2^20 - 1, with the row that the trigger's model holds
for the instrument's slot. Sides that are unbuilt or marked are skipped,
because their rows are known to be stale.

The trigger's model keeps its rows in file-scope state and offers no read.
``tio_chain_model.c`` therefore includes the model's source and adds
``tio_chain_trigger_level``, and the file list names this file in place of
the model's own. The model itself is not changed.

At each quiet point the test also acts as a feed handler. It pops the
recovery FIFO and sends a snapshot (CLEAR, the book again, PUBLISH) for every
instrument that was posted or that the comparison found marked.

Set-up and feed
~~~~~~~~~~~~~~~

Seventeen instruments are mapped in the trigger before the builder sends
anything: a pool of 16 (instrument 167i + 3) and instrument 4,095 for the
directed case below. The trigger has three kernel sets and four subscribed
cores.

.. list-table::
   :header-rows: 1
   :widths: 10 30 20 20 20

   * - Core
     - ``INTEREST``
     - ``J``, ``PRIO``
     - ``THRESHOLD``
     - Slots
   * - 0
     - every level
     - 0, 1
     - 0
     - all
   * - 1
     - 0x0007_0007
     - 1, 3
     - 0
     - every second
   * - 2
     - none
     - 2, 2
     - 200,000
     - all
   * - 3
     - 0x0000_FFFF
     - 4, 0
     - 0
     - every third

Half of the pool starts with 80 to 200 orders sent while unbuilt and then a
PUBLISH, and the rest start with a PUBLISH of an empty book. The random feed
then runs 6,000 steps, half of them on four hot instruments. Prices sit
around a best that drifts one tick at a time, with a tail up to 120 ticks
away, so that many sides hold 32 levels and deep orders. Quantities are
mostly small, with rare blocks of 300,000 to 900,000 lots that take a level
past the 20-bit event quantity.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Step
     - Share and form
   * - ADD
     - About 40 %, or always while an instrument holds fewer than 12 orders
       and never above 260
   * - MODIFY
     - About 24 %, a new quantity and half the time a price one to three
       ticks away
   * - REDUCE
     - About 16 %, partial, whole, or one in ten larger than the remaining
       quantity
   * - DELETE
     - About 20 %
   * - Sweep
     - 0.5 %, every order of the best 1 to 6 levels of one side removed, and
       one sweep in five takes 10 to 24 levels, which exhausts a side with
       deep orders
   * - Lost DELETE
     - 0.3 %, an id that was never added, which marks the instrument
   * - Snapshot
     - 0.2 %, CLEAR, the tracked book with one order in ten gone and up to
       eight new ones, old ids sent again, then PUBLISH

Packets hold four messages on average, and one packet end in twenty is
carried by a malformed message, so that the last event takes that message's
``SEQ``. Steps 3,000 to 3,999 use one-message packets at full rate, so that
the trigger makes a batch and a job for almost every event. A quiet point
follows every 1,000 steps.

Halfway between quiet points, one instrument of the pool is moved to a free
slot of the trigger while the feed runs (core 0 is subscribed to it first).
The fresh row is empty and takes the instrument's events after the map
call's batch boundary, and a PUBLISH of the built instrument must then bring
it back in line with the builder's book by the next quiet point.

MODIFY across a level with deep orders
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the first 1,000 steps, instrument 4,095 gets the case from the
Tioga-OBB interface specification, section Level book, on both sides. The bid
side holds prices 100 to 97 and 95 to 68, with a single order at 97. Two
deep orders (67 and 66) go in behind the full row, and levels 16 to 31 are
then deleted, which leaves N = 16 and D = 2. The ask side mirrors this with
101 to 104, 106 to 133 and deep orders at 134 and 135. One packet then moves
the order at 97 to 96 and the order at 104 to 105.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Event
     - Expected on the link
   * - 1
     - delete, bid, level 3, q = 0, ``SEQ`` of the bid MODIFY
   * - 2
     - insert, bid, level 3, q = new quantity, same ``SEQ``
   * - 3
     - delete, ask, level 3, q = 0, ``SEQ`` of the ask MODIFY
   * - 4
     - insert, ask, level 3, q = new quantity, same ``SEQ``, ``TLAST``

No resync event of the instrument may appear, ``BOOK_INFO`` must show
N = 16, D = 2, built and not marked on both sides, and both rows must match
the trigger's before and after the MODIFYs.

Feed with injected errors
~~~~~~~~~~~~~~~~~~~~~~~~~

``obb_chain`` runs the ``feed`` class of the builder's testbench on
instruments 10 to 17, which the trigger maps to slots 0 to 7 with one kernel
set. Core 0 is subscribed to every level of them and gets 2,048 credits
every 500 steps, and ``i_m_tready`` is high in 80 % of cycles. After a
PUBLISH of every instrument, 6,000 steps run with 1 % injected errors and no
snapshots, so most instruments end marked. The test then pops the recovery
FIFO and sends a snapshot for every instrument that was posted or found
marked, and once the block is quiet all 16 sides must be built, unmarked and
equal to the trigger's rows.

The trigger holding the link
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The Tioga-OBT interface specification lets ``o_s_tready`` fall in the
following cases only.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cause
     - In the chained test
   * - Reset and the sweep of 512 cycles after it
     - Not reachable. Both blocks share the reset, and the builder's own
       sweep keeps the link idle for 4,096 cycles.
   * - Internal buffers nearly full, from a stream outside the rate target
       (more than one slot per two events in a 256-cycle window)
     - One-message packets on different instruments give one slot per
       event, but the builder starts at most one slot every two cycles, and
       the trigger took such streams without a stall in every run without
       map calls. After a stall, the builder's output FIFO sends them in
       consecutive cycles, one slot per cycle.
   * - Internal buffers nearly full, from more than 64 map calls without a
       pause in the stream, under a core that drops or restages a record
       after every job
     - Driven by ``chain_hold``, as described below.

Delivery back-pressure (``i_m_tready`` and credits) is not among them,
because a full queue drops its oldest record instead, and neither are
register accesses, whose wait states the specification keeps apart from the
stream. Both still run during the stretch, because they make cores drop.

``chain_hold`` runs the chained feed for 500 steps, followed by one quiet
point and the MODIFY across a level. At step 100 it sends 4,000 messages on
40 more instruments (3,000 to 3,039) in turn, each message in a packet of
its own and without idle cycles. Each message has exactly one event. A stream book holds 4 to 12 orders within six ticks of its mid price,
so every ADD, DELETE and partial REDUCE changes one of its top levels, and
one message in 64 is a PUBLISH, whose 32 resync events leave back to back.
The trigger thus sees one job every two cycles, on 40 slots in turn.

* Core 7 is subscribed to every level of the 40 slots and has no credit.
  Its queue is full after 33 jobs, and from then on it drops a record on
  every job.
* Core 6 is subscribed to them with credit for 2,000 beats, and restages
  after each grant.
* A second thread makes map calls back to back. Each moves instrument 4,000
  between two free slots, which gives a leave and an enter marker, and
  every fourth call reads ``RMAP`` of both slots and checks the move.
* ``i_m_tready`` is high in 85 % of cycles for the first 2,000 messages and
  in 30 % for the rest, and the credit writes to cores 0 to 3 go on.

Once the builder's model owes no event, both sides of the 40 stream
instruments are compared with the trigger's rows. Their books are never
marked, so a side found unbuilt or marked fails the test.

The monitor counts the cycles out of reset in which ``o_m_tvalid`` is high
and ``o_s_tready`` low, and the longest run of them, over the whole test and
within the stretch (from its first message until the builder's model owes no
event). It also counts the one-event batches of two instruments whose
handshakes fall in consecutive cycles. ``chain_hold`` fails if the link was
never held in the stretch, if core 7 dropped no record there, or if a
stream side was not compared.

Pass condition and results
~~~~~~~~~~~~~~~~~~~~~~~~~~

``TEST PASSED`` is printed when neither model and neither testbench package
reported an error, the builder's model made at least 2,000 checks and the
trigger's at least 100, at least 2,000 events crossed the link and the
trigger delivered at least 100 beats. The chained feed must also have
compared at least 17 sides and run the directed case, and ``obb_chain`` must
have compared all 16 sides after its snapshots. The link carries assertions
for the AXI4-Stream hold rule, which ``chain_hold`` exercises in every stall
cycle, and for known values. ``chain_feed_1``,
``chain_hold`` and ``obb_chain`` also run in Verilator, from one build.

The figures below were taken with ``make test TESTS="chain_feed_1
chain_feed_2 obb_chain chain_hold" NPROC=2`` in the simulator. Link held
counts the stall cycles over the whole test.

.. list-table::
   :header-rows: 1
   :widths: 16 10 10 10 10 10 10 10 14

   * - Test
     - Messages
     - Link events
     - Trigger beats
     - Sides compared
     - Sides with deep orders
     - ``EXHAUSTED``
     - Recoveries
     - Link held, longest stall (cycles)
   * - ``chain_feed_1``
     - 11,290
     - 7,718
     - 5,665
     - 306
     - 66
     - 57
     - 21
     - 0
   * - ``chain_feed_2``
     - 10,127
     - 7,380
     - 4,874
     - 310
     - 90
     - 10
     - 17
     - 0
   * - ``chain_hold``
     - 6,127
     - 8,612
     - 3,092
     - 246
     - 46
     - 0
     - 2
     - 2,604, 18
   * - ``obb_chain``
     - 6,120
     - 6,926
     - 4,492
     - 16
     - 0
     - 0
     - 8
     - 0

In ``chain_hold`` the stretch took 10,571 cycles, and the trigger held the
link in 2,604 of them (24.6 %), at most 18 cycles at a time. The first stall
came in cycle 1,524 of the stretch, during the 110th map call, past the 64
calls of the specification. Of the stall cycles, 939 fell in the half with
``i_m_tready`` at 85 % and 1,665 in the half at 30 %. The stretch made 622
map calls, core 7 dropped 3,769 records, and 2,117 one-event batches of two
instruments crossed the link in consecutive cycles. Outside the stretch, and
in the other three tests, the link was never held, even in the stretch of
one-message packets of ``chain_feed_1`` and ``chain_feed_2``. The Verilator
run of ``chain_hold`` draws other random values and held the link in 1,958
of 10,151 cycles (19.3 %), all of them in the half at 30 %, where the first
stall came after 327 map calls. Seeds 4 and 5,
run apart from the list, held it in 31.3 % and 33.8 % of their stretches,
at most 20 cycles at a time.

Each run takes under a minute in the simulator, ``chain_hold`` about as long
as ``obb_chain``. In ``obb_chain`` all eight instruments were marked or
posted at the end of the feed, so its 16 sides were compared after the
snapshots only.

Checks of the checks
~~~~~~~~~~~~~~~~~~~~

Each check below was made to fail on a copy of the testbench, with the
design unchanged.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Fault in the copy
     - Outcome
   * - The first insert at level 2 of instrument 3 passed to the trigger's
       model as an update (``chain_feed_1``)
     - The trigger's model reported 25 beats of the instrument. The
       comparison found the rows equal at the next quiet point, because
       later events had rewritten them by then.
   * - Every update of a stream instrument that follows a stall cycle
       passed to the trigger's model with one more lot (``chain_hold``, 177
       events)
     - The trigger's model reported wrong kernel outputs in core 6's
       beats, and the comparison after the stretch reported 13 stream
       sides.
   * - The map-call thread makes no call (``chain_hold``)
     - The same stream ran without a single stall cycle while core 7
       dropped 3,897 records, and the test failed on a link that was never
       held.

Test plan
---------

Every test uses a fixed seed and runs with the assertions on. Tests named
``obb_*`` in ``dv/tests/list.txt`` belong to the builder. Several check a
finding of the design review, named in the last column.

.. list-table::
   :header-rows: 1
   :widths: 22 53 25

   * - Test
     - Stimulus and checks besides the model
     - Review finding
   * - ``smoke``
     - PUBLISH, one order a side, a DELETE. ``smoke_random_init`` runs it
       from a random state of every flop and memory.
     -
   * - ``opcodes``
     - Every opcode with its events, CLEAR dropping orders, ADD on an
       unbuilt instrument, PUBLISH of a kept book, CLEAR_ALL holding
       ``o_s_tready`` low for the sweep, counters.
     -
   * - ``level_cases``
     - On both sides: append, update, insert, remove with and without the
       count reaching zero, change, MODIFY to a new best, REDUCE.
     -
   * - ``full_row``
     - 32 levels, delete with an incoming level 16, level 31 falling out,
       deep adds with the row full and at 31 levels, deep remove, deep
       changes, REDUCE over on a deep order, exhaustion at 15 levels.
     -
   * - ``modify_exhaustion``
     - 16 levels with a deep order: a MODIFY whose add step refills level
       15 (no exhaustion), one whose order goes deep (resync delete), and a
       deep order moved into the row.
     - B5
   * - ``errors_order``
     - DUPLICATE under the same and another instrument, FULL with crafted
       ids (bank placement checked), NOT_FOUND and found under another
       instrument, post order in the recovery FIFO.
     -
   * - ``errors_level``
     - OVERFLOW above 2^32 - 1, below zero and by a change, REDUCE over.
     -
   * - ``malformed``
     - Eight kinds of malformed message, each inside a packet, closing one
       and alone.
     -
   * - ``unbuilt_errors``
     - Errors of an unbuilt instrument counted, not marked, not posted,
       then PUBLISH and an error that posts.
     - B1
   * - ``recovery_overflow``
     - 17 marked instruments: the 17th stays unposted, every slot of it
       counts a try (two for a MODIFY), the FIFO is drained and the next
       operation posts it. ``o_irq`` with ``IRQ_EN``.
     - B2
   * - ``clear_list``
     - Four CLEARs of one instrument with its ids added back in between,
       17 CLEARs at once. Input hold against 2 x ``BUCKETS`` + 64 cycles.
     - B4
   * - ``back_to_back``
     - One order, one bucket pair, one row and one instrument in
       consecutive slots, including both operations of MODIFYs.
     -
   * - ``publish_clear_traffic``
     - Snapshots and PUBLISH bursts among traffic on other instruments.
     -
   * - ``publish_packets``
     - Two and four PUBLISHes in one open packet, a PUBLISH between ADDs and
       one closed by a malformed message.
     -
   * - ``clear_all``
     - CLEAR_ALL with and without ``TLAST`` among traffic. No event of a
       later message, ``CTRL`` kept, FIFO empty.
     -
   * - ``windows_traffic``
     - Book and order window reads at full message rate. Window writes
       complete within 64 cycles.
     - B3
   * - ``backpressure_random``, ``backpressure_long``
     - Output ready 40 % of cycles, or low for 5,000 of every 8,000.
     -
   * - ``reset_traffic``
     - Reset in traffic with a message and a STATUS read in the first cycle
       after it, counters zero, no event before PUBLISH. Reset during a
       window write and during the sweep.
     - B1
   * - ``registers``
     - Reset values, unlisted and read-only addresses, ``CTRL``, a window
       write during the sweep.
     -
   * - ``random_feed_1`` to ``_3``, ``random_init``
     - 64 instruments, 4 hot, 3 % errors, snapshots, gaps, output ready
       85 %, recovery by snapshot on every posted instrument.
     - B2
   * - ``throughput``, ``latency``, ``capacity_random``,
       ``capacity_sequential``, ``recovery_burst``
     - The measurements below.
     - B4
   * - ``sweep_blocked``
     - A CLEAR, then 12,800 slots whose buckets lie in one tile of both
       banks, so that the sweep waits there and asks for maintenance slots.
       Rate as in ``throughput``, the cleared orders gone.
     - B4
   * - ``window_rate``
     - 20,000 one-slot messages at full rate while book and order window
       writes wait back to back. At most one maintenance slot in every 16
       slots, with the bound of ``throughput``.
     - B3
   * - ``recovery_meets``
     - RECOVERY reads at 24 offsets from a post into an empty FIFO, a FIFO
       of one and a full FIFO, and from a CLEAR_ALL's flush. With the FIFO
       full each try is either posted or counted, never both.
     - B2
   * - ``recovery_race``
     - 48 rounds with the FIFO full: one or two marking DELETEs behind zero
       to three ADDs of another instrument, then a pop 0 to 15 cycles later.
       Each try is posted or counted, never both, the posted bit of every
       marked instrument is read, at least 20 pops must meet a try in
       flight, and both orders must occur.
     - B2
   * - ``clear_leave``
     - After each of three CLEAR_ALLs, one CLEAR starts the sweep and 14
       instruments are cleared 9 cycles apart, in both phases of the slot
       cadence, each given an order and cleared again one round
       (2 x ``BUCKETS`` cycles) after its first CLEAR plus an offset. Every
       offset from 6 cycles before the round to 12 after is taken in both
       phases, so that second CLEARs land in the cycle in which their entry
       leaves. The order must be gone after the second CLEAR.
     - B4
   * - ``review_clear_hold_polls``
     - Three CLEARs of one instrument, then a fourth that waits with ADDs
       behind it while the order window reads one live order in a loop. The
       hold must stay within the specification's bound with order reads,
       and the reads within 64 cycles.
     - R11
   * - ``review_clear_burst``
     - Twelve CLEARs of different instruments back to back with the list
       empty, and twelve ADDs as a control. The CLEARs must enter at the
       slot rate.
     - R13
   * - ``review_clear_round_edge``
     - Second CLEARs one slot apart around the end of each list entry's
       round, and the orders of the first CLEAR gone after the list empties.
     - B4
   * - ``review_sweep_meets_add``
     - The sweep steps on each bucket in the slot after an ADD writes a new
       order over a dead way. The order must stay found.
     -
   * - ``review_full_after_clear``
     - A bucket pair full of a cleared instrument's orders, refilled in the
       slots right after the CLEAR.
     - B4
   * - ``review_window_edges``, ``review_clear_all_windows``
     - Book and order window writes 0 to 5 cycles after each message kind,
       half of them behind two more messages on the same row, and window
       writes set up right after a CLEAR_ALL.
     - B3
   * - ``review_publish_stall``
     - PUBLISH packets, snapshots and an exhaustion turn with the output
       ready 10, 40 and 70 % of the time.
     -
   * - ``recovery_slots``
     - With the recovery FIFO held full, MODIFYs that mark in their first
       slot (id not found, first step above 2^32 - 1 or below zero) and only
       in their second (add step above the limit, side exhausted after the
       add step), and PUBLISHes with the ask, the bid and both sides
       exhausted. ``RECOVERY_OVERFLOW`` must grow by exactly 2 for a MODIFY
       marking in its first slot and 1 for one marking in its second, and by
       1, 2 and 2 for the PUBLISHes.
     - B2
   * - ``book_sel_fields``
     - ``BOOK_SEL`` writes with bits 31:17 and 15:12 set, on both sides. No
       ``PSLVERR``, the read-back keeps bits 16 and 11:0 only, and the copy
       is the side the stimulus built. ``CTRL`` writes with other bits set.
     -
   * - ``window_malformed``
     - Two or three ADDs that insert at level 0, then a malformed message
       without or with ``TLAST``, and a ``BOOK_SEL`` write set up 0 to 9
       cycles after the first ADD. From the handshake cycles the testbench
       bounds how many ADDs the copy holds and checks level 0. At least one
       write must be set up within two cycles after a malformed message
       without ``TLAST`` behind two ADDs.
     - B3
   * - ``chain``
     - The builder's random feed with injected errors into the trigger, both
       models, snapshots and a book comparison (see Chained test with the
       trigger).
     -
   * - ``collide_bucket``
     - Twenty ids of one bucket pair, and ids of the neighbouring bucket,
       the far half of the tile, the next tile and the pair's bank 0 bucket
       alone, all in consecutive slots. The pair is filled and asked for a
       seventeenth way, ways freed by DELETE and full REDUCE are taken in
       the next slot, and an order is changed right after its ADD. The
       order window (bank included) and the error counters must match a
       table kept from the message rules, and FULL must occur 8 times.
     -
   * - ``collide_dead``
     - An id added again right after the CLEAR of its instrument and after
       the sweep has passed, with order window reads in between, then
       changed and removed, while its cleared neighbour stays not found.
       Four instruments fill one pair and are cleared in the slot right
       after a write of their own ways, the freed ways are refilled at once
       and until FULL, before and after the sweep.
     -
   * - ``collide_sweep``
     - After a CLEAR_ALL, writes of both banks of buckets 0 to 23 one to
       three slots apart while the sweep walks them. Then 24,000 messages,
       half of them in one tile that holds dead orders and half in another,
       with a CLEAR every 1,500 steps and order window reads throughout,
       and nine more CLEARs of each dead instrument, so that its epoch turns
       over. Live orders must stay found and dead ones gone, by the order
       window and by MODIFY, REDUCE and DELETE.
     -
   * - ``collide_rows``
     - On each side, a full row with deep orders and, back to back, inserts
       at levels 31, 30, 15, 16 and 0, deletes at 15, 16, 31 and 30, a deep
       add at k = N, MODIFYs from level 4 to 21 and from 26 to 0, and a
       PUBLISH right behind. The six level events are checked field by
       field, the PUBLISH against the book window, and N = 31 with D = 5.
     -
   * - ``collide_random_1`` to ``_3``
     - 8,000 random messages on four bucket pairs and one bank 0 bucket (84
       ids) of four instruments, with duplicates, FULL, NOT_FOUND probes,
       CLEARs with PUBLISH, partial and over REDUCEs, and order window reads
       in parallel. The window and the error counters are compared with the
       kept table every 2,000 steps.
     -

``NO_LEVEL`` has no directed test. A live order is either in a stored level
or deep, and every deep order is worse than every stored level, so a remove
or change always finds its level or has k = N with D > 0. The rule cannot be
reached from the ports, and every directed test checks that the counter stays
at zero.

The findings are: B1, an unbuilt instrument (also after reset) must send
nothing and post nothing. B2, an instrument that finds the recovery FIFO full
must be posted at a later slot. B3, a window copy must hold whole messages
only. B4, CLEAR must wait for the clear list without losing an epoch. B5,
exhaustion is judged once per message, after both operations of a MODIFY.

Measurements
------------

Each measurement is printed by its test and checked there against the
specification. The figures below were taken in the simulator with
``make test TESTS="obb_throughput obb_latency obb_capacity_random
obb_capacity_sequential obb_recovery_burst obb_clear_list obb_sweep_blocked
obb_review_clear_hold_polls obb_review_clear_burst"`` on commit 54556e9.

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - Test
     - Target
     - Measured
   * - ``throughput``
     - 100,000 messages at full rate, a CLEAR every 512 slots: at most
       32/15 cycles a slot plus 32 cycles
     - 124,171 slots in 248,339 cycles (2.000 cycles a slot)
   * - ``latency``
     - At most 14 cycles from the closing handshake to the event
     - 9 to 10 cycles, 24 samples in both phases
   * - ``capacity_random``
     - 32,768 live orders through 1,000,000 messages, no FULL
     - 0 FULL, 32,768 live orders
   * - ``capacity_sequential``
     - As above with sequential ids
     - 0 FULL, 32,767 to 32,768 live orders
   * - ``recovery_burst``
     - Input hold at most 2 x ``BUCKETS`` + 64 = 8,256 cycles
     - 7,046 cycles, 48 instruments recovered in 18,672 cycles
   * - ``clear_list``
     - As above
     - 8,193 cycles for a fourth CLEAR of one instrument, 7,231 for the
       seventeenth of a full list
   * - ``review_clear_hold_polls``
     - Input hold at most (2 x ``BUCKETS`` + 64) x 32/31 + 2 = 8,525 cycles
       with order window reads served during the hold
     - 8,231 cycles with 134 reads served
   * - ``review_clear_burst``
     - CLEARs with room on the list at the slot rate
     - 12 CLEARs in 20 cycles, 12 ADDs in 21
   * - ``sweep_blocked``
     - 12,800 slots with the sweep waiting on their tile: at most 32/15
       cycles a slot plus 32 cycles
     - 12,800 slots in 26,109 cycles (2.040 cycles a slot, bound 27,339)

The long tests take about a minute each in the simulator.

Coverage
--------

``make coverage`` builds ``tb_obb`` in Verilator with line, branch and
cover point coverage, runs every ``obb_*`` test of the list on it and merges
the passing ones. Every file that ``tb_obb`` compiles from ``rtl/`` is
measured, that is the modules and packages in ``rtl/obb`` and the RAM wrappers
with their package, and only the macro models are left out as a whole. The
packages are measured as for the trigger (Tioga-OBT verification, section
Cover points). Lines and branches must each reach 90 %, every cover point
named in ``dv/coverage/obb_cover_points.txt`` must be hit, and a failing test
that is not a known failure fails the target too. The trigger's coverage runs
first in the same target, and both must pass.

Cover points come from two places. The port cover module sees opcodes,
events, packets and stalls. The cover modules of
``dv/obb/tb/obb_cover_bind.sv`` are bound into the units and see the level
table's case, the order table's buckets and sweep, the clear list,
forwarding, the egress hold register and the recovery FIFO. ``NO_LEVEL`` has a cover point that is not required,
because it cannot be reached from the ports (see Test plan). The level book's
unit test covers it.

The order id mix in ``tio_obb_pkg`` and the saturation of event quantities
in ``tio_obb_levels_pkg`` are counted as lines only, because Verilator gives
no branch point to a conditional operator inside a function. The saturated
quantity is checked at the ports by ``errors_level`` (the largest order).

Lines that no test can reach and the macro models are excluded with their
reason in ``dv/coverage/obb_exclusions.txt``, in the same form as the
trigger's exclusions:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Lines
     - Reason
   * - ``tile_of`` of the bucket bank
     - The branch on the tile count is fixed by the parameters, and
       Verilator does not count an if arm that returns from a function,
       although this one runs in every access
   * - ``ceil_div`` and ``best_kind`` of ``tio_ram_pkg``
     - Constant functions, which run only during elaboration
   * - ``rtl/ram/models/``
     - Simulation models of the memory macros. The macros are placed as hard
       macros, and the models are not synthesized

The figures below were taken with ``make coverage`` on commit 47b183b, with
the packages measured.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Measure
     - Target
     - Reached
   * - Lines
     - 90 %
     - 100.0 % (1,270 of 1,270)
   * - Branches
     - 90 %
     - 99.7 % (361 of 362)
   * - Required cover points
     - all
     - 65 of 65

Known failures
--------------

Failing tests stay in the list and are named with their reason in
``dv/tests/known_failures.txt`` until the RTL is fixed.

No builder test is a known failure in this release.

Planted faults
--------------

Planted faults (mutants) check that the tests notice small errors in the
RTL. They are deliberate test bugs. Each row of ``dv/mutants/obb_table.csv``
changes one line in a copy of the project, never in the design, and names
the test that must fail on that copy. The builder's rows are numbered from
BM001 and follow the rules of the trigger's mutants (Tioga-OBT verification,
section Mutants): the table is committed before a run, a row leaves only when
its line no longer builds or is gone, later draws only add rows, and a
survivor gets a new test written from the specification, an equivalence
proof or one of at most two waivers. ``make mutants`` runs the trigger's
table first and then this one in ``build/mutants_obb``, and fails when
either has a row that is not killed, proved or waived.
``MUTANTS="BM013 BM024"`` runs part of it.

The rows were drawn by the trigger's draw script with ``tio_obb`` as the top
module. The units are the five modules that ``tio_obb`` instantiates, each
with the modules below it in ``rtl/obb``, and every draw takes half of its
rows from control lines. The order table was being reworked for area when
the table was started, so its six rows were drawn once the rework was in.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Rows
     - Draw
   * - BM001 to BM024
     - ``--top tio_obb --prefix BM --count 24 --seed 1 --units ingress
       levels egress csr``
   * - BM025 to BM030
     - ``--top tio_obb --prefix BM --count 6 --seed 2 --units orders``

When the order id mix moved into the ingress, six ingress rows stood at
other lines and were given their new line numbers with the same text.

When the order lookups began to give way to the sweep and the clear check
began to count a CLEAR in flight, the six ingress rows and the six order
table rows stood at other lines again and were given their new line numbers
with the same text.

BM031 was not drawn. It turns off the forwarding of a slot's bucket write
into the sweep's read in the bank (``sweep_written`` stuck at 0), a fault
that no drawn row reached. ``review_sweep_meets_add`` lets the sweep step on
each bucket right after an ADD writes a new order over a dead way, and kills
it.

Each test was first chosen from the fault. The rows that survived their
first test are these:

.. list-table::
   :header-rows: 1
   :widths: 10 35 55

   * - Row
     - Fault
     - Outcome
   * - BM002
     - Book window reads before the first copy return all ones.
     - ``registers`` writes ``BOOK_SEL`` before it reads the window.
       ``reset_traffic`` reads ``BOOK_INFO`` right after a reset, where it
       must read 0, and kills it.
   * - BM013
     - The ingress sets its run count to 15 instead of 0 after a
       maintenance slot.
     - Every window write that waits then takes the next slot, while the
       interface specification allows one maintenance slot in 16. No test
       measured the message rate with window work waiting, so
       ``window_rate`` was added. It sends 20,000 one-slot messages at full
       rate while ``BOOK_SEL`` and ``ORDER_ID_HI`` writes follow each other,
       and holds the rate to the bound of ``throughput``. The design takes
       42,663 cycles against a bound of 42,699, and the mutant 48,883.
   * - BM017
     - The run count resets to 15.
     - Waived. After a reset the memory sweep runs with ``o_s_tready`` low,
       so the first slot after it finds the input buffer empty and is a
       maintenance slot, which clears the count.
   * - BM024
     - The book window's level select defaults to 15 when the word names
       no level.
     - Equivalent, because a level is read only when its word matches. The
       proof keeps ``o_book_rdata`` alone on both sides, with the book copy
       registers cut into inputs and the macros taken out, because the
       whole level book splits into some 46,000 partitions. A copy that
       also swaps two fields as BM020 does fails the proof.
   * - BM025
     - The epoch table is also read between slots.
     - ``smoke`` has no CLEAR. In ``clear_list`` a read meets the epoch
       write of a CLEAR, which the order table's assertion refuses.
   * - BM028
     - The clear list's free entry defaults to 15 instead of 0 when no
       entry is free.
     - Proved equivalent (``dv/mutants/proofs/BM028.eqy``). The clear list
       writes a new entry only while it has room, and then the lowest free
       entry overrides the default, so the default is never used. Without
       that guard the same proof fails, because a CLEAR of an unlisted
       instrument into a full list would then write entry 15 instead of
       entry 0, which the ingress never lets happen and no test reaches.
   * - BM029
     - A repeated CLEAR of a listed instrument sets its current epoch one
       below the old one instead of one above.
     - ``opcodes`` clears each instrument once. ``clear_list`` clears one
       instrument four times, and the clear list's epoch limit assertion
       fails.
   * - BM030
     - The clear list's retire pipeline resets to all ones.
     - Waived. Reset and the flush of a CLEAR_ALL both empty the list, and
       the sweep after either starts no slot, so no entry exists in the
       two cycles in which the reset value could retire one.

BM017 and BM030 are equivalent in the block but only from reset, which a
proof of one unit cannot assume, since eqy treats the unit's inputs and
start state as free, so they are the two waived rows.

With the table as committed, ``make mutants`` gives these results for the
builder.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Result
     - Rows
     - Rows by id
   * - Killed by the named test
     - 26
     - All other rows
   * - Proved equivalent
     - 2
     - BM024, BM028
   * - Waived
     - 2
     - BM017, BM030
   * - Survived
     - 0
     - 
