Tioga-OBT interface specification
=================================

Tioga-OBT watches a stream of order-book level events for 512 hot instruments
out of 4,096. It keeps a sixteen-level shadow of both sides of every hot
instrument, folds each batch of events into one changed-level mask per
instrument, scores the instrument's book with a five-tap depth kernel and
queues a delivery record for every strategy core whose subscription the batch
hits. Records leave on one stream, one beat per cycle, under per-core credits.

This page states what is seen at the block's ports and registers, which is
enough to build a reference model and tests without reading the RTL. Where two
requests can meet on one address or resource, it gives the outcome or says
that the order is free.

Ports
-----

The block has one clock and one reset. Every input is sampled and every output
changes on the rising edge of ``i_clk``.

.. list-table::
   :header-rows: 1
   :widths: 22 8 8 62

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
     - Level event stream handshake (AXI4-Stream)
   * - ``i_s_tdata``
     - in
     - 128
     - Level event, see Level events
   * - ``i_s_tlast``
     - in
     - 1
     - Closes the feed batch
   * - ``o_m_tvalid``, ``i_m_tready``
     - out, in
     - 1
     - Delivery stream handshake (AXI4-Stream)
   * - ``o_m_tdata``
     - out
     - 128
     - Delivery beat, see Delivery beats
   * - ``o_m_tdest``
     - out
     - 3
     - Core that the beat is for
   * - ``o_m_tlast``
     - out
     - 1
     - Set on every beat
   * - ``i_psel`` ... ``o_pslverr``
     - 
     - 
     - APB4 slave, 16-bit byte address, 32-bit data. ``i_pprot`` is ignored.
   * - ``o_arb_staged``
     - out
     - 8
     - Cores holding a record ready for the arbiter, this cycle
   * - ``o_arb_credit``
     - out
     - 8
     - Cores whose credit count is not zero, this cycle
   * - ``o_arb_grant``
     - out
     - 8
     - Core granted this cycle (one-hot or zero)
   * - ``o_arb_room``
     - out
     - 1
     - The output buffer can take one more grant this cycle

The four ``o_arb_`` outputs are for observation only. A core requests in a
cycle when its bits in ``o_arb_staged`` and ``o_arb_credit`` are both set.

Level events
------------

Each stream transfer carries one event. Bits not listed are ignored.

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
     - Level index k, 0 is the top of the book
   * - 27:8
     - ``QTY``
     - Quantity q in lots, unsigned
   * - 43:32
     - ``INSTR``
     - Instrument, 0 to 4,095
   * - 111:64
     - ``SEQ``
     - Feed sequence number

Every accepted event with ``i_s_tlast`` set closes a batch. A batch is the run
of accepted events from the one after the previous closing event up to and
including its own closing event. The feed is expected to send increasing
sequence numbers, but the block does not check them.

An event applies to the side ``SIDE`` of the instrument's sixteen-level row as
follows, with q the event's quantity and k its level.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Row change
     - Changed levels
   * - update
     - Level k becomes q
     - k
   * - insert
     - Levels k to 14 move down one place, level 15 falls out, level k becomes q
     - k to 15
   * - delete
     - Levels k+1 to 15 move up one place, level 15 becomes q
     - k to 15
   * - resync
     - Level k becomes q
     - 0 to 15

An insert or delete at level 15 therefore only sets level 15 to q. For a
delete, q is the quantity of the level that comes into view at the bottom, or
0 if there is none. The changed levels are marked even when a quantity does
not change.

Changed-level mask
~~~~~~~~~~~~~~~~~~

A mask is 32 bits. Bit k is level k of the bid side and bit 16+k is level k of
the ask side, so ``0x0007_0007`` names the top three levels of both sides.

Batches and jobs
----------------

Each batch produces one job for every hot slot that a mapped event of the
batch touched, in the order in which the batch first touched the slots. A job
carries:

* the slot and the instrument mapped to it,
* the batch mask of the slot, which is the OR of the changed levels of every
  event of the batch on that slot,
* the slot's book after the last event of the batch, of which levels 0 to 8 of
  each side feed the kernel,
