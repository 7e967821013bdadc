Level book
==========

The level book (``tio_obb_levels``) keeps the price levels of every
instrument side and the instrument state, and turns each level operation from
the order table into at most one level event. It takes one operation every
two cycles and hands the egress one result exactly three cycles after every
operation other than ``OP_MAINT``. The rules it implements are in the
Tioga-OBB interface specification, sections Level book and Instrument state,
and the slot schedule is in the Tioga-OBB design, section Slot schedule.

The unit is three files. ``tio_obb_levels_pkg`` holds the row and header
types, ``tio_obb_row_update`` holds the row register and applies one level
operation to it, and ``tio_obb_levels`` holds the memories, the forwarding,
the rank compares, the instrument state, the results, the recovery posts and
the book window.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 18 52

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``i_op_valid``, ``i_op``
     - in
     - ``op_t``
     - One level operation, at most every second cycle (cycle L)
   * - ``i_init_valid``, ``i_init_addr``
     - in
     - ``INIT_DEPTH`` words
     - Memory sweep. Addresses of ``INSTRUMENTS`` or more are ignored.
   * - ``o_res_valid``, ``o_res``
     - out
     - ``result_t``
     - Result at L+3 for every operation but ``OP_MAINT``
   * - ``o_book_done``
     - out
     - 1
     - Pulse at L+3 of an ``OP_MAINT`` with ``book`` set
   * - ``i_book_word``, ``o_book_rdata``
     - in, out
     - 6, 32
     - Book window word, read from the copy in the same cycle
   * - ``o_post_try``, ``o_post_instr``
     - out
     - 1, ``instr_t``
     - Recovery post try at L+3, straight from registers
   * - ``i_post_room``
     - in
     - 1
     - The recovery FIFO can take a post in this cycle
   * - ``o_count``
     - out
     - 3
     - Pulses of ``NO_LEVEL``, ``OVERFLOW`` and ``EXHAUSTED``, in that order,
       at L+3

The parameters are ``INSTRUMENTS`` and ``INIT_DEPTH``, as the top level sets
them.

Memories
--------

A side row holds 32 levels, best first. Level k sits in bits 81k+80 to 81k of
the 2,592-bit word, and each level is a price (32 bits), an aggregate
quantity (32 bits) and an order count (17 bits), in that order from the top.
Only levels below N are defined. The sweep writes headers only, and a row
beyond N may hold anything, so every use of a row (rank, publish, book
window) masks the levels at N and above.

The header of an instrument is one 49-bit word:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
   * - 48
     - unbuilt
   * - 47
     - marked
   * - 46
     - posted
   * - 45:40, 39:23
     - N and D of the ask side
   * - 22:17, 16:0
     - N and D of the bid side

Both memories are ``tio_ram_1rw_tiles``. The rows are addressed by
instrument and side, with the side as the lowest bit. Where a memory is 2,048
words or deeper we use tiles of 2,048 words, which the wrapper builds from the
2048x39 macro. At the default size the rows then take 268 macros instead of
2,592 of the 256x32 kind with 256-word tiles, for about the same area, and
the headers take four. Every tile gets the same address and data, only the
addressed tile is enabled, and the read data is picked by the tile select of
the read.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - L
     - read
     - Row and header are read at the operation's instrument and side. The
       operation is compared with the one in the apply stage for forwarding.
   * - L+1
     - forward and rank
     - The row register and the header register take the memory's words, or
       the words that the operation before is writing. 32 compares give the
       better mask.
   * - L+2
     - apply
     - The row update picks the case of the level table and rewrites the row
       register in place. The header register takes the new header, and the
       event, exhaustion and the post try are worked out.
   * - L+3
     - write and result
     - Both registers are written back, and the result, post and counter
       pulses leave.

Reads of the next operation come at L+2 and writes at L+3, so with operations
an even number of cycles apart the one port of each memory never sees a read
and a write in one cycle. The read data has to be captured at L+1, because
the write of the operation before makes the macro's read data unknown from
L+2 on.

The row lives in one register of 2,592 bits from L+1 to L+3. It is loaded
once, rewritten once and written from directly, which is safe because the
next operation loads it at its own L+1, our L+3 at the earliest. The header
register works the same way. The operation itself is held in ``op_r`` from
L+1 to L+2. Each bit of the row register takes one of eight sources: the
four memory tiles, the bit itself, the new level, and the bits of the levels
above and below.

Forwarding
~~~~~~~~~~

