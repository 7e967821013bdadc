Coalescer
=========

The coalescer (``tio_coalescer``) folds the beats of a batch into one entry
per touched slot and hands closed batches to the drain
(``tio_coalescer_drain``), which starts one slot job at most every two cycles
towards the kernel and presents the job's header and any remap markers when
the kernel result appears. Markers are sent only against credits for the
queue manager's marker bank. The rules for batches, splits, sequence numbers
and markers are in the Tioga-OBT interface specification, sections Batches
and jobs and Remapping. This page explains how the unit keeps up with one
event per cycle without searching a memory.

Dirty list
----------

The open batch keeps a list of up to 64 slots in first-touch order, in flops.
Each entry holds the slot number and the sides that the batch has touched on
it, and ``list_count_r`` says how many entries are in use. A beat is looked
up in the cycle in which it enters, by comparing its slot with all 64 entries
at once. The hit gives the entry's position and its sides.

The sides are registered into ``o_touched`` and reach the shadow in the
cycle after the beat entered, which is the shadow's modify stage. They tell
the shadow whether to start a side's batch mask from zero. The list is
updated at the end of the lookup cycle, so the next beat already sees it.

For example, a batch of three events on slot 41 bid, slot 7 ask and slot 41
ask gives a list of (41, bid) and (7, ask) after two beats. The third beat
hits position 0 with ``o_touched`` = bid, and the entry becomes (41, bid and
ask).

At the closing beat the count returns to zero. Entries beyond the count are
ignored by the compare, so nothing else is cleared.

Rings
-----

Each listed slot owns one entry in a 160-entry ring, allocated on first touch
at ``alloc_ptr_r``. The entries of one batch are consecutive, so a hit at
position p uses entry ``open_first_r`` + p (modulo 160). Every mapped beat
writes its slot's entry in full when its shadow result arrives, two cycles
after the lookup, so the last beat of the batch on a slot leaves that slot's
final levels and masks in the entry.

The entry is split over two memories with the same index, because the drain
reads the two halves at different times:

.. list-table::
   :header-rows: 1

   * - Memory
     - Words x bits
     - Contents
     - Read
   * - Operand ring
     - 160 x 365
     - job and first flags, kernel set, levels 0 to 8 of both sides
     - when the job starts
   * - Header ring
     - 160 x 53
     - slot, instrument, mask
     - one cycle before the header
   * - Batch queue
     - 160 x 68
     - markers and seq of a batch
     - one cycle before each header
   * - Flag memory
     - 160 x 1
     - batch opened by the entry has markers
     - with the operand ring

The first flag marks the entry at position 0, which opens its batch in ring
order. The job flag is clear only on an entry that holds markers alone (see
Markers).

Batch seq
~~~~~~~~~

The batch queue entry of the open batch is ``open_desc_r``. Every beat, mapped
or not, writes its own seq and the batch's markers into that entry, so it
ends up with the seq of the closing beat. The entry moves on when a batch
with entries closes or splits, or when markers take an entry of their own. A
batch in which no event was mapped takes nothing, and its entry is simply
reused.

Closing and splitting
~~~~~~~~~~~~~~~~~~~~~

At a closing beat the batch's entries up to ``alloc_ptr_r`` are handed to the
drain through a ready pointer, one cycle after the closing beat's ring write.

A mapped beat on a new slot when the list already holds 64 slots splits the
batch. The 64 listed slots are handed over as a batch of their own, the
split is counted in ``o_split_count``, and the beat opens a new list at
position 0. The splitting beat writes its seq into the next batch queue
entry, so the split batch keeps the seq of the beat before it. If the
splitting beat also closes, both batches are handed over at once.

Markers
~~~~~~~

Markers apply ahead of every job of the batch whose beat carries them, on
whichever beat of the batch they arrive. There are two cases.

Markers on a beat without an event (``mapped`` clear) while the list is still
empty take a ring entry with the job flag clear and a batch queue entry of
their own, at once. They are handed to the drain immediately, ahead of any
entry of the batch that follows. Map calls loaded between batches send one
such beat each, so several of them can arrive before the next event. The
ingress sends such a beat only when an event accepted in its place would have
passed the space check (see Flow control), so it counts against the same
headroom as an event.

