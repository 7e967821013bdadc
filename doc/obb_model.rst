Tioga-OBB reference model
=========================

The reference model of the order-book builder is a checker written in C from
the Tioga-OBB interface specification alone. The testbench reports what
happens at the ports through DPI-C, and the model predicts and checks every
output event, register read, ``PSLVERR`` and ``o_irq``. It knows nothing of
the slot pipeline, so where the specification leaves timing open it checks
against every outcome the specification allows.

The model applies each message completely in the cycle of its handshake, in
stream order. The block applies it some cycles later, which is invisible for
the event stream (events are compared in order) but not for registers, so
the timing rules below decide which states a read may show.

What the model keeps
--------------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - State
     - Form
   * - Live orders
     - A hash map by id. Each order holds its instrument, side, price,
       remaining quantity, bank and bucket, and sits on a list per
       instrument so that CLEAR can drop it.
   * - Buckets
     - The count of live orders in every bucket of both banks, from the
       exact hash mixes. An ADD goes to the bank with the smaller count, or
       fails with ``FULL`` when both hold eight.
   * - Level book
     - Per instrument side, a plain array of up to 32 levels (price,
       quantity, order count) best first, with N and D. The array is changed
       only by the level operations of the specification, never rebuilt
       from the orders.
   * - Instrument state
     - The unbuilt, marked and posted bits.
   * - Recovery FIFO
     - The predicted entries, each with the index of the message that
       posted it.
   * - Counters
     - All 17, plus a copy taken before each of the last 4,096 messages.
   * - Events
     - The queue of events owed, and the event held for an open packet.
   * - Undo records
     - What each of the last eight messages changed, so that the state
       before it can be rebuilt for a window copy.

The self-test checks the level array against books summed from a plain
list of orders under random traffic, so a fault in the level operations
would show there.

Messages and events
-------------------

Each message runs slot by slot as the specification describes. A post into
the recovery FIFO is tried at the end of every slot of a marked and unposted
instrument: one slot for ADD, REDUCE and DELETE, two for MODIFY and PUBLISH,
none for CLEAR, CLEAR_ALL and malformed messages. Exhaustion is judged in the
last slot of a message, and a marking there turns every event of the message
into resync.

A PUBLISH clears unbuilt in its first slot and judges each side in the slot
of that side, bid first. An exhausted side counts ``EXHAUSTED`` and marks the
instrument, which is built by then, so the post is tried in that slot. For
example, a snapshot that leaves the bid side with 15 levels and one deep
order counts ``EXHAUSTED`` once during the snapshot, without a marking
because the instrument is unbuilt, and once more at the PUBLISH, which posts
the instrument from its bid slot.

Events of an unbuilt instrument are dropped and events of a marked one leave
as resync. The newest event of an open packet stays in the hold register of
the model. It goes to the queue with ``TLAST`` clear when the next event
comes, or with ``TLAST`` set and the ``SEQ`` of the closing message when the
packet closes. For example, an ADD (SEQ 10) that inserts level 2 followed by
a malformed message (SEQ 11) with ``i_s_tlast`` gives one event, insert 2,
with SEQ 11 and ``TLAST``.

Every beat is compared word by word with the head of the queue, so reserved
bits must be zero. When the beat matches one of the next four events
instead, the model reports the events it skipped as missing and goes on from
the match. A beat when only the held event is owed is reported as leaving an
open packet. ``tio_obb_model_events_owed`` counts the queue, not the held
event, because a packet that never closes keeps its last event.

Messages in flight
------------------

Registers depend on how far the block has got, which the model bounds from
two sides:

* An event shows that every message before the one that released it has left
  the pipeline.
* Each message is given a cost in cycles, and the block is taken as quiet
  once the queue of owed events is empty and the costs have run out, with a
  tail of 40 cycles. Quiet means that every message has left the pipeline.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Message
     - Cost in cycles
   * - Handshake to first slot
     - 8
   * - Each slot
     - 3
   * - PUBLISH
     - 64 more, for its 32 events and the slots after it that wait for
       output room (up to eight)
   * - CLEAR
     - 64 more, and 2 x ``BUCKETS`` + 64 more when the clear list may be
       full or the instrument may have three epochs on it
   * - CLEAR_ALL
     - ``max(INSTRUMENTS, BUCKETS)`` + 96 more, for the sweep

A CLEAR may wait only if 16 other instruments, or three CLEARs of its own
instrument, were cleared within the last 2 x 64 x ``BUCKETS`` + 1,024
cycles. A list entry leaves at most one sweep round (64 x ``BUCKETS``
cycles) after its latest CLEAR, and that CLEAR may itself have waited behind
others. An event also tightens the bound
to its own cycle plus the costs of the messages still behind it. The oldest
message in flight is then the first one that no event has released, or none
when the block is quiet. The costs are loose on purpose, since they only widen
the ranges of the checks below.