The operation before writes in this operation's L+1, so its read at L misses
that write. At L we compare the instrument and side with the operation in the
apply stage and register the outcome. At L+1 the row register keeps its
value when the operation before was an ``OP_LEVEL`` of the same row, and the
header register takes the header being written when the operation before was
of the same instrument. An ``OP_LEVEL`` always writes its row, even when
nothing changed, so that the forwarding test does not wait for the apply
stage. ``OP_NONE``, ``OP_LEVEL``, ``OP_MARK``, ``OP_CLEAR`` and
``OP_PUBLISH`` write the header. The operation two before has written by L
and is seen in the memory.

Rank
----

For a price p the rank k is the number of stored levels better than p. We
use one magnitude compare per level for both sides. A bid level is better
when its price is above p. An ask level is better when its price is not
above p - 1, and no ask level is better than p = 0. The compares are masked
to i < N. Because the stored prices are strictly ordered, the better mask is
a run of ones from level 0, and k is where the run ends (0 to 32). The level
at the rank is picked in the apply stage, and the level exists when k < N
and its price is p. For example, a bid row 101, 100, 98 with N = 3 and p = 99
gives the better mask 011 and k = 2, and level 2 has price 98, so the level
does not exist and an add inserts at level 2.

Level table
-----------

The row update takes the counts delta as the kind of operation: +1 adds, -1
removes, 0 changes. Level k is picked once, ``qty_delta`` is added to its
quantity with two extra bits, and the sum is held at 0 or 2^32 - 1, which
raises ``OVERFLOW``.

.. list-table::
   :header-rows: 1
   :widths: 26 30 24 20

   * - Case
     - Condition
     - Row, N and D
     - Event
   * - add to a level
     - exists
     - level k quantity and count grow
     - update k, new quantity
   * - insert
     - add, no level, k < N
     - levels k.. move down, level k = (p, a, 1). N + 1, or at N = 32 the old
       level 31 falls out and its count goes to D
     - insert k, a
   * - append
     - add, no level, k = N < 32, D = 0
     - level N = (p, a, 1), N + 1
     - insert k, a
   * - deep add
     - add, no level, otherwise
     - D + 1
     - none
   * - remove from a level
     - remove, exists, count above 1
     - level k quantity shrinks, count - 1
     - update k, new quantity
   * - delete
     - remove, exists, count 1
     - levels k+1.. move up, N - 1
     - delete k, level 16's quantity if N > 16, else 0
   * - deep remove
     - remove, no level, k = N, D > 0
     - D - 1
     - none
   * - change
     - change, exists
     - level k quantity changes
     - update k, new quantity
   * - deep change
     - change, no level, k = N, D > 0
     - nothing
     - none
   * - no level
     - remove or change, any other case
     - nothing, ``NO_LEVEL``
     - none

An event is made only for k < 16, and its quantity is held at 2^20 - 1. The
delete reports level 16 of the old row because that level moves up into
level 15. A remove that empties its level still counts ``OVERFLOW`` when the
quantity would go below zero, because the stored quantity was wrong.

Insert and append use the same row selects: level k takes the new level and
every level after k takes the one before it, which for an append only moves
undefined levels. Outside the apply stage of an ``OP_LEVEL`` every level keeps
its value. The new row is

* level i < k kept,
* level k new (insert, append) or updated (add, remove, change),
* level i > k from level i - 1 (insert, append), or
* level i >= k from level i + 1 (delete, with zero into level 31).

Instrument state
----------------

An instrument is marked by ``NO_LEVEL``, ``OVERFLOW``, exhaustion and
``OP_MARK``, but only when it is not unbuilt. The mark takes effect in the
same slot, so the event of that slot already leaves with opcode resync. An
unbuilt instrument makes no event and is neither marked nor posted, while its
errors are still counted. ``OP_CLEAR`` writes the header with N = D = 0 on
both sides, unbuilt set and marked and posted clear. Its rows are not
touched. ``OP_PUBLISH`` clears unbuilt in both of its slots, which is the
same as clearing it in the first, and then judges its side for exhaustion.

Exhaustion and turn
~~~~~~~~~~~~~~~~~~~

A side is judged once per message, after the message's last level operation:
it is exhausted when D > 0 and N < 16. The slot with ``op_last`` is judged
when it is an ``OP_LEVEL``, or an ``OP_NONE`` whose slot before was an
``OP_LEVEL`` without ``op_last``. The second form is the MOVE slot of a
MODIFY that kept its price. We remember that first slot in one flag, which
every message slot sets or clears and maintenance slots leave alone. An
exhausted side counts ``EXHAUSTED`` and marks the instrument.

