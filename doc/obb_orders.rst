Order table
===========

The order table (``tio_obb_orders``) keeps every live order of the builder
and turns each slot from the ingress into one level operation for the level
book. It sits in two banks of ``BUCKETS`` buckets with eight ways each, so a
slot reads exactly two buckets, compares sixteen tags at once and writes back
what changed three cycles later. A CLEAR does not touch the buckets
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
     - bucket fold, slot pipeline, decision, epoch table, sweep data path,
       order window
   * - ``tio_obb_bank``
     - one bucket bank: its valid, key and payload memories, their tile
       ports, the forwarding of the writes of the current cycle into a read,
       and the sweep's read words until the sweep judges them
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

A bank does not keep the bucket as one word. The sweep only needs to know
which ways are valid and whose they are, and a slot changes the payload of
one way at most, so each bank splits the bucket over ten memories:

.. list-table::
   :header-rows: 1

   * - Memory
     - Per way
     - Bits (default size)
     - Used by
   * - valid
     - ``valid``
     - 8 per bucket
     - slots and the sweep
   * - keys
     - ``instr``, ``epoch``
     - 112 per bucket
     - slots and the sweep
   * - payload, one memory per way
     - ``tag``, ``side``, ``price``, ``qty``
     - 117 per way
     - slots only

The valid bits and the keys are read and written as whole bucket words. Each
way's payload memory has its own enable, so a slot reads all eight payloads of
its bucket but writes only the one way whose payload changed.

Hash
----

Each bank mixes the id with four Feistel rounds on its 32-bit halves, using
the bank's round keys from the package (``MIX_KEYS_BANK0``,
``MIX_KEYS_BANK1``). The ingress runs the rounds when it registers the slot
(``mix_order_id_banks``) and hands both banks' results over in the slot
(``order_mix``), so the order table only folds them. The bucket is the XOR of
the W-bit pieces of the mixed value x from bit 0 upwards, and the tag is
x[63:W]. Every round can be
undone, so the bucket and the tag together give back the id, and a way needs
no more than the tag to be matched. For example, with W = 12 the id
``0x0000_0000_0012_3456`` goes to bucket ``0x67A`` of bank 0 with tag
``0x6_E3C7_B2BF_3A4B``.

The fold is a few XOR levels in cycle S in front of the memory address. An
assertion checks that every slot that reads the banks carries the mix of its
own id.

Slot pipeline
-------------

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - S
     - Fold the mixed ids, read both buckets (ADD, MODIFY, REDUCE, DELETE,
       and MAINT with ``order``) and the epoch word (ADD, MODIFY, REDUCE,
       DELETE, CLEAR)
   * - S+1
     - Take the words with forwarding, compare 16 tags and 16 instruments,
       judge every way live or dead against the clear list, pick the
       instrument's epoch from its word, count live ways, choose the found
       way and the way for an ADD, and keep the found way's fields
   * - S+2
     - Build the level operation, the new valid and key words of each bank
       and one payload word, update the clear list for a CLEAR
   * - S+3
     - Write the valid and key words where something changed, the payload
       word into one way, and the epoch word, ``o_op_valid``, ``o_count``,
       ``o_order_done``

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
A bucket's valid and key words are written only when something changed,
either the slot's own way or a dead way that was freed. The payload word
goes to one way of one bank:

.. list-table::
   :header-rows: 1

   * - Slot
     - Payload word
   * - ADD that is placed
     - the slot's tag (of the bank it goes to), side, price and quantity,
       into the placed way
   * - MODIFY that finds its order
     - the found tag and side with the slot's price and quantity
   * - REDUCE that leaves quantity
     - the found tag, side and price with the found quantity minus the
       slot's
   * - DELETE, full REDUCE, anything else
     - none, only valid bits change

Counter pulses leave on ``o_count`` with the operation, bit k for package
index ``CNT_DUPLICATE`` + k.

