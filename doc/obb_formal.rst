Tioga-OBB formal proofs
=======================

The builder's proofs run SymbiYosys on four units at reduced sizes: the order
table and the level book at 256 instruments and 256 buckets a bank (the
smallest sizes the RTL accepts), the slot scheduler and the egress at their
only size. Each unit gets a harness in ``formal/obb`` that drives its inputs
the way its neighbours do, and the checks themselves sit in property modules
that the testbenches bind as well:

.. list-table::
   :header-rows: 1

   * - Unit
     - Property module
     - Bound in
   * - Order table
     - ``dv/obb/unit/orders/orders_props.sv``
     - ``tb_orders`` and the proof
   * - Level book
     - ``dv/obb/unit/levels/levels_props.sv``
     - ``tb_levels`` and the proof
   * - Slot scheduler
     - ``dv/obb/tb/obb_sched_props.sv``
     - ``tb_obb`` and the proof
   * - Egress
     - ``dv/obb/tb/obb_egress_props.sv``
     - ``tb_obb``, and its invariants module ``tio_obb_egress_invariants``
       also in the proof. The proof has its own version of the two
       properties, see below.

Every property is a clocked assertion of one expression, which is what the
proof front end reads, and the same assertion runs in the simulator and in
Verilator wherever its module is bound.

How the harnesses work
----------------------

The units' own concurrent assertions use implications, which the proof
front end cannot read. So each harness is read with assertions ignored, and
hands its checks (one bit per property) and its input constraints (one bit)
up to a small check module, which holds the ``assert`` and ``assume``
statements. The check modules are the files ``*_check.sv``.

Memories
~~~~~~~~

A bucket bank at 256 buckets holds about 280 kbit, far more than a solver
can carry. The proofs therefore replace ``tio_ram_1rw_tiles`` with a stand-in
(``formal/obb/tio_ram_free.sv``) that stores one word, the one at its
``tracked_index``, which the harness drives. A read of that word returns it,
and every other read returns a free value, which the harness can narrow. A
failure can be false when it relies on a value no real word would have, and
we check every trace for that before we call it a fault. The small epoch
table stays a real memory.

The properties follow one order id, or one instrument side, which the
harness picks as a free value that keeps its first value. The memories track
the words of that id's two buckets, or that side's row and header.

The order table only compares the mixed ids that the ingress puts in each
slot, so any mix that is one to one in each bank gives the same behaviour up
to a renaming of buckets. The order table harness therefore gives every slot
a simple mix (the id itself in bank 0, its halves swapped and XORed with a
constant in bank 1) instead of the four Feistel rounds, which a solver would
have to undo. A check (``h_followed_buckets``) makes sure that the table
reads the followed buckets for every slot of the followed id.

A bucket that the proof does not follow may read as anything, except that it
never holds a live way of the reading slot's own id. Without that rule an id
could be found in both banks at once, which the table never allows and which
the followed buckets prove (``p_one_live_way``).

Environment
~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Harness
     - What the inputs may do
   * - Order table
     - A slot every second cycle. A MODIFY is followed by its MOVE with the
       same fields, a CLEAR starts only while ``o_clear_ok`` allows its
       instrument, ADD, MODIFY and REDUCE carry a quantity above zero.
       Instruments are below 4, prices below 4, quantities below 4 and SEQ
       is 0. The memory sweep after reset covers the first epoch word and
       the two followed buckets only. There is no CLEAR_ALL.
   * - Level book
     - An operation every second cycle, with a count delta of -1, 0 or +1
       whose quantity delta has the matching sign. On the followed side a
       remove or change names an order that exists: its price is a stored
       level, or it is worse than every stored level while deep orders
       exist. Adds stop at 65,536 live orders, the order table's size.
   * - Slot scheduler
     - Free messages that stay on the bus until taken, window requests held
       until issued, a sweep request that only drops after a slot, credits
       only for slots that took them, ``i_pub_done`` only for a PUBLISH that
       started. The memory sweep is 4 cycles long. Fields that only ride
       along (SEQ, id, price) are 0.
   * - Egress
     - Results at least two cycles apart and within the credits, a pair's
       second result right after its first, a PUBLISH as bid then ask with
       one SEQ and only after the previous one's ``o_pub_done``. The output
       may stall in any cycle. Quantities use 5 bits and SEQ 4 bits,
       besides the two marker bits below.

Proofs
------

.. list-table::
   :header-rows: 1
   :widths: 24 40 36

   * - Property
     - Meaning
     - Proof
   * - ``p_live_found``
     - An order that was added and not removed is found by every lookup of
       its id: MODIFY, REDUCE and DELETE of its instrument give the level
       operation of its side, price and quantity, an ADD of the id counts
       ``DUPLICATE``, and the order window shows it.
     - Order table, bounded
   * - ``p_dead_no_match``
     - An id that is not live, for example after a CLEAR of its
       instrument, is never found.
     - Order table, bounded
   * - ``p_one_live_way``
     - The two buckets of the followed id never hold two live ways with its
       tag.
     - Order table, bounded
   * - ``p_clear_no_revive``
     - No live way in the followed buckets carries an epoch other than its
       instrument's current one. A way of an older epoch must be dead, so a
       CLEAR that steps the epoch round to a stale way's value, or a list
       entry that leaves before the sweep cleaned its ways, fails here.
     - Order table, bounded
   * - ``p_levels_ordered``
     - N is at most 32 and the first N levels of the followed side are
       strictly ordered (bids falling, asks rising).
     - Level book, bounded
   * - ``p_count_nonzero``
     - No stored level has an order count of zero.
     - Level book, bounded
   * - ``p_deep_count``
     - The counts of the stored levels plus D equal the side's live orders,
       as the operations add and remove them. So D returns to zero once
       every deep order is removed.
     - Level book, bounded
   * - ``p_maint_slot``
     - A waiting book window, order window or sweep request sees at most 15
       message slots before its maintenance slot, which is therefore one of
       the first 16 slots.
     - Slot scheduler, induction
   * - ``p_event_order``
     - Every event leaves once, in the order it came, with its own content
       (a held event turned to resync by the next result of its MODIFY, and
       the SEQ of a later closing result where that closes its packet).
     - Egress, induction
   * - ``p_tlast``
     - An event leaves with TLAST exactly when it is the last event of its
       packet.
     - Egress, induction