* the batch's sequence number, which is ``SEQ`` of the batch's closing event,
  whether or not that event's instrument is mapped.

A batch that touches more than 64 slots is split. The slots touched before the
65th form a batch of their own whose sequence number is that of the last
mapped event before the event that touched the 65th slot, the split is counted in
``SPLITS``, and the 65th slot starts the next batch. Where a rule counts from
a batch's closing handshake, the split-off batch counts from the handshake of
the event that touched the 65th slot. A split is not a batch boundary for map
calls. A batch in which no event is mapped produces no job.

Depth kernel
~~~~~~~~~~~~

Each hot slot uses one of eight kernel sets, chosen when the instrument is
mapped. A set holds five signed 12-bit weights w0 to w4. For one side, with x_i
the quantity at level i of the job's book, the kernel forms

    y_j = w0 x_j + w1 x_(j+1) + w2 x_(j+2) + w3 x_(j+3) + w4 x_(j+4),   j = 0 to 4

in exact integer arithmetic, and the job carries the five differences

    d_j = sat32(y_j(bid) - y_j(ask))

where sat32 limits a value to the signed 32-bit range, -2^31 to 2^31-1. A
three-tap kernel is a set with w3 = w4 = 0. The block computes this through
a factorized form (see the design description), but the result is exactly the
direct form above.

Matching
~~~~~~~~

Each core c has an interest mask ``INTEREST``, an output select ``J`` (0 to 4),
a threshold ``THRESHOLD`` (unsigned, 0 disables it) and a priority ``PRIO``
(0 to 3, 3 highest), and a subscription bit for each slot. For a job, core c
has

* an interest hit when ``(job mask AND INTEREST) != 0``,
* a threshold hit when ``THRESHOLD != 0`` and ``|d_J| >= THRESHOLD``,

both with the configuration in force when the job is matched.

Per-core records
----------------

For every core and slot the block keeps a record state: an accumulated mask, a
resync flag, a conflated flag and whether the record is pending. A pending
record is one that waits in the core's queue, which holds up to 32 records
plus the one staged for the arbiter. At most one record per core and slot is
pending.

Every job is applied to every core, in job order, as follows.

1. The job's mask is ORed into the record's accumulated mask, whether or not
   the core is subscribed to the slot.
2. If the record is pending, it is conflated in place. It keeps its place in
   the queue, its conflated flag is set and the core's ``CONFLATIONS`` counter
   increments.
3. Otherwise, if the core is subscribed to the slot and it has an interest
   hit, a threshold hit or the record's resync flag set, the record becomes
   pending at the tail of the core's queue.

When a record becomes pending in a core whose queue already holds 32 records,
the oldest record of the queue (never the staged one) is dropped first. A
place left by a record that a marker discarded still counts towards the 32
until it reaches the head of the queue. A new record that finds such a place
at the head removes it without a drop, and still goes to the tail. The
dropped slot's record state becomes an accumulated mask of all ones with the
resync flag set, the conflated flag clear, not pending, and the core's ``DROPS`` counter increments.

The record state of every slot carries the kernel outputs, instrument and
sequence number of the slot's latest job, shared by all cores.

A core that has no staged record in cycle t, because the last one was granted
or there was none, stages its oldest pending record for the arbiter
(``o_arb_staged``) in cycle t + 4 at the latest, whatever the jobs do. Each
place ahead of that record left by a discarded record adds up to 3 cycles,
and cycles in which a map call's markers are being applied to the core (see
Remapping) are not counted. A job on the slot of the oldest record can be
folded into it in the cycle in which it is staged, and the staged record then
carries that job with ``CONFLATED`` set.

A record taken out of the queue for staging can still be discarded by a marker
that follows that cycle's job, before ``o_arb_staged`` shows it. It is then
neither delivered nor dropped, and the job finds its place free. For example,
core 5 has one credit, a staged record and a full queue of 32 with slot 491 at
the head. Its staged record is granted in cycle g, a job that makes a new
record of core 5 is applied in the same cycle, and the enter marker of a map
call onto slot 491 follows that job. The job's record is queued without a drop,
``o_arb_staged`` of core 5 stays low until the next record is staged, slot
491's record is neither delivered nor counted in ``DROPS``, and slot 491
starts again with resync.

