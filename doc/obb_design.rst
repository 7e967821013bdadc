Tioga-OBB design
================

The builder is one pipeline of slots on one clock. The ingress starts a slot
every two cycles, and each slot walks through the order table and the level
book at fixed offsets, so that every large memory can be a one-port macro
that reads in the slot's first cycle and writes three cycles later. The
external behaviour is in the Tioga-OBB interface specification. This page
gives the units, what passes between them and when, and the rules each unit
keeps so that the others can rely on it.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Rate
     - Holds
   * - Ingress and slot scheduler
     - ``tio_obb_ingress``
     - 1 message a cycle in, 1 slot per 2 cycles out
     - input buffer, decode and checks, slot expansion, maintenance slots,
       output credits, memory sweep counter
   * - Order table
     - ``tio_obb_orders``
     - 1 slot per 2 cycles
     - two bucket banks, epoch table, clear list, sweep, order window
   * - Level book
     - ``tio_obb_levels``
     - 1 operation per 2 cycles
     - side rows, instrument headers, rank and shift logic, events, book
       window copy
   * - Egress
     - ``tio_obb_egress``
     - 1 event per cycle
     - event FIFO, packet-close hold register, publish serializer
   * - Registers
     - ``tio_obb_csr``
     - APB4
     - control, counters, recovery FIFO, window handshakes, interrupt

Types, widths and register addresses are in ``tio_obb_pkg``. The large
memories sit behind ``tio_ram_1rw_tiles``, which splits an array into tiles
of 256 words (or more) with their own enable, write enable and address, each
tile built from the PDK's one-port macros.

Why every MODIFY takes two slots
--------------------------------

A MODIFY with a new price makes two level operations, a remove and an add,
and the level book needs a slot for each. Only the order table knows whether
the price changed, and it knows it two cycles after the slot started, too
late for the ingress to decide the next slot. So the ingress gives every
MODIFY a MODIFY slot and a MOVE slot. When the price is unchanged the MOVE
slot makes no level operation.

Slot schedule
-------------

Out of the memory sweep the ingress raises ``o_slot_valid`` every second
cycle, with a message slot when one can go and a maintenance slot
(``SLOT_MAINT``) otherwise. Cycle S below is the cycle in which
``o_slot_valid`` is high.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Order table
     - Level book
   * - S
     - hash the id, read both buckets and the epoch word
     -
   * - S+1
     - forward from the write of the slot before, compare 16 tags, judge
       the ways, take the found way and the valid and key words
     -
   * - S+2
     - pick the way, build the new valid and key words and the changed way,
       form the level operation
     -
   * - S+3
     - write the changed words and way back, ``o_op_valid``
     - read the side row and the header
   * - S+4
     -
     - forward from the write of the operation before, rank by 32 compares
   * - S+5
     -
     - apply the change, form the event and the header
   * - S+6
     -
     - write the row and header back, ``o_res_valid``

A slot reads in cycle S and writes in S+3. The next slot reads in S+2, before
that write, so each unit forwards the written word to the next slot when both
address the same bucket, epoch word, row or header (one-back forwarding). The
slot after that reads in S+4 and sees the memory. Slots must therefore start
an even number of cycles apart, which the fixed cadence gives. The top level
asserts both offsets (``OP_OFFSET``, ``RESULT_OFFSET``).

The latency budget is then: handshake in cycle 0, decoded in 1, slot in 2 or
3, result in 8 or 9, event on the output one or two cycles later, against the
14 that the specification allows.

Interfaces between units
------------------------

Ingress to order table
~~~~~~~~~~~~~~~~~~~~~~

``o_slot`` (``slot_t``) is valid with ``o_slot_valid``. The ingress keeps
these rules:

* ADD, REDUCE, DELETE and CLEAR take one slot with ``op_last`` set. A MODIFY
  takes a MODIFY slot and then a MOVE slot, a PUBLISH a PUBLISH slot with
  ``side`` bid and then one with ``side`` ask; only the second has
  ``op_last``. ``last`` copies ``i_s_tlast`` onto the slot with ``op_last``.
  Both slots of a pair carry every field of the message.
* A CLEAR_ALL takes a CLOSE slot, and a malformed message with
  ``i_s_tlast`` takes a CLOSE slot. A malformed message without it takes no
  slot.
