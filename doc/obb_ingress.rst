Ingress and slot scheduler
==========================

The ingress (``tio_obb_ingress``) decides what enters the builder's slot
pipeline and when. It accepts one order message per beat on the 256-bit
stream, decodes and checks it at the port, keeps it in a two-entry input
buffer and turns it into one or two slots for the order table. It starts a
slot every second cycle. When the head message can go, the slot is the head's
next slot, and otherwise it is a maintenance slot that carries the window
requests that wait. The unit also counts output credits, holds back CLEAR and
PUBLISH messages while the order table or the egress cannot take them, and
runs the memory sweep after reset and for a CLEAR_ALL. The external rules are
in the Tioga-OBB interface specification, and the slot schedule is in the
Tioga-OBB design, section Slot schedule.

Pipeline
--------

A message goes from the port to ``o_slot`` in two or three cycles. Cycle 0 is
the handshake cycle.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 0
     - Handshake. The opcode, instrument and quantity checks are made on
       ``i_s_tdata`` and the decoded message is written into the buffer. The
       counter pulse is registered.
   * - 1
     - ``o_msg_count`` pulses. If this is a decision cycle (no slot in this
       cycle), the scheduler picks the next slot from the buffer head and
       registers it.
   * - 2 or 3
     - ``o_slot_valid`` with the message's first slot, from flops. When cycle
       1 carried a slot, the decision is made in cycle 2 and the slot starts
       in cycle 3.

Every output of the unit comes from a flop, except ``o_s_tready``, which is
the AND of ``i_rst_n`` and two flops. Nothing from the input port reaches
``o_slot`` in the same cycle, and ``i_s_tvalid`` never reaches
``o_s_tready``.

Input buffer
------------

The buffer holds two decoded messages. Entry 0 is the head, and the scheduler
only ever looks at entry 0, so that the wide slot fields come straight from
one register. A message leaves the buffer when the decision for its last slot
is made, which is one cycle before that slot starts. ``o_s_tready`` is high
when entry 1 is free, out of reset and out of the sweep. With single-slot
messages at full rate the buffer alternates between one and two entries, and
``o_s_tready`` is high every second cycle, which is enough for one slot every
two cycles.

A malformed message without ``i_s_tlast`` takes no slot and changes nothing.
We count it and drop it at the port, so it never takes a buffer entry. A
malformed message with ``i_s_tlast`` is stored as a close slot.

Decode and counters
-------------------

A message is malformed by the rules of the specification: an unknown opcode,
``INSTR`` of ``INSTRUMENTS`` or more (every opcode except CLEAR_ALL), or
``QTY`` of zero on an ADD, MODIFY or REDUCE. Every accepted message gives
exactly one pulse on ``o_msg_count``, in the cycle after its handshake, at
bit ``CNT_ADD`` to ``CNT_CLEAR_ALL`` by opcode, or at ``CNT_MALFORMED``.

The buffer keeps the kind of the first slot, a pair flag for MODIFY and
PUBLISH, a CLEAR_ALL flag, ``i_s_tlast`` and the message fields. ``INSTR`` is
kept in its low 12 bits, which is enough because a message that passes the
check has a smaller instrument.

The buffer does not keep the hash mix of the order id. The scheduler mixes
the head's id (``mix_order_id_banks``) when it registers a message slot, and
the request's id when it registers a maintenance slot, so ``order_mix``
always matches the slot's ``order_id``. Mixing at the head instead of at the
port saves the 128 flops of the mix in each buffer entry.

Slots
-----

Each message becomes the slots below. ``op_last`` is set on the last slot of
the message, and only that slot copies ``i_s_tlast`` into ``last``. Both slots
of a pair carry every field of the message, and they always start in two
consecutive slot cycles.

.. list-table::
   :header-rows: 1

   * - Message
     - Slots
     - ``side``
   * - ADD, REDUCE, DELETE, CLEAR
     - one slot of the same kind
     - the message's ``SIDE`` bit
   * - MODIFY
     - ``SLOT_MODIFY``, then ``SLOT_MOVE``
     - the message's ``SIDE`` bit, on both
   * - PUBLISH
     - ``SLOT_PUBLISH`` twice
     - bid on the first, ask on the second
   * - CLEAR_ALL
     - ``SLOT_CLOSE``, then the drain and sweep
     - the message's ``SIDE`` bit
   * - malformed with ``i_s_tlast``
     - ``SLOT_CLOSE``
     - the message's ``SIDE`` bit
   * - malformed without ``i_s_tlast``
     - none
     -

A maintenance slot (``SLOT_MAINT``) has ``book`` set with ``instr`` and
``side`` from the book request, and ``order`` set with ``order_id`` from the
order request, for every request that waits in its decision cycle. An order
request can give its slot to the order table's sweep while a CLEAR waits (see
Order lookups and the sweep), and then ``order`` stays clear. Its other
fields are zero. ``o_book_issued`` and ``o_order_issued`` pulse in the cycle
of that slot.