A granted record is delivered with the accumulated mask and the two flags, the
instrument, sequence number and d_J (with the core's ``J`` in force at the
start of the grant cycle) of the slot's latest job, all as they stood before
any job was applied in the grant cycle. Granting clears the record state (mask zero, flags clear, not
pending). A job applied in the grant cycle or later therefore starts the next
record.

The rules above give the two properties that cores rely on. Every level
changed since a core's last record for an instrument is in the next record's
mask, or that record carries resync. Per core and instrument, delivered
sequence numbers strictly increase, given increasing feed sequence numbers.

Delivery beats
--------------

``o_m_tdest`` names the core and ``o_m_tlast`` is always set.

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 31:0
     - ``MASK``
     - Accumulated changed-level mask
   * - 63:32
     - ``D``
     - d_J, signed
   * - 111:64
     - ``SEQ``
     - Sequence number of the latest batch folded in
   * - 123:112
     - ``INSTR``
     - Instrument
   * - 124
     - ``CONFLATED``
     - The record folded in a job while pending
   * - 125
     - ``RESYNC``
     - A record for this instrument was dropped or the slot was remapped. The
       mask is all ones and the core must reread the book.
   * - 127:126
     - 
     - Zero

Arbitration and credits
~~~~~~~~~~~~~~~~~~~~~~~

A core requests when it has a staged record and its credit count is not zero.
In a cycle in which ``o_arb_room`` is set and at least one core requests, the
arbiter grants exactly one core, and that core's credit count decreases by one.
Granted beats pass through an output buffer of four beats and leave in
grant order. A grant needs a free place in that buffer for every beat granted
and not yet in it, so ``o_arb_room`` is clear while the buffer and the beats
in flight fill it.

Each core has an effective priority, the smaller of 3 and ``PRIO`` plus the
number of whole 64-cycle periods that the core has waited. A core's wait count
is the number of consecutive earlier cycles in which it requested and was not
granted. It returns to zero in a cycle in which the core is granted or does
not request. The arbiter picks the highest effective priority among the
requesting cores, and within that priority the first requesting core at or
after that priority's round-robin pointer, in the order 0, 1, ..., 7, 0. After
a grant at priority p to core c, pointer p moves to c+1 modulo 8. All pointers
start at 0.

A credit count is 16 bits and starts at zero. Writing n to ``CREDIT`` adds n.
A grant and a credit write in the same cycle both apply. A result above 65,535
saturates at 65,535 and sets the core's sticky ``CREDIT_OVF`` error bit.

Remapping
---------

The forward map gives each of the 4,096 instruments a valid bit, a slot and a
kernel set, and the reverse map gives each slot a valid bit, an instrument and
a kernel set. A map call changes both at a batch boundary, so the events of one
batch all see one mapping.

A call is accepted only while ``STATUS.MAP_BUSY`` is clear. It then applies at
the first batch boundary after its accepting write, which is at once if no
batch is open (after reset, or when the last accepted event closed its batch),
or else at the closing event of the open batch. Events accepted after the
boundary see the new mapping. ``MAP_BUSY`` stays set until the call has applied
and the map memories are written, which takes at most 16 cycles when the
stream is idle. Software loads maps before traffic by writing a call and
polling ``MAP_BUSY`` before the next.

.. list-table::
   :header-rows: 1

   * - Call
     - Effect at the boundary
   * - map(B, s, k), slot s held A
     - B maps to s with set k, A becomes unmapped, s starts fresh, enter s
   * - map(B, s, k), slot s was free
     - B maps to s with set k, s starts fresh, enter s
   * - map(B, s, k), B was in slot s0
     - as above, and slot s0 becomes free, leave s0
   * - map(B, s, k), B already in s
     - only B's kernel set changes
   * - unmap(B), B in s0
     - B becomes unmapped, slot s0 becomes free, leave s0
   * - unmap(B), B unmapped
     - nothing

