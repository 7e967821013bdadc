Tioga-OBT verification
======================

Testbench
---------

The top-level testbench ``tb`` drives ``tio_obt`` at its ports and leaves
every expected value to the reference model. It works from the interface
specification alone and never looks inside the block. The clock runs at
390.625 MHz (2.56 ns) and ``i_rst_n`` is held low for the first 16 cycles.

Every input is driven with a nonblocking assignment just after a rising edge,
and a single monitor samples all ports at the rising edge. Each cycle the
monitor reports to the model, in this order, the reset, a handshake on the
event stream, the setup phase of an APB transfer, a completed APB transfer, a
handshake on the delivery stream and the four ``o_arb_`` outputs. The model checks every beat, read value,
``PSLVERR`` and arbitration decision as they happen and prints an ``ERROR``
line on a mismatch.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Function
   * - ``apb_master``
     - The APB4 master that both blocks' testbenches share
       (``dv/common/``), with no idle cycles between transfers, plus the
       register sequences of the interface specification (section Register
       sequences): map, unmap, kernel, subscribe and credit. ``PPROT`` and
       the unused write data are random, and ``PSTRB`` is zero on reads.
   * - ``event_driver``
     - Level events from a queue. Each event can be preceded by random idle
       cycles, or none for full rate. Idle cycles carry random ``TDATA`` and
       ``TLAST``.
   * - ``beat_sink``
     - Drives ``i_m_tready``, always high or high with a set probability in
       each cycle.
   * - monitor
     - Model calls, logs of accepted events, completed register writes,
       grants, delivered beats and closing handshakes, and a check that
       ``o_s_tready`` stays high where a test asks for it.
   * - watchdog
     - Ends the test with an ``ERROR`` line once the test's cycle limit is
       reached. This is how a hang shows up.

The tests live in ``tio_tb_test_pkg``, one class per test, and ``+TEST=<name>``
selects one. A test ends by giving every core 2,048 credits and waiting until
the model owes no beat. It then reports the end to the model and prints
``TEST PASSED`` only when the model found no error, the testbench found none,
and both the number of model checks made since the first event and the number
of delivered beats reach the test's minimum. Checks made before the first
event are left out because the ``STATUS`` polls of the reset sweep alone give
several hundred. Any other ending prints ``ERROR`` and stops with a fatal
error.

Tests also check a few values that follow directly from their stimulus, such
as the destination, instrument and sequence number of a beat, the changed-level
mask of a single-event batch and ``PSLVERR`` of a refused access. These checks
are kept simple on purpose so that they cannot drift from the model.

The ports also carry concurrent assertions, written without the sequence
operators ``or``, ``within`` and ``[->N]``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Assertion
     - Rule
   * - ``a_event_hold``
     - The testbench holds an event and its ``TLAST`` until the handshake.
   * - ``a_beat_hold``
     - ``o_m_tvalid``, ``o_m_tdata`` and ``o_m_tdest`` hold until the
       handshake.
   * - ``a_beat_last``
     - ``o_m_tlast`` is set on every beat.
   * - ``a_beat_known``, ``a_controls_known``
     - No unknown bits on a beat, or on the handshake and ``o_arb_`` outputs
       out of reset.
   * - ``a_reset_idle``
     - ``o_s_tready``, ``o_m_tvalid`` and ``o_pready`` are low while
       ``i_rst_n`` is low.
   * - ``a_apb_`` checks of the bus interface
     - The APB4 rules on both sides, shared with the builder's testbench.
       ``PENABLE`` is high only with ``PSEL`` and only after a setup phase,
       and the master holds the whole transfer until ``PREADY``. The
       request, and ``PREADY``, ``PRDATA`` and ``PSLVERR`` where they are
       sampled, carry no unknown bits. ``PSLVERR`` is high only in the last
       cycle of a transfer.
   * - ``a_grant_onehot``
     - ``o_arb_grant`` is one-hot or zero.
   * - ``a_grant_request``
     - A grant goes only to a requesting core, and only with ``o_arb_room``
       set.
   * - ``a_grant_progress``
     - With room and at least one request, some core is granted.

Each line of ``dv/tests/list.txt`` gives a test name, the file list
``dv/tb/tb.f``, the top ``tb``, a seed and ``+TEST=<name>``. The test runner
in ``tools/`` runs every line in the event-driven simulator and the lines
named in ``dv/tests/verilator.txt`` in Verilator as well, which measures
coverage. One test can be run in Verilator by hand from the repository
root::

   verilator --binary --timing --assert -Wno-fatal --top-module tb \
     -Mdir build/tb -f dv/tb/tb.f
   build/tb/Vtb +TEST=latency +verilator+seed+1

Reference models
----------------

The reference model is written in C from the interface specification alone and
is linked into both simulators through DPI-C. ``dv/model/tio_model.c`` follows
the event stream, the register bus and the delivered beats, and
``dv/model/tio_arb_model.c`` follows the arbiter and the credit counters cycle
by cycle. The testbench includes the imports from
``dv/tb/tio_model_dpi.svh``. On a write with ``PSTRB`` other than 0xF it sets
bit 4 of the ``write`` argument, so that the model expects ``PSLVERR``.

Everything that depends only on the order of events and register writes is
computed exactly: the forward and reverse maps with the batch boundary rule,
the sixteen-level book of every slot, batches and their split at the 65th
slot, and every job with its slot, instrument, mask, sequence number, kernel
set and the nine levels of each side that feed the kernel. The kernel is the
direct form of the specification in 64-bit arithmetic followed by sat32.

What the model cannot see is the cycle in which the block applies a job to the
per-core records, and therefore whether a grant came before or after a given
job. We keep, for every core and slot, all jobs and remap markers since the
core's last delivered record of that slot, and decide when a beat arrives
which point of that history the grant took. The jobs up to that point are
then consumed.

Checking a beat
~~~~~~~~~~~~~~~

A beat answers the oldest grant seen on ``o_arb_grant`` that has no beat yet,
so ``o_m_tdest`` must name that core, and the grant cycle is known exactly.
The model then looks in that core's history for a job with the beat's
``INSTR`` and ``SEQ`` and checks the record that a grant right after this job
would have taken.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Expected
   * - ``MASK``, ``RESYNC``
     - The OR of the masks of the jobs since the last delivery or the last
       marker, with ``RESYNC`` clear. After an enter marker, all ones with
       ``RESYNC`` set.
   * - ``CONFLATED``
     - The record became pending at the first job at which the core was
       subscribed and had a hit (or the resync flag). ``CONFLATED`` is 0 when
       that job is the one the beat carries and 1 when it is an earlier one.
   * - ``D``
     - d_J of the job, with ``J`` as the core's ``CFG`` held in the grant
       cycle. A ``CFG`` write that completes in the grant cycle is not seen.
   * - ``SEQ``
     - Strictly increasing per core and instrument.
   * - Bits 127:126, ``o_m_tlast``
     - Zero and one.

