Tioga-OBB interface specification
=================================

Tioga-OBB builds the full-depth order book of one market-data feed. It keeps
every live order in an order table, sums the orders into price levels per
instrument and side, and sends a level event for every change that the top
sixteen levels of a side see. Its output stream is the level-event input of
the Tioga-OBT trigger, so the two blocks chain, and each can be used alone.

This page states what is seen at the block's ports and registers, enough to
build a reference model and tests without reading the RTL. Where two requests
can meet on one order, bucket, row, instrument or register, it gives the
outcome or says that the order is free.

Ports
-----

The block has one clock and one synchronous reset. Every input is sampled and
every output changes on the rising edge of ``i_clk``. The top level
``tio_obb`` takes two parameters, ``INSTRUMENTS`` (default 4,096) and
``BUCKETS`` (buckets per bank, default 4,096), both powers of two from 256 to
4,096.

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``i_clk``
     - in
     - 1
     - Clock, 390.625 MHz
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_s_tvalid``, ``o_s_tready``
     - in, out
     - 1
     - Message stream handshake (AXI4-Stream)
   * - ``i_s_tdata``
     - in
     - 256
     - One order message, see Messages
   * - ``i_s_tlast``
     - in
     - 1
     - Closes the feed packet
   * - ``o_m_tvalid``, ``i_m_tready``
     - out, in
     - 1
     - Level event stream handshake (AXI4-Stream)
   * - ``o_m_tdata``
     - out
     - 128
     - One level event, see Level events
   * - ``o_m_tlast``
     - out
     - 1
     - Set on the last event of a packet
   * - ``i_psel`` ... ``o_pslverr``
     - 
     - 
     - APB4 slave, 16-bit byte address, 32-bit data. ``i_pprot`` and
       ``i_pstrb`` are ignored, and every write writes the whole register.
   * - ``o_irq``
     - out
     - 1
     - Recovery request interrupt, see Recovery

Messages
--------

Each stream transfer carries one message. Bits not listed are ignored.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 3:0
     - ``OPCODE``
     - 1 ADD, 2 MODIFY, 3 REDUCE, 4 DELETE, 5 CLEAR, 6 PUBLISH, 7 CLEAR_ALL
   * - 4
     - ``SIDE``
     - ADD only: 0 bid, 1 ask
   * - 31:16
     - ``INSTR``
     - Instrument
   * - 79:32
     - ``SEQ``
     - Feed sequence number
   * - 143:80
     - ``ORDER_ID``
     - Order id
   * - 175:144
     - ``PRICE``
     - Price in ticks, unsigned (ADD, new price of MODIFY)
   * - 207:176
     - ``QTY``
     - Quantity in lots, unsigned (ADD, new quantity of MODIFY, executed or
       cancelled quantity of REDUCE)

.. list-table::
   :header-rows: 1

   * - Opcode
     - Fields used
     - Effect
   * - ADD
     - ``SIDE``, ``INSTR``, ``ORDER_ID``, ``PRICE``, ``QTY``
     - Adds a live order
   * - MODIFY
     - ``INSTR``, ``ORDER_ID``, ``PRICE``, ``QTY``
     - Gives a live order a new price and quantity
   * - REDUCE
     - ``INSTR``, ``ORDER_ID``, ``QTY``
     - Takes ``QTY`` lots off a live order, and removes it when none remain
   * - DELETE
     - ``INSTR``, ``ORDER_ID``
     - Removes a live order
   * - CLEAR
     - ``INSTR``
     - Empties the instrument's book, see Instrument state
   * - PUBLISH
     - ``INSTR``
     - Ends the instrument's snapshot and sends its top sixteen levels
   * - CLEAR_ALL
     - none
     - Returns every instrument to its state after reset

A message is malformed when its opcode is not one of the seven above, when an
opcode other than CLEAR_ALL carries ``INSTR`` of ``INSTRUMENTS`` or more, or
when an ADD, MODIFY or REDUCE carries ``QTY`` of zero. A malformed message
changes nothing and makes no event. It is counted in ``MALFORMED`` and still
closes its packet when it carries ``i_s_tlast``.