A slot that starts fresh gives its new instrument an empty book (every level of
both sides zero). The enter and leave markers act on every core's record state
for the slot, in job order, between the last job of the batch before the
boundary and the first job after it:

* leave s: the record state of s is cleared and any record of s still queued or
  staged is discarded without delivery,
* enter s: as leave s, and then the accumulated mask becomes all ones with the
  resync flag set.

A record for an instrument therefore never carries another instrument's
levels, and the first record of a newly mapped instrument for each subscribed
core carries resync. A staged record granted in the same cycle as a marker is
still delivered.

Markers of several map calls can follow each other closely, for example when
calls are made at an idle stream while the block is still working through a
backlog of batches. They are applied in job order whatever their spacing. A
map call's markers are applied to every core's records within 42 cycles of
their place in job order, whatever the traffic. Normally that takes a few
cycles. A core that drops or restages a record after every job at the
highest job rate (one job every two cycles) leaves no cycle free for a marker,
so once a marker has waited 16 cycles the block holds the job stream for 3
cycles to apply it. The block holds at most two markers at a time, so the jobs
behind a third one wait until the oldest has been applied to every core, and
the third marker follows two cycles later. All of this only delays jobs and
never changes their records.

Events for an unmapped instrument are dropped and counted in ``UNMAPPED``. A
closing event for an unmapped instrument still closes its batch.

Registers
---------

All registers are 32 bits at word-aligned byte addresses. Fields not listed
read as zero and are ignored on write.

.. list-table::
   :header-rows: 1
   :widths: 12 18 8 62

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x5449_4F01
   * - 0x0004
     - ``STATUS``
     - RO
     - [0] ``INIT``, reset sweep running. [1] ``MAP_BUSY``, a map call is
       pending or the sweep is running.
   * - 0x0008
     - ``ERROR``
     - RW1C
     - [7:0] ``CREDIT_OVF``, one sticky bit per core
   * - 0x0010
     - ``UNMAPPED``
     - RO
     - Events dropped for unmapped instruments, wraps at 2^32
   * - 0x0014
     - ``SPLITS``
     - RO
     - Batches split at the 65th slot, wraps at 2^32
   * - 0x0020
     - ``MAP_CMD``
     - RW
     - [11:0] ``INSTR``, [24:16] ``SLOT``, [30:28] ``KSET``, [31] ``MAP`` (1
       map, 0 unmap). A write issues the call. Reads return the last call
       accepted.
   * - 0x0040
     - ``KW01``
     - RW
     - [11:0] ``W0``, [27:16] ``W1``, staged weights, two's complement
   * - 0x0044
     - ``KW23``
     - RW
     - [11:0] ``W2``, [27:16] ``W3``
   * - 0x0048
     - ``KW4``
     - RW
     - [11:0] ``W4``
   * - 0x004C
     - ``KCMD``
     - RW
     - [2:0] ``KSET``. A write loads the staged weights into that set. Reads
       return the last set loaded.
   * - 0x0100 + 16k
     - ``KSET_W01`` (k = 0 to 7)
     - RO
     - Weights of set k, same layout as ``KW01``
   * - 0x0104 + 16k
     - ``KSET_W23``
     - RO
     - same layout as ``KW23``
   * - 0x0108 + 16k
     - ``KSET_W4``
     - RO
     - same layout as ``KW4``
   * - 0x0200 + 32c
     - ``INTEREST`` (c = 0 to 7)
     - RW
     - Interest mask of core c
   * - 0x0204 + 32c
     - ``CFG``
     - RW
     - [2:0] ``J``, 0 to 4. [5:4] ``PRIO``.
   * - 0x0208 + 32c
     - ``THRESHOLD``
     - RW
     - Threshold on |d_J|, unsigned, 0 disables
   * - 0x020C + 32c
     - ``CREDIT``
     - RW
     - A write adds [15:0] to core c's credits. Reads return the count.
   * - 0x0210 + 32c
     - ``DROPS``
     - RO
     - Records dropped from core c's full queue, wraps at 2^32
   * - 0x0214 + 32c
     - ``CONFLATIONS``
     - RO
     - Jobs folded into a pending record of core c, wraps at 2^32
   * - 0x0800 + 4s
     - ``SUB`` (s = 0 to 511)
     - RW
     - [7:0] subscription bits of slot s, bit c for core c
   * - 0x1000 + 4s
     - ``RMAP`` (s = 0 to 511)
     - RO
     - Reverse map of slot s: [11:0] ``INSTR``, [18:16] ``KSET``, [31]
       ``VALID``. ``INSTR`` and ``KSET`` have no meaning while ``VALID`` is
       clear.

