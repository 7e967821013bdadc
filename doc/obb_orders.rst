Order table
===========

The order table (``tio_obb_orders``) keeps every live order of the builder
and turns each slot from the ingress into one level operation for the level
book. It sits in two banks of ``BUCKETS`` buckets with eight ways each, so a
slot reads exactly two buckets, compares sixteen tags at once and writes the
changed buckets back three cycles later. A CLEAR does not touch the buckets
at all. It steps the instrument's epoch, which makes every order of the old
epoch dead at once, and a background sweep frees the dead ways afterwards.
The message rules themselves are in the Tioga-OBB interface specification,
section Order table, and the slot schedule in the Tioga-OBB design, section
Slot schedule.

The unit is split into three modules:

.. list-table::
   :header-rows: 1

   * - Module
     - Holds
   * - ``tio_obb_orders``
     - hash, slot pipeline, decision, epoch table, sweep data path, order
       window
   * - ``tio_obb_bank``
     - one bucket bank: the tiled memory, its tile ports and the forwarding
       of the write of the current cycle into a read
   * - ``tio_obb_clear_list``
     - the clear list, ``o_clear_ok``, the sweep position and
       ``o_sweep_req``

Buckets
-------

A bucket word holds eight ways, way 0 in the low bits. At the default size a
way is 132 bits and a bucket 1,056 bits:

.. list-table::
   :header-rows: 1

   * - Field
     - Bits
     - Meaning
   * - ``tag``
     - 64 - W
     - Upper bits of the bank's mix of the id
   * - ``instr``
     - 12
     - Instrument
   * - ``side``
     - 1
     - 0 bid, 1 ask
   * - ``price``
     - 32
     - Price in ticks
   * - ``qty``
     - 32
     - Remaining quantity
   * - ``epoch``
     - 2
     - Epoch of the instrument when the order was added
   * - ``valid``
     - 1
     - The way holds an order, live or dead

W is log2(``BUCKETS``), 12 at the default size. The tag grows to 56 bits at
``BUCKETS`` = 256, so a bucket is then 1,088 bits.

Hash
----

Each bank mixes the id with four Feistel rounds on its 32-bit halves, using
the bank's round keys from the package (``MIX_KEYS_BANK0``,
``MIX_KEYS_BANK1``). The bucket is the XOR of the W-bit pieces of the mixed
value x from bit 0 upwards, and the tag is x[63:W]. Every round can be
undone, so the bucket and the tag together give back the id, and a way needs
no more than the tag to be matched. For example, with W = 12 the id
``0x0000_0000_0012_3456`` goes to bucket ``0x67A`` of bank 0 with tag
``0x6_E3C7_B2BF_3A4B``.

The rounds are an AND, three rotations and two XORs each, so the whole hash
is about a dozen gate levels in cycle S in front of the memory address.

Slot pipeline
-------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - S
     - Hash the id, read both buckets (ADD, MODIFY, REDUCE, DELETE, and MAINT
       with ``order``) and the epoch word (ADD, MODIFY, REDUCE, DELETE,
       CLEAR)
   * - S+1
     - Take the words with forwarding, compare 16 tags and 16 instruments,
       judge every way live or dead against the clear list, pick the
       instrument's epoch from its word
   * - S+2
     - Count live ways, pick the way, build the new buckets and the level
       operation, update the clear list for a CLEAR
   * - S+3
     - Write the changed buckets and the epoch word, ``o_op_valid``,
       ``o_count``, ``o_order_done``

Every slot gives exactly one operation at S+3, including MAINT and CLOSE.
MOVE, CLEAR, PUBLISH and CLOSE slots do not read the banks. A MOVE takes
found, side and price change from the MODIFY slot before it, which the unit
keeps in three registers written at the MODIFY's S+2.

A way is *live* when it is valid and not dead, and a slot uses only the live
ways. For a message slot, a way of the slot's own instrument whose epoch is
not the instrument's current epoch counts as dead as well, whatever the list
holds. With a correct list this never changes the outcome, and it keeps a
stale way of the instrument from being found if the list were ever wrong.

* found is a live way with the slot's tag and instrument, in either bank.
* An ADD is a DUPLICATE when a live way has the slot's tag, whatever the
  instrument.