An exhausted slot sets ``turn`` in its result only when the first slot of
the same message left an event, so that the egress turns that held event into
resync. A second flag remembers whether the first slot left an event, and a
single-slot message never sets ``turn``.

For example, take a bid side with levels 100, 99, 98, 97, 95 down to 84
(N = 16) and one deep order. A MODIFY moves the only order at 97 to 96. The
MODIFY slot deletes level 3 (N = 15, event delete 3 with quantity 0) and is
not judged. The MOVE slot inserts 96 at level 3 (N = 16) and is judged, so
the side is not exhausted. Had the order moved to 50, the MOVE slot would
have made a deep add with N = 15 and D = 2, the side would be exhausted, and
the MOVE's result would carry ``turn`` for the held delete.

Each ``OP_PUBLISH`` slot judges its own side, the bid side in the first slot
and the ask side in the second, after clearing unbuilt. An exhausted side
counts ``EXHAUSTED`` and marks the instrument in its own slot, so a PUBLISH
with both sides exhausted counts twice. The slot's post try sees the mark.
A publish result never sets ``turn``, because its events are resync anyway.
For example, a snapshot that ends with 15 bid levels and one deep bid order
counts ``EXHAUSTED`` in the bid slot, which also tries the post, and every
later event of the instrument leaves as resync until the next CLEAR.

Posts
~~~~~