Register accesses complete without wait states, with two exceptions. Reads of
``UNMAPPED``, ``SPLITS``, ``DROPS``, ``CONFLATIONS`` and the ``KSET``
registers take exactly one wait state, so ``PREADY`` is high in the second
access cycle. ``SUB`` and ``RMAP`` accesses take a few cycles because they
reach a memory. Every register and counter reads zero after reset except
``ID`` and ``STATUS``.

Counter reads
~~~~~~~~~~~~~

Each counter event is counted in one particular cycle, given in the table
below. A counter read returns the number of events counted since reset in the
cycles before the read's setup cycle, modulo 2^32. An event counted in the
setup cycle or later is not included, however long the access waits.

.. list-table::
   :header-rows: 1

   * - Counter
     - An event is counted in cycle
   * - ``UNMAPPED``
     - t + 2, where t is the handshake cycle of the dropped event
   * - ``SPLITS``
     - t + 3, where t is the handshake cycle of the event that touched the
       65th slot
   * - ``CONFLATIONS``
     - The cycle after the queue manager folds the job into the pending
       record. This is not seen at the ports, but it is never later than the
       cycle in which that record is granted (``o_arb_grant``).
   * - ``DROPS``
     - The cycle after the queue manager drops the record. This is not seen at
       the ports.

For example, an event for an unmapped instrument accepted in cycle 100 is
counted in cycle 102. A read of ``UNMAPPED`` whose setup cycle is 102 does
not include it, and one whose setup cycle is 103 does. A read whose setup cycle
fell inside reset is timed from its first access cycle instead.

No event is counted during the reset sweep, so a counter read in the sweep
returns zero, again with one wait state.

An access gets ``PSLVERR`` and has no side effect when its address is not in
the table, is not word-aligned or writes a read-only register, when a write has
``PSTRB`` other than 0xF, when a ``CFG`` write gives ``J`` above 4, and when a
``MAP_CMD`` write finds ``MAP_BUSY`` set. Such an access completes at once,
also during the reset sweep.

Register sequences
~~~~~~~~~~~~~~~~~~

The testbench's bus-functional tasks perform these sequences.

map(instr, slot, kset)
   Poll ``STATUS`` until ``MAP_BUSY`` is clear, write ``MAP_CMD`` with
   ``MAP`` = 1, then poll until ``MAP_BUSY`` is clear. unmap(instr) is the same
   with ``MAP`` = 0.

kernel(kset, w0..w4)
   Write ``KW01``, ``KW23`` and ``KW4``, then write ``KCMD`` with the set.

subscribe(core, slot, levels, j, thr, prio)
   Write the core's ``INTEREST`` with levels, ``CFG`` with j and prio and
   ``THRESHOLD`` with thr, then read ``SUB`` of the slot, set bit core and
   write it back. Interest, J, threshold and priority are per core, so the last
   subscribe call of a core sets them for all of its slots.