S+2 needs only a little of the two buckets, so S+1 keeps just that:

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Holds
   * - ``valid_r``, ``key_r``
     - 2 x (8 + 112)
     - each bank's valid and key words, rewritten in S+2 with the new words
       for the write in S+3
   * - ``s2_found_r``
     - 77
     - instrument, side, price and quantity of the found way, zero when no
       way was picked
   * - ``s2_found_bank_r``, ``s2_found_any_r``
     - 2
     - bank of the found way, and whether a live way has the id's tag
   * - ``s2_tag_bank_r``
     - 1
     - bank whose tag goes into the payload word, the bank of the placed
       way for an ADD and of the found way otherwise
   * - ``s2_live_r``, ``s2_match_instr_r``, ``s2_place_r``
     - 3 x 16
     - live ways, the found way of the slot's instrument, and the way for an
       ADD

The slot's own fields (``slot_r``, ``bucket_r``, ``tag_r``) are loaded in S
and held through S+2, and ``valid_r`` and ``key_r`` carry the words from S+1
to S+3. The epoch word register works like ``valid_r``. It holds the word
read in S+1 and then the new word that a CLEAR writes in S+3. The found way's
registers load only in S+1 and hold through S+3, where they are the order
window's result. All of this relies on slots starting an even number of
cycles apart, at least two, which an assertion checks.

``o_op`` and ``o_order_info`` are defined only while ``o_op_valid`` and
``o_order_done`` are high. The operation register loads in every cycle, and
the order window's result is read from the found way's registers. The level
book and the register unit read the two ports only in those cycles.

Forwarding
----------

A slot reads in S and the slot before it writes in S+1, too late for the
read. Each bank therefore compares the bucket it read with the bucket written
in S+1 and takes the written word instead of the memory word when they match.
The same applies to the sweep's write-back (see below), which also lands in
the write cycle of a slot but carries only valid bits. A slot's read takes the
valid and key words of a message write, or the valid bits of a sweep write.
The sweep's read takes the valid and key words of a message write. Two slots
back there is nothing to do, because that write landed in S-1.

Payloads are forwarded by way. The bank marks the way that the message write
puts its payload word into (``o_read_forward``), and that way takes the
written word while the other seven keep the memory's. For the tag compare
each bank compares the written tag once and uses that result for the marked
way, which is cheaper than a select in front of every tag compare. The found
way's fields are taken the same way.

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
   * - ``stale``
     - Mask of the stale epochs, one bit per epoch value
   * - ``position``
     - Sweep position when the latest CLEAR updated the entry

A way is dead when its instrument has an entry and the way's epoch is set in
``stale``. A new entry starts with only e set. A later CLEAR of an instrument
that is already on the list sets its own epoch as well and moves
``position``. The stale epochs therefore always form a run that ends just
below the instrument's current epoch. For example, CLEARs at epochs 3, 0 and 1
leave the mask 1011, read from epoch 3 down to epoch 0, and the current
epoch 2. Since the
epoch has four values, an entry can carry at most three stale epochs, and a
fourth CLEAR would make every epoch stale.

``o_clear_ok`` is high for ``i_clear_instr`` when the instrument has an entry
with fewer than three stale epochs, or when the instrument has none and an
entry is free. The list has 16 entries. A CLEAR updates the list at its
S+2, so the slot after a CLEAR already judges liveness with the new entry.
The ingress asks in the cycle before a slot and the slot cycle itself, when
a CLEAR in the slot before is in S+1 or S+2 and not yet in the list. The
check counts that CLEAR as if its update had landed:

* for the same instrument, an entry with two stale epochs is at the limit,
  and an instrument without an entry gets one from that CLEAR,
* for another instrument without an entry, two free entries are needed when
  the CLEAR in flight starts an entry of its own, one otherwise.

So CLEARs of different instruments go one a slot while the list has room.
For example, with 14 entries taken, a CLEAR of a new instrument A and then
one of a new instrument B go in consecutive slots, and a CLEAR of a third new
instrument right behind B waits until an entry leaves. The check compares
the head's instrument with all 16 entries, from registers only. The CLEAR in
flight needs no compare of its own. In its slot cycle it was the head, so
the entries found then are kept in a register, together with the entry that
a CLEAR of the same instrument just before it started at the end of that
cycle. Entries that have left since are masked out.

The liveness check compares the instrument of all 16 ways with all 16
entries, which is 256 12-bit compares. Each entry keeps its stale epochs as a mask,
so the check of a way is one compare and one mask lookup per entry and an OR
over the 16 entries. There is
one such check. A slot uses it in S+1 and a sweep step in S+2, and the two
never meet because slots start an even number of cycles apart.