A beat that no job of the core's history explains, or whose record could
never have become pending, is an error. One more rule comes from grant order.
Beats leave in grant order and jobs are applied in job order, so once a beat
carries job n, every job and marker up to n was applied before any later
grant. A later beat that leaves out such a job of its own slot, or that
delivers a record of a slot whose marker is already known applied, is an
error.

Free orderings
~~~~~~~~~~~~~~

Where the specification leaves an order free, the model accepts every outcome
that the order allows. A job counts as "in flight" from the cycle after its
batch's closing handshake until a grant of a beat carrying it or a later job,
and at most 1,024 cycles. A configuration write that completes in the closing
cycle or earlier must therefore be seen by the job.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Accepted
   * - ``SUB``, ``INTEREST``, ``CFG`` or ``THRESHOLD`` written while a job
       is in flight
     - The job is matched with any value the register held while it was in
       flight. A job that may or may not have made a record pending is
       treated as either.
   * - ``KCMD`` written while a job is in flight
     - Any version of the set's weights held from the cycle before the
       batch's first event until the end of the flight, the same version for
       both sides. A mix of old and new weights is an error.
   * - Queue drop
     - A beat with ``RESYNC`` set and an all-ones mask but no enter marker
       before it, if the core could have held 32 other pending records when
       some later record became pending, and the slot had a job after that.
       ``CONFLATED`` is not checked on such a beat.
   * - ``MAP_BUSY``
     - Set while a call waits for its boundary. Either value for 64 cycles
       after the call applies, and 64 cycles after each later event. A read
       of zero ends that window.
   * - ``RMAP``
     - The value before or after the call while ``MAP_BUSY`` may be set. A
       freed slot reads ``VALID`` clear with its last fields or with zero.
   * - ``STATUS.INIT``
     - Set from 3 to 511 cycles after the last reset cycle and clear from 518
       cycles on. A ``SUB`` or ``RMAP`` access without ``PSLVERR`` must
       not complete in the first range.
   * - ``CREDIT`` read
     - The count at the end of the read's cycle or of one of the three
       cycles before.
   * - ``o_arb_credit``
     - Exactly count not zero, except that a write that lifts a count from
       zero may show one cycle late.

A counter read returns the events counted before the read's setup cycle
(interface specification, section Counter reads), so the model keeps the
cycle of every recent step of a count. ``UNMAPPED`` and ``SPLITS`` are exact,
with an unmapped event accepted in cycle t counted in t + 2 and a split in
t + 3. ``DROPS`` and ``CONFLATIONS`` are checked against bounds. The lower
bound counts the drops and conflations that the delivered beats prove and
whose grant came before the setup cycle. The upper bound counts the records
that could have been dropped and the jobs that met a possibly pending record,
among the jobs whose batch closed at least two cycles before the setup
cycle. A place left by a record that a marker discarded counts towards the
32 until no record that may have been pending before the marker is still
pending, which is the earliest the model can know that the place has reached
the head. A configuration or kernel write while jobs may be in
flight makes the upper bound unknown for the affected cores until the next
reset, and only the lower bound is checked from then on.

Every other register read is exact: ``ID``, ``ERROR``, ``MAP_CMD``, the
staged weights, ``KCMD``, the weights of every set, ``INTEREST``, ``CFG``,
``THRESHOLD`` and ``SUB``. ``PSLVERR`` is checked on every transfer, and for
a ``MAP_CMD`` write while ``MAP_BUSY`` may be either value the model follows
the block.

Arbiter model
~~~~~~~~~~~~~

The arbiter model is exact. Every cycle out of reset it forms the requests
from ``o_arb_staged`` and ``o_arb_credit``, computes each core's effective
priority from ``PRIO`` and its wait count, and checks that ``o_arb_grant``
names the core that the rule of the specification picks, or is zero when
``o_arb_room`` is clear or nobody requests. A ``PRIO`` write takes part in the
picks from the cycle after the one in which it completes. It then advances the wait counts
and the pointer of the granted priority with the grant that was seen, so that
one fault is reported once. Credit counts follow ``CREDIT`` writes and grants,
a write and a grant in the same cycle both apply, and a sum above 65,535
saturates and sets the core's ``CREDIT_OVF`` bit.

End of test
~~~~~~~~~~~

``tio_model_beats_owed()`` returns the grants without a beat plus the records
that must be pending, which are those whose core was subscribed with a hit
under every register value the flight allowed, or had the resync flag. When
the test ends with ``drained`` set, each of them is an error unless a queue
drop could have removed it. ``tio_model_checks()`` counts every beat, every
cycle with a grant or an expected grant, every transfer's ``PSLVERR``, every
read value and every record rechecked at the end.

Limits
~~~~~~

* The upper bound on a core's pending records includes records already
  granted whose beat has not arrived, so a block that drops a record early
  can pass while the model's bound is at 32 or above.
* ``o_arb_staged`` is checked only through the grants and beats that follow
  from it.
* The timing of ``MAP_BUSY`` and ``STATUS.INIT`` is checked within the
  windows above, and the latency and rate targets are left
  to the testbench.
* Register histories keep the last eight values. A job in flight across more
  writes than that sees the register as unknown.
* Counters wrapping at 2^32 are not modelled.

Self-test
~~~~~~~~~

``dv/model/tests/tio_model_test.c`` drives the model through hand-worked
cases and, for most of them, a wrong variant that the model must report. The
cases cover each opcode's row change and mask, a five-tap kernel worked by
hand at ``J`` = 1 and 4, saturation at both ends, conflation, interest and
threshold hits, the boundary rule and markers, drops, the cycle up to which
``UNMAPPED`` counts, a split batch (also with an unmapped event right before
the 65th slot), kernel writes in flight, arbitration with
aging, credit overflow and an undelivered record. It builds and runs from the repository root::

   mkdir -p build
   gcc -O2 -Wall -Wextra -o build/tio_model_test dv/model/tio_model.c \
     dv/model/tio_arb_model.c dv/model/tests/tio_model_test.c
   build/tio_model_test