A packet is the run of accepted messages from the one after the previous
message with ``i_s_tlast`` up to and including the next one. ``SEQ`` is not
checked.

Order table
-----------

The block keeps every live order: its id, instrument, side, price and
remaining quantity. An order is live from its ADD until a REDUCE or DELETE
removes it, or a CLEAR of its instrument, a CLEAR_ALL or a reset drops it.
The message rules below use these terms:

* An id is *found* for a message when a live order has that id and the
  message's ``INSTR``. A live order with that id under another instrument
  does not count as found.
* The table has two banks of ``BUCKETS`` buckets with eight ways each. Every
  live order sits in one bucket of one bank.

The bucket of an id in each bank comes from a mix of the 64 id bits: four
rounds of a Feistel network on the two 32-bit halves, with a round key of
each bank, then a fold. With W = log2(``BUCKETS``) and ``rotl`` a left
rotation of a 32-bit value:

.. code-block:: text

   f(r)     = (rotl(r, 1) & rotl(r, 8)) ^ rotl(r, 2)
   K bank 0 = 0x243F6A88, 0x85A308D3, 0x13198A2E, 0x03707344
   K bank 1 = 0xA4093822, 0x299F31D0, 0x082EFA98, 0xEC4E6C89

   l = id[63:32], r = id[31:0]
   for i = 0 to 3:  (l, r) = (r, l ^ f(r) ^ K[bank][i])
   x = {l, r}
   bucket = XOR of the W-bit pieces of x, taken from bit 0 upwards
            (the top piece is zero-extended when 64 is not a multiple of W)

Each round can be undone, so x, and with it the bucket and the other 64 - W
bits of x, identify the id. For example, the id ``0x0000_0000_0012_3456``
gives x = ``0x6E3C_7B2B_F3A4_BE4A`` and bucket ``0x67A`` in bank 0, and
x = ``0xDE20_5851_4C1D_EF84`` and bucket ``0x4BE`` in bank 1, at W = 12. A
linear mix (XOR and rotations alone) puts runs of sequential ids into the
same bucket pairs too often, which the AND in f avoids.

The count of a bucket is the number of live orders
in it. An ADD whose id is not found anywhere (under any instrument) goes into
the bank whose bucket has the smaller count, bank 0 when they are equal. When
both buckets hold eight live orders the ADD fails (``FULL``). Which way an
order takes is not visible.

Message rules
~~~~~~~~~~~~~

Each message makes at most two level operations, each of which applies to one
side of the instrument (see Level book). q is the order's remaining quantity
before the message.

.. list-table::
   :header-rows: 1
   :widths: 16 36 48

   * - Message
     - Case
     - Outcome
   * - ADD
     - id not live under any instrument, and a bucket has room
     - Order added. Level operation: add ``QTY`` at ``PRICE`` on ``SIDE``.
   * - ADD
     - id live under any instrument
     - Nothing changes. ``DUPLICATE`` counted, instrument marked.
   * - ADD
     - both buckets hold eight live orders
     - Nothing changes. ``FULL`` counted, instrument marked.
   * - MODIFY
     - found, ``PRICE`` equals the order's price
     - Order quantity becomes ``QTY``. Level operation: change by
       ``QTY`` - q at the price.
   * - MODIFY
     - found, new ``PRICE``
     - Order moves. Level operations: remove q at the old price, then add
       ``QTY`` at ``PRICE``.
   * - REDUCE
     - found, ``QTY`` < q
     - Order quantity becomes q - ``QTY``. Level operation: change by
       -``QTY``.
   * - REDUCE
     - found, ``QTY`` = q
     - Order removed. Level operation: remove q.
   * - REDUCE
     - found, ``QTY`` > q
     - Order removed. Level operation: remove q. ``REDUCE_OVER`` counted.
       The instrument is not marked.
   * - DELETE
     - found
     - Order removed. Level operation: remove q.
   * - MODIFY, REDUCE, DELETE
     - not found
     - Nothing changes. ``NOT_FOUND`` counted, instrument marked.