Registers
---------

Every access must complete one to three cycles after its setup phase (two to
four cycles in all), except window writes. A window write must complete
within 64 cycles of its setup phase, unless it was set up during the reset
sweep or while a CLEAR_ALL may be in flight, and a window write without
``PSLVERR`` must not complete before the reset sweep has ended. A window
write that meets a CLEAR_ALL completes either before its sweep or after it,
and the sweep cannot end sooner than ``max(INSTRUMENTS, BUCKETS)`` cycles
after the CLEAR_ALL's handshake. A write that completes sooner must
therefore show a copy from before the CLEAR_ALL. ``PSLVERR`` is
expected for an address not in the map (unaligned ones included), a write to
a read-only register, and a ``BOOK_SEL`` write whose ``INSTR`` is
``INSTRUMENTS`` or more. A read with ``PSLVERR`` must return 0.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Register
     - Check
   * - ``ID``
     - 0x4F42_4201
   * - ``STATUS``
     - Bits other than ``INIT`` and ``RECOVERY_LEVEL`` are 0. ``INIT`` is 1
       when the whole access lies inside the reset sweep with 4 cycles to
       spare at each end, and 0 when it starts more than 4 cycles after it.
       ``RECOVERY_LEVEL`` lies between the predicted level less the entries
       whose post may be in flight and the predicted level. Neither field is
       checked while a CLEAR_ALL may be in flight.
   * - ``CTRL``
     - ``IRQ_EN`` as last written, other bits 0
   * - ``RECOVERY``
     - See Recovery below
   * - Counters
     - Between the count before the oldest message in flight at the setup
       phase and the count of every message accepted up to completion, in
       32-bit arithmetic that wraps. The range is a single value when the
       block was quiet at setup. ``EVENTS`` is checked against the beats
       seen up to 3 cycles before the setup phase and up to completion.
   * - ``BOOK_SEL``
     - Bits 16 and 11:0 of the last write without ``PSLVERR``
   * - ``ORDER_ID_LO``, ``ORDER_ID_HI``
     - The last value written
   * - Window words
     - See Windows below

Windows
~~~~~~~

A window write fixes a set of candidate copies. The first candidate is the
state after the messages accepted before the setup cycle, less the two newest
of them (the input buffer), but never less a message that has already left the
pipeline. Every message accepted up to completion adds the state after it.
The older candidates come from the undo records. Each later read of a window
word keeps only the candidates that have the value read, and a read that no
candidate has is an error. For example, a ``BOOK_SEL`` write set up in the
cycle of an ADD to the same side may show N without the ADD, and then
``BOOK_PRICE`` 0 must be the price from before the ADD as well.

The order window is looked up with ``ORDER_ID_LO`` as it stood at the setup
phase of the ``ORDER_ID_HI`` write. Both windows read 0 after reset, and a
refused ``BOOK_SEL`` write leaves the book window as it was.

Recovery and interrupt
~~~~~~~~~~~~~~~~~~~~~~

Posts are predicted in message order and a ``RECOVERY`` read pops at its
completion. Because the model posts earlier than the block, its FIFO can only
be fuller than the real one, and a post that the model makes always finds
room in the block too. The ``RECOVERY`` read is then checked as follows:

* An empty FIFO must read 0.
* When the oldest entry was posted by a message that has left the pipeline,
  the read must return ``VALID`` with that instrument, and pops it.
* When that post may still be in flight, the read may return the entry
  (which pops it) or 0.

A post try that found the FIFO full in the prediction may have found room in
the block if a pop came first. A pop in the same cycle as the try does not
count as first, because the try sees the FIFO as it was before the pop. The
model cannot tell the two apart, so when a pop meets such a try in flight it
prints a ``NOTE`` line and stops checking ``RECOVERY``,
``RECOVERY_LEVEL``, the ``RECOVERY_OVERFLOW`` counter, the posted bit of
``BOOK_INFO`` and ``o_irq`` until a CLEAR_ALL or reset empties the FIFO.
Tests must therefore pop only when no post can be in flight, which in
practice means after the events of earlier messages have left and a few tens
of cycles have passed.

While a CLEAR_ALL may be in flight, a read can find the FIFO before its
flush or after it. The model keeps the entries as they were when the
CLEAR_ALL was accepted, and a read with ``VALID`` must return the oldest of
those not yet popped, or the oldest entry posted after the CLEAR_ALL. A read
of 0 is always accepted then. A value that fits both stops the recovery
checks as above.