Markers that arrive once the batch has an entry, or on its first mapped
beat, are held in ``mark_open_r`` and go into the batch queue with every
beat, so they come out with the batch's first entry. A map call applies only
at a batch boundary and the next call waits for it, so there is at most one
such set per batch. A splitting beat that carries markers gives them to the
new batch, and markers that came earlier stay with the batch being split off.

The drain must know whether a batch has markers as soon as it reads the
batch's first entry (see Marker credits), and the batch queue is read far too
late for that. So a third memory beside the rings, the flag memory, holds
one bit per ring entry and is read together with the operand ring. The entry
that opens a batch (a marker entry, or the first entry of a list) writes its
flag when it is allocated, set if its beat carries markers. Markers held in
``mark_open_r`` set the flag of the open batch's first entry
(``open_first_r``) when they arrive. A beat either opens a batch or brings
such markers, never both, so the memory needs one write port. Flags of the
other entries are never written, and the drain ignores them. The writes are
made one cycle after the lookup to keep the compare off them, and they still
land two cycles before the batch can be read.

For example, a batch touches slot 41 (entry 17, flag cleared) and slot 7
(entry 18, flag cleared), and then a beat on slot 7 brings an enter marker.
The marker goes into ``mark_open_r`` and sets the flag of entry 17, so the
drain knows from entry 17 that the batch needs a credit.

Pipeline
--------

A beat enters in cycle t, which is cycle 2 of the latency budget.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - t
     - List lookup and update, ring entry chosen, batch queue write, split
       and close decided
   * - t+1
     - ``o_touched`` to the shadow
   * - t+2
     - Shadow result on ``i_upd``, operand and header ring write, bypass
       operands registered
   * - t+3
     - Ready pointer moved, bypass job
   * - t+9
     - Header of a bypassed job

Drain
-----

The drain keeps a read pointer ``rd_ptr_r`` into the ring and the ready
pointer ``ready_r``. While they differ it reads the operand ring, one entry
per read, and a job entry starts a job in the cycle after its read. A read is
issued only in a cycle in which no job starts, which spaces jobs at least two
cycles apart and lets them follow each other every two cycles while entries
are waiting.

An entry without a job would cost a cycle this way. The coalescer therefore
passes the position of such an entry to the drain as a hint (one is kept at a
time), and the drain may read a hinted entry in the cycle of a job, which puts
the markers into the gap between two jobs.

Header timeline
~~~~~~~~~~~~~~~

Each entry read leaves a three-bit token (valid, job, first) in a five-stage
delay. The header side walks the ring in the same order with its own pointer
``hdr_ptr_r`` and counts batches by their first entry in ``hdr_batch_r``. In
the cycle before the header is due it reads the header ring at its pointer
and the batch queue at its batch, and in the next cycle, exactly
``KERNEL_LATENCY`` cycles after the job, it presents ``o_hdr``. The markers
of a batch are presented with its first entry, so they come after every
header of the batches before it. When a marker and a header share a cycle,
the marker applies first (Tioga-OBT design, section Streams between units).

Marker credits
~~~~~~~~~~~~~~

The queue manager keeps markers in a bank of two entries until every core
has applied them, and pulses ``o_mark_free`` each time an entry retires. The
drain holds one credit per free bank entry in ``credit_r``, two after reset,
and ``i_mark_free`` gives one back. A batch with markers takes a credit when
its first entry leaves the read register, that is when the entry's flag and
first bit are both set, or when it is bypassed. While ``credit_r`` is zero,
such an entry stays in the read register, no further read is issued and no
job starts, so it and every entry behind it wait. The operand ring and the
flag memory keep their outputs while they are not read, which holds the
entry without a copy. Entries ahead of it have already left.

The credit is taken in the drain, not when the marker reaches the queue
manager, because the marker needs another ``KERNEL_LATENCY`` cycles on the
header timeline and one in the matcher before it gets to the bank. Taking it
early means that markers on that path are always paid for. A returned credit
is used from the next cycle, so that the bank's retire logic does not reach
the read enable.