* An ADD goes into the bank whose bucket has fewer live ways, bank 0 on a
  tie, and takes the lowest way that is not live. When both buckets hold
  eight live ways it is FULL.

Every bucket that a message slot writes back also has its dead ways cleared.
A bucket is written only when something changed, either the slot's own way
or a dead way that was freed. Counter pulses leave on ``o_count`` with the
operation, bit k for package index ``CNT_DUPLICATE`` + k.

The bucket register of each bank holds the read word from S+1 to S+2 and the
new word from S+2 until the write in S+3. This works because slots start an
even number of cycles apart, which an assertion checks.

Forwarding
----------

A slot reads in S and the slot before it writes in S+1, too late for the
read. Each bank therefore compares the bucket it read with the bucket written
in S+1 and takes the written word instead of the memory word when they match.
The same applies to the sweep's write-back (see below), which also lands in
the write cycle of a slot. Two slots back there is nothing to do, because
that write landed in S-1.

The epoch table is handled the same way. A CLEAR writes its epoch word in
S+3, and an ADD of the same instrument in the next slot takes the written
word instead of its read. The MODIFY and MOVE pair needs no bucket
forwarding of its own, since the MOVE slot reads nothing.

Epochs and the clear list
-------------------------

The epoch table holds 2 bits for each instrument, sixteen instruments to a
32-bit word. A CLEAR of instrument i with epoch e writes e + 1 and puts i on
the clear list. A list entry holds:

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning
   * - ``instr``
     - Instrument
   * - ``current``
     - The instrument's epoch since its latest CLEAR
   * - ``oldest``
     - The oldest stale epoch
   * - ``position``
     - Sweep position when the latest CLEAR updated the entry

A way is dead when its instrument has an entry and the way's epoch is one of
``oldest`` up to ``current`` - 1. A new entry starts with ``oldest`` = e and
``current`` = e + 1. A later CLEAR of an instrument that is already on the
list only moves ``current`` and ``position``. Since the epoch has four values,
an entry can carry at most three stale epochs, and a fourth CLEAR would make
``current`` equal to ``oldest``.

``o_clear_ok`` is high for ``i_clear_instr`` when no CLEAR is in S+1 or S+2,
and either the instrument has an entry whose ``current`` + 1 is not
``oldest``, or the instrument has none and an entry is free. The list has 16
entries. A CLEAR updates the list at its S+2, so the slot after a CLEAR
already judges liveness with the new entry.

The liveness check compares the instrument of all 16 ways with all 16
entries, which is 256 12-bit compares per bank. The stale epochs of each entry
are turned into a 4-bit mask from registered state, so the check after the
tag mux is one compare, one mask lookup and an OR over 16 entries.

Sweep
-----

The sweep walks the bucket pairs (bucket p of both banks) in order while the
list has an entry. It makes at most one step per slot, in the slot's own
cycle S:

* read pair p in S, in a tile that the current slot does not read,
* clean it in S+1 against the list and register the result,
* write it back in S+3, the current slot's own write cycle, when a way was
  freed.

Because the current slot leaves the tile alone in S and in S+3, the sweep
never shares a tile port with a slot. The previous slot writes in S+1, and if
that write hits pair p it is forwarded into the sweep's word like into any
other read, so the sweep never cleans an old copy of a bucket. The next slot
reads in S+2 and takes the sweep's write by forwarding in S+3. MAINT, MOVE,
CLEAR, PUBLISH and CLOSE slots read no bucket, so every tile is free for the
sweep in them. With ``BUCKETS`` = 256 the bank is a single tile and the sweep
steps only in those slots.

An entry's round is over when the sweep cleans the pair just before the
entry's ``position``, and the entry leaves after that step's write-back in
S+3. By then every pair has been read after the entry's latest CLEAR, so no
way of its stale epochs is left. For example, with 4,096 pairs, a CLEAR that
finds the sweep at pair 100 leaves the list after the step of pair 99 is
written, 4,096 steps later. A CLEAR of the same instrument between the clean
and the write-back restarts the entry, which then stays.

