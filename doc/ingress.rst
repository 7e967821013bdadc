Ingress and map
===============

The ingress (``tio_ingress``) is the only unit that decides when an event
enters the block. It accepts one level event per cycle on the stream slave,
looks up the event's instrument in the forward map and hands the event to the
shadow and the coalescer as a beat (``event_t``) with its hot slot, kernel set
and fresh bit. Events of unmapped instruments are dropped and counted. The
unit also holds the reverse map and the remap engine (``tio_remap``), which
applies map calls at batch boundaries and sends the enter and leave markers.
The rules seen at the ports are in the Tioga-OBT interface specification,
sections Level events, Remapping and Reset. This page explains how the logic
is built.

Pipeline
--------

An event takes two cycles from its handshake to its beat, and nothing
downstream can stall it.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 0
     - Handshake. The instrument field of ``i_s_tdata`` addresses the forward
       map bank straight from the port, and the event fields are registered.
       The remap engine tags the event: whether it comes after the boundary
       of a call whose writes are still pending, whether it is the call's
       instrument, and whether the call's own word was still unwritten when
       the event read it.
   * - 1
     - The map word arrives. We pick the entry, apply the pending call if
       the tags say so, and take the fresh bit from the entry. If the bit is
       set, the word is written back with the bit cleared in this same
       cycle. The beat is registered with any markers.
   * - 2
     - ``o_ev_valid`` and ``o_ev`` come from flops.

A beat is sent for a mapped event, for an unmapped event with ``last`` set
(``mapped`` clear, so that the coalescer still closes the batch), and for a
marker that has no event to ride on (``mapped`` and ``last`` clear). An
unmapped event without ``last`` produces no beat, but it is counted in
``o_unmapped_count``, a 32-bit counter that wraps. The counter steps one
cycle after the drop, in cycle 2, which keeps the map lookup out of its carry
chain.

``o_s_tready`` is the AND of ``i_rst_n``, a flag that is set once the reset
sweep has been seen, ``!i_init``, ``i_space_ok`` and the inverse of the
engine's bubble flop. All of them except ``i_rst_n`` come from flops, and
``i_rst_n`` keeps the port closed in every cycle in which reset is low.

Map memories
------------

The forward map has 4,096 entries of 14 bits, four to a 56-bit word, so it
has 1,024 words. The 64-bit macros leave room for the fresh bit, which costs
no extra macro. Bit 0 of the word index selects one of two banks of 512
words, each a ``tio_ram_1r1w``. For instrument ``i`` the word index is
``i[11:2]``, the bank is ``i[2]``, the row is ``i[11:3]`` and the entry sits
at bits ``14*i[1:0]`` and up.

.. list-table::
   :header-rows: 1

   * - Memory
     - Entry
     - Bits
   * - Forward map, 2 x 512 x 56
     - valid, fresh, slot, kset
     - [13], [12], [11:3], [2:0] within each 14-bit entry
   * - Reverse map, 512 x 16
     - valid, kset, instrument
     - [15], [14:12], [11:0]

The reverse map is a ``tio_ram_1rw`` inside the engine. The remap engine
and the ``RMAP`` register reads are its only users, in this priority: the
reset sweep, the engine, then register reads. A register read is issued in a
cycle in which the port is free, and ``o_rmap_ack`` follows one cycle later
with the data.

The macros have no write mask, so every change to a forward entry is a
read-modify-write of its whole word. The read port of each bank is shared by
the event and the engine. The event has it first, and the engine reads a bank
in any cycle in which no accepted event reads a different row of that bank.
If the engine has waited 64 cycles for a read, it takes one bubble,
``o_s_tready`` low for a single cycle, and its read goes through in that
cycle. With random instruments this almost never happens. A stream that
keeps one bank busy at full rate can cause it.

The write port has three users: the reset sweep, the fresh write-back of
cycle 1 and the engine. The sweep never meets the others. A write-back goes
ahead of the engine, which then retries its write in the next cycle.

A read of a row that is written in the same cycle returns undefined data. We
record such a clash per bank and keep the written word for one cycle, and in
the next cycle the reader, event or engine, takes that word instead of the
macro output. This covers every write, the engine's and the write-backs
alike.

Fresh bits
----------

