Builder egress
==============

The egress (``tio_obb_egress``) turns the level book's results into the
builder's level event stream. Results arrive in message order, at most one
every two cycles, and each can carry one event, one side of a publish, the end
of a packet, or nothing at all. The newest event of a packet waits in a hold
register, because only the packet's next result can tell whether it closes the
packet. Events that are settled move into a FIFO in a register-file macro, and
the FIFO's head feeds the output register that drives the stream port. A publish travels through
the FIFO as one entry and is spread into sixteen events at the head. The
stream rules are in the Tioga-OBB interface specification, section Level
events, and the unit's place in the pipeline is in the Tioga-OBB design,
section Level book to egress.

Results and items
-----------------

We call whatever the egress keeps for one result an item: one event, or one
side of a publish. An item holds the event fields, ``last`` and the ``SEQ`` of
its final event. For a plain event that is the event's own ``SEQ``. A publish
item also keeps the quantity of its level 15, and its other fifteen events
take their quantities and ``SEQ`` from separate registers, as explained under
Publish below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Result
     - What the egress does
   * - ``event_valid``
     - The held item leaves for the FIFO, and the new event becomes the held
       item.
   * - ``publish``
     - The same, with a publish item. The side's sixteen quantities go into
       the publish buffer of that side.
   * - ``last`` with an event or a publish
     - The new item closes its packet. It goes straight to the FIFO with
       ``last`` set if nothing is held, and otherwise it is held for one
       cycle while the older item leaves.
   * - ``last`` without an event
     - The held item leaves with ``last`` set and this result's ``SEQ``. If
       nothing is held the packet had no event, and nothing is sent.
   * - ``turn``
     - The held item becomes resync, if it came from a result of the same
       message with ``op_last`` clear.
   * - none of these
     - Nothing changes.

A result without an event or a publish retires as it arrives. Every other
result retires when the last event of its item is taken on the stream.

Hold register
-------------

The hold register keeps one item and two flags: ``hold_open_r``, set when
the item came from a result with ``op_last`` clear, and the item's own
``last``. ``hold_open_r`` drops at the next result with ``op_last`` set, even
when that result leaves the item held, so a ``turn`` can only reach the event
of the message in progress. A ``turn`` on the same result as a new event is
applied to the held item before it leaves.

Take a MODIFY whose remove step deletes level 3 and whose add step marks the
instrument by exhaustion. The MODIFY result brings delete 3, which is held
with ``hold_open_r`` set. The MOVE result brings the add step's event as
resync, with ``turn`` set. The delete is turned into resync 3 and leaves, and
the add step's event is held in its place. If the MOVE result has no event,
the turned delete stays held until the packet's next event or its end.

Now take a packet of an ADD that makes insert 0 (``SEQ`` 100) followed by a
DELETE with ``i_s_tlast`` that finds no order (``SEQ`` 101). The insert is
held. The DELETE's result has ``last`` and no event, so the insert leaves with
``o_m_tlast`` and ``SEQ`` 101.

Once an item with ``last`` is held it always leaves in the next cycle, which
holds no result.

FIFO and output register
------------------------

The FIFO holds ``EGRESS_CREDITS`` (12) items, with a read and a write pointer
and a fill count. The items are kept in a memory with one read and one write
port (``u_fifo``, two 32x46 register-file macros side by side for the 89 bits
of an item), and the oldest item is kept ready at the FIFO head, so that it
can leave in the cycle after it was pushed. The output register holds one
event, its ``SEQ`` and ``TLAST``, and a flag that says whether the event is
the final one of its item. ``o_m_tdata`` is assembled from these
flops with every unlisted bit at zero, and ``o_m_tlast`` is a flop.
``o_m_tvalid`` is its flop ANDed with ``i_rst_n``, so it is low from the first
cycle of a reset.

The output register loads whenever it is empty or its event is taken, so one
event can leave every cycle while ``i_m_tready`` is high. Its source is the
FIFO's head. When the FIFO is empty, an event item that is pushed in the same
cycle is loaded straight into the output register instead of into the FIFO.
Publish items go through the FIFO, except that a held publish item sends its
first fifteen events from the hold register while the FIFO is empty (see
Publish).

FIFO head
~~~~~~~~~

The memory has a read latency of one cycle, and a read of the address being
written in the same cycle returns undefined data. We therefore write every
pushed item to the memory and take the head from one of two places, chosen by
``head_read_r``:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Cycle of the push or pop
     - Next head
   * - Push into an empty FIFO, or push while the only item pops
     - The pushed item, loaded into ``head_r``
   * - Pop with two or more items
     - The item behind the head, read from the memory in the pop cycle and
       held on the memory's read data until the next read
   * - Anything else
     - Unchanged

The item that a pop reads was written at least one cycle before, and the
write of the same cycle, if any, goes to the place after the last item, so
the read never meets the write. For example, with three items at places 4, 5
and 6 and a push into place 7, a pop reads place 5 while place 7 is written.
The item at the head is also in the memory, but that copy is never read.

Latency
~~~~~~~

With the hold register and the FIFO empty and the output ready, a result that
brings an event with ``last`` in cycle r puts its beat on the port in cycle
r+1. When an older event is held, the closing event waits one cycle in the hold
register and is on the port in cycle r+2. With results in cycle 8 or 9 after
the message handshake, the closing beat leaves by cycle 11, against 14 in the
specification.

Publish
-------