``dv/model/tests/tio_model_stress.c`` checks the free orderings. It emulates
the specification cycle by cycle, with jobs applied 8 to 24 cycles after their
batch closes and a granted core staged again two cycles after its grant at the
earliest, as the delivery rate allows. The traffic has random back-pressure, a
starved core whose queue overflows, and configuration and kernel writes and
remaps, and the emulator feeds the model as the testbench would. Without a
fault the model must report no error. With a fault argument (1 a wrong mask
bit, 2 a wrong D, 3 a wrong grant, 4 drops from a queue of 8 and 5 records
kept across a remap) it must report at least one. ``make model-test`` runs it
without a fault at seeds 1 to 8 and with each fault, the fourth at seed 3
(about 45 s) and the others at seed 1.

Test plan
---------

The first tests use one core and one or a few instruments. Each test loads
the kernel sets it needs, maps its instruments and subscribes core 0 through
the register sequences before it sends events. Unless a test says otherwise,
core 0 has an all-ones interest mask, so every job of a subscribed slot makes
a record, and most tests wait for the model to owe no beat before the next
batch, so that each batch gives exactly one beat.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Stimulus
     - Checks besides the model
   * - ``smoke``
     - One instrument, one kernel set, one single-event batch.
     - One beat for the instrument with the batch's sequence number, all-ones
       mask and resync (first record after a map).
   * - ``opcodes``
     - A full book, then every opcode at levels 0, 7 and 15 of both sides,
       each in a batch of its own.
     - One beat per batch with the mask of the interface specification
       (section Level events).
   * - ``insert0_update15``
     - An insert at level 0 and an update at level 15 in one batch, for all
       four side pairs, at full rate and with one and three idle cycles
       between them. Seven deletes at level 0 then move level 15 into the
       kernel's view (``J`` = 4).
     - One beat per batch with the OR of both masks.
   * - ``back_to_back``
     - Groups of events on one slot at full rate: same side, both sides, one
       batch, one batch per event, resync, and six runs of 40 random events.
     - At most one beat per batch, increasing sequence numbers, every changed
       level in some beat, the last beat carries the last sequence number, and
       ``o_s_tready`` stays high.
   * - ``multi_slot``
     - 70 instruments. A 20-slot batch with repeats held back by missing
       credit, a 3-slot batch with credit, a 64-slot batch, a 65-slot batch
       and a 66-slot batch whose second part touches a slot of the first.
       Last, a 64-slot batch while ``i_m_tready`` is held low, which overflows
       the queue, and a batch over the same slots after it.
     - First-touch order of the beats, beats plus ``DROPS`` equal the jobs,
       the sequence number of each part of a split batch, ``SPLITS``.
   * - ``kernel_sets``
     - Eight sets, among them a three-tap set, all +2047, all -2048,
       alternating extremes and a random set. Books with 2^20-1 lots on one
       side and none on the other, random books, and books that put d_0
       exactly on 2^31-1 and -2^31 and one lot past. Every ``J`` from 0 to 4.
     - d_J against the direct form of the interface specification (section
       Depth kernel).
   * - ``random_1core``
     - 36 instruments on four random kernel sets, 30 of them subscribed with a
       random interest mask, ``J``, priority and threshold. 6,000 random
       events in batches of 1 to 24, 5% for unmapped instruments, random
       ignored bits, random gaps or full rate per batch, random back-pressure
       and credit written in small amounts while traffic runs.
     - Model only. Three seeds.
   * - ``latency``
     - A one-event batch for an idle core of priority 3 with credit and
       ``i_m_tready`` high, repeated until both phases of the two-cycle
       schedule have four samples each.
     - Prints ``LATENCY max=<n> min=<m>`` and fails above 16 cycles, counted
       from the closing handshake (cycle 0) to the beat. ``o_s_tready`` stays
       high.
   * - ``unmapped``
     - Unmapped events inside a batch, closing a batch, forming a whole batch,
       alone, and after an unmap.
     - Which batches give beats and their sequence numbers, ``UNMAPPED``,
       ``RMAP``.
   * - ``apb_errors``
     - A ``STATUS`` read in the first cycle out of reset, then every
       ``PSLVERR`` case of the interface specification (section
       Registers): a map call during the reset sweep and while a call waits
       for an open batch, undefined and unaligned addresses, read-only
       registers, partial strobes and ``J`` above 4.
     - ``PSLVERR`` on every refused access and the registers unchanged
       afterwards. The waiting call applies at the closing event and the
       refused one never does.

   * - ``reset_traffic``
     - Twelve instruments with random traffic, little credit and
       back-pressure, then a reset while events and records are in flight, a
       second reset in the middle of the sweep, and new maps and traffic.
     - An access in the first cycle out of each reset, ``ID``, ``STATUS`` and
       thirteen other registers at their reset values, and no beat between
       the resets and the first new event.

``smoke`` is also run with the block's registers and memories starting at
random values.

A reset drops the events queued in the driver. For one cycle the driver can
still hold ``i_s_tvalid`` high while ``i_rst_n`` is low, which the block must
not accept.

Eight-core tests
~~~~~~~~~~~~~~~~

These tests drive all eight cores at once and check, besides the model, the
values that follow from their stimulus alone. Most of them hold records back
by giving a core no credit, wait a fixed time instead of waiting for the
model to owe no beat, and then return exactly the credits needed. After the
drain they read every core's ``CREDIT`` and require it to equal the credits
written minus the beats delivered to that core.