Markers can therefore leave in consecutive cycles, for example two marker
entries read back to back. In ``remap_burst``, twelve marker entries behind a
64-job batch reach the queue manager in back-to-back pairs, one pair every
ten or eleven cycles, which is the round trip of a credit when the cores
are idle.

The queue manager can also ask for a gap in the job stream, when a marker has
waited 16 cycles in a lane that writes a job row, a dropped row or a staged
record in every cycle. A pulse of ``i_mark_gap`` loads ``gap_r`` with
``MARK_GAP_CYCLES`` (3), and while it counts down the read register is held
and nothing is bypassed, as without a credit. No job leaves in those three
cycles, so the jobs after the gap reach the queue manager three cycles later
and the lane gets two free writes for the marker.

Ring entries are freed as the header side reads them. A batch queue entry is
freed when the first entry of the following batch is read, because only then
is it certain that the batch's last header has been read.

Bypass
~~~~~~

An idle drain takes the job of a one-slot batch from a register of the
shadow result, in the cycle after the ring write (cycle 5 of the latency
budget). The batch must close on a mapped beat on its only slot without
splitting, so the shadow result is the slot's final state. The drain is idle
when it has no ready entry, has no read data in this cycle and started no job
in the previous cycle. A batch with markers (``p3_bypass_mark_r``) is not
bypassed without a credit, and its entry is read from the ring once a credit
returns. The bypass moves both pointers past the entry and sends a token like
any other job, so the header side does not see the difference.

The register costs a cycle of latency and about 740 cells, and it keeps every
path to the kernel ports starting at a flop. Taken straight from ``i_upd``,
the bypass was a path from port to port of about 90 ps at WC, which the
minimum delays between units require to be at least 40 ps at BC. The layout
could not pad it within the time that the port budgets left it, and missed
hold at BC by -7.8 ps. The ready pointer, the hint and the bypass flags move
by the same cycle, so the drain works as before, one cycle later.

Flow control
------------

The coalescer never stalls its inputs. ``o_space_ok`` tells the ingress that
both the ring and the batch queue have more than ``INGRESS_HEADROOM`` free
entries, counting the open batch's queue entry as used. Ring entries are
counted from allocation to the header read, batch queue entries from the
close to the read of the next batch's first entry. The allocations of a
cycle reach the counts one cycle late, so the register is set from the
counts, the late allocations and one more ring entry and two more queue
entries for the beat of the current cycle. The flag is therefore up to two
entries more careful than the bare rule.

A beat of markers alone takes ring and batch queue entries too. The ingress
sends it only in a cycle whose space check, one cycle earlier, would have let
an event in, so it takes the place of such an event in the headroom, and an
assertion (``a_alloc_checked``) checks that every beat that takes entries had
that check behind it. Before, markers of calls at an idle stream took their
entries without the check, so calls made while ``o_s_tready`` was low could
push the ring past the headroom of the events in flight.