The side of a MODIFY, REDUCE or DELETE is
the order's own side.

Level book
----------

Each instrument side has a book of levels, each a price with an aggregate
quantity (32 bits) and an order count. Bids are ordered by falling price,
asks by rising price, and level 0 is the best. The block stores at most 32
levels of a side, and the stored levels are always exactly the best N levels
(0 <= N <= 32). A live order whose price is worse than every stored level
while the row is full or while deep orders exist is a *deep* order: it belongs
to no stored level and is counted in the side's deep count D.

For a level operation at price p, the rank k is the number of stored levels
with a better price than p. The level exists when stored level k has price p.
The operations are:

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Operation
     - Case
     - Change and event (an event is made only if k < 16)
   * - add a (count +1)
     - level exists
     - Quantity grows by a, count by one. Event update k, q = new quantity.
   * - add a
     - new price, k < N
     - Levels k.. move down one place, level k is (p, a, 1). If N was 32, the
       old level 31 falls out and its count is added to D, else N grows by
       one. Event insert k, q = a.
   * - add a
     - new price, k = N, N < 32 and D = 0
     - Level N is (p, a, 1), N grows by one. Event insert k, q = a.
   * - add a
     - new price, k = N, N = 32 or D > 0
     - D grows by one. No event.
   * - remove r (count -1)
     - level exists, count stays above zero
     - Quantity shrinks by r, count by one. Event update k, q = new quantity.
   * - remove r
     - level exists, count reaches zero
     - Levels k+1.. move up one place, N shrinks by one. Event delete k,
       q = quantity of the new level 15 if N (after) > 15, else 0.
   * - remove r
     - no level, k = N and D > 0
     - D shrinks by one. No event.
   * - change by c (count unchanged)
     - level exists
     - Quantity changes by c. Event update k, q = new quantity.
   * - change by c
     - no level, k = N and D > 0
     - Nothing changes. No event.
   * - remove or change
     - any other case
     - Nothing changes. No event. ``NO_LEVEL`` counted, instrument marked.

The last row cannot be reached from the ports while the order table and the
level book agree, because every live order's price is then a stored level or
worse than every stored level with D > 0. It is kept as a check of that
agreement.

A quantity that would pass 2^32 - 1 is held at 2^32 - 1, and one that would
go below zero is held at 0. In both cases the operation is otherwise applied,
its event is made, and ``OVERFLOW`` is counted and the instrument marked. An
event's quantity is the level quantity saturated to 2^20 - 1.

A side is *exhausted* when D > 0 and N < 16, because the trigger's sixteenth
level is then unknown. Exhaustion is judged once per message, after all of
its level operations, on the side of those operations, for every message that
made at least one level operation (ADD, MODIFY, REDUCE, DELETE that did not
fail in the order table). An exhausted side counts ``EXHAUSTED`` and marks the
instrument. For example, a bid side with 16 levels and deep orders, in which
a MODIFY moves the only order of level 3 from 97 to 96, is not exhausted: the
remove step leaves 15 levels, but the add step makes 16 again. Its events are
delete 3 (q = 0) and insert 3.

Instrument state
----------------

Each instrument has three state bits besides its two sides:

.. list-table::
   :header-rows: 1

   * - Bit
     - Set by
     - Cleared by
     - Effect
   * - unbuilt
     - reset, CLEAR_ALL, CLEAR
     - PUBLISH
     - No event of the instrument leaves. Errors are counted but neither mark
       nor post it.
   * - marked
     - an error that marks, when the instrument is not unbuilt
     - CLEAR, CLEAR_ALL, reset
     - Every event of the instrument leaves with opcode resync
   * - posted
     - a post into the recovery FIFO
     - CLEAR, CLEAR_ALL, reset
     - The instrument is not posted again

