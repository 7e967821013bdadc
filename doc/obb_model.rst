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
     - The unbuilt and marked bits.
   * - Recovery states
     - Every state of the recovery FIFO that some order of post tries and
       pops allows: the entries, each with the index of the message that
       posted it, the posted bits and the ``RECOVERY_OVERFLOW`` count, with
       the post operations still in flight (see Recovery and interrupt).
   * - Counters
     - The other 16, plus a copy taken before each of the last 4,096
       messages.
   * - Events
     - The queue of events owed, and the event held for an open packet.
   * - Undo records
     - What each of the last eight well-formed messages changed, so that the
       state before it can be rebuilt for a window copy. A malformed message
       changes nothing and has no record.

The self-test checks the level array against books summed from a plain
list of orders under random traffic, so a fault in the level operations
would show there.

Messages and events
-------------------

Each message runs slot by slot as the specification describes. Every slot
that ends with its instrument marked adds a post try to the recovery states:
one slot for ADD, REDUCE and DELETE, two for MODIFY and PUBLISH, none for
CLEAR, CLEAR_ALL and malformed messages. Whether the try posts depends on the
posted bit and the FIFO level that it meets, which the recovery states
decide. Exhaustion is judged in the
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
       It is not checked while a CLEAR_ALL may be in flight.
       ``RECOVERY_LEVEL`` must be the level of some recovery state.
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
       ``RECOVERY_OVERFLOW`` must be the count of some recovery state.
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
of them that took an input buffer entry, but never less a message that has
already left the pipeline. A malformed message without ``i_s_tlast`` is
dropped at the port and takes no entry, so it is not one of the two, while a
malformed message with ``i_s_tlast`` is. For example, after ADD, ADD and a
malformed message without ``i_s_tlast`` on the same side, a ``BOOK_SEL`` write
set up in the next cycle may show the side without either ADD. With three
ADDs in front of the malformed message, the first ADD must be in the copy.
Every message accepted up to completion adds the state after it. The older
candidates come from the undo records. Each later read of a window
word keeps only the candidates that have the value read, and a read that no
candidate has is an error. For example, a ``BOOK_SEL`` write set up in the
cycle of an ADD to the same side may show N without the ADD, and then
``BOOK_PRICE`` 0 must be the price from before the ADD as well.

The order window is looked up with ``ORDER_ID_LO`` as it stood at the setup
phase of the ``ORDER_ID_HI`` write. Both windows read 0 after reset, and a
refused ``BOOK_SEL`` write leaves the book window as it was.

Recovery and interrupt
~~~~~~~~~~~~~~~~~~~~~~

The block tries a post in a slot of the message, some cycles after its
handshake, and pops at a ``RECOVERY`` read. The ports do not show the cycle
of a try. The slot schedule puts the try at a fixed offset from the start
of its slot (the level book's write, ``RESULT_OFFSET`` cycles later), but the
start of a slot depends on the input buffer, maintenance slots and output
credits, none of which the ports show. So when
a pop comes while a message is in flight, the pop may have come before or
after each of its tries. Where it matters, a try that found the FIFO full
finds room when the pop came first, posts the instrument and counts nothing,
and a later try of the same instrument is then no try at all.

The model therefore keeps a set of recovery states. Each message adds its
post operations in stream order: a try for every slot that ends marked, an
unpost for a CLEAR, and a flush for a CLEAR_ALL. Every state has made the
operations up to some point. When a message leaves the pipeline (see
Messages in flight), every state makes its operations. A read is checked
against each state after any number of the operations still in flight, and
only the states and step counts that give the value read are kept:

* A ``RECOVERY`` read returns the head of the state and pops it, or 0 when
  that state is empty. A pop of an empty FIFO changes nothing, so a read of
  0 is right only where some state is empty.
* ``STATUS.RECOVERY_LEVEL`` and the ``RECOVERY_OVERFLOW`` counter must be
  the level or the count of some state.
* A ``BOOK_SEL`` write gives each state the posted values that its copy may
  show, from the first message the copy may hold up to the operations in
  flight at completion, and ``BOOK_INFO`` reads keep the states whose
  values include the bit read. States do not move while a ``BOOK_SEL``
  write is in progress, so that the values belong to the right state.

A read that no state gives is an error. For example, with the FIFO full and
the DELETE that marks instrument 106 in flight, a pop of instrument 90 leaves
two states: the try came first (``RECOVERY_OVERFLOW`` grew by one, 15
entries, 106 marked and not posted) or the pop came first (no count, 16
entries with 106 last, 106 posted). A ``RECOVERY_OVERFLOW`` read of 1 then
keeps the first, and a ``STATUS`` read of 16 after it is an error. Reading
the entries alone tells them apart as well.

A pop in the cycle of a try is one of the two orders: the try sees the FIFO
before the pop, so it counts an overflow when the FIFO was full (try first),
and a read of an empty FIFO returns 0 while the post lands (pop first). A
``RECOVERY`` read in the cycle of a CLEAR_ALL's flush is handled the same
way, the flush being one more operation in flight. States that become equal
are merged, and a try of a posted instrument or an unpost of an unposted
one is made at once, since its time cannot matter. Tests that pop while
tries of a full FIFO are in flight keep a few states (at most seven in
``recovery_burst``). More than 1,024 states, or more than 4,096 operations in
flight, is reported as an error, because the checks would otherwise have to
drop states.

``o_irq`` is checked in every cycle out of reset, except for 3 cycles after
a ``CTRL`` write or a pop. It may be high only while ``IRQ_EN`` is set and
some state, after some of the operations in flight, holds an entry, and it
may be low only while ``IRQ_EN`` is clear or some state is empty.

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
* At the end, wait with the output ready until the model owes no event, then
  call ``tio_obb_model_final`` with ``drained`` set.

The stimulus helpers (live orders, bucket of an id, count of a bucket,
predicted recovery level) read the model state and must never serve as the
expected value of a check. ``tio_obb_model_recovery_meets`` counts the pops
that met a try of a full FIFO in some state, and
``tio_obb_model_recovery_states`` gives the most states kept at once since
reset, so that a test can show how hard it pressed the recovery checks.

Readings of the specification
-----------------------------

The model decides these points, which the specification leaves open or where
it had to change:

* The second slot of a MODIFY or PUBLISH is a slot of its instrument even
  when the MODIFY found no order, so a MODIFY that marks in its first slot
  makes two post tries.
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
       is in flight, reads around a CLEAR_ALL's flush
   * - Pops that meet tries
     - A pop before and after a try of a full FIFO, told apart by the count,
       the level, the posted bit or the entries alone, two pops meeting two
       tries, twenty meets in a row with every read checked, a CLEAR_ALL
       after a meet
   * - Registers
     - ``PSLVERR`` cases, ``STATUS.INIT`` during the sweep, window copies
       around the setup cycle and behind a malformed message with and
       without ``i_s_tlast``, window writes before and after a CLEAR_ALL's
       sweep
   * - Bounds
     - A CLEAR held by a full clear list, whose count must be exact once
       its hold bound has passed
   * - Random traffic
     - 30,000 messages on unbuilt instruments against books and orders kept
       in a plain list, with window and counter reads
   * - Planted faults
     - 42 wrong responses, each of which the model must report, ten of them
       after a pop that met a try of a full FIFO (a count, level, posted bit
       or entry that no order gives, and ``o_irq`` low)

The planted faults print ``ERROR`` lines, and the self-test passes only when
every one of them was reported and no other case reported anything.