Scheduler
---------

Out of the sweep and the drain, every cycle without a slot is a decision
cycle, so ``o_slot_valid`` is high every second cycle. In a decision cycle
the scheduler picks, in this order:

1. the second slot of a pair whose first slot has started, without any
   further check,
2. the head message's first (or only) slot, when every check below passes,
3. a maintenance slot.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule for the head's first slot
   * - Credit
     - At least one credit, or two for a MODIFY or PUBLISH, so that the
       second slot of a pair is always covered.
   * - Maintenance
     - While ``i_book_req``, ``i_order_req`` or ``i_sweep_req`` is high,
       fewer than ``MAINT_INTERVAL`` - 1 message slots since the last
       maintenance slot, or fewer than ``MAINT_INTERVAL`` - 2 for a pair.
   * - CLEAR
     - ``i_clear_ok`` is high. ``o_clear_instr`` is the head's instrument in
       every decision cycle.
   * - PUBLISH
     - No PUBLISH in flight. A PUBLISH is in flight from the decision of its
       first slot up to and including the cycle of ``i_pub_done``.

The checks only hold back the head. Maintenance slots need no credit, so they
go on while the head waits for anything.

Credits
~~~~~~~

The credit counter starts at ``EGRESS_CREDITS`` (12) after reset. Every slot
other than ``SLOT_MAINT`` takes one credit when it is decided, and
``i_credit`` adds 0 to 2 every cycle. A CLEAR_ALL keeps the count, because the
egress keeps its results across the sweep. The decision uses the registered
count, so a credit that returns in a decision cycle is used at the next one.

Maintenance
~~~~~~~~~~~

We count the message slots since the last maintenance slot, whatever the
reason for that slot (an idle slot counts as well), and saturate the count at
``MAINT_INTERVAL`` - 1. While a request waits, a message slot may only start
if it is not the ``MAINT_INTERVAL``-th in a row. So at most 15 message slots
follow a maintenance slot, and a request that comes after a long run of
message slots gets the next slot, or the one after the second slot of a pair.
Under a stream that keeps ``i_sweep_req`` high, one slot in 16 is a
maintenance slot (a little more with pairs, which cannot straddle the
limit).

The scheduler reads the requests in its decision cycle and the issued pulse
comes in the slot cycle. The register unit must drop its request in the cycle
after the pulse, or the next maintenance slot carries it again.

Order lookups and the sweep
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An order lookup reads both banks of the order table, and the sweep may not
step on a tile that the slot reads. At ``BUCKETS`` = 256 the bank is one
tile, so a maintenance slot with a lookup never lets the sweep step, and at
the default size it blocks the sweep when the sweep stands on one of the
lookup's two tiles. While a CLEAR waits at the head (``i_clear_ok`` low), the
sweep must step in nearly every slot to keep the CLEAR's hold close to one
round, so a lookup gives up its slot for ``HELD_YIELD_CYCLES`` (56) cycles.
Every slot is then a maintenance slot, so the lookup still completes within
the 64 cycles that the specification allows. A lookup that gave way to a
waiting CLEAR takes the first slot after the CLEAR may go, ahead of the CLEAR.

The limit comes from the window bound. The write completes five cycles after
the decision of the lookup's slot, and the request rises one cycle after the
write's setup cycle. While a CLEAR waits, the next decision is two cycles
away, so a lookup that gives way at 55 cycles goes at 57 at the latest, and
the write completes within 1 + 57 + 5 = 63 cycles. While a CLEAR waits,
lookups take at most one slot in 32.

Outside a held CLEAR a lookup keeps its slot, so that every maintenance
request is served within ``MAINT_INTERVAL`` slots. The price is that the
sweep does not step in a maintenance slot whose lookup reads its tile. When
software reads the order window in a loop and every message also reads the
sweep's tile (at ``BUCKETS`` = 256, any stream of ADDs), the sweep can stand
still for as long as that lasts, and clear-list entries stay. A CLEAR that
then needs an entry to leave is held, and the rule above bounds its hold.

CLEAR
~~~~~

``i_clear_ok`` is sampled in the decision cycle, one cycle before the CLEAR
slot. The order table counts a CLEAR in flight as if it had reached the
list, so a CLEAR can follow a CLEAR in the next slot. The CLEAR leaves the
buffer at that decision, but ``o_clear_instr``
keeps its instrument through the slot cycle, so the order table sees the
CLEAR's instrument in both cycles. In the cycle after the slot,
``o_clear_instr`` moves on to the new head.

Memory sweep
------------

The sweep raises ``o_init_valid`` and ``o_init_busy`` for ``INIT_DEPTH``
cycles, with ``o_init_addr`` counting from 0 to ``INIT_DEPTH`` - 1. No slot
starts and ``o_s_tready`` is low meanwhile. In the first cycle after the
sweep, ``o_s_tready`` rises (when the buffer has room) and the scheduler
makes its first decision, so the first slot starts in the second cycle after
the sweep.