Every event of a marked instrument leaves with the resync opcode and its other
fields unchanged. A marking takes effect at once, so the marking operation's
own event (after an ``OVERFLOW``) and every later event of the instrument
leave as resync. A marking by exhaustion also turns the earlier event of the
same message, for example the delete of a MODIFY's remove step.

CLEAR empties both sides (N = D = 0), drops every order of the instrument,
sets unbuilt and clears marked and posted. It makes no event. PUBLISH clears
unbuilt, judges exhaustion of both sides (an exhausted side counts
``EXHAUSTED`` once and marks the instrument, which is now built), and sends
32 events with opcode resync, all with the PUBLISH's
``SEQ``: levels 0 to 15 of the bid side, then levels 0 to 15 of the ask side,
each with the level's quantity saturated to 20 bits, or 0 beyond N. A feed
handler brackets an instrument's snapshot with CLEAR and PUBLISH.

Recovery
~~~~~~~~

The recovery FIFO holds up to 16 instruments. A post is tried in every slot
(see Rates) of an instrument that is marked and not posted, including the slot
that marks it, and never for a CLEAR. A try that finds room pushes the
instrument and sets posted. A try that finds the FIFO full counts
``RECOVERY_OVERFLOW`` and leaves the instrument marked and unposted, so that a
later slot of the instrument posts it. A MODIFY marks in its first slot when
its id is not found or its first level operation counts ``NO_LEVEL`` or
``OVERFLOW``, and in its second slot when its add step overflows or its side
is exhausted. A PUBLISH marks in the slot of each exhausted side, bid first.
With the FIFO full, a MODIFY that marks in its first slot therefore counts
``RECOVERY_OVERFLOW`` twice, and one that marks in its second slot once. The
state of every instrument can be read in the book window. ``o_irq`` is high while ``CTRL.IRQ_EN`` is set and
the FIFO is not empty, one cycle after either changes.

Level events
------------

Each output transfer carries one event, in the trigger's level-event format.
Bits not listed are zero.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 1:0
     - ``OPCODE``
     - 0 update, 1 insert, 2 delete, 3 resync
   * - 2
     - ``SIDE``
     - 0 bid, 1 ask
   * - 7:4
     - ``LEVEL``
     - Level k, 0 to 15
   * - 27:8
     - ``QTY``
     - Quantity q, saturated to 20 bits
   * - 43:32
     - ``INSTR``
     - Instrument
   * - 111:64
     - ``SEQ``
     - The message's sequence number

Events leave in message order, and the two operations of a MODIFY in the
order remove, add. ``o_m_tlast`` is set on the last event of each packet.
When the last message of a packet makes no event, the packet's last event
carries ``o_m_tlast`` and the ``SEQ`` of the packet's last message instead of
its own. A packet that makes no event sends nothing. Because the end of a
packet is known only at its last message, the newest event of a packet that
is still open is held back until the packet's next event or its end.

Rates, order and flow control
-----------------------------

The block works in slots of two cycles. An ADD, REDUCE, DELETE or CLEAR takes
one slot, a MODIFY and a PUBLISH two, a CLEAR_ALL one (before its sweep), and
a malformed message one if it carries ``i_s_tlast`` and none otherwise. The
two slots of a MODIFY or PUBLISH are consecutive. With the output ready, the
block starts one slot every two cycles while messages are waiting, except for
these stalls:

* A maintenance slot for a window read, or for the order table's sweep, at
  most one in every 16 slots while such work waits.
