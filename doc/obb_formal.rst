Tioga-OBB formal proofs
=======================

The builder's proofs run SymbiYosys on four units at reduced sizes: the order
table and the level book at 256 instruments and 256 buckets a bank (the
smallest sizes the RTL accepts), the slot scheduler and the egress at their
only size. Each unit gets a harness in ``formal/obb`` that drives its inputs
the way its neighbours do, and the checks themselves sit in property modules
that the unit testbenches bind as well:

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
     - ``tb_obb``. The proof has its own version, see below.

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
       one SEQ and only after the previous one's ``o_pub_done``. Quantities
       use 5 bits and SEQ 4 bits, besides the two marker bits below.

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
     - Egress, bounded
   * - ``p_tlast``
     - An event leaves with TLAST exactly when it is the last event of its
       packet.
     - Egress, bounded

The proof of the egress follows two events chosen by the solver, which it
marks with quantity bits 19 and 18. The simulator's version follows one
event at a time and counts the events ahead of it, which a solver handles
badly. Both check the same two statements.

Each proof list entry runs one task of ``formal/obb/obb.sby``. The depth of a
bounded proof counts cycles from reset, and in the order table and level book
harnesses the first cycles go to reset and the memory sweep. The times below
are wall times of one run of the four entries on two cores of the shared
machine, so they vary with its load. That run took 243 s in all.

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
     - 23 s
   * - ``obb_egress_bmc``
     - BMC
     - 11 cycles
     - five results
     - 16 s
   * - ``obb_orders_bmc``
     - BMC
     - 17 cycles
     - six slots after the sweep
     - 105 s
   * - ``obb_levels_bmc``
     - BMC
     - 16 cycles
     - seven operations, six of them written back
     - 220 s

Limits
------

Only the scheduler's property closes by induction. The bounds of the other
three are short, because every further cycle roughly doubles the solver's
time. Six slots fit in the order table's bound, for example an ADD, three
CLEARs of its instrument (the list's limit for one instrument) and two
lookups, but never a whole sweep round, so a list entry never leaves. The level book never fills a row, so ``p_deep_count``
is only checked while D stays zero. The egress never fills its FIFO. The
simulator versions of every property run in the unit and top testbenches on
long random traffic, which is where these cases are reached.

We tried two ways of closing them. k-induction of the level book (depth 8,
Bitwuzla) did not close, because the pipeline registers of an operation in
flight are free at the start of the induction window and need invariants of
their own. PDR on the egress was still deepening after 4 minutes. Both are
the next steps.

Running
-------

``make formal PROOFS="obb_sched_prove obb_egress_bmc obb_orders_bmc
obb_levels_prove" NPROC=2`` runs the builder's proofs, and ``make formal``
runs them with the trigger's. Logs are in ``build/formal/logs``, and each
proof's SymbiYosys folder holds its traces.