Sweep
-----

The sweep walks the bucket pairs (bucket p of both banks) in order while the
list has an entry. It makes at most one step per slot, in the slot's own
cycle S:

* read the valid bits and keys of pair p in S, in a tile that the current
  slot does not read,
* take the words with forwarding in S+1 and hold them in the bank,
* judge every way against the list in S+2, when each bank puts the held
  words out on its slot read port, and register the new valid bits,
* write the valid bits back in S+3, the current slot's own write cycle, when
  a way was freed.

A read word must be taken in the cycle after its read (see Memories), so the
bank holds the sweep's words for one cycle. In S+2 no slot takes read words,
because the next slot reads in S+2 and takes its words in S+3, so the port
and the liveness check are free for the sweep.

The list that the step meets in S+2 must be the list of S+1. A CLEAR updates
the list at the end of its S+2, which is an even cycle like the end of the
step's S, so no update falls between the two. An entry leaves at the end of
the write-back cycle of the step that closed its round, which is an odd cycle
and can be the step's S+1. The step then reads the entry's first pair, which
holds no way of the entry's stale epochs any more, so the leave changes
nothing (an assertion checks this). We still make the check count an entry
that left at the end of the previous cycle as listed, so that the step's
result is exactly the one it would have had in S+1 and needs no argument. A
slot never counts such an entry, because entries leave only at the end of odd
cycles and so none has just left in a slot's S+1, which an assertion checks.

The keys and payloads stay as they are, because a way that is not valid is
never used.

Because the current slot leaves the tile alone in S and in S+3, the sweep
never shares a tile port with a slot. The previous slot writes in S+1, and if
that write hits pair p it is forwarded into the sweep's word like into any
other read, so the sweep never cleans an old copy of a bucket. The next slot
reads in S+2 and takes the sweep's write by forwarding in S+3. MAINT, MOVE,
CLEAR, PUBLISH and CLOSE slots read no bucket, so every tile is free for the
sweep in them. With ``BUCKETS`` = 256 the bank is a single tile and the sweep
steps only in those slots.

An entry's round is over when the sweep judges the pair just before the
entry's ``position``, and the entry leaves after that step's write-back in
S+3. By then every pair has been read after the entry's latest CLEAR, so no
way of its stale epochs is left. For example, with 4,096 pairs, a CLEAR that
finds the sweep at pair 100 leaves the list after the step of pair 99 is
written, 4,096 steps later. A CLEAR of the same instrument between the clean
and the write-back restarts the entry, which then stays.

When the list has an entry and eight slots in a row pass without a step, the
unit raises ``o_sweep_req``, and it drops the request at the next step. The
ingress then gives at least one maintenance slot in every ``MAINT_INTERVAL``
slots. An order lookup in that slot would keep the sweep off its tiles, so
the ingress holds back a lookup that has waited only a short time, and the
sweep steps at least every 32 slots (see the ingress page, Order lookups and
the sweep). While a CLEAR waits the ingress sends only maintenance slots,
holds lookups back for as long as the window bound allows, and the sweep
steps in every slot without a lookup, so a held CLEAR waits about one round
of 2 x ``BUCKETS`` cycles plus a few slots.
Under random traffic at the default size a reading slot blocks the sweep's
tile with a chance of about one in eight, so we expect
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
``i_init_addr``, and one cycle later zero valid bits to both banks at the same
address. Keys and payloads are left as they are, since no way is valid after
the sweep. The banks register the sweep inputs because they fan out to every
tile. The ingress starts its first slot two cycles after the sweep, so the
last bucket write is done by then, which an assertion in each bank checks.
Addresses at or beyond a memory's depth are ignored. ``i_flush`` empties the
clear list and resets the sweep position and request. A reset does the same to the list and
the pipeline, and the memories are cleaned by the memory sweep that follows.

Memories
--------

Every memory of a bank is a ``tio_ram_1rw_tiles``. The valid bits and keys
have tiles of 256 buckets, each tile with its own address, so that the sweep
and a slot can use two tiles in one cycle. Each tile takes its address from
one of two buses, the sweep's or the slots', since a tile never sees two
accesses in one cycle. Each way's payload memory has tiles of 2,048 buckets
(or one tile of ``BUCKETS`` when that is smaller), and all of them share one
address, because only slots use them and they read and write in different
cycles. The read select of a payload is then two words wide instead of
sixteen. The epoch table is a ``tio_ram_1rw``.