A slot starts fresh when an enter marker puts a new instrument on it. The
first mapped event on the slot after that goes out with ``fresh`` set, which
tells the shadow to start the slot from an empty book, and no other event
does. Only the entered instrument maps to the slot, so we keep the bit in
that instrument's forward entry. The engine sets it when it writes the
call's word, and the first mapped event that reads it set clears it.

The clear is a write-back of the event's word with the one bit cleared,
issued in cycle 1 from the word that the lookup already holds. The next
event can read the same row in that very cycle, for example the same
instrument back to back. It then gets the written word through the clash
bypass, sees the bit clear and carries ``fresh`` clear.

Three hazards come from the engine, which holds a copy of a word for many
cycles:

* The engine's copy of a word would undo a clear that lands after the copy was
  read, when the engine writes the word back. Every write-back into the word
  that the engine holds is therefore also applied to the copy. A write-back
  in the cycle in which the engine's read returns is applied to the data as
  it is loaded.
* A write-back and an engine write in the same cycle would need two write
  ports. The write-back wins, and the engine waits one cycle.
* Between the boundary and the write of the call's own word, the memory still
  holds the called instrument's old entry. Events of that instrument then
  take the fresh bit from the engine, not from the memory, and issue no
  write-back. The engine's bit is set for an enter, or keeps the old entry's
  bit for a call that only changes the kernel set, and it is cleared by the
  first such event. The word is then written with whatever is left, so a
  bit that an event has already taken never comes back.

The reset sweep writes zero words, so no entry is fresh after reset. Every
slot still starts fresh, because no event can map to a slot before a call has
entered it.

Remap engine
------------

A map call arrives as a one-cycle pulse on ``i_map_valid`` with
``i_map_call``. ``o_map_busy`` is high from the next cycle until the call has
applied and its writes have landed, and the register unit refuses a new call
while it is high, so there is one call in flight. The busy output also
covers the reset sweep.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - State
     - Work
   * - ``IDLE``
     - In the pulse cycle the call is latched, and the engine already
       reads the reverse map for the call's slot ``s`` and tries to read the
       forward word of the call's instrument ``B``.
   * - ``READ``
     - Repeats the forward read until it goes through. The reverse read
       gives the old occupant ``A`` of ``s``, and the forward word gives
       ``B``'s old entry.
   * - ``HOLD``
     - Waits until the call has applied and its markers have been sent.
   * - ``WRITE_NEW``
     - Writes ``B``'s word with ``B`` mapped to ``s`` (or unmapped), with
       ``B``'s fresh bit, and with ``A`` cleared if ``A`` shares the word and
       still names ``s``. Clears the reverse entry of ``B``'s old slot ``s0``
       if the call frees it. Stays while a write-back holds the port.
   * - ``WRITE_SLOT``
     - Writes the reverse entry of ``s`` (map calls only).
   * - ``READ_OLD``
     - Only when ``A`` sits in another word. Reads that word.
   * - ``WRITE_OLD``
     - Writes the word back with ``A`` cleared, if ``A`` still names ``s``.
       Stays while a write-back holds the port.

The engine keeps a single 56-bit word register. It holds ``B``'s word as it
was before the call until ``A``'s word is read into it, which is why ``A``'s
word is read after the boundary rather than before. A call at idle keeps
``o_map_busy`` high for five cycles, or for eight when ``A`` sits in another
word, as long as the forward reads are not held off by the stream.

The boundary
~~~~~~~~~~~~

The engine tracks whether a batch is open (the last accepted event did not
have ``last``). In the pulse cycle, an event accepted in the same cycle counts
as before the call. If no batch is open after that event, the call applies at
once and every event accepted from the next cycle on sees the new mapping.
Otherwise it applies after the next accepted event with ``last``.

The call applies at the boundary even if the engine has not read anything
yet. Until the writes have landed, the memory still returns the old mapping,
so cycle 1 applies the call to the entry it reads:

