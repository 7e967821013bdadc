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
event stream, a completed APB transfer, a handshake on the delivery stream and
the four ``o_arb_`` outputs. The model checks every beat, read value,
``PSLVERR`` and arbitration decision as they happen and prints an ``ERROR``
line on a mismatch.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Component
     - Function
   * - ``apb_master``
     - APB4 transfers without idle cycles between them, plus the register
       sequences of the interface specification (section Register
       sequences): map, unmap, kernel, subscribe and credit. ``PPROT`` and
       the unused write data are random.
   * - ``event_driver``
     - Level events from a queue. Each event can be preceded by random idle
       cycles, or none for full rate. Idle cycles carry random ``TDATA`` and
       ``TLAST``.
   * - ``beat_sink``
     - Drives ``i_m_tready``, always high or high with a set probability in
       each cycle.
   * - monitor
     - Model calls, a log of delivered beats and closing handshakes, and a
       check that ``o_s_tready`` stays high where a test asks for it.
   * - watchdog
     - Ends the test with an ``ERROR`` line once the test's cycle limit is
       reached. This is how a hang shows up.

The tests live in ``tio_tb_test_pkg``, one class per test, and ``+TEST=<name>``
selects one. A test ends by giving every core 2,048 credits and waiting until
the model owes no beat. It then reports the end to the model and prints
``TEST PASSED`` only when the model found no error, the testbench found none,
and both the model's check count and the number of delivered beats reach the
test's minimum. Any other ending prints ``ERROR`` and stops with a fatal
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
   * - ``a_beat_known``, ``a_controls_known``, ``a_apb_response_known``
     - No unknown bits on a beat, on the handshake and ``o_arb_`` outputs out
       of reset, or on a completed APB response.
   * - ``a_reset_idle``
     - ``o_s_tready``, ``o_m_tvalid`` and ``o_pready`` are low while
       ``i_rst_n`` is low.
   * - ``a_apb_access``
     - The testbench keeps a transfer stable until ``PREADY``.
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
       random interest mask, ``J``, priority and threshold. 2,000 random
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
     - Every ``PSLVERR`` case of the interface specification (section
       Registers): a map call during the reset sweep and while a call waits
       for an open batch, undefined and unaligned addresses, read-only
       registers, partial strobes and ``J`` above 4.
     - ``PSLVERR`` on every refused access and the registers unchanged
       afterwards. The waiting call applies at the closing event and the
       refused one never does.

``smoke`` is also run with the block's registers and memories starting at
random values.

Not covered yet: more than one core (arbitration, priorities and aging,
credit overflow), remapping while events flow, configuration writes during
traffic, queue drops with several cores, and reset in the middle of traffic.