.. list-table::
   :header-rows: 1

   * - Memory
     - Words x bits
     - Built from
   * - Valid bits, default size
     - 4,096 x 8 per bank, 16 tiles
     - one ``fakeram_512x8`` per tile, half used, 16 per bank
   * - Keys, default size
     - 4,096 x 112 per bank, 16 tiles
     - 4 ``fakeram7_256x32`` per tile, 64 per bank
   * - Payload, default size
     - 4,096 x 117 per way, 2 tiles each
     - 3 ``fakeram7_2048x39`` per tile, 6 per way, 48 per bank
   * - Valid bits, ``BUCKETS`` = 256
     - 256 x 8 per bank
     - flops
   * - Keys and payload, ``BUCKETS`` = 256
     - 256 x 112 per bank and 256 x 121 per way, one tile each
     - the kind of least area, chosen by the wrapper
   * - Epoch table, default size
     - 256 x 32
     - one ``fakeram7_256x32``
   * - Epoch table, ``INSTRUMENTS`` = 256
     - 16 x 32
     - flops

The valid tiles leave half of each ``fakeram_512x8`` unused, which still
costs less area than a ``fakeram7_256x32``. Keeping the valid bits apart
means that only slots write keys, so the keys' write data is the same for
every tile, and the sweep's write data is eight bits wide.

The tiled wrapper builds every tile from the one-port macro kind whose total
area is least among the kinds that are at least as deep as a tile, and from
flops when the whole array has 4,096 bits or less. A caller can name another
kind of ``tio_ram_pkg`` with the parameter ``MACRO_KIND``. Both one-port
wrappers take the kinds, their areas and the choice from that package. A tile's read data holds
its last read while the tile is idle. A write leaves it undefined until the
tile's next read (X in the macro models), so a read word must be taken in the
cycle after its read. No write mask exists, so a slot always writes whole
valid and key words, and the sweep the whole valid word. A payload is exactly
three columns of the ``fakeram7_2048x39`` at the default size, so the memory
per way costs no more macros than one bucket-wide memory.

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

Assertions in the unit check what the pipeline relies on. A slot and a sweep
step never use the liveness check in the same cycle, no entry has just left
in a slot's S+1, a payload word goes into one way of one bank at most and only
with a write of that bank, the way that a bank forwards is the way that the
slot before wrote, and a bank puts the sweep's words out only while no slot
read word or write is on its port. In the clear list, the kept hits of the
CLEAR in flight must equal a compare of its instrument with the entries, and
the stale epochs of every entry must form one run of one to three epochs. In
the unit and builder tests an entry leaves just before a sweep step's S+2 a
few hundred times, and the step's result never depends on it.

Besides random traffic it runs CLEAR storms over 24 instruments, a phase with
one CLEAR every 512 slots that must never wait, flush and reset in the middle
of traffic, and sweep rounds in which every bank 0 bucket holds a dead order.
In the storms a quarter of the CLEARs repeat the instrument of the CLEAR
before, so that some instruments reach the epoch limit.
After each round every live order and every dead one is read back through the
order window, and the dead ids are added again. The clear list is checked
from outside: ``o_clear_ok`` must be low when 16 instruments were cleared
less than a round ago, and when an instrument's last three CLEARs came less
than a round apart. Every slot also compares ``o_clear_ok`` with the
answer that the list entries give when the CLEAR of the slot before is
counted in, so a CLEAR behind a CLEAR must go whenever the list has room. A CLEAR held longer than
2 x ``BUCKETS`` + 64 cycles fails the test.

Before the random phases, directed cases aim at the points where the sweep
meets the slots. Each starts with an empty clear list, so that the sweep
position (read from the unit) stands still until the case's CLEAR, and places
dead and live orders in chosen pairs a few steps ahead of it. The outcomes
are checked by the reference table and the order window alone.