.. list-table::
   :header-rows: 1
   :widths: 22 43 35

   * - Test
     - Stimulus
     - Checks besides the model
   * - ``cores_config``
     - Kernel set w0 = 1 so that d_j is bid_j minus ask_j. Each core has its
       own interest mask, ``J``, threshold and priority. Single-update batches
       put the magnitude of d_J exactly on a threshold and one below, with
       both signs, give threshold hits without interest hits and the reverse,
       and a large d_J against a threshold of 0. A second slot is subscribed by cores 0 to 3
       only.
     - Exactly the cores that the matching rule names get one beat each, with
       every level changed since their last record, ``D`` and no flags.
       ``DROPS`` and ``CONFLATIONS`` stay zero.
   * - ``conflation``
     - A staged record held without credit while two later batches (one of
       them a miss) fold into it, a miss while nothing is pending, and three
       queued records of which the second, still in the queue, and then the
       staged one each take a job.
     - Exact masks, ``CONFLATED``, sequence numbers and beat order, and
       ``CONFLATIONS`` after every step.
   * - ``drops``
     - One core without credit and 45 slots in one batch, so that 12 jobs
       each drop the oldest queued record and queue their own. The dropped
       slots are then touched again, and a second overflow mixes five jobs on
       pending records with five on dropped ones. A second core with credit
       takes every job.
     - The 33 kept records in queue order, the resync records of the dropped
       slots, and ``DROPS`` and ``CONFLATIONS`` exactly.
   * - ``arbitration``
     - Forty slots shared by all cores fill every queue. First all cores at
       one priority get 16 credits each. Then cores 0, 1 and 2 get
       priorities 0, 1 and 2 and the other five priority 3, while batches
       keep arriving. Last, two cores saturate
       their credit counts.
     - 64 beats in strict rotation, the first beat of the cores of priority
       2, 1 and 0 between 64, 128 and 192 cycles and 16 more after their
       credit, with cores of priority 3 still served afterwards, and
       ``ERROR`` through each write-1-to-clear.
   * - ``output_buffer``
     - Four cores at full rate with 4,000 credits each while ``i_m_tready``
       is random, alternates every cycle, or stays low for up to 40 cycles.
     - Every core is served, and the credit balance.
   * - ``cores_random``
     - 8,000 random events on 48 instruments, random subscriptions and core
       configurations, credits returned at random and random back-pressure.
       Two cores subscribed to every slot get no credit for the first two
       thirds of the events. Three seeds.
     - Both starved cores count drops and deliver resync records.
   * - ``sub_under_drops``
     - A core without credit subscribed to 64 slots whose jobs keep dropping,
       with the stream rotating over the slots at two events per slot and one
       event per cycle. Meanwhile its ``SUB`` bits are toggled and four other
       cores get credits.
     - Every access completes within 64 cycles of its setup phase, the other
       cores get beats in each quarter of the traffic, and ``o_s_tready``
       stays high.
   * - ``resubscribe``
     - Core 3 gets a record, is unsubscribed while bid level 5 changes and
       subscribed again before bid level 0 changes. Then a pending record is
       unsubscribed and takes one more job.
     - The record after the new subscription has mask 0x0000_0021 (or
       ``RESYNC``), and the pending record is delivered with both jobs.
   * - ``grant_commit_same_slot``
     - A staged record without credit, a second batch on its slot, and a
       credit write swept from 0 to 28 cycles after that batch, in both
       phases of the two-cycle schedule.
     - Either the first record alone followed by the second batch's own
       record, or one folded record. The sweep must give both outcomes.

In ``grant_commit_same_slot`` the test also looks for two attempts of the same
phase whose first beats are one cycle apart, the earlier one split and the
later one folded. Because the grant-to-beat delay is fixed on an idle block,
the earlier grant then took the record in the very cycle in which the second
job committed, and the test prints ``GRANT_COMMIT_SAME_CYCLE reached``.

System tests
~~~~~~~~~~~~

The system tests use up to eight cores and keep the stream at one event per
cycle. A feeder in the test keeps the driver's queue topped up with random
batches, and a tracker in the test follows the interface specification on its
own. It applies every map call at the boundary the call was timed for, keeps
the book of every slot and the kernel outputs of every job, and counts
unmapped events and splits. A map call under traffic is written while a
chosen batch of at least ten events is open, and the test fails if the write
lands after that batch has closed, so the call applies exactly at that batch's
closing event. The feeder keeps every window of 256 events within one slot
touch per two events and fails if its own stream ever exceeds that bound.
Unless a test says otherwise, ``o_s_tready`` must stay high.

After the drain, every beat is checked against the tracker as well as the
model:

* a job with the beat's ``INSTR`` and ``SEQ`` exists and ``D`` is its d_J,
* sequence numbers strictly increase per core and instrument,
* the first record after an instrument enters a slot carries ``RESYNC`` and an
  all-ones mask, and the first record after a change of kernel set alone does
  not,
* every subscribed core receives a record after the last enter of each mapped
  instrument, and a core with an all-ones interest mask receives the last job
  of each mapped instrument (both only for cores without drops),