* the call's instrument ``B`` gets the call's entry (valid with ``s`` and the
  call's kernel set, or invalid for an unmap) and the engine's fresh bit, as
  long as it read its word before the engine wrote it,
* any other entry that names ``s`` is treated as invalid, because the only
  such entry is the old occupant ``A``,
* every other entry stands.

Only the fresh bit needs ``B``'s old entry, and an event of ``B`` always has
it, as the next section shows. The rule stays on for events accepted up to
and including the cycle of the last write. Once ``B``'s word is written, an
event of ``B`` reads its new entry from the memory, fresh bit included, and
goes through the usual write-back.

Markers
-------

The engine works out the markers from ``B``'s old entry:

.. list-table::
   :header-rows: 1

   * - Call
     - ``B``'s old entry
     - Markers
   * - map(B, s)
     - invalid
     - enter s
   * - map(B, s)
     - valid, slot s0 other than s
     - enter s, leave s0
   * - map(B, s)
     - valid, slot s
     - none (kernel set only)
   * - unmap(B)
     - valid, slot s0
     - leave s0
   * - unmap(B)
     - invalid
     - none

Both markers of a call travel in the ``marker`` field of one beat and apply
ahead of it. They go on the first beat after the boundary. This is the
event accepted in the first cycle after the boundary, or, if that cycle has no
event or only an unmapped one without ``last``, a marker-only beat in its
place.

The markers can only be sent once ``B``'s old entry is known. Under a full-rate
stream the forward read may not have gone through by the first beat after the
boundary, for example when a call at idle is followed at once by events in
``B``'s bank. The markers then go on the first beat after the read, which can
come after mapped beats of the batch that follows the boundary. They still
come ahead of every beat on ``s`` or ``s0``, because after the boundary only
``B`` maps to either slot, and an event of ``B`` reads ``B``'s own row. The
engine's read of that row is always granted in the same cycle, so the engine
has the word when the event reaches cycle 1 and sends the markers on the
event's own beat, together with ``fresh``. The coalescer must apply a late
marker before the jobs of the batch whose beat carries it.

Example: slot 41 holds instrument 0x100, and map(0x3A7, 41, 2) is written
while a batch is open. The engine reads reverse entry 41 (0x100) and word
0xE9 (for 0x3A7, entry 3) at once. The closing event of the batch, an update
of 0x100 on slot 41, is accepted in cycle T. The event accepted in cycle T+1,
the first one of 0x3A7, carries enter 41, goes out on slot 41 with ``fresh``
set and takes the engine's fresh bit. From T+1 on an event for 0x100 is
dropped and counted. After the markers, the engine writes word 0xE9 with
entry 3 valid on slot 41 and fresh clear, then the reverse entry of 41 and
word 0x40 (for 0x100) with entry 0 cleared. Had the call been written in
cycle T itself, with 0x100's read holding off the engine in bank 1, the read
of word 0xE9 would go through in T+1 alongside the event of 0x3A7, and the
beat would be the same.

Reset and sweep
---------------

Every control flop is reset by ``i_rst_n``. During the sweep (``i_init``) the
unit writes zero to row ``i_init_addr`` of both forward banks and of the
reverse map, so the 512 sweep cycles cover everything. ``o_s_tready`` stays
low from reset until the sweep has ended, and register reads of the reverse
map wait for the end of the sweep.

Checks
------

The assertions at the end of each module cover the stream slave
(``o_s_tready`` low in reset and during the sweep, ``TVALID``, ``TDATA`` and
``TLAST`` held while not ready), the two-cycle latency of closing beats and
sequence numbers, beats that carry nothing, ``fresh`` without ``mapped``, a
marker that is not sent in the next cycle, one call in flight, writes only
after the boundary and the markers, a single writer per cycle, the clash
record of a write-back that meets a read of its row, the engine's fresh bit
given out at most once and only with ``B``'s old entry known, the reverse map
handshake, single-cycle bubbles, and a bound on how long applied markers can
wait.

Timing and area
---------------

The longest path in cycle 1 runs from the clash flag through the read select,
the entry select and the call rule into the write-back's data and enable at
the forward macros. The instrument field of ``i_s_tdata`` and the call and
read addresses from the register unit reach the memory addresses without a
register of ours in between.

.. list-table::
   :header-rows: 1

   * - Synthesis for the ASAP7 slow corner at 2.56 ns
     - Result
   * - Standard cells, unit alone
     - 2,107, of which 430 flops
   * - Standard cells, in the whole block
     - 2,058
   * - Estimated setup slack, unit alone
     - 855 ps
   * - Macros
     - 10 (eight for the forward map, two for the reverse map)

The largest flop groups are the beat register (122), the written word of the
clash bypass and the engine's word register (56 each), and the stage 1 event
fields. The fresh bits themselves need no flop.