.. list-table::
   :header-rows: 1

   * - Case
     - What meets
   * - Sweep after a message
     - An ADD, a MODIFY or a DELETE on pair p holds the sweep back by its
       tile, and the next slot's step reads p while the message's write-back
       lands. Only the forwarded word shows the new order, the new price or
       the deleted order.
   * - Lookup in the sweep's tile
     - Order window lookups whose bank 0 or bank 1 bucket lies in the tile of
       the sweep position. The sweep must not step, which the bank's
       one-access assertion checks.
   * - Message after a sweep write
     - A DELETE at S+2 on the pair whose step in S writes back in S+3, in the
       middle of a round, and an ADD at S+2 on the round's last pair, whose
       step is first held back by an ADD in its tile. The dead orders of
       that pair are then read and added again, which catches an entry that
       leaves one step early.
   * - CLEAR on its own order
     - A CLEAR whose own slot's step reads a pair with one of its orders, and
       an ADD of that id by the same instrument in the next slot.
   * - CLEAR burst
     - Seventeen CLEARs of new instruments back to back. Sixteen fill the
       list one a slot, and the last waits for a free entry.
   * - Epoch limit
     - An instrument with two stale epochs takes a third CLEAR and waits with
       a fourth, whose epoch equals the first one's. The first order must
       stay gone.
   * - CLEAR on the closing step
     - A CLEAR in the slot whose step closes its own entry's round. The
       entry must stay for a new round, so an order added between the two
       CLEARs stays dead.

We checked the cases against faults planted in copies of the unit. Each was
caught, by the reference or by an assertion:

.. list-table::
   :header-rows: 1

   * - Fault
     - Caught by
   * - No forwarding of the message write into the sweep's read
     - sweep after an ADD (order window)
   * - An entry leaves after the step before its last one
     - message after a sweep write, closing step (order window)
   * - A CLEAR on the closing step does not restart the entry
     - CLEAR on the closing step (order window)
   * - The sweep ignores the tiles of an order window lookup
     - ``a_one_access_per_tile`` in the bank

Leaving out the forwarding of the sweep's write into a slot's read changes
nothing that the ports show. A slot that reads in S+2 judges its ways in S+3,
while the entry is still on the list, so it frees the same dead ways itself.
We keep the forwarding so that the valid word that a slot keeps in S+1 is
always the memory's word.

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

Synthesis
---------

``make synth-obb`` at the default sizes gives these counts for the unit. The
slack is the block's worst, from the layout estimate of the summary at the
slow corner. In the last two builds that path lies in the level book, while
the worst path of the written netlist, before layout buffers its fan-out,
lies in the order table.

.. list-table::
   :header-rows: 1

   * - Bank layout
     - Standard cells
     - Macros
     - Setup slack
   * - One 1,056-bit word per bucket, tiles of 256
     - 116,482
     - 1,057
     - 20 ps
   * - Valid bits, keys and payload apart
     - 38,415
     - 257
     - 1 ps
   * - A payload memory per way, no bucket register, one liveness check
     - 20,994
     - 257
     - 13 ps
   * - Stale epochs as masks, no holds on the output registers
     - 20,578
     - 257
     - 2 ps

Most of the cells saved were the two 16-to-1 selects of the whole bucket in
each bank (slot and sweep) and the choice of write data in every tile. The
slack is small because synthesis trades spare time for area. The second
build also has the id mix in the ingress, which added about 1,700 cells
there.

In the third build most of the saving came from the bucket register and its
next-state logic, which the registers of the found way and of the valid and
key words replace, and from sharing the liveness check between slots and
sweep steps. Stage registers that are read in one cycle only now load in
every cycle without a hold, the slot's fields are held from S to S+2 in one
register, and the tiles of the valid and key memories take their address
from two buses. The worst path runs from the write enable of a bank to the
address of a key tile.

The fourth build saves about 400 cells. The clear list keeps each entry's
stale epochs as a mask instead of the current and oldest epoch, which removes
the subtractions in front of the liveness check. The CLEAR in flight reuses
the hits of its own slot cycle instead of a second compare with every entry,
and the retire pipeline is one stage shorter. The operation register and
the epoch word register load without a hold, and the order window's result
comes from the found way's registers, so ``order_info_r`` is gone. Three
other changes made the unit larger and were left out: taking the payload
tile inside the found way's select, keeping the tile selects of the banks as
indices, and comparing the read bucket with the slot's register instead of a
copy in each bank.