Every ``OP_NONE``, ``OP_LEVEL``, ``OP_MARK`` and ``OP_PUBLISH`` slot of an
instrument that is marked (after the slot's own marking) and not posted tries
a post. The try is registered at L+2 and leaves at L+3 as ``o_post_try``
with ``o_post_instr``. In that cycle the register unit pushes it into the
recovery FIFO when ``i_post_room`` is high and counts ``RECOVERY_OVERFLOW``
when it is low. The posted bit of the header written in that cycle takes the
same outcome from ``i_post_room``, and so does the header forwarded to the
next operation.

The room only reaches the header memory and the header register here. We keep
it away from the outputs because a path from ``i_post_room`` to an output
would cross two unit boundaries in one cycle, and the port budgets of the
layout leave no delay that meets setup and hold on such a path.

Results
-------

Every result copies ``last``, ``op_last`` and ``seq`` from its operation.

.. list-table::
   :header-rows: 1

   * - Operation
     - Result
   * - ``OP_LEVEL``
     - ``event_valid`` when the case makes an event and the instrument is
       built. The opcode is resync when the instrument is marked.
   * - ``OP_NONE``, ``OP_MARK``
     - No event. ``turn`` may be set on an ``OP_NONE``.
   * - ``OP_PUBLISH``
     - ``publish`` set and ``event_valid`` clear. ``publish_qty`` holds
       levels 0 to 15 of the slot's side held at 2^20 - 1, 0 at N and above.
       ``event_data`` carries the instrument, the side and opcode resync.
   * - ``OP_CLEAR``, ``OP_CLOSE``
     - No event. ``OP_CLOSE`` touches no memory.

``event_data.instr`` and ``event_data.side`` are set on every result, and
``level`` and ``qty`` are zero when there is no event. The result is defined
only while ``o_res_valid`` is high. ``publish_qty`` is formed at L+3 from the
row register, which a PUBLISH leaves unchanged, and is defined only on a
publish result.

Book window
-----------

An ``OP_MAINT`` with ``book`` set reads the row and header like any other
operation and, at L+2, copies levels 0 to 15 from the row register, N, D and
the three state bits into the copy registers. These are reset to zero and
keep their value until the next copy. ``o_book_done`` pulses at L+3.
``o_book_rdata`` is word ``i_book_word`` of the copy, decoded from the
registers without a clock: word 0 is ``BOOK_INFO`` as the register table of
the specification lays it out, and words 1 + 3k, 2 + 3k and 3 + 3k are the
price, quantity and count of level k. The decode picks the level first and
the field second. Levels at the copied N and above read 0, so the copy itself
is not masked. Other words read 0.

Verification
------------

The unit testbench (``tb_levels``) drives operations at the full rate into
the unit with 4,096 instruments and a sweep of 8,192 words, and checks every
output in every cycle against a reference book written from the level table.
The reference keeps each side as a list of levels and counts the rank by
walking it. Directed cases come first: every case of the level table on both
sides, held quantities at both limits, a full row with level 31 falling out
with three orders, deep orders, the MODIFY example above both ways, a MODIFY
of a deep order that stays deep on an exhausted side (no ``turn``), an
unbuilt instrument, PUBLISH of snapshots with the bid side, the ask side,
both sides or neither side exhausted, levels at prices 0 and 2^32 - 1 on both
sides, and posts that find no room and succeed later. Random traffic then
follows order-table rules (ADD, MODIFY, REDUCE, DELETE on a list of live
orders) with raw level operations, errors, CLEAR, PUBLISH, CLOSE, book
copies, idle slots, sweeps and one reset. The test fails unless each case has
been seen a minimum number of times, among them publishes and book copies of
the row that the operation before has just written.

.. list-table::
   :header-rows: 1

   * - Test
     - Seed
     - Messages
   * - ``levels_unit``
     - 1
     - 30,000
   * - ``levels_unit_2``
     - 7
     - 30,000
   * - ``levels_unit_long``
     - 3
     - 200,000
   * - ``levels_unit_random_init``
     - 4
     - 30,000, with the unit's state random at the start

Synthesis
---------

The results below are at the slow corner with the 2,560 ps clock. The
builder's synthesis keeps the unit as a module of its own, and the unit
alone was also synthesized and checked for equivalence.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Macros
     - Spare time
   * - Whole builder, ``tio_obb_levels``
     - 26,342
     - 4,241
     - 272
     - 20 ps (whole builder)
   * - Unit alone
     - 25,001
     - 4,241
     - 272
     - 18 ps

Before the row was kept in one register, the same runs gave 38,858 and
35,550 cells (7,367 registers). The row register and the select in front of
it take about six cells for each of its 2,592 bits. Runs of the unit alone
with parts left out give about 4,600 cells for the copied levels of the book
window and about 1,000 for the rank compares. The latest path of the unit
runs from the better mask through the level at the rank, the quantity adder
and the hold at the limits into the row register. Synthesis trades the spare time for area
and estimated about 1,160 ps to spare for a build for speed. The equivalence
checker found the synthesized netlist of the unit equal to the RTL, with the
272 macros compared at their pins.

Layout
------

The builder is laid out at reduced sizes (256 instruments, ``INIT_DEPTH`` of
256), where the unit holds 164 macros of the 256x32 kind: two row tiles of 81
macros each and two header macros. Every macro has its pins on its left edge,
so the macros are stacked in columns, each with a routing channel on its pin
side, and the core is lowered to 23.9 % utilization so that 17 such columns
fit. The die is then 508 um square, and the standard cells take a small part
of it.

The order of the macros in these columns decides whether the unit routes.
Each row tile holds the whole 2,592-bit row, one macro for every 32 bits, so
bit b of the row register writes and reads bit b of a macro in each tile. The
row update only moves a level to the one above or below it, and few signals
cross the whole row: the better mask, the level at the rank and the new
level. We therefore place the macros with ``syn/tio_obb_macro_place.tcl``,
which keeps the two macros of each 32-bit slice together and lays the slices
out in bit order, up the first column, down the second and so on. The logic
of each level then sits next to its own macros. The placement of every other
unit (``syn/macro_place.tcl``) sorts the macros by name, which here puts the
two tiles on opposite sides of the core and the slices in the order 0, 1, 10,
11 and so on. Every column then reaches the same cluster of row logic, and
global routing gave up with 1.31 million tracks of overflow and 11.5 m of
wire. In bit order it needs 1.83 m of wire and converges with 0.1 % of the
die above capacity.

Every input of the macros has a hold time of 50 ps, and every bit of the row
register drives a write data pin in both tiles, so most of the cells that the
layout adds are hold buffers. Detailed routing then took up to 20 ps of hold
slack from the paths into the row register, and the repair after global
routing therefore keeps 30 ps of hold slack in hand on this unit.

A first layout met every path that starts or ends at a register or macro,
but missed setup and hold on two paths that ran from ``i_post_room`` straight
to the outputs, to the ``RECOVERY_OVERFLOW`` counter line and to the post
valid. The port budgets left such a path through two unit boundaries at most
58 ps, the minimum delays of its two ports asked for at least 40 ps, and a
cell is about twice as fast at the fast corner as at the slow one, so no
delay met both. The level book now sends its registered try to the register
unit, which pushes the post or counts the overflow itself (see Posts above),
so neither path exists any more.

``make pnr-obb OBB_PNR_UNITS="tio_obb_levels tio_obb_csr"`` on commit
6824e57 gave the figures below. The unit synthesizes to about 22,600 cells,
and the layout adds the hold buffers and the clock tree.

.. list-table::
   :header-rows: 1

   * - Cells
     - Macros
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Router DRC
     - Unrouted nets
     - Equivalence
   * - 45,442
     - 164
     - 189.7 / 347.7
     - 1.0 / 12.3
     - 0
     - 0
     - equal
