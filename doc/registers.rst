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
flops answers with no wait state. Read data is the value in the setup cycle.

The counters and the ``KSET`` registers live in two small memories of the
unit (see Counters and Kernel set memory below). Their reads start the memory
read in the setup cycle, load ``PRDATA`` from the memory in the first access
cycle and raise ``PREADY`` in the second, which is one wait state. APB holds
the address, so the decode of the first access cycle still selects the data.

A write takes effect in the cycle in which it completes, the access cycle with
``PREADY`` high. APB holds the address and data until then, so the same
address decode drives the write enables. A write that gets ``PSLVERR``
changes nothing, and a read that gets it returns zero.

Writes to ``MAP_CMD``, ``KCMD`` and ``CREDIT`` leave as one-cycle pulses in
the completing cycle (``o_map_valid``, ``o_kset_wr_valid``,
``o_credit_valid``). We send them in that cycle rather than one later, so that
the next access already sees their effect. For example, a ``CREDIT`` write
completing in cycle 20 changes the count at the end of cycle 20, and a read
of ``CREDIT`` whose setup is in cycle 21 returns the new count. The credit
pulse comes from flops loaded in the setup cycle, which is one cycle before
completion, because a write to a register in flops has no wait state.

The priorities go to the egress in the same way. A ``CFG`` write loads the
core, the new ``PRIO`` and a write flag into flops in its setup cycle, and in
the completing cycle ``o_prio_nxt`` shows the priorities as they will hold
in the next cycle, that is ``prio_r`` with the written core replaced. The
egress registers its effective levels from them, so its grant starts from
flops and a ``PRIO`` write still takes part in the picks from the cycle after
it completes. For example, a ``CFG`` write to core 2 with setup in cycle 19
and completion in cycle 20 shows the new priority of core 2 on
``o_prio_nxt`` in cycle 20 and in ``prio_r`` from cycle 21.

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
unit raises ``o_sub_req`` or ``o_rmap_req`` in the cycle after setup and holds
it until the acknowledge. The slot, direction and write data come straight
from ``PADDR``, ``PWRITE`` and ``PWDATA``, which APB holds until the access
completes, so they need no flops here. Read
data comes with the acknowledge, and ``PREADY`` follows one cycle later. An
access therefore takes one wait state more than the acknowledge delay of the
memory's owner. An access that is refused (a write to ``RMAP``, or bad
strobes) sends no request and answers at once with ``PSLVERR``.

During the reset sweep no request is raised. A ``SUB`` or ``RMAP`` access
started in the sweep waits in the unit until the sweep ends, and then goes
ahead as usual.

Counters
--------

The 18 counters (``UNMAPPED``, ``SPLITS``, and ``DROPS`` and ``CONFLATIONS``
of each core) count one-cycle pulses from the ingress, the coalescer and the
queue manager. They live in ``tio_counters``, which keeps each count in two
parts: a pre-count in flops, five bits for ``UNMAPPED`` and ``SPLITS`` and four
for the others, and a 32-bit row in a register-file macro (``tio_ram_1r1w``
with ``USE_MACRO`` on, one ``fakeregfile_32x46``). The true count is the row
plus the pre-count, modulo 2^32.

A flush moves a pre-count into its row. Every cycle outside the sweep one
counter is flushed through one shared adder. In the first cycle its row is
read and its pre-count is taken and cleared (a pulse in that cycle starts
the new pre-count). In the second the row plus the taken pre-count is written
back. The counters take turns round robin, in the order ``UNMAPPED``,
``SPLITS``, ``DROPS`` of cores 0 to 7, ``CONFLATIONS`` of cores 0 to 7.

A counter read takes the flush slot of its setup cycle for its own counter,
and the round robin waits a cycle. The sum that the flush writes back is then
the exact count of the pulses before the setup cycle, and it goes to
``PRDATA`` as well. This gives the rule of the specification, section Counter
reads. Two cases need care:

* The read may name the counter whose flush is in its second cycle. Its row
  read would miss the write landing at the end of the cycle, so we cancel that
  write and add its taken pre-count to the read's own.
* The read may name the counter that the round robin points at. The pointer
  then moves on as if that counter had had its turn, so the round robin never
  picks the counter that the previous cycle flushed.

The pre-counts must not overflow between two flushes. Reads are at least three
cycles apart (setup, access and one wait state), so a round of the round robin
takes at most 27 cycles, 18 turns plus nine held cycles, and a merged read
stretches that to 28. ``UNMAPPED`` and ``SPLITS`` can pulse every cycle, so
their pre-counts reach at most 28. ``DROPS`` and ``CONFLATIONS`` pulse at most
every second cycle per core, so theirs reach at most 14. ``tio_counters``
computes these bounds from its parameters and asserts that no pre-count
overflows and that the input rates hold.

After reset the pre-counts are zero, and the sweep writes zero into the rows
(rows 0 to 17 in its first 18 cycles). No flush runs in the sweep, so no row
is read before it is cleared. No pulse can arrive in the sweep either, because
the stream is stopped, and a counter read in the sweep returns its pre-count,
which is zero, with the usual wait state.

Kernel set memory
-----------------

``KSET_W01``, ``KSET_W23`` and ``KSET_W4`` read back the weights of each set
as last loaded. The kernel's own set memory cannot answer them. It holds the
pre-sums of the current job on its output for both passes of the job, and at
the full job rate of one job every two cycles, which a legal stream can keep
up indefinitely, it has no free read cycle, so an APB read could wait without
bound. The unit therefore keeps its own copy in a second ``fakeregfile_32x46``
(``tio_ram_1r1w`` with ``USE_MACRO`` on) instead of 480 flops. Each set has two
rows. The low row holds ``W0``, ``W1`` and ``W4``, the high row ``W2`` and
``W3``, so each register reads exactly one row.

A ``KCMD`` write fills the low row from the staged weights in its decode cycle
and the high row in its completing cycle. The staged weights cannot change in
between, and the next transfer starts after both writes, so a ``KSET`` read
never meets a write. Only the written flag of each set (``kset_written_r``)
is reset, and a set that was never loaded reads zero, as the kernel's set
table does.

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
from the first cycle after reset, the counters and ``KSET`` registers with
their one wait state.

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
   * - ``o_interest``, ``o_jsel``, ``o_threshold``
     - out
     - Per-core configuration, from flops
   * - ``o_prio_nxt``
     - out
     - ``PRIO`` of every core as it holds in the next cycle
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
   * - ``i_unmapped_inc``, ``i_split_inc``, ``i_drop_inc``,
       ``i_conflation_inc``
     - in
     - Counter event pulses, one bit per core for drops and conflations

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
   * - ``kset_written_r``
     - 8
     - Sets loaded since reset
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
   * - ``late_read_r``
     - 1
     - Counter or ``KSET`` read whose data comes from a memory this cycle
   * - ``mem_pending_r``
     - 1
     - ``SUB`` or ``RMAP`` request waiting for its acknowledge
   * - ``write_ok_r``
     - 1
     - The access is a legal write with no memory behind it
   * - ``credit_valid_r``, ``credit_core_r``, ``credit_n_r``
     - 1, 3, 16
     - ``CREDIT`` write decoded in the setup cycle
   * - ``prio_write_r``, ``prio_core_r``, ``prio_value_r``
     - 1, 3, 2
     - ``CFG`` write decoded in the setup cycle, for ``o_prio_nxt``
   * - ``tio_counters``: pre-counts, ``next_r``, flush stage
     - 74, 5, 12
     - Pre-counts (2 x 5 and 16 x 4 bits), round robin pointer, counter,
       taken pre-count and flags of the flush in its second cycle