* A CLEAR starts only in a cycle in which ``i_clear_ok`` is high for
  ``o_clear_instr``, which the ingress sets to the instrument of the message
  at the head of its buffer.
* A message slot starts only while the ingress holds a credit. It starts with
  ``EGRESS_CREDITS``, takes one for every slot other than ``SLOT_MAINT``,
  and gets back the number that ``i_credit`` gives (0 to 2) every cycle.
* A PUBLISH starts only when no earlier PUBLISH is in flight: from its first
  slot until ``i_pub_done``.
* While a window request (``i_book_req``, ``i_order_req``) or ``i_sweep_req``
  waits, at least one slot in every ``MAINT_INTERVAL`` is a maintenance
  slot. A maintenance slot carries every window request that waits, with
  ``book`` and ``instr``, ``side``, and ``order`` and ``order_id`` set, and
  the ingress pulses ``o_book_issued`` or ``o_order_issued`` in the same
  cycle. The one exception is an order request while a CLEAR waits, which
  gives its slot to the sweep for up to 56 cycles (see the ingress page). Maintenance slots need no credit, so they go on while the output
  stalls.

Memory sweep
~~~~~~~~~~~~

After reset, and for a CLEAR_ALL, the ingress raises ``o_init_valid`` for
``INIT_DEPTH`` cycles with ``o_init_addr`` counting 0 to ``INIT_DEPTH`` - 1,
one a cycle, and ``o_init_busy`` for as long. No slot starts meanwhile. Every
unit writes its reset value into each of its memory words whose address is
below its own depth. A CLEAR_ALL first waits until its CLOSE slot has passed
the level book (``RESULT_OFFSET`` + 1 cycles after it started), then pulses
``o_flush`` in the first sweep cycle. The flush empties the order table's
clear list and sweep state and the recovery FIFO, which a reset clears by
itself.

Order table to level book
~~~~~~~~~~~~~~~~~~~~~~~~~

Every slot gives one ``op_t`` with ``o_op_valid`` exactly ``OP_OFFSET``
cycles later. ``last``, ``op_last``, ``instr`` and ``seq`` are the slot's.

.. list-table::
   :header-rows: 1

   * - Slot
     - Operation
   * - MAINT
     - ``OP_MAINT``, with ``book``, ``instr`` and ``side`` copied for a book
       window copy
   * - ADD that inserts
     - ``OP_LEVEL``: ``price``, ``qty_delta`` = +QTY, ``count_delta`` = +1
   * - MODIFY, same price
     - ``OP_LEVEL``: order's price, QTY - q, 0
   * - MODIFY, new price
     - ``OP_LEVEL``: old price, -q, -1
   * - MOVE after a new price
     - ``OP_LEVEL``: new price, +QTY, +1
   * - MOVE otherwise
     - ``OP_NONE`` with the order's side when the MODIFY found it
   * - REDUCE, DELETE
     - ``OP_LEVEL`` as in the specification's message rules
   * - any slot that fails in the table
     - ``OP_MARK``
   * - CLEAR
     - ``OP_CLEAR``
   * - PUBLISH
     - ``OP_PUBLISH`` with the slot's side
   * - CLOSE
     - ``OP_CLOSE``, which belongs to no instrument

``side`` is the order's side for MODIFY, MOVE, REDUCE and DELETE, the
message's for ADD and PUBLISH. The MOVE slot learns from the MODIFY slot,
by one-back forwarding inside the order table, whether the order was found,
its side and whether its price changed.

Level book to egress
~~~~~~~~~~~~~~~~~~~~

Every operation other than ``OP_MAINT`` gives one ``result_t`` with
``o_res_valid`` exactly three cycles later. The level book has already turned
the event into resync where the instrument is marked, and dropped it where
the instrument is unbuilt. ``turn`` asks the egress to turn the event that it
holds from the same message (one with ``op_last`` clear) into resync as well.
A publish result carries the side's sixteen quantities, and the egress sends
them as resync events at levels 0 to 15 with the result's ``seq``.

Egress to ingress
~~~~~~~~~~~~~~~~~

