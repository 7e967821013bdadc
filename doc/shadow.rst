Shadow
======

The shadow (``tio_shadow``) holds the sixteen-level book of both sides of
every hot slot and applies one level event per cycle to it. For every beat
from the ingress it hands the coalescer the slot's levels 0 to 8 of both sides
and both batch masks as they stand after the event. The opcodes and the
changed levels are defined in the Tioga-OBT interface specification, section
Level events. This page explains how the unit reads, modifies and writes its
rows at full rate.

Rows
----

There are two banks, one per side, each a ``tio_ram_1r1w`` of 512 rows
addressed by the slot. A row is 337 bits wide:

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 319:0
     - levels
     - Sixteen 20-bit quantities, level k in bits 20k+19:20k
   * - 335:320
     - mask
     - Batch mask of this side, bit k for level k
   * - 336
     - blank
     - The row was cleared by a fresh beat on the other side and reads as
       zero

A mapped beat reads both banks at its slot and writes its own side back. A
fresh beat writes both sides, and the blank bit is how it empties the other
side without a mask or a second write cycle. Nothing in the banks is reset.
After reset every slot starts fresh, so a row is never read before a fresh
beat has written it.

Pipeline
--------

A beat that enters in cycle t leaves on ``o_upd`` in cycle t+2. Beats with
``mapped`` clear go through the same stages and do not touch the banks. Their
levels and masks on ``o_upd`` are undefined.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
     - Work
   * - t
     - read
     - Both banks are read at the slot. The level selects and the changed
       levels of the opcode are decoded from ``LEVEL`` and ``OPCODE``. The
       slot is compared with the beat one cycle ahead.
   * - t+1
     - modify
     - The rows are taken from the banks or from the forward path, the
       opcode is applied to the own side, the masks are formed with
       ``i_touched``, and the own side (both sides if fresh) is written back.
   * - t+2
     - output
     - The result register drives ``o_upd``. It is also the forward source
       for the beat behind.

Writing from the modify stage keeps the forward path to one source. The beat
one cycle ahead writes in the cycle in which the current beat reads, and the
RAM wrapper does not define what such a read returns, so that row is taken
from the output register instead. The beat two cycles ahead has written one
cycle before the read and is seen in the bank. The slot compare is done in
the read stage and registered, so the modify stage sees a ready select.

Forwarding
~~~~~~~~~~

For each side the modify stage picks one of three sources:

1. the output register, when the beat ahead is on the same slot and wrote
   this side (its own side, or either side if it was fresh),
2. the bank, when the row is not blank,
3. zero.

A fresh beat takes zero for both sides and forwards nothing. A beat that
follows a fresh one on the same slot forwards from it in the usual way, and
for the fresh beat's other side that gives zero, which is exactly what the
fresh beat wrote there as a blank row.

As an example, take slot 41 with an insert on the bid side in cycle 10 and a
delete on the bid side in cycle 11. The delete reads the bank in cycle 11,
while the insert writes the same row. In cycle 12 the delete takes the
inserted row from the output register and applies the delete on top of it. An
ask event in cycle 11 would take the bid row from the output register too and
its own ask row from the bank.

Opcode
~~~~~~

The read stage turns the opcode and level k into four one-hot selects per
level, so the modify stage is a four-input AND-OR per bit:

.. list-table::
   :header-rows: 1

   * - Opcode
     - Level i takes
   * - update, resync
     - q if i = k, else level i
   * - insert
     - level i below k, q at k, level i-1 above k
   * - delete
     - level i below k, level i+1 from k to 14, q at 15

Batch masks
~~~~~~~~~~~

Each side keeps its batch mask in its row. The coalescer tells the shadow in
the modify cycle which sides the open batch had already touched before this
beat (``i_touched``, bit 0 bid, bit 1 ask). The own side's new mask is the
changed levels ORed into the old mask if the side was touched, or the changed
levels alone if this is the batch's first touch of that side. The other
side's mask is passed on if that side was touched and shown as zero
otherwise, so ``o_upd.mask`` never carries an older batch's bits. A fresh
beat is always the first touch of its slot in a batch, so both old masks are
zero.

For example, an insert at level 0 on the bid side as the first event of a
batch gives a bid mask of 0xFFFF. An update at level 15 on the ask side later
in the same batch gives an ask mask of 0x8000, and ``o_upd.mask`` is then
0x8000_FFFF.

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
   * - ``i_touched``
     - in
     - Sides of the beat's slot that the open batch touched before it, valid
       in the cycle after the beat entered, zero for beats without
       ``mapped``
   * - ``o_upd_valid``, ``o_upd``
     - out
     - The beat two cycles later with levels 0 to 8 of both sides and both
       batch masks after the event (``upd_t``)

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Reset
     - Meaning
   * - ``mod_valid_r``, ``out_valid_r``
     - 1 each
     - 0
     - Stage holds a beat
   * - ``mod_ev_r``, ``out_ev_r``
     - 122 each
     - none
     - The beat
   * - ``mod_sel_*_r``, ``mod_changed_r``
     - 5 x 16
     - none
     - Level selects and changed levels
   * - ``mod_near_r``
     - 1
     - none
     - The beat ahead is on the same slot
   * - ``out_levels_r``, ``out_mask_r``
     - 320, 16
     - none
     - Own side after the event, as written
   * - ``out_other_levels_r``, ``out_other_mask_r``
     - 180, 16
     - none
     - Other side, levels 0 to 8 and mask

Assertions
----------

The module checks that every beat leaves exactly two cycles after it entered,
that ``i_touched`` is zero for unmapped and fresh beats, and that a row
written in the read cycle never comes from the bank. Levels and masks of a
mapped beat must be known on ``o_upd``, which catches a read of a slot that
was never made fresh.

Size and timing
---------------

Synthesis of the unit alone on ASAP7 at the slow corner gives 4,666 standard
cells (865 flops) beside the 48 register-file macros of the two banks. The
worst path, from the output register through forwarding and the opcode into
the macros' write data, meets 2.56 ns with about 0.6 ns to spare.