Reset puts the unit into the sweep at address 0, so the sweep runs from the
first cycle with ``i_rst_n`` high. Note that ``o_init_valid`` and
``o_init_busy`` are already high during reset from the first clock edge on,
with the address held at 0.

CLEAR_ALL
~~~~~~~~~

A CLEAR_ALL waits at the head like any message, and its close slot needs a
credit and room in the maintenance count. Because slots start in stream
order, every earlier slot has started when the close slot starts. The unit
then stops starting slots, maintenance slots included, until the close slot
has left the level book, and sweeps.

For a close slot in cycle S:

.. list-table::
   :header-rows: 1

   * - Cycle
     - What happens
   * - S
     - ``SLOT_CLOSE`` with ``last`` = the CLEAR_ALL's ``i_s_tlast``
   * - S+1 to S+6
     - No slot. The close result leaves the level book in S+6.
   * - S+7
     - ``o_flush`` pulses, ``o_init_valid`` with address 0
   * - S+7 to S+6+``INIT_DEPTH``
     - Sweep, ``o_s_tready`` low
   * - S+7+``INIT_DEPTH``
     - ``o_s_tready`` back, first decision
   * - S+8+``INIT_DEPTH``
     - First slot after the CLEAR_ALL

Messages that follow the CLEAR_ALL can be accepted until the sweep starts.
They wait in the buffer and take effect after the sweep. With the default
sizes (``INIT_DEPTH`` = 4,096) a CLEAR_ALL holds slots for 4,103 cycles.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Meaning
   * - ``i_s_tvalid``, ``o_s_tready``, ``i_s_tdata``, ``i_s_tlast``
     - in, out
     - Message stream
   * - ``o_slot_valid``, ``o_slot``
     - out
     - Slot start, every second cycle out of the sweep and the drain
   * - ``o_init_valid``, ``o_init_addr``, ``o_init_busy``
     - out
     - Memory sweep
   * - ``o_flush``
     - out
     - Pulse in the first sweep cycle of a CLEAR_ALL
   * - ``o_clear_instr``, ``i_clear_ok``
     - out, in
     - Instrument of the head message, and whether a CLEAR of it may start
   * - ``i_sweep_req``
     - in
     - The order table's sweep needs a maintenance slot
   * - ``i_credit``
     - in
     - Credits back from the egress, 0 to 2 a cycle
   * - ``i_pub_done``
     - in
     - The last event of a PUBLISH has left
   * - ``i_book_req``, ``i_book_instr``, ``i_book_side``, ``o_book_issued``
     - in, out
     - Book window request and its maintenance slot
   * - ``i_order_req``, ``i_order_id``, ``o_order_issued``
     - in, out
     - Order window request and its maintenance slot
   * - ``o_msg_count``
     - out
     - Counter pulses, ``CNT_ADD`` to ``CNT_MALFORMED``

The parameters are ``INSTRUMENTS`` (for the instrument check) and
``INIT_DEPTH`` (the sweep length, ``max(INSTRUMENTS, BUCKETS)`` at the top
level).

Assertions
----------

The module ends with checks of the rules above. The ones that the other units
rely on are:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Assertion
     - Rule
   * - ``a_slot_spacing``, ``a_slot_cadence``
     - A slot every second cycle out of the sweep and the drain
   * - ``a_no_slot_in_sweep``, ``a_no_slot_in_drain``
     - No slot from the close slot of a CLEAR_ALL to the end of its sweep
   * - ``a_move_after_modify``, ``a_move_pairs_modify``
     - ``SLOT_MOVE`` in the slot right after ``SLOT_MODIFY``, with the
       same fields
   * - ``a_publish_ask_after_bid``, ``a_publish_ask_pairs_bid``
     - The ask slot of a PUBLISH right after its bid slot
   * - ``a_single_publish``
     - No PUBLISH slot between a PUBLISH and ``i_pub_done``
   * - ``a_clear_ok``
     - ``i_clear_ok`` was high for the CLEAR's instrument in the decision
       cycle, and ``o_clear_instr`` still holds it in the slot cycle
   * - ``a_credit_bound``, ``a_credit_held``
     - No slot without a credit, and never more than ``EGRESS_CREDITS``
   * - ``a_maint_bound``
     - While a request waits, no more than ``MAINT_INTERVAL`` - 1 message
       slots in a row
   * - ``a_idle_latency``
     - On an idle unit, a message other than a CLEAR starts its first slot
       two or three cycles after its handshake
   * - ``a_flush_after_close``
     - ``o_flush`` comes ``RESULT_OFFSET`` + 1 cycles after a close slot, in
       the first sweep cycle
   * - ``a_book_req_held``, ``a_order_req_held``
     - A window request and its fields stay until its issued pulse
   * - ``a_lookup_bound``
     - Fewer than ``MAINT_INTERVAL`` message slots pass a waiting order
       lookup
   * - ``a_lookup_after_clear``
     - A lookup held back by a waiting CLEAR takes the first slot after the
       CLEAR may go
