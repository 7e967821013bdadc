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
       instrument, and whether its word is being written in this cycle.
   * - 1
     - The map word arrives. We pick the entry, apply the pending call if
       the tags say so, look up the slot's fresh bit, update the fresh bits
       and the unmapped count, attach any markers, and register the beat.
   * - 2
     - ``o_ev_valid`` and ``o_ev`` come from flops.

A beat is sent for a mapped event, for an unmapped event with ``last`` set
(``mapped`` clear, so that the coalescer still closes the batch), and for a
marker that has no event to ride on (``mapped`` and ``last`` clear). An
unmapped event without ``last`` produces no beat, but it is counted in
``o_unmapped_count``, a 32-bit counter that wraps.

``o_s_tready`` is the AND of ``i_rst_n``, a flag that is set once the reset
sweep has been seen, ``!i_init``, ``i_space_ok`` and the inverse of the
engine's bubble flop. All of them except ``i_rst_n`` come from flops, and
``i_rst_n`` keeps the port closed in every cycle in which reset is low.

Map memories
------------

The forward map has 4,096 entries of 13 bits, four to a 52-bit word, so it
has 1,024 words. Bit 0 of the word index selects one of two banks of 512
words, each a ``tio_ram_1r1w``. For instrument ``i`` the word index is
``i[11:2]``, the bank is ``i[2]``, the row is ``i[11:3]`` and the entry sits
at bits ``13*i[1:0]`` and up.

.. list-table::
   :header-rows: 1

   * - Memory
     - Entry
     - Bits
   * - Forward map, 2 x 512 x 52
     - valid, slot, kset
     - [12], [11:3], [2:0] within each 13-bit entry
   * - Reverse map, 512 x 16
     - valid, kset, instrument
     - [15], [14:12], [11:0]

The reverse map is a ``tio_ram_1rw`` inside the engine. The remap engine
and the ``RMAP`` register reads are its only users, in this priority: the
reset sweep, the engine, then register reads. A register read is issued in a
cycle in which the port is free, and ``o_rmap_ack`` follows one cycle later
with the data.

The macros have no write mask, so every change to a forward entry is a
read-modify-write of its whole word. The event stream never writes the
forward map, so the write port of each bank belongs to the sweep and the
engine. The read port is shared. The event has it first, and the engine reads
a bank in any cycle in which no accepted event reads a different row of that
bank. If the engine has waited 64 cycles for a read, it takes one bubble,
``o_s_tready`` low for a single cycle, and its read goes through in that
cycle. With random instruments this almost never happens. A stream that
keeps one bank busy at full rate can cause it.

Fresh bits
~~~~~~~~~~

The unit keeps one fresh bit per slot in flops (512 of them). An enter marker
sets the slot's bit, and the first mapped event on the slot after that
clears it and goes out with ``fresh`` set, which tells the shadow to start
the slot from an empty book. The bit is read in cycle 1 with the slot that
has just come out of the map, through a 512-way select. Back-to-back events
on one slot need no forwarding, because the read and the clear happen in the
same stage.

The reset sweep sets every bit. Strictly this is not needed, because no slot
gets events before a map call has entered it, but it leaves no flop
unknown after reset.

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
     - Writes ``B``'s word with ``B`` mapped to ``s`` (or unmapped), and with
       ``A`` cleared if ``A`` shares the word and still names ``s``. Clears
       the reverse entry of ``B``'s old slot ``s0`` if the call frees it.
   * - ``WRITE_SLOT``
     - Writes the reverse entry of ``s`` (map calls only).
   * - ``READ_OLD``
     - Only when ``A`` sits in another word. Reads that word.
   * - ``WRITE_OLD``
     - Writes the word back with ``A`` cleared, if ``A`` still names ``s``.

The engine keeps a single 52-bit word register. It holds ``B``'s word until
that word is written, and after that ``A``'s word, which is why ``A``'s word
is read after the boundary rather than before. A call at idle keeps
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
  call's kernel set, or invalid for an unmap),
* any other entry that names ``s`` is treated as invalid, because the only
  such entry is the old occupant ``A``,
* every other entry stands.

This needs no knowledge of ``A`` or of ``B``'s old slot, so it is correct from
the first event after the boundary. The rule stays on for events accepted up
to and including the cycle of the last write, and applying it to an entry
that has already been written changes nothing.

An event that reads a word in the same cycle as the engine writes it would get
undefined data from the macro. We flag that case in cycle 0, and in cycle 1
the entry is taken from the engine's word register, which holds the word
just written for one more cycle.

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
place. In the same cycle the fresh bit of the entered slot is set. If that
beat is an event on the entered slot, it goes out with ``fresh`` set and the
bit is cleared again.

The markers can only be sent once ``B``'s old entry is known. Under a full-rate
stream the forward read may not have gone through by the first beat after the
boundary, for example when a call at idle is followed at once by events in
``B``'s bank. The markers then go on the first beat after the read. They
still come ahead of every beat on ``s`` or ``s0``, because the only
instrument that maps to either slot after the boundary is ``B``, and an event
of ``B`` reads ``B``'s word itself. The engine takes that word from the
event's own read and sends the markers on the event's beat. Nothing is lost,
but such a marker can arrive after a mapped beat of the batch that follows
the boundary, and the coalescer must then apply it before that batch's jobs.
A call that waits for the closing event of an open batch usually has its read
done long before the boundary, so the late case comes mostly from calls that
apply at once under traffic.

Example: slot 41 holds instrument 0x100, and map(0x3A7, 41, 2) is written while
a batch is open. The engine reads reverse entry 41 (0x100) and word 0xE9 (for
0x3A7, entry 3) at once. The closing event of the batch is accepted in cycle
T. The event accepted in cycle T+1 carries enter 41, and from T+1 on an event
for 0x100 is dropped and counted, while the first event for 0x3A7 goes out on
slot 41 with ``fresh`` set. After the markers, the engine writes word 0xE9,
the reverse entry of 41, and word 0x40 (for 0x100) with entry 0 cleared.

Reset and sweep
---------------

Every control flop is reset by ``i_rst_n``. During the sweep (``i_init``) the
unit writes zero to row ``i_init_addr`` of both forward banks and of the
reverse map and sets the fresh bit of that slot, so the 512 sweep cycles
cover everything. ``o_s_tready`` stays low from reset until the sweep has
ended, and register reads of the reverse map wait for the end of the sweep.

Checks
------

The assertions at the end of each module cover the stream slave
(``o_s_tready`` low in reset and during the sweep, ``TVALID``, ``TDATA`` and
``TLAST`` held while not ready), the two-cycle latency of closing beats and
sequence numbers, beats that carry nothing, ``fresh`` without ``mapped``, a
marker that is not sent in the next cycle, one call in flight, writes only
after the boundary and the markers, the reverse map handshake, single-cycle
bubbles, and a bound on how long applied markers can wait.

Timing and area
---------------

The longest path in cycle 1 runs from the forward map output through the
entry select, the call rule and the 512-way fresh select into the beat and the
fresh flops. The instrument field of ``i_s_tdata`` and the call and read
addresses from the register unit reach the memory addresses without a
register of ours in between. Synthesized alone for the ASAP7 slow corner at 2.56 ns, the
unit met timing with an estimated 590 ps to spare and took 4,255 standard
cells (878 flops), plus ten macros for the maps. The fresh bits with their
decoders and select are about half of the cells.