``o_credit`` returns credits as results retire: a result without an event or
publish when it arrives, any other when its last event has left the FIFO or
the hold register. The egress can store ``EGRESS_CREDITS`` results.
``o_pub_done`` pulses when the 31st event of a PUBLISH has left the
serializer. The 32nd travels with its own quantity and needs no buffer, so it
can stay held as the newest event of an open packet while the next PUBLISH
starts.

Windows and recovery
~~~~~~~~~~~~~~~~~~~~

The register unit raises ``o_book_req`` with ``o_book_instr`` and
``o_book_side`` on a ``BOOK_SEL`` write and keeps it until
``i_book_issued``. The level book fills its copy in the maintenance slot and
pulses ``o_book_done`` at S+6, and the register unit completes the write.
APB reads of the window words drive ``o_book_word`` (0 for ``BOOK_INFO``,
1 + 3k, 2 + 3k and 3 + 3k for price, quantity and count of level k), and the
level book returns ``o_book_rdata`` from its copy in the same cycle. The order
window works the same way with ``o_order_req`` and ``o_order_id``, and the
order table answers with ``o_order_done`` and ``o_order_info`` at S+3.

The level book pulses ``o_post_try`` with ``o_post_instr`` for a post, both
from registers. The register unit pushes the try when the FIFO has room in
that cycle and counts ``RECOVERY_OVERFLOW`` when it is full. ``i_post_room``
is low while the FIFO is full, and the level book uses it only to set the
instrument's posted bit, so no path runs from one unit through the other.

Counters
~~~~~~~~

Each unit pulses its counter lines (``o_msg_count``, ``o_count``,
``o_event_count``) once per counted event. The top level concatenates them in
counter index order, and the register unit adds every pulse to its counter.
The register unit raises the ``RECOVERY_OVERFLOW`` pulse itself, as above.

Order table
-----------

A bucket holds eight ways of tag, instrument, side, price, remaining
quantity, epoch and valid. A way is dead when its instrument is on the clear
list with one of the list entry's stale epochs, and live when it is valid and
not dead. The epoch table gives every instrument its current epoch, and a
CLEAR steps it and puts the instrument on the clear list with the old epoch as
its oldest stale epoch, or updates the entry that is there.

The sweep walks the bucket pairs while the list is not empty. In each slot it
reads and cleans one bucket pair in tiles that neither this slot nor the slot
before it touches, so it never reads a bucket that a message slot is about to
write back. In maintenance slots every tile is free. When the sweep has
waited for eight slots it raises ``o_sweep_req``. A list entry leaves when the
sweep has been once round since the entry's latest CLEAR. Message slots also
clear dead ways in every bucket they write back, and ADD takes dead ways as
free.

The sweep and the message slots meet on buckets and on the list, and these
rules keep them apart:

* Every slot forwards from both writes of the slot before it, the message
  write and the sweep write, because a maintenance slot's sweep step can
  read a bucket that the message slot before it writes one cycle later.
* A sweep step never uses a tile that the same slot's message or order
  window lookup reads, so a tile sees one access a cycle.
* A list entry leaves only after the write-back of its round's last step,
  and its round starts at the first sweep read that sees the entry.
* A CLEAR's list update is seen by the next slot, both by its tag compare
  and by ``o_clear_ok``, which counts a CLEAR in flight. A CLEAR that meets
  its entry's leave restarts the entry.
* For the slot's own instrument, a way whose epoch is not the current epoch
  (after forwarding) is dead, whatever the list says.

Level book
----------

A side row holds 32 levels of price, quantity (32 bits) and count (17 bits),
best first, and the header word of an instrument holds N and D of both sides
and the unbuilt, marked and posted bits. A CLEAR writes the header only: rows
beyond N are never read. The book window copy is a set of registers that a
maintenance slot with ``book`` fills from the forwarded row and header.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Words x bits
     - Unit
   * - Bucket bank 0 and 1
     - 2 x ``BUCKETS`` x 8 ways
     - order table
   * - Epoch table
     - ``INSTRUMENTS`` x 2
     - order table
   * - Side rows
     - 2 x ``INSTRUMENTS`` x 32 levels
     - level book
   * - Headers
     - ``INSTRUMENTS`` x both sides
     - level book
   * - Item buffer (register file)
     - 12 x 89
     - egress
   * - Event counters (register file)
     - 17 x 32
     - register unit