* A CLEAR waits while the clear list is full (16 instruments) or while its
  instrument already has three older epochs on the list. A CLEAR that has
  started counts as listed, so a CLEAR right behind another one waits only
  when the first takes the last free entry or the third epoch. Otherwise
  CLEARs start one a slot like other messages. An entry leaves the list one
  sweep round after its instrument's latest CLEAR. A round steps through
  every bucket pair. While a CLEAR waits, every slot is a maintenance slot
  and the sweep steps in each one that carries no order window read, so
  without such reads a CLEAR is held at most 2 x ``BUCKETS`` + 64 cycles
  (8,256 at the default size). A read served meanwhile adds two cycles when
  it meets the sweep's tile. Reads are put off as long as the window bound
  allows and then take at most one slot in 32, so a CLEAR is held at most
  (2 x ``BUCKETS`` + 64) x 32/31 + 2 cycles (8,525 at the default size) in
  any case. Under random traffic a round takes about 2 to 3 x ``BUCKETS``
  cycles, and at most 64 x ``BUCKETS`` cycles whatever the message traffic,
  because the sweep makes a step at least every 32 slots. An order window
  read keeps its maintenance slot outside a held CLEAR, so while software
  reads the order window in a loop and every message reads the sweep's tile,
  the round can last longer. The hold bound above still applies.
* A PUBLISH waits until the previous PUBLISH's 32 events have left the
  publish serializer. The last of them can still be held as the newest event
  of an open packet.
* The 32 events of a PUBLISH hold the output for 32 cycles, so the slots
  that follow it can wait for room in the output buffer, up to eight slots
  for each PUBLISH.
* When the output stalls, the block stops starting slots once its output
  buffer cannot take the events of every slot in flight, and the input
  stops soon after. No event is lost.

``o_s_tready`` is low during reset, during the memory sweep after reset or
CLEAR_ALL, and while the input buffer is full.

Latency: an ADD at a new best price of a built, idle instrument, closing its
packet, on an idle block with the output ready, leaves at most 14 cycles
after its handshake, with ``o_m_tlast``.

Reset and CLEAR_ALL
-------------------

A reset returns the block to its initial state: no live order, every side
empty, every instrument unbuilt, not marked and not posted, the clear list
and recovery FIFO empty, counters and registers at their reset values, and no
event held or in flight. Events that had not left are lost. After reset ends
the block sweeps its memories for ``max(INSTRUMENTS, BUCKETS)`` cycles with
``o_s_tready`` low, and raises it at most 16 cycles after the sweep ends.
During reset ``o_pready`` and ``o_m_tvalid`` are low. Register accesses work
from the first cycle after reset, and a window write waits until the sweep
has ended.

A CLEAR_ALL is counted when accepted. It waits until every earlier message's
slots have been through the level book, closes its packet if it carries
``i_s_tlast``, then empties the clear list and the recovery FIFO and sweeps
the memories as after reset, with ``o_s_tready`` low. No slot starts from its
own until the sweep ends, so a window write that waits meanwhile completes
after the sweep. Events of earlier
messages still leave. Counters and ``CTRL`` keep their values.

Registers
---------

Every register is 32 bits at a word address. Bits not listed read 0 and are
ignored on write. An access to an address not listed, or a write to a
read-only register, sets ``o_pslverr``; a read then returns 0 and a write
changes nothing. Accesses complete in two to four
cycles, except that window writes wait as described below.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Address
     - Name
     - Access
     - Contents
   * - 0x000
     - ``ID``
     - RO
     - 0x4F42_4201
   * - 0x004
     - ``STATUS``
     - RO
     - Bit 0 ``INIT``: the memory sweep is running. Bits 12:8
       ``RECOVERY_LEVEL``: instruments in the recovery FIFO, 0 to 16.
   * - 0x008
     - ``CTRL``
     - RW
     - Bit 0 ``IRQ_EN``, reset 0
   * - 0x00C
     - ``RECOVERY``
     - RO
     - Bit 31 ``VALID``, bits 11:0 ``INSTR``. A read with ``VALID`` set
       pops the oldest entry. A read of an empty FIFO returns 0.
   * - 0x040 + 4i
     - counter i
     - RO
     - 32-bit count that wraps, reset 0, for i in the table below
   * - 0x100
     - ``BOOK_SEL``
     - RW
     - Bits 11:0 ``INSTR``, bit 16 ``SIDE``. A write copies the side into the
       book window and completes when the copy is there. ``INSTR`` of
       ``INSTRUMENTS`` or more sets ``o_pslverr`` and copies nothing.
   * - 0x104
     - ``BOOK_INFO``
     - RO
     - Bits 5:0 N, bits 24:8 D, bit 28 unbuilt, bit 29 marked, bit 30 posted
   * - 0x140 + 16k
     - ``BOOK_PRICE`` k
     - RO
     - Price of level k (0 to 15), 0 beyond N
   * - 0x144 + 16k
     - ``BOOK_QTY`` k
     - RO
     - Aggregate quantity of level k, 0 beyond N
   * - 0x148 + 16k
     - ``BOOK_COUNT`` k
     - RO
     - Bits 16:0 order count of level k, 0 beyond N
   * - 0x300
     - ``ORDER_ID_LO``
     - RW
     - Bits 31:0 of the order id to look up
   * - 0x304
     - ``ORDER_ID_HI``
     - RW
     - Bits 63:32 of the order id. A write looks the id up and completes
       when the order window holds the result.
   * - 0x308
     - ``ORDER_INFO``
     - RO
     - Bit 31 found (live under any instrument), bit 16 bank, bit 12 side,
       bits 11:0 instrument. All zero when not found.
   * - 0x30C
     - ``ORDER_PRICE``
     - RO
     - Price of the order, 0 when not found
   * - 0x310
     - ``ORDER_QTY``
     - RO
     - Remaining quantity of the order, 0 when not found