When the list has an entry and eight slots in a row pass without a step, the
unit raises ``o_sweep_req``, and it drops the request at the next step. The
ingress then gives at least one maintenance slot in every ``MAINT_INTERVAL``
slots, so the sweep steps at least every 32 slots. While a CLEAR waits the
ingress sends only maintenance slots and the sweep steps in each, so a held
CLEAR waits at most one round of 2 x ``BUCKETS`` cycles plus a few slots. Under random traffic at the default size a reading
slot blocks the sweep's tile with a chance of about one in eight, so we expect
rounds of a little over 2 x ``BUCKETS`` cycles and about nine entries on the
list at one CLEAR every 512 slots. The testbench checks that such CLEARs never
wait.

Order window
------------

A MAINT slot with ``order`` reads the buckets of ``order_id`` like a message
slot and writes nothing. At S+3 it pulses ``o_order_done`` with
``o_order_info`` for the live way with the id's tag, under any instrument,
with ``bank`` set to the bank that holds it. All fields are zero when the id
is not live.

Memory sweep and flush
----------------------

While ``i_init_valid`` is high the unit writes a zero epoch word at
``i_init_addr``, and one cycle later an empty bucket to both banks at the same
address. The banks register the sweep inputs because they fan out to every
tile. The ingress starts its first slot two cycles after the sweep, so the
last bucket write is done by then, which an assertion in each bank checks.
Addresses at or beyond a memory's depth are ignored. ``i_flush`` empties the clear list and
resets the sweep position and request. A reset does the same to the list and
the pipeline, and the memories are cleaned by the memory sweep that follows.

Memories
--------

Both banks are ``tio_ram_1rw_tiles`` with tiles of 256 buckets, and the epoch
table is a ``tio_ram_1rw``.

.. list-table::
   :header-rows: 1

   * - Memory
     - Words x bits
     - Built from
   * - Bucket bank 0 and 1, default size
     - 4,096 x 1,056 each, 16 tiles
     - 33 ``fakeram7_256x32`` per tile, 528 per bank
   * - Bucket bank 0 and 1, ``BUCKETS`` = 256
     - 256 x 1,088 each, one tile
     - 32 ``fakeram7_256x34``
   * - Epoch table, default size
     - 256 x 32
     - one ``fakeram7_256x32``
   * - Epoch table, ``INSTRUMENTS`` = 256
     - 16 x 32
     - flops

The tiled wrapper builds every tile from the one-port macro kind whose total
area is least among the kinds that are at least as deep as a tile, and from
flops when the whole array has 4,096 bits or less. A tile's read data holds
its last read while the tile is idle. A write leaves it undefined until the
tile's next read (X in the macro models), so a read word must be taken in the
cycle after its read. No write mask exists, so the unit always writes whole
bucket words.

Verification
------------

The unit testbench (``tb_orders``) drives a slot every second cycle and acts
as the ingress: CLEARs start only when ``o_clear_ok`` is high, MODIFY and
PUBLISH take two slots, and maintenance slots go in when the sweep or a
window asks. Its reference is a table of orders by id with the live count of
every bucket, written from the message rules, so FULL and the bank of every
order are predicted exactly. Its hash is checked against the examples of the
specification. Ids in a chosen bank 0 bucket are made by undoing the mix of a
chosen x, and ids of a chosen bucket pair by trying such ids until the bank 1
bucket matches. Every operation, counter pulse and order window result is
compared.

Besides random traffic it runs CLEAR storms over 24 instruments, a phase with
one CLEAR every 512 slots that must never wait, flush and reset in the middle
of traffic, and sweep rounds in which every bank 0 bucket holds a dead order.
After each round every live order and every dead one is read back through the
order window, and the dead ids are added again. The clear list is checked
from outside: ``o_clear_ok`` must be low after a CLEAR, when 16 instruments
were cleared less than a round ago, and when an instrument's last three
CLEARs came less than a round apart. A CLEAR held longer than
2 x ``BUCKETS`` + 64 cycles fails the test.

.. list-table::
   :header-rows: 1

   * - Test
     - Size
     - Seed
   * - ``orders_unit``, ``orders_unit_2``
     - 4,096 buckets, 4,096 instruments
     - 1, 2
   * - ``orders_unit_small``, ``orders_unit_small_2``
     - 256 buckets, 1,024 instruments (``+buckets=256``)
     - 1, 2
   * - ``orders_unit_random_init``
     - 256 buckets, registers and memories at random values before reset
     - 3