As an example of a legal stream at full rate, take a batch that lists 64
slots in its first 64 events and closes after 192, then a batch of 64 events
on 64 new slots, a batch of 192 events on 64 new slots and then batches of
128 events on 64 new slots. It peaks at 131 ring entries in use, and
``o_space_ok`` stays high.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_ev_valid``, ``i_ev``
     - in
     - Beat from the ingress (``event_t``)
   * - ``o_touched``
     - out
     - Sides of the beat's slot touched by the open batch before it, in the
       cycle after the beat
   * - ``i_upd_valid``, ``i_upd``
     - in
     - Shadow result, two cycles after the beat
   * - ``o_space_ok``
     - out
     - Ring and batch queue have room for the events in flight
   * - ``o_job_valid``, ``o_job_kset``, ``o_job_bid``, ``o_job_ask``
     - out
     - Job pulse with kernel set and levels 0 to 8 of both sides
   * - ``o_hdr_valid``, ``o_hdr``
     - out
     - Header of the job ``KERNEL_LATENCY`` cycles earlier
   * - ``o_mark_valid``, ``o_mark``
     - out
     - Remap markers, ahead of a header in the same cycle
   * - ``i_mark_free``
     - in
     - Pulse for each marker bank entry that the queue manager retires
   * - ``o_split_count``
     - out
     - Batches split at the 65th slot, wrapping at 2^32

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Reset
     - Meaning
   * - ``list_slot_r``, ``list_sides_r``
     - 64 x 11
     - none
     - Dirty list entries
   * - ``list_count_r``
     - 7
     - 0
     - Entries in use
   * - ``alloc_ptr_r``, ``open_first_r``
     - 8 each
     - 0
     - Next free ring entry, first entry of the open batch
   * - ``open_desc_r``
     - 8
     - 0
     - Batch queue entry of the open batch
   * - ``mark_open_r``
     - 20
     - 0
     - Markers of the open batch
   * - ``p1_*``, ``p2_*``
     - 36, 24
     - valid bits 0
     - Ring write, ready pointer and bypass of the beat, aligned with
       ``i_upd``, the flag write and whether a bypassed batch has markers
   * - ``p3_*``
     - 20
     - valid bits 0
     - Ready pointer, hint and bypass flags for the drain, a cycle after
       the ring write
   * - ``bypass_kset_r``, ``bypass_bid_r``, ``bypass_ask_r``
     - 3, 180, 180
     - none
     - Shadow result of the previous cycle, the operands of a bypass job
   * - ``ring_used_r``, ``desc_used_r``
     - 8 each
     - 0
     - Entries in use
   * - ``split_count_r``
     - 32
     - 0
     - Split counter
   * - ``rd_ptr_r``, ``ready_r``
     - 8 each
     - 0
     - Drain read pointer, end of the closed entries
   * - ``credit_r``
     - 2
     - 2
     - Free marker bank entries not yet taken
   * - ``gap_r``
     - 2
     - 0
     - Cycles of a requested gap in the job stream still to come
   * - ``hint_valid_r``, ``hint_idx_r``
     - 1, 8
     - 0, none
     - Position of an entry without a job
   * - ``tok_*_r``
     - 3 x 5
     - valid bits 0
     - Tokens on the header timeline
   * - ``hdr_ptr_r``, ``hdr_batch_r``
     - 8 each
     - 0, 159
     - Header side ring pointer and batch

Assertions
----------

The coalescer checks that the list never holds more than 64 slots and never
lists a slot twice, that the ring and the batch queue neither overflow nor
underflow, that a batch holds at most one set of markers and that the shadow
result arrives in step with its own copy of the beat. The drain checks the
job spacing, that every job has its header exactly ``KERNEL_LATENCY`` cycles
later and every header a job, that markers come with the first entry of their
batch, that reads only touch closed entries, that a bypass takes exactly the
entry being closed, and that the header side's pointer matches the entry the
token came from.

For the markers, the coalescer checks that no beat needs two flag writes.
The drain checks that ``credit_r`` stays between zero and two, that no
credit is taken at zero and none returned at two, that a held entry issues
no read and no bypass, and that a credit taken is followed by a marker at the
output exactly ``KERNEL_LATENCY`` cycles later, and every marker is preceded
by such a credit. Independently of the credit logic, it counts the markers sent and
not yet freed, and checks that a marker never leaves while two are
outstanding and that no free pulse arrives while none is. The cover
properties ``c_marker_credit_stall`` (a flagged entry waits for a credit) and
``c_marker_back_to_back`` (markers in consecutive cycles) show that both
cases occur.

Size and timing
---------------

Synthesis of the unit alone on ASAP7 at the slow corner (``make synth`` with
``SYNTH_TOP=tio_coalescer``) gives 4,804 standard cells (905 flops) beside
23 register-file macros. The same run without the marker credits gave 4,723
cells and 21 macros. With the flags in a flop array read by the drain's
address it gave 5,657 cells. The flag memory kept in flops (the same wrapper
without macros) takes about 790 cells and 255 um2 less area in all than the
two macros, each with one used column, but the equivalence check of the
routed unit gave no answer with it, so the release keeps the macros. An earlier run with
a two-entry list gave 1,522 cells, so the 64-entry list with its compare and
write enables costs about 3,350 cells, some 52 per entry. The worst path runs
from the beat through the list compare into the batch queue pointer and meets
2.56 ns with 0.30 ns to spare by the synthesis estimate of the layout, with
the block's input delay of 0.5 ns on the unit's ports.