A PUBLISH gives two results, bid then ask, two cycles apart. Each one's
sixteen quantities are written into a buffer of its side (``pub_qty_r``, 2 x
16 x 20 bits), and its ``SEQ`` into ``pub_seq_r``. At the FIFO head a publish
item feeds one event per cycle into the output register. The event is resync,
with the item's side and instrument, level ``pub_level_r`` and the quantity of
that level from the side's buffer. ``pub_level_r`` counts 0 to 15, and the
item leaves the FIFO with level 15. The instrument and side come from the
result's ``event_data``.

Levels 0 to 14 carry ``pub_seq_r``. Level 15 carries the quantity and the
``SEQ`` kept in the item. Its ``SEQ`` is the publish's unless a later result
without an event closed the packet on it. Only one PUBLISH is in flight at a
time (the ingress waits for ``o_pub_done``), so one buffer per side and one
``SEQ`` register are enough. The bid side may still be sending when the ask
result arrives, which is why the sides have separate buffers.

Level 15 of the ask side is the newest event of the PUBLISH, so the packet
rule can hold it until the packet's next event, and that event may come from
the next PUBLISH. The ingress must therefore be free to start that PUBLISH
while level 15 is still held. Two things make this work. While the FIFO is
empty, a held publish item sends levels 0 to 14 straight from the hold
register (``pub_level_r`` then stops at 15 until the item is released). And
``o_pub_done`` pulses in the cycle after the ask side's level 14 moves to the
output register, which is the last read of the publish buffers and of
``pub_seq_r``. For example, a packet of two PUBLISHes sends the first one's
bid side and ask levels 0 to 14, pulses ``o_pub_done``, and sends the first
ask level 15 only when the second PUBLISH's bid result releases it.

Credits
-------

``o_credit`` is a register that gives back 0, 1 or 2 credits each cycle: one
for a result that arrived without an event or a publish, and one for an item
whose final event was taken. Both count in the cycle after the fact.

The ingress starts with ``EGRESS_CREDITS`` and takes one for every message
slot, so no more than 12 results are ever between the ingress and their
credit's return. Every item in the egress is one of them, held, in the FIFO,
or as the final event in the output register. The FIFO therefore never needs
more than 12 places. All twelve are used when the sink stalls on an early
event of a publish item, which stays at the FIFO head until its level 15 has
moved to the output register.

``o_event_count`` pulses in the cycle after each handshake on the stream.

Reset
-----

The hold, FIFO and output control flops, ``head_read_r``, the publish level
and the credit, publish end and event count outputs are reset. The item
payloads (the hold register, ``head_r`` and the memory), the publish buffers
and the output event fields are not, because they are only read behind a
valid flag or a fill count. Results and events in the unit at the
reset are lost, as the specification says.

Size and timing
---------------

In the builder's synthesis at the default sizes (``make synth``) the egress
takes 3,648 standard cells and two ``fakeregfile_32x46`` macros, which hold
the item FIFO side by side. Before the FIFO moved into the register file it
took 7,170 cells, most of them the 12 x 89 FIFO flops and their selects. The
registers left are mostly the publish buffers. Level 15 of each buffer is
never read, because it travels in the item, and synthesis removes it. The
worst paths run from ``i_res`` through the hold decision to the FIFO head and
write data, so they meet the clock as long as the level book drives its
result from flops.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 34 8 58

   * - Port
     - Dir
     - Meaning
   * - ``i_res_valid``, ``i_res``
     - in
     - Result of a message slot, at most one every two cycles
   * - ``o_m_tvalid`` ... ``o_m_tlast``
     -
     - Level event stream, see the specification's section Level events
   * - ``o_credit``
     - out
     - Credits given back to the ingress, 0 to 2 per cycle
   * - ``o_pub_done``
     - out
     - Pulse when the 31st event of a PUBLISH has moved to the output
       register
   * - ``o_event_count``
     - out
     - Pulse per event taken, for the ``EVENTS`` counter

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Reset
     - Meaning
   * - ``hold_valid_r``, ``hold_open_r``
     - 1, 1
     - 0
     - An item is held, and it belongs to the message in progress
   * - ``hold_r``
     - 89
     - none
     - Held item
   * - ``u_fifo``
     - 12 x 89
     - none
     - Item FIFO, a one-read one-write register file
   * - ``head_r``, ``head_read_r``
     - 89, 1
     - none, 0
     - FIFO head taken at a push, and whether the head comes from the
       register file's read data instead
   * - ``rd_ptr_r``, ``wr_ptr_r``, ``fill_r``
     - 4 each
     - 0
     - FIFO pointers and fill count
   * - ``pub_level_r``
     - 4
     - 0
     - Next level of the publish item at the FIFO head
   * - ``pub_qty_r``, ``pub_seq_r``
     - 640, 48
     - none
     - Publish quantities of both sides, and the publish's ``SEQ``
   * - ``out_valid_r``, ``out_final_r``
     - 1 each
     - 0
     - Output event valid, and final event of its item
   * - ``out_event_r``, ``out_seq_r``, ``out_last_r``
     - 39, 48, 1
     - none
     - Output event
   * - ``credit_r``, ``pub_done_r``, ``event_count_r``
     - 2, 1, 1
     - 0
     - Registered outputs

Assertions
----------

The module ends with concurrent assertions for the stream handshake (a valid
event, its data and ``TLAST`` hold until taken), results at least two cycles
apart and never both an event and a publish, no result while a closed item is
held, a FIFO that never overflows or underflows and never reads the
address written in the same cycle, and the credits. For the
credits we count the results received less the credits given back, and check
that this equals the items in the unit plus the credits on ``o_credit``, and
that it never exceeds ``EGRESS_CREDITS``. A publish result must also find its
side's buffer free, and ``pub_level_r`` is zero unless a publish item is at
the FIFO head, or held while the FIFO is empty.