The window registers hold their last copy until the next window write, and
read 0 after reset.

.. list-table::
   :header-rows: 1

   * - i
     - Counter
     - Counts
   * - 0 to 6
     - ``ADD`` ... ``CLEAR_ALL``
     - Accepted messages of opcode i + 1 that are not malformed
   * - 7
     - ``MALFORMED``
     - Malformed messages
   * - 8
     - ``DUPLICATE``
     - ADDs of an id that was live
   * - 9
     - ``FULL``
     - ADDs that found both buckets full
   * - 10
     - ``NOT_FOUND``
     - MODIFY, REDUCE and DELETE of an id not found
   * - 11
     - ``REDUCE_OVER``
     - REDUCEs larger than the remaining quantity
   * - 12
     - ``NO_LEVEL``
     - Removes and changes that found no level and no deep order
   * - 13
     - ``OVERFLOW``
     - Level quantities held at a limit
   * - 14
     - ``EXHAUSTED``
     - Messages after which their side was exhausted
   * - 15
     - ``RECOVERY_OVERFLOW``
     - Post tries that found the recovery FIFO full
   * - 16
     - ``EVENTS``
     - Events sent on the output stream

Errors are counted whatever the instrument's state. A counter read returns a
count taken at some point during the access, so it is exact when no message
is in flight.

Windows
~~~~~~~

A window write is served by a maintenance slot, in the same pipeline as the
messages. The copy holds the effect of every message accepted up to some
point and of none after it, and never part of a MODIFY or PUBLISH. That point
is no later than the write's completion. It is no earlier than the write's
setup cycle less the messages that still wait in the input buffer, which
holds at most two, so the copy can miss at most the two newest messages
accepted before the setup cycle, not counting malformed messages without
``i_s_tlast``, which never wait in the input buffer. While the stream runs, a
window write completes within 64 cycles of its setup cycle, or later if it
meets the memory sweep after reset or a CLEAR_ALL.

Requests that meet
------------------

* Messages on one order, bucket, row or instrument, however close, take
  effect one after another in stream order.
* A window copy and messages on the same side: see Windows.
* A recovery pop and a post try in the same cycle: the try sees the FIFO as
  it was before the pop, so a try that meets the pop of a full FIFO counts
  ``RECOVERY_OVERFLOW``, and a read of an empty FIFO returns 0 even when a
  post lands in the same cycle. Otherwise both take effect.
* A ``RECOVERY`` read in the cycle of a CLEAR_ALL's flush: the order is free
  (it returns 0 or the entry it pops, and the FIFO is empty afterwards).
* A counter read and an event in the same cycle: the order is free.
* A reset during a window write ends the access without ``o_pready``. The
  master must start it again after reset.