credit(core, n)
   Write the core's ``CREDIT`` with n.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Map call and events of the open batch
     - The call applies at the batch's closing event, never inside a batch.
   * - Map call write and an event accepted in the same cycle
     - The event is before the call. If it opens a batch, the call waits for
       that batch to close.
   * - ``KCMD`` write and jobs in flight
     - A job uses one set's weights for both sides. Jobs that reach the kernel
       after the write completes use the new weights. For a batch already in
       the block when the write completes, the order is free.
   * - ``SUB``, ``INTEREST``, ``CFG`` or ``THRESHOLD`` write and jobs in flight
     - Jobs matched after the write completes see the new value. For a job
       already in the block, the order is free. A job is in the block from the
       cycle after its batch's closing handshake until it is applied to the
       per-core records, which is before the grant of any record that carries
       it or a later job of its slot, and at most 1,024 cycles after that
       handshake.
   * - Credit write and a grant of the same core in one cycle
     - Both apply.
   * - Job and grant of the same core and slot in one cycle
     - The grant takes the record as it stood before the job. The job then
       finds the record not pending and starts a new one.
   * - Marker and grant of the same slot in one cycle
     - The grant goes first and the record is delivered.
   * - Drop and new pending record in one core in one cycle
     - The oldest record is dropped first, then the new one is queued at the
       tail.
   * - Change of ``J`` while a record is pending
     - A ``CFG`` write that completes before the grant cycle sets the ``J``
       of the beat. One that completes in the grant cycle or later does not.
   * - ``PRIO`` write and arbitration
     - The new priority applies from the cycle after the write completes.
   * - Credit overflow and a write-1-to-clear of its ``ERROR`` bit in one
       cycle
     - The bit stays set.

Errors and limits
-----------------

.. list-table::
   :header-rows: 1

   * - Condition
     - Behaviour
   * - Event for an unmapped instrument
     - Dropped and counted in ``UNMAPPED``. A closing event still closes its
       batch.
   * - Batch touching a 65th slot
     - Split before the 65th slot and counted in ``SPLITS``
   * - New pending record in a full queue
     - Oldest record dropped, its state set to resync and all ones, counted in
       ``DROPS``
   * - Internal buffers nearly full
     - ``o_s_tready`` low until space is freed. No accepted event is lost.
   * - Credit above 65,535
     - Saturates, ``CREDIT_OVF`` set
   * - Map call while ``MAP_BUSY``, undefined or read-only register written,
       bad alignment or strobes, ``J`` above 4
     - ``PSLVERR``, no side effect

Reset
-----

``i_rst_n`` is synchronous and resets the whole block, which has a single
clock domain. While it is low, ``o_s_tready``, ``o_m_tvalid`` and ``o_pready``
are low and no transfer is accepted.

Reset returns the block to its power-on state, with no maps, subscriptions,
kernel weights or credits, every counter zero and every slot fresh. In the
cycle after ``i_rst_n`` rises, a sweep of 512 cycles starts that clears the map
and record memories. During the sweep ``STATUS.INIT`` and ``STATUS.MAP_BUSY``
read 1, ``o_s_tready`` and ``o_m_tvalid`` are low, accesses to ``SUB`` and
``RMAP`` wait until the sweep has ended, and every other register access
completes as usual, from the first cycle after reset. Nothing accepted before
a reset is ever delivered after it.

Performance
-----------

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
   * - Latency from the closing handshake of a one-event batch to its
       delivery beat, for an idle core of priority 3 holding credit, with
       ``i_m_tready`` high
     - At most 16 cycles. The handshake cycle is cycle 0 and the beat is
       valid in cycle 16 at the latest.
   * - Event rate while every 256-cycle window of the stream touches at most
       one slot per two events
     - One event per cycle, ``o_s_tready`` always high, with the limit on
       map calls below
   * - Delivery rate
     - One beat per cycle over all cores. One core gets at most one beat
       every two cycles, and exactly that while it has records waiting and
       credit, ``i_m_tready`` is high, no other core requests and no job or
       marker is applied to its records. For example, a core with a
       staged record, a full queue and no credit, given 32 credits by a
       ``CREDIT`` write that completes in cycle C, has its first beat valid
       in cycle C + 3 and its 32nd in cycle C + 65.

A map call made while a core drops or restages a record after every job can
hold the job stream for 3 cycles (see Remapping). At the highest event rate
the block makes these cycles up only when the stream slows, and its buffers
hold the delayed jobs of 64 such map calls. More such calls without a pause
in the stream can make ``o_s_tready`` fall.