``o_irq`` is checked in every cycle out of reset, except for 3 cycles after a
``CTRL`` write or a pop. It must be low while ``IRQ_EN`` is clear or the
predicted FIFO is empty, and high while ``IRQ_EN`` is set and an entry has
certainly landed. It is not checked while a CLEAR_ALL may be in flight,
because the flush time is unknown.

Other checks
------------

* A message handshake within ``max(INSTRUMENTS, BUCKETS)`` cycles of the last
  reset cycle is an error, because ``o_s_tready`` is low during the sweep.
* ``tio_obb_model_final`` with ``drained`` set reports every event still owed.

Testbench obligations
---------------------

* Call ``tio_obb_model_reset`` in every reset cycle with the top level's
  parameters. A run of reset cycles restarts the model once.
* Within a cycle, call the functions in the order of the DPI contract and
  report ``o_irq`` in every cycle out of reset.
* Pop the recovery FIFO only when no post can be in flight (see above).
* At the end, wait with the output ready until the model owes no event, then
  call ``tio_obb_model_final`` with ``drained`` set.

The stimulus helpers (live orders, bucket of an id, count of a bucket,
predicted recovery level) read the model state and must never serve as the
expected value of a check.

Readings of the specification
-----------------------------

The model decides these points, which the specification leaves open or where
it had to change:

* The second slot of a MODIFY or PUBLISH is a slot of its instrument even
  when the MODIFY found no order. A MODIFY that marks its instrument while the
  FIFO is full therefore counts ``RECOVERY_OVERFLOW`` twice.
* Exhaustion of a MODIFY is judged in its second slot, also when the price is
  unchanged.
* A remove that empties a level whose quantity is below the removed quantity
  (possible only after an earlier saturation) counts ``OVERFLOW`` and marks
  the instrument, so its delete event leaves as resync.
* An OVERFLOW marking in the second step of a MODIFY does not turn the event
  of the first step; only an exhaustion marking does.
* A ``BOOK_SEL`` write with ``PSLVERR`` changes neither ``BOOK_SEL`` nor the
  window.
* ``BOOK_SEL``, ``ORDER_ID_LO``, ``ORDER_ID_HI`` and both windows keep their
  values through CLEAR_ALL.
* Level operations of an unbuilt instrument change its book, and its errors,
  exhaustion included, are counted.
* Each PUBLISH slot judges the exhaustion of its own side. A PUBLISH whose
  ask side alone is exhausted while the FIFO is full therefore counts
  ``RECOVERY_OVERFLOW`` once, and one whose bid side is exhausted counts it
  twice.

Building and self-test
----------------------

The model is ``dv/obb/model/tio_obb_model.c`` and
``dv/obb/model/tio_obb_model_book.c``, with the shared declarations in
``tio_obb_model.h``. It builds as C and as C++ with ``-Wall -Wextra -Werror``.
The self-test drives the model through its DPI functions and exits non-zero
on a failure:

.. code-block:: text

   gcc -O2 -Wall -Wextra -Werror -o build/obb_model/test \
       dv/obb/model/tests/tio_obb_model_test.c \
       dv/obb/model/tio_obb_model.c dv/obb/model/tio_obb_model_book.c
   build/obb_model/test

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Group
     - Cases
   * - Examples of the specification
     - Buckets of 0x0000_0000_0012_3456 (0x67A and 0x4BE at W = 12), the MODIFY across
       a level with deep orders, level 31 falling out, deep adds and removes,
       exhaustion, PUBLISH events
   * - PUBLISH exhaustion
     - An exhausted bid side, two exhausted sides, sides that are not
       exhausted, and both slot cases with the recovery FIFO full
   * - Message rules
     - Insert, update and delete, packet close with and without an event of
       the last message, DUPLICATE, FULL, NOT_FOUND, REDUCE over, OVERFLOW,
       unbuilt after reset, CLEAR, CLEAR_ALL
   * - Recovery
     - Overflow of the FIFO and the later post, ``o_irq``, reads while a post
       is in flight, a pop that meets a try of a full FIFO, reads around a
       CLEAR_ALL's flush
   * - Registers
     - ``PSLVERR`` cases, ``STATUS.INIT`` during the sweep, window copies
       around the setup cycle, window writes before and after a CLEAR_ALL's
       sweep
   * - Bounds
     - A CLEAR held by a full clear list, whose count must be exact once
       its hold bound has passed
   * - Random traffic
     - 30,000 messages on unbuilt instruments against books and orders kept
       in a plain list, with window and counter reads
   * - Planted faults
     - 30 wrong responses, each of which the model must report

The planted faults print ``ERROR`` lines, and the self-test passes only when
every one of them was reported and no other case reported anything.