* ``UNMAPPED`` and ``SPLITS`` equal the tracker's counts.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Stimulus
     - Checks besides the model and the tracker
   * - ``remap_cases``
     - Every row of the remap table under full-rate traffic, on four cores, one
       of which matches bid level 0 only: a slot that held another
       instrument, a move to a free slot, the freed slot taken by another
       instrument, a change of kernel set alone, an unmap, an unmap of an
       unmapped instrument, a move onto an occupied slot and a map into a
       freed slot.
     - A record of the entered instrument at every subscribed core within
       2,000 cycles, and ``RMAP`` of the five slots.
   * - ``remap_back_to_back``
     - Eight rounds in which the old instrument's closing event updates slot
       41 and the new instrument's first event on slot 41 is accepted in the
       next cycle. The old instrument's job is either the last before the
       marker or six jobs ahead of it.
     - The gap of one cycle, ``D`` of the new instrument from an empty book,
       and at least one delivered record of an old instrument's closing
       batch.
   * - ``remap_move``
     - X moves from slot 41 to slot 42, and then W is mapped to slot 41.
     - Records of X after the second call at every core, ``RMAP`` of both
       slots.
   * - ``remap_closing_touch``
     - Twelve moves of one instrument among three slots. The batch closing at
       the boundary touches it, as its closing event, at its start only or
       with an unmapped closing event, and so may the batch after.
     - A record of the instrument after each move at every core.
   * - ``map_idle``
     - 64 maps loaded after reset by polling ``MAP_BUSY``, then one batch over
       all of them. A second call while one waits for an open batch, and two
       calls back to back on an idle stream.
     - 64 first records with ``RESYNC`` and the batch's sequence number,
       ``UNMAPPED`` zero, ``PSLVERR`` and an unchanged ``MAP_CMD`` for the
       refused call. Of the back-to-back calls the second is either refused
       with no effect or applied.
   * - ``remap_full_queue``
     - Core 3 has no credit, a staged record and 32 queued ones. map(B, 41)
       applies at a closing event and B's one-event batch follows in the next
       cycle. Then the queue holds slot 41 and 30 other slots, map(B', 41)
       applies, B' has its first job and ten more slots follow.
     - ``DROPS`` of 1 and then 10, exactly 33 beats after each credit write,
       and the records of B and B' with ``RESYNC`` and all ones.
   * - ``throughput``
     - 100,000 events at one per cycle over 240 slots, with four remaps and
       credit writes under traffic. It includes a batch that lists 64 slots
       early and closes late followed at once by two batches of 64 slots,
       runs of one-event batches that alternate between mapped and unmapped
       instruments, and batches of unmapped events only.
     - Prints ``THROUGHPUT events=<n> cycles=<m> stalls=<k>`` and fails on
       any stall or idle cycle.
   * - ``overload``
     - 4,000 one-event batches at full rate, each on the next of 300 slots.
     - ``o_s_tready`` falls, every event gives a job, and for each core the
       beats, ``DROPS`` and ``CONFLATIONS`` add up to its jobs.
   * - ``reset_full``
     - Every core's queue full without credit and a credit overflow on core
       7, then a reset in the middle of a 300-event batch. An event waits on
       the port from inside the reset through the sweep.
     - Accesses from the first cycle out of reset, ``ID``, ``STATUS``, and 59
       registers and counters at zero during the sweep, a refused map call,
       the waiting event accepted only after the sweep, no beat before new
       events, no beat with an earlier sequence number, and the accounting of
       ``overload``.
   * - ``reset_rings_full``
     - As ``reset_full``, but no core gets credit before the reset, so all
       eight queues are full when it comes 60 events into a 200-event batch
       on the shared slots.
     - The model's count of records held by every core is at least 33 and no
       beat has left before the reset. After it, the checks of
       ``reset_full``, and ``DROPS`` and ``CONFLATIONS`` of every core at zero
       once the sweep is over.
   * - ``kcmd_traffic``
     - 40 kernel-set loads under traffic, which switch one set between all
       +2047 and all -2048 and another between two five-tap sets, with staged
       weights written alone in between. Two books hold 2^20-1 lots on levels
       0 to 8 of one side and none on the other, and their traffic stays on
       levels 9 to 15.
     - Every beat of the two books saturated, both directions under traffic
       and exact values after loads on an idle stream, and the accounting of
       ``overload``.
   * - ``random_system``
     - 15,000 events with random gaps and ignored bits on 48 instruments, eight
       randomly configured cores, random back-pressure and credit, and a
       random map call every 1,500 events. ``random_init`` runs it from random
       register and memory values.
     - Tracker only.

The eight-core tests above cover arbitration, aging, credit overflow and
drops with several cores.

Register and remap traffic
~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests use the feeder and tracker of the system tests and meet register
accesses or map calls with traffic in ways the tests above do not.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Stimulus
     - Checks besides the model and the tracker
   * - ``regs_traffic``
     - 12,000 events at full rate on 40 instruments and eight cores. About
       every ten cycles one of cores 0 to 6 gets a new random ``INTEREST``,
       ``CFG`` (``J`` and ``PRIO``) or ``THRESHOLD``, with thresholds near
       the size of d_J. Core 7 has no credit and holds a staged record while
       its ``J`` is changed once or twice, and then gets one credit, in 16
       rounds.
     - ``D`` of each core 7 beat is d_J of its job with the last ``J``
       written. ``D`` of every beat whose core kept its ``J`` for 64 cycles
       before the beat, at least 500 of them.
   * - ``remap_retry``
     - 108 calls map(B, s), each meeting the first event of an instrument C
       whose slot was just entered, so that C's map word is written back in
       the cycle after its handshake. B goes to a free slot, or to the slot
       of an instrument A in another word, which the engine writes a few
       cycles after B's word. C sits in the word that the engine writes or
       in another word of the same bank. The calls are written at an idle
       stream with C's event 0 to 14 cycles after the write, or into an open
       batch with C's event 1 to 12 cycles after its close. The timing comes
       from the ingress design page (section Remap engine).
     - C's event at each offset from 0 to 14 for all four kinds. Events of
       B, of C again and of A (now unmapped) after each call, every beat
       with ``D``, the accounting of ``overload``, ``UNMAPPED`` and ``RMAP``
       of every slot used.
   * - ``counters_traffic``
     - 12,000 events on 150 slots and 12 unmapped instruments, with a batch
       of 65 to 76 slots every 1,500 events. Cores 4 and 5 get a few credits
       at a time, and cores 6 and 7 none until the traffic has ended, so
       they drop and conflate. A second thread reads a random counter every
       few cycles, a third of the time two to four times back to back.
     - Exactly one wait state on every counter read, and no counter read
       below an earlier read of it. At rest, ``UNMAPPED`` and ``SPLITS``
       equal the tracker's counts, and ``DROPS`` and ``CONFLATIONS`` of cores
       6 and 7 equal a replay of their queue over the job order, both non
       zero. After the drain, the accounting of ``overload``.
   * - ``kset_traffic``
     - 10,000 events at full rate on 64 slots spread over all eight kernel
       sets. A second thread reads the three words of every set in turn,
       some of them two or three times back to back. From the first third of
       the events on, a third thread loads a random set every 100 to 300
       cycles and reads it back at once.
     - Every read equal to the weights of the last ``KCMD`` write completed
       before it, with exactly one wait state, at least ten loads under
       traffic, ``o_s_tready`` high throughout and the accounting of
       ``overload``.
   * - ``remap_mix``
     - 160 instruments mapped and 40 spare, every slot subscribed by all
       eight cores, cores 0 to 2 with ample credit, 3 to 5 with a trickle
       and 6 and 7 with none until the end. Thirteen rounds in random order
       of one to four calls at an idle stream, one to three calls under
       traffic, or two to four batches of 64 slots followed at once by one
       to six calls at an idle stream while the drain works through them
       (with a batch over the called instruments right after the calls in
       every other such round). Three seeds.
     - Tracker checks with ``D`` and ``RMAP`` of every slot.

Waits under full-rate job streams
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Two tests hold the queue manager at one job every two cycles in the ways
that left a core or a marker without a bound in release 1.0. Both fail on
that release.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Stimulus
     - Checks besides the model
   * - ``head_stream``
     - Core 0 has no credit, a staged record of one instrument and a queued
       record of another. 400 two-event batches on the second instrument
       follow at full rate, and core 0 gets credit 64 cycles into them, once
       their jobs fold into the record at the head of its queue.
     - Core 0 gets a beat at least every 16 cycles while the stream lasts
       (release 1.0 gave one beat in 735 cycles), ``o_s_tready`` high and
       the credit balance.
   * - ``marker_drops``
     - Core 0 has no credit and 40 subscribed instruments, which 1,200
       two-event batches visit in turn at full rate, so it drops on every
       job. Under that stream 64 map calls move one instrument between two
       slots, each with an enter and a leave marker.
     - ``o_s_tready`` high throughout, which the specification allows for 64
       such calls at 3 cycles each (release 1.0 lost it at cycle 2,461),
       ``DROPS`` of core 0 at least 1,120, and the credit balance.

Two more tests of release 1.0.1 hold the remap engine and the matcher in
cases that release 1.0 left to a random start:

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Stimulus
     - Checks besides the model
   * - ``map_ring_full``
     - An overloaded stream keeps the operand ring nearly full while map
       calls follow each other at the highest rate the register sequence
       allows (244 calls, most of them written while the stream is stalled).
     - The ring space assertion of every allocation, at least 20 calls
       written while the stream is stalled, no call busy for more than 64
       cycles, and the tracker checks.
   * - ``reset_after_marker``
     - From a fixed start state, a move of an instrument at an idle stream,
       a short wait, then a reset.
     - A resync record of the moved instrument after the reset, and the
       drain's credit assertion, which a marker valid left set by reset
       breaks.

Exact cycles and split batches
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These tests place their stimulus in planned cycles and check cycles at the
ports. The monitor logs the cycle of every accepted event, completed register
write and grant, so each test also confirms that its stimulus landed where it
was planned and fails when it did not.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Stimulus
     - Checks besides the model
   * - ``core_rate``
     - Core 0 alone is subscribed to 33 slots and has no credit. One-event
       batches on all of them leave it a staged record and 32 queued ones,
       and with the stream idle a ``CREDIT`` write of 32 completes in cycle
       C. Then 32 more records are queued and 1,000 credits arrive under 400
       two-event batches at full rate on the same slots.
     - Beat k (k = 0 to 31) valid in cycle C + 3 + 2k exactly, in queue
       order with ``RESYNC``, and no further beat. Under the stream, no two
       beats of core 0 in consecutive cycles, and the credit balance.
   * - ``cfg_at_grant``
     - Kernel weights and books make d_0 to d_4 distinct, and each ``CFG``
       write moves core 0's ``J`` on by two. The write is swept from 0 to 20
       cycles after the closing handshake of a one-event batch for the idle
       core, and from 4 cycles before to 10 cycles after ``i_m_tready`` rises
       under a full output buffer with a fifth record staged.
     - ``D`` of every beat is d_J with the ``J`` of the last ``CFG`` write
       completed before the grant cycle seen on ``o_arb_grant``. In each
       variant the write must land in the grant cycle and in the cycle
       before it at least once, and the test prints ``CFG_AT_GRANT`` with
       both counts. Exactly four grants while ``i_m_tready`` is low.
   * - ``split_seq``
     - 129 slots, each subscribed by one core. A 65-slot batch with an
       unmapped event right before the 65th slot, one in which the last
       mapped event touches an early slot again before three unmapped events
       and a closing 65th slot, and a 129-slot batch with two splits behind
       unmapped events and an unmapped closing event.
     - One beat per job at its core, with the sequence number that the test
       works out from the split rule, ``SPLITS`` and ``UNMAPPED``.
   * - ``split_write``
     - Core 3 is subscribed to 16 of the first 64 slots and to the 65th. Its
       ``INTEREST`` write completes in the handshake cycle of the event that
       touches the 65th slot, once from zero to all ones and once back.
     - The write and the handshake in the same cycle, then 17 beats with the
       split rule's sequence numbers after the first write and none after
       the second.

Unit testbenches
----------------

Three units also have a testbench of their own, each self-checking against
its own reference and run by ``make test``. The kernel and queue manager
pages describe theirs in more detail.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Testbench
     - Tests
     - Checks
   * - ``dv/unit/kernel``
     - ``kernel_unit``
     - The factorized kernel against the direct form on random and extreme
       levels and weights, including saturation.
   * - ``dv/unit/queue_mgr``
     - ``qm_unit_1``, ``qm_unit_2``, ``qm_unit_long``,
       ``qm_unit_random_init``
     - Every record of all eight cores against a model of the per-core
       record rules, directed corner cases, marker credits, and the
       per-cycle properties of ``qm_props.sv`` that the proofs also check.
   * - ``dv/unit/counters``
     - ``counters_unit_1``, ``counters_unit_2``, ``counters_unit_long``
     - Every counter read against cycle-exact reference counts, with events
       at their highest rates, reads in the cycle of a flush of the same
       counter, resets in traffic and counts past 0xFFFF_FFFF loaded into the
       counter memory model.

Cover points
------------

The corner cases of the test plan are also written as cover points, so that a
change to a test or to the design that keeps a test from reaching its case
shows up. An event inside a unit is a ``cover property`` among the assertions
at the end of that unit's module. An event seen at the ports or in the
reference model is a ``cover property`` of the testbench module
``tio_tb_cover``, which ``tb`` instantiates next to the block. The file
``dv/coverage/cover_points.txt`` lists the names that the top-level tests must
hit.

``make coverage`` builds ``tb`` in Verilator with ``--coverage-user``, runs
every top-level test of the test list, merges the runs that pass and prints
each cover point with the number of cycles in which it held. It fails when a
listed name has a count of zero, and also when the name does not occur in the
build at all, for example after a cover property was renamed.

The same runs measure line and branch coverage of every SystemVerilog file
that ``tb`` compiles from ``rtl/``, packages included. Lines and branches
must each reach 90 % over all these files. Verilator gives no scope to a
package that holds only parameters, types and functions, and then drops the
coverage points of its functions. The build therefore makes parameters public
(``--public-params``), which gives every package a scope. ``tio_pkg`` holds
only types and constants and has no coverage point.

What is left out is listed with its reason in
``dv/coverage/exclusions.txt``, one entry a line. An entry names a line, a
range of lines, a function or a whole file or folder (``all``). An entry that
matches no coverage point is stale and fails the target.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Lines
     - Reason
   * - Seven functions of ``tio_ram_1r1w``, three of ``tio_mult`` and two of
       ``tio_ram_pkg``
     - Constant functions, which run only during elaboration.
   * - ``rtl/ram/models/``
     - Simulation models of the memory macros. The macros are placed as hard
       macros, and the models are not synthesized.

Verilator 5.052 limits how the points can be written. A covergroup's
``get_coverage()`` returns 0 and ``binsof`` is ignored, so a covergroup may
use plain bins and crosses only. A cover property inside a generate loop is
reported once for all iterations under a mangled name, so we OR the
iterations into one signal and cover that outside the loop, as
``tio_egress`` does for aging.

.. list-table::
   :header-rows: 1
   :widths: 27 15 40 18

   * - Cover point
     - Module
     - Event
     - Reached by
   * - ``c_insert0_update15_batch``
     - ``tio_tb_cover``
     - An insert at level 0 and an update at level 15 on the same instrument
       and side, in either order, accepted in one batch.
     - ``insert0_update15``
   * - ``c_back_to_back_row``
     - ``tio_shadow``
     - A mapped beat takes its own side's row from the beat one cycle ahead,
       which writes that row in this beat's read cycle.
     - ``back_to_back``
   * - ``c_conflate_on_dequeue``
     - ``tio_queue_mgr``
     - A job conflates into a record in the cycle in which the record leaves
       the queue.
     - ``grant_commit_same_slot``, ``cores_random``, ``remap_cases``
   * - ``c_drop_with_enqueue``
     - ``tio_queue_mgr``
     - A new record enqueues in the cycle that drops the oldest one.
     - ``drops``, ``cores_random``, ``output_buffer``
   * - ``c_reset_mid_batch_rings_full``
     - ``tio_tb_cover``
     - ``i_rst_n`` falls while a batch is open and every core holds 32 queued
       records and a staged one (see below).
     - ``reset_rings_full``
   * - ``c_op_update``, ``c_op_insert``, ``c_op_delete``, ``c_op_resync``
     - ``tio_shadow``
     - A mapped beat with each opcode.
     - ``opcodes``
   * - ``c_insert_level15``, ``c_delete_level15``
     - ``tio_shadow``
     - A mapped insert or delete at level 15.
     - ``opcodes``
   * - ``c_split_65th_slot``
     - ``tio_coalescer``
     - A mapped beat touches a 65th slot and splits its batch.
     - ``multi_slot``, ``reset_full``
   * - ``c_remap_new``
     - ``tio_remap``
     - map(B, s) with s free and B unmapped, seen when the call's own word is
       written. The five remap points are all taken in that cycle.
     - Every test that maps
   * - ``c_remap_replace``
     - ``tio_remap``
     - map(B, s) with s held by another instrument.
     - ``remap_cases``, ``remap_back_to_back``
   * - ``c_remap_move``
     - ``tio_remap``
     - map(B, s) with B in another slot.
     - ``remap_move``, ``remap_cases``
   * - ``c_remap_kset_only``
     - ``tio_remap``
     - map(B, s) with B already in s.
     - ``remap_cases``
   * - ``c_remap_unmap``
     - ``tio_remap``
     - unmap(B) with B mapped.
     - ``remap_cases``, ``unmapped``
   * - ``c_remap_retry_new``, ``c_remap_retry_old``
     - ``tio_remap``
     - A fresh write-back holds the forward map's write port while the engine
       is in ``WRITE_NEW`` or in ``WRITE_OLD`` with a word to write, so the
       engine retries in the next cycle.
     - ``remap_retry``
   * - ``c_marker_and_job_same_slot``
     - ``tio_queue_mgr``
     - A marker and a job on one slot in the same period, where the marker's
       state overrides the job's.
     - ``remap_cases``, ``remap_back_to_back``, ``remap_full_queue``
   * - ``c_age_promote_0to1``, ``c_age_promote_1to2``,
       ``c_age_promote_2to3``
     - ``tio_egress``
     - A core that requested without a grant moves up one effective priority
       level with ``PRIO`` unchanged.
     - ``arbitration``
   * - ``c_credit_saturate``
     - ``tio_egress``
     - A credit sum above 65,535 saturates.
     - ``arbitration``, ``reset_full``
   * - ``c_out_buffer_full_stalled``
     - ``tio_egress``
     - Four beats in the output buffer with ``i_m_tready`` low.
     - ``output_buffer``
   * - ``c_direct_load``
     - ``tio_queue_mgr``
     - A hitting job loads the staged record directly.
     - ``latency`` and most other tests
   * - ``c_latency_even``, ``c_latency_odd``
     - ``tio_tb_cover``
     - A one-event batch whose beat (same ``INSTR`` and ``SEQ``) leaves within
       16 cycles of the closing handshake, with the handshake in an even or
       an odd cycle counted from the first cycle out of reset.
     - ``latency``
   * - ``c_counter_read_at_flush``
     - ``tio_counters``
     - A counter read in the cycle in which pending counter events are added
       to it.
     - ``counters_traffic``
   * - ``c_marker_credit_stall``
     - ``tio_coalescer_drain``
     - The drain holds a marker back for lack of marker credit.
     - ``remap_burst``, ``remap_mix``
   * - ``c_job_stages_head``
     - ``tio_qm_lane``
     - A job on the slot at the head of a queue, with nothing staged, stages
       the record that it folds into.
     - ``head_stream`` and most tests with several jobs on one slot
   * - ``c_marker_gap``
     - ``tio_queue_mgr``
     - A marker that waited 16 cycles asks the drain for a gap in the job
       stream.
     - ``marker_drops``
   * - ``c_marker_space_wait``
     - ``tio_remap``
     - A beat of markers alone waits for the ring space that an event would
       need.
     - ``map_ring_full``

Staging in the other phase of the two-cycle schedule alone takes 17 or 18
cycles, so a beat within 16 cycles of a one-event batch went through the
direct load, which is why the two latency points stand for that path in both
phases.

For ``c_reset_mid_batch_rings_full`` the testbench asks the model for each
core's count of records that may be pending, staged one included
(``tio_model_pending()``), in every cycle out of reset. A core counts as full
when that count is at least 33 and the core has had no grant since the count
was last zero. The count keeps records that a possible drop may have removed,
so without the grant rule a queue drained after an overflow could still count
as full. The point is taken in the first reset cycle, from the values of the
cycle before.

The queue manager has four more points that ``make coverage`` requires:
``c_drop_write_bypass`` (a job reads the row of a record that was dropped in
the cycle before, while the drop is written), ``c_ring_full_push`` (a new
record for a full queue), ``c_dead_place_at_head`` (a new record for a full
queue whose head place was left by a discarded record, which leaves without a
drop) and ``c_marker_back_to_back`` (markers in consecutive cycles). The
``cores_random`` and ``remap_mix`` tests reach the first two, ``remap_mix``
and ``remap_full_queue`` the third, and ``remap_burst`` and ``remap_mix`` the
fourth. The drain's ``c_marker_back_to_back`` has the same name, so the
required name is taken as hit when either is.

Mutants
-------

``make mutants`` checks that the tests notice small faults in the RTL. The
faults are deliberate test bugs. They are applied only to a copy of the RTL
and are never a switch in the design. Each row of ``dv/mutants/table.csv``
holds one fault as the old and the new text of one line, with the unit, the
operator and the test that should catch it. The runner in ``tools/`` copies the project, changes that line in the copy and
runs the test in the event-driven simulator. A failing test is a kill, whether
the model, a check of the test, an assertion or the cycle watchdog reports it.
A build error or a wall-clock time-out is not. Every named test must first pass
on the unchanged copy. ``MUTANTS="M001 M016"`` runs part of the table, and the
run writes ``results.csv`` next to the copies.

The rows are drawn by ``scripts/draw_mutants.py``. A unit is a module that
``tio_obt`` instantiates, together with the modules below it, so the eight
units match the block diagram. Simulation-only checks, declarations and
functions that only size the logic are left out. A line counts as control
when it decides something (``if``, ``case``, a comparison or a logical
operator) or drives a one-bit signal, a handshake, a state, a pointer or a
counter, and as datapath otherwise. Each unit's two groups are shuffled with
``shuf`` from a stream fixed by the seed. Control rows are taken one unit at a
time in a shuffled unit order, and datapath rows carry on with the same
rotation, so every unit has a share and half of the rows are control. A line
gets the first of these operators that applies, starting at one that turns
with the row number: swap ``==`` and ``!=``, swap ``&&`` and ``||``, invert an
``if``, off by one (a relational operator or a ``+ 1``), flip a constant bit,
drop a term, swap ``+`` and ``-``.

The table is committed before any run. A row leaves it only when its line no
longer builds or is gone, and later draws only add rows. The runner follows a
line that moved as long as its old text occurs exactly once in the file. Where
the text occurs more than once, the line number in the table must be right,
so it is updated whenever the RTL above the line changes.

The first draw (``--count 30 --seed 1``) gave M001 to M030. Two rows have
left the table since, each with a replacement drawn in the same unit and
group, and a third draw added one more row.

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Row
     - Why it left
     - Replacement
   * - M020
     - The forward map entries were rewritten and its line was gone.
     - M032 (``--count 2 --seed 2 --units ingress queue_mgr --kind data``)
   * - M025
     - The subscription write path was rewritten and its line was gone.
     - M031, from the same draw as M032

When the queue manager's lane was rewritten, the tail pointer sum of M031
stayed, with one space less of alignment, so its row keeps the same fault
with the old text respaced. It had been taken for gone at first, and a draw
(``--count 1 --seed 3 --units queue_mgr --kind data``) added M033 in its
place. M033 stays, so the table holds 31 rows. After the lane, the register
unit and the drain were restructured, twelve rows stood at other lines and
were given their new line numbers, with the old and new text unchanged. The
text of M003 (``if (o_kset_wr_valid)``) now occurs twice in the register
unit, and its row points at the one that updates the kernel command register,
as before. Its line number moved once more when the credit outputs of the
register unit became registers. Every test named in the table is
still in the test list.

A survivor gets a test that kills it, an equivalence proof, or one of at most
two waivers with a reason. For an equivalent mutant the test column reads
``eqy`` and ``dv/mutants/proofs/<id>.eqy`` proves the changed module equal to
the original, reading the original as ``gold/`` and the copy as ``gate/``.
The signal that the fault changes is left unmatched, so the proof compares
everything that uses it. Since the counters left the register unit, the M019
proof also reads the counter block and the memory wrapper. The register-file
macros are black boxes on both sides, and the wrapper's range checks are left
out. To make sure the proof still sees the offset, we changed the mutant to
subtract 4 instead of 0x1000, and that version failed on ``o_rmap_slot``.

The first run killed 24 of the 30 rows. Each of the six survivors was then run
against every test of the list. After the restructuring one row that had been
killed survived, and it was run against every test in the same way.

.. list-table::
   :header-rows: 1
   :widths: 10 40 50

   * - Row
     - Fault
     - Outcome
   * - M006
     - The matcher's marker valid resets to 1.
     - In the first cycle after reset the matcher passes on whatever marker
       the drain's sequence memory last read. ``reset_traffic`` killed it
       before the restructuring and no longer does. From a random start the
       stale marker has random valid bits, so the queue manager takes a
       marker and later frees a bank entry that the drain never sent. The
       drain's credit assertion reports the extra free.
       ``smoke_random_init`` kills it (also ``random_init``), and
       ``reset_after_marker`` kills it from a fixed start state.
   * - M013
     - The shadow writes back a row for an unmapped beat.
     - The beat writes the row that its map entry names (slot 0 for an empty
       entry), and only a later event of that slot shows it. ``unmapped``
       does not get there, ``reset_full`` kills it (also ``random_system`` and
       ``throughput``).
   * - M016, M024
     - The arbiter's top level defaults to 3 instead of 0, and a level's
       pick drops the pointer term.
     - M016 was proved equivalent. Both rows left the table when release
       1.0.1 rewrote the arbiter's order of the cores and their lines went,
       and M034 and M035 were drawn for the egress in their place
       (``--count 2 --seed 4 --units egress --kind data``). ``smoke`` and
       ``output_buffer`` kill them.
   * - M019
     - The ``RMAP`` offset no longer subtracts the base address.
     - Equivalent. The base 0x1000 has no bit in the slot index field (bits
       10 to 2).
   * - M025
     - The subscription memory's write data is all ones in a job cycle.
     - Equivalent, since the memory never writes in a job cycle. The proof
       passed once, and then the row left the table with its line.
   * - M028
     - The remap engine's wait count runs down instead of up.
     - The engine asks for a bubble after two waiting cycles instead of 64,
       and ``o_s_tready`` falls. ``remap_back_to_back`` kills it (also
       ``throughput``).
   * - M030
     - The descriptor allocation register resets to 3.
     - Waived. The descriptor count stays three too high, so an overloaded
       input stalls at 146 open batch descriptors instead of 149. Traffic
       within the rate rule keeps at most 17 open in ``throughput``, and the
       interface specification leaves the stall point free (section Errors
       and limits).

With the table as committed, ``make mutants`` gives these results.

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Result
     - Rows
     - Rows by id
   * - Killed by the named test
     - 29
     - All other rows
   * - Proved equivalent
     - 1
     - M019
   * - Waived
     - 1
     - M030
   * - Survived
     - 0
     -

The run of release 1.0.1 took 235 s of wall time with eight jobs in a clean
continuous integration run, and no mutant showed a fault in the design.