The proof of the egress follows two events chosen by the solver, which it
marks with quantity bits 19 and 18. The simulator's version follows one
event at a time and counts the events ahead of it, which a solver handles
badly. Both check the same two statements.

Egress by induction
~~~~~~~~~~~~~~~~~~~

The egress proof is a k-induction of depth 2, so every state that meets the
invariants below is a starting point, not only the states that a run from
reset reaches within a few cycles. This covers a full FIFO, long stalls of
the output and a publish that waits behind a full FIFO. The invariants are
assertions as well, and the proof shows that each of them holds.

The first group is about the egress alone and lives in
``tio_obb_egress_invariants``, which ``tb_obb`` binds into the egress, so it
also runs in every top-level test. A publish item "waits" when it still
needs the publish buffers, which is every publish item except the one being
sent once it has reached level 15.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Assertion
     - Statement
   * - ``a_pointers``
     - The fill is at most 12, the read pointer is below 12, and the write
       pointer is the read pointer plus the fill, modulo 12.
   * - ``a_out_final``
     - The output register only holds a final beat while it is valid.
   * - ``a_hold_open``
     - An open hold register is valid and does not close its packet.
   * - ``a_pub_level``
     - The publish level is 0 unless the item being sent is a publish item.
   * - ``a_pub_done``
     - In the cycle of ``o_pub_done`` the publish level is 15 and no publish
       item waits.
   * - ``a_pub_waiting``
     - At most one bid and one ask publish item wait, and a waiting ask item
       is never ahead of a waiting bid item.

The second group ties the harness to the egress, so it exists only in the
proof (``h_invariants`` in ``egress_check.sv``):

- The results owed a credit equal the held, queued and final output items
  plus ``o_credit``, and are at most 12.
- A hold register that closes its packet was loaded in the cycle before, an
  open hold register belongs to an open pair of the same kind, and while a
  PUBLISH waits for its ask result the next PUBLISH is held back, the
  buffered SEQ is its own and no ask item waits.
- Each marked event that was sent and has not left sits in exactly one
  place: the output register, a FIFO entry, the hold register, or a level of
  the publish buffers of a waiting item. The first marked event sits ahead
  of the second.
- The first marked event holds the content, SEQ and TLAST that it must
  leave with. Only in the hold register may its TLAST still be open, and a
  turn is pending exactly when it is held in an open hold register.

Planted faults in a copy of the egress show that the proof can fail. With
the FIFO pointers wrapping one entry early, the induction fails on the
check of ``a_pointers`` in 14 s, and the same copy fails ``a_pointers`` in the
simulator (``backpressure_random``). With a turn applied to a hold register
that is no longer open, the induction fails on the harness invariants, and
a bounded run without them finds ``p_event_order`` failing at step 5 from
reset.

Running
-------

Each proof list entry runs one task of ``formal/obb/obb.sby``. The depth of a
bounded proof counts cycles from reset, and in the order table and level book
harnesses the first cycles go to reset and the memory sweep. The times below
are wall times of one run of the four entries on two cores of the shared
machine, which was heavily loaded, so they vary with its load. That run took
369 s in all, and on four cores the egress proof alone sets the time.

.. list-table::
   :header-rows: 1

   * - Entry
     - Engine
     - Depth
     - Reach
     - Time
   * - ``obb_sched_prove``
     - PDR
     - induction
     - every state
     - 13 s
   * - ``obb_egress_prove``
     - k-induction, Bitwuzla
     - induction, depth 2
     - every state
     - 204 s
   * - ``obb_orders_bmc``
     - BMC
     - 19 cycles
     - seven slots after the sweep
     - 175 s
   * - ``obb_levels_bmc``
     - BMC
     - 16 cycles
     - seven operations from reset, six of them written back
     - 181 s

``make formal PROOFS="obb_sched_prove obb_egress_prove obb_orders_bmc
obb_levels_bmc" NPROC=2`` runs the builder's proofs, and
``make formal`` runs them with the trigger's. Logs are in
``build/formal/logs``, and each proof's SymbiYosys folder holds its traces.

Limits
------

The order table and the level book are still bounded. Every further cycle
roughly doubles the solver's time, so the bounds are short.

Seven slots fit in the order table's bound, for example an ADD, three
CLEARs of its instrument (the list's limit for one instrument) and three
lookups, but never a whole sweep round of 256 buckets, so a list entry
never leaves.

The level book never fills a row within its bound, so ``p_deep_count`` is
only checked while D stays zero. We tried a start from any side that meets
the three properties, with the memory sweep taking another instrument, which
reaches full rows, deep orders and every instrument state in its first
operation. With the prices, quantities and counts of the side kept below
64, the check of that one operation ran into a limit of ten minutes with
bit-level BMC, and Bitwuzla and Yices had not finished it after six.

The simulator versions of every property run in the unit and top testbenches
on long random traffic, which is where these cases are reached.

Closing the order table and the level book by induction needs invariants
that tie the pipeline registers of every operation in flight (the row and
header registers, the forwarding flags, the result register) to the
followed words, as the egress proof does for its FIFO. k-induction of the
level book without them (depth 8, Bitwuzla) did not close.
