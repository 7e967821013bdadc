Register unit
=============

The register unit (``tio_csr``) is the block's APB4 slave. It holds the
configuration registers, turns writes into commands for the other units, and
runs the reset sweep. The register table and the rules for ``PSLVERR`` are in
the Tioga-OBT interface specification, section Registers. Software uses the
offsets and fields of the C header ``sw/tio_regs.h``.

Accesses
--------

We decode an access in its setup cycle, the first cycle in which ``PSEL`` is
high and no transfer is in progress. The decode gives the read data, the
error and whether the access needs a memory, and all three are registered.
``PREADY`` is then high in the first access cycle, so every register held in
the unit answers with no wait state. Read data is the value in the setup
cycle.

A write takes effect in the cycle in which it completes, the access cycle with
``PREADY`` high. APB holds the address and data until then, so the same
address decode drives the write enables. A write that gets ``PSLVERR``
changes nothing, and a read that gets it returns zero.

Writes to ``MAP_CMD``, ``KCMD`` and ``CREDIT`` leave as one-cycle pulses in
the completing cycle (``o_map_valid``, ``o_kset_wr_valid``,
``o_credit_valid``). We send them in that cycle rather than one later, so that
the next access already sees their effect. For example, a ``CREDIT`` write
completing in cycle 20 changes the count at the end of cycle 20, and a read
of ``CREDIT`` whose setup is in cycle 21 returns the new count.

``STATUS.MAP_BUSY`` is the OR of the ingress's busy flag, the sweep, and a
flop that is set for one cycle after an accepted map call. That flop covers
the cycle in which the ingress may not yet show busy, so a ``STATUS`` read or
a second ``MAP_CMD`` write right behind the call sees ``MAP_BUSY`` set. The
ingress must therefore raise its busy flag no later than two cycles after
``o_map_valid``.

``ERROR`` collects ``o_credit_overflow`` pulses from the egress. When a write
of 1 to a bit meets a new overflow of the same core in its completing cycle,
the bit stays set, so no overflow goes unreported.

Memory windows
--------------

``SUB`` and ``RMAP`` reach memories in the queue manager and the ingress. The
unit raises ``o_sub_req`` or ``o_rmap_req`` in the cycle after setup, with the
slot, direction and write data, and holds them until the acknowledge. Read
data comes with the acknowledge, and ``PREADY`` follows one cycle later. An
access therefore takes one wait state more than the acknowledge delay of the
memory's owner. An access that is refused (a write to ``RMAP``, or bad
strobes) sends no request and answers at once with ``PSLVERR``.

During the reset sweep no request is raised. A ``SUB`` or ``RMAP`` access
started in the sweep waits in the unit until the sweep ends, and then goes
ahead as usual.

Reset and the sweep
-------------------

Every register reads zero after reset except ``ID`` and ``STATUS``.
``PREADY`` is forced low while ``i_rst_n`` is low, including the first reset
cycle. An access whose setup cycle fell inside reset is decoded in its first
access cycle instead and answers one cycle later.

The sweep starts in the first cycle after reset. ``o_init`` is high for
exactly 512 cycles while ``o_init_addr`` counts from 0 to 511, one row per
cycle, and every unit clears that row of its 512-row memories. ``STATUS``
reads ``INIT`` and ``MAP_BUSY`` set for the whole sweep, and a ``MAP_CMD``
write in the sweep gets ``PSLVERR``. Every other register can be accessed
from the first cycle after reset.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_psel`` ... ``o_pslverr``
     - 
     - APB4 slave, ``i_pprot`` ignored
   * - ``o_init``, ``o_init_addr``
     - out
     - Reset sweep
   * - ``o_map_valid``, ``o_map_call``
     - out
     - Map call pulse with its fields
   * - ``i_map_busy``
     - in
     - A map call is pending in the ingress
   * - ``o_rmap_req``, ``o_rmap_slot``, ``i_rmap_ack``, ``i_rmap_valid``,
       ``i_rmap_instr``, ``i_rmap_kset``
     - 
     - Reverse map read
   * - ``o_kset_wr_valid``, ``o_kset_wr_sel``, ``o_kset_wr_weights``
     - out
     - Kernel set load pulse with the staged weights
   * - ``o_interest``, ``o_jsel``, ``o_threshold``, ``o_prio``
     - out
     - Per-core configuration, from flops
   * - ``o_credit_valid``, ``o_credit_core``, ``o_credit_n``
     - out
     - Credit write pulse
   * - ``i_credit``, ``i_credit_overflow``
     - in
     - Credit counts and overflow pulses from the egress
   * - ``o_sub_req``, ``o_sub_write``, ``o_sub_slot``, ``o_sub_wdata``,
       ``i_sub_ack``, ``i_sub_rdata``
     - 
     - Subscription access
   * - ``i_unmapped_count`` ... ``i_conflation_count``
     - in
     - Counters kept in the units that count

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Meaning
   * - ``interest_r``, ``threshold_r``
     - 32 per core
     - ``INTEREST``, ``THRESHOLD``
   * - ``jsel_r``, ``prio_r``
     - 3 and 2 per core
     - ``CFG``
   * - ``staged_weights_r``
     - 5 x 12
     - ``KW01``, ``KW23``, ``KW4``
   * - ``kset_weights_r``
     - 8 x 5 x 12
     - Weights of every set as loaded, for the ``KSET`` window
   * - ``kcmd_r``, ``map_cmd_r``
     - 3, 25
     - Last set loaded, last map call accepted
   * - ``error_r``
     - 8
     - ``CREDIT_OVF``
   * - ``init_r``, ``init_addr_r``
     - 1, 9
     - Sweep flag (reset to 1) and row
   * - ``map_sent_r``
     - 1
     - Map call accepted in the previous cycle
   * - ``active_r``, ``pready_r``, ``pslverr_r``, ``prdata_r``
     - 1, 1, 1, 32
     - Transfer in progress and its registered response
   * - ``mem_pending_r`` and the request fields
     - 20
     - ``SUB`` or ``RMAP`` request waiting for its acknowledge
