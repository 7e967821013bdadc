Builder register unit
=====================

The register unit (``tio_obb_csr``) is the builder's APB4 slave. It holds
``CTRL``, the 17 event counters, the recovery FIFO and the order window, and
it drives the interrupt. The book and order windows are filled by the level
book and the order table in maintenance slots, and the unit only starts these
copies and waits for them. The register map and the rules for ``PSLVERR`` are
in the Tioga-OBB interface specification, section Registers. Software uses
the offsets, counter indices and fields of the C header ``tio_obb_regs.h``.

Accesses
--------

We decode an access in its setup cycle, the first cycle in which ``PSEL`` is
high and no transfer is in progress. The decode gives the read data, the
error and the kind of access, and all of them are registered. For most
accesses ``PREADY`` is then high in the first access cycle. If the setup
cycle fell inside reset, the first access cycle out of reset is decoded
instead and the access answers one cycle later. ``PREADY`` is low while
``i_rst_n`` is low.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Access
     - Cycles, setup to ``PREADY``
   * - Reads of ``ID``, ``STATUS``, ``CTRL``, ``RECOVERY``, the counters,
       ``BOOK_SEL``, ``ORDER_ID_LO``, ``ORDER_ID_HI`` and the three order
       window words, writes to ``CTRL`` and ``ORDER_ID_LO``, and every
       access that gets ``PSLVERR``
     - 2
   * - Reads of ``BOOK_INFO``, ``BOOK_PRICE``, ``BOOK_QTY`` and
       ``BOOK_COUNT``
     - 3
   * - Writes to ``BOOK_SEL`` and ``ORDER_ID_HI``
     - until the window is filled, see Windows

A read returns the register's value in the setup cycle. A counter read is
the one exception to registered read data. Its value comes from the counter
memory in the first access cycle, and the read data register takes it at the
end of that cycle, so ``o_prdata`` holds it after the access like any other
read. Writes to ``CTRL``
and ``ORDER_ID_LO`` take effect in the completing cycle, when APB still holds
the address and data. ``BOOK_SEL`` and ``ORDER_ID_HI`` are written in the
setup cycle instead, because the request that follows carries the new value.
A write that gets ``PSLVERR`` changes nothing, and a read that gets it
returns 0. The errors are an address not in the map (unaligned ones
included), a write to a read-only register and a ``BOOK_SEL`` write whose
``INSTR`` is ``INSTRUMENTS`` or more. ``PSTRB`` and ``PPROT`` are ignored.

Windows
-------

A legal ``BOOK_SEL`` write raises ``o_book_req`` in the cycle after setup,
with ``o_book_instr`` and ``o_book_side`` from the register. The request
stays up until the ingress answers with ``i_book_issued`` in the cycle of the
maintenance slot that carries it. The level book fills its copy in that slot
and pulses ``o_book_done`` six cycles later, and ``PREADY`` follows in the
next cycle. An ``ORDER_ID_HI`` write works the same way with ``o_order_req``
and ``o_order_id`` (the new high word and ``ORDER_ID_LO``), and the order
table answers with ``i_order_done`` and ``i_order_info`` three cycles after
the slot.

.. list-table::
   :header-rows: 1
   :widths: 18 41 41

   * - Cycle
     - ``BOOK_SEL`` write
     - ``ORDER_ID_HI`` write
   * - s
     - Setup, register written
     - Setup, register written
   * - s+1 to i
     - ``o_book_req`` high
     - ``o_order_req`` high
   * - i
     - ``i_book_issued``, maintenance slot
     - ``i_order_issued``, maintenance slot
   * - i+3
     -
     - ``i_order_done``, order window captured
   * - i+4
     -
     - ``PREADY``
   * - i+6
     - ``i_book_done``
     -
   * - i+7
     - ``PREADY``
     -

The ingress gives a waiting request a maintenance slot within
``MAINT_INTERVAL`` slots, so a window write normally completes well inside 64
cycles. No slot starts during the memory sweep, so a window write set up in
the sweep waits for its end.

The order window's three words (``ORDER_INFO``, ``ORDER_PRICE``,
``ORDER_QTY``) are registers of this unit, captured at ``i_order_done``. We
store zeros when the order was not found, whatever the other fields of
``i_order_info`` hold.

The book window lives in the level book. A read of ``BOOK_INFO`` or a level
word puts the word index on ``o_book_word`` from a flop in the first access
cycle, and the level book returns ``i_book_rdata`` from its copy in the same
cycle. The index is 0 for ``BOOK_INFO`` and 1 + 3k, 2 + 3k and 3 + 3k for
price, quantity and count of level k. For example, ``BOOK_QTY`` 5 at 0x194
is word 17. Until the first copy after reset completes, the unit returns 0
for every book window word, so that the window reads 0 after reset whatever
the level book's copy holds.

A reset during a window write ends the access without ``PREADY`` and drops
the request. The master must start the write again.

Counters
--------

The 17 counters are 32 bits wide and wrap. Each bit of ``i_count`` adds one
to the counter of the same index at the end of its cycle. ``RECOVERY_OVERFLOW``
is the exception. Its bit of ``i_count`` is always low, and we count a post
try that finds the FIFO full here instead (see Recovery FIFO below). A counter
read returns the count in its setup cycle, so it includes every pulse up to
the cycle before. ``EVENTS`` pulses arrive one cycle after their beat is
taken, so such a read counts the beats taken up to two cycles before setup.
Counters keep their values through a CLEAR_ALL and clear only at reset.

The counts live in the counter unit (``tio_obb_counters``), which keeps each
count as a row of a 32x46 register-file macro plus a 6-bit pre-count in
flops. Events add to the pre-counts. In every cycle out of reset one counter
is flushed: its row is read, its pre-count is taken and cleared, and in the
next cycle the row plus the pre-count is written back. The flushes go round
robin over the 17 counters. A counter read takes the flush of its setup cycle
for its own counter, and the sum of the next cycle is the read data, so the
value is exact. If that counter's previous flush is still waiting for its
write, the read cancels the write and adds its pre-count to the new flush,
because the row read in the setup cycle would miss that write.

A read can start every second cycle and holds the round robin for a cycle,
so a round takes at most 34 cycles and a pre-count carries at most 35 cycles
of events. Every counter can count once a cycle (``MALFORMED`` and ``EVENTS``
do), so the pre-counts are 6 bits for every counter, and an assertion checks
that none of them overflows.

Every row has a written bit, cleared at reset and set by the row's first
write-back. A row that has not been written reads as 0, so the counters read
0 from the first cycle after reset and need no sweep of the macro.

Recovery FIFO
-------------

The FIFO holds ``RECOVERY_DEPTH`` (16) instruments in flops, with a read and
a write pointer and a level of 0 to 16. ``o_post_room`` is high while the
level is below 16, decoded from the level register. The level book pulses
``i_post_try`` with ``i_post_instr`` from its registers. A try in a cycle with
``o_post_room`` high is pushed at the end of that cycle, and a try in a cycle
with ``o_post_room`` low adds one to ``RECOVERY_OVERFLOW``. The level book
sets the instrument's posted bit from the same ``o_post_room``, so a try that
was counted comes again with the instrument's next slot.

We make this decision here rather than in the level book, because a
``RECOVERY_OVERFLOW`` pulse or a post valid computed there from
``o_post_room`` would be a combinational path through both units, which the
port budgets of the layout cannot time.

A ``RECOVERY`` read samples the head in its setup cycle. If the FIFO is not
empty, it returns ``VALID`` with the instrument and pops the entry at the
end of the setup cycle. A read of an empty FIFO returns 0 and pops nothing,
even when a post lands in the same cycle. A pop and a post in the same cycle
both take effect. ``i_flush`` empties the FIFO in the first sweep cycle of a
CLEAR_ALL, and a reset empties it too. ``STATUS.RECOVERY_LEVEL`` is the level
in the setup cycle.

``o_irq`` is a flop set to ``IRQ_EN`` AND a level above zero, one cycle after
either. For example, a post in cycle p with ``IRQ_EN`` set raises ``o_irq``
in cycle p+2, and a ``CTRL`` write that sets ``IRQ_EN`` and completes in
cycle w raises it in w+2 when the FIFO holds an entry. A read that pops the
last entry in setup cycle s drops ``o_irq`` in s+2.

Size and timing
---------------

The figures come from the synthesis of the whole builder at the slow corner
(``make synth-obb``). The unit holds one fakeregfile_32x46 macro. Its worst
path ends at ``o_prdata`` and starts at the macro's read data, through the
32-bit adder of the counter unit, with 67 ps of slack in the layout estimate.

.. list-table::
   :header-rows: 1

   * - Standard cells
     - Macros
   * - 2,543
     - 1

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 40 8 52

   * - Port
     - Dir
     - Meaning
   * - ``i_psel`` ... ``o_pslverr``
     -
     - APB4 slave, ``i_pstrb`` and ``i_pprot`` ignored
   * - ``o_irq``
     - out
     - Recovery interrupt, from a flop
   * - ``i_count``
     - in
     - Counter pulses, by counter index
   * - ``i_init_busy``
     - in
     - The memory sweep is running, for ``STATUS.INIT``
   * - ``i_flush``
     - in
     - Empties the recovery FIFO
   * - ``i_post_try``, ``i_post_instr``, ``o_post_room``
     -
     - Recovery post tries from the level book, and room for them
   * - ``o_book_req``, ``o_book_instr``, ``o_book_side``, ``i_book_issued``,
       ``i_book_done``
     -
     - Book window copy request
   * - ``o_book_word``, ``i_book_rdata``
     -
     - Book window word read, answered in the same cycle
   * - ``o_order_req``, ``o_order_id``, ``i_order_issued``,
       ``i_order_done``, ``i_order_info``
     -
     - Order window lookup

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Reset
     - Meaning
   * - ``irq_en_r``
     - 1
     - 0
     - ``CTRL.IRQ_EN``
   * - ``book_instr_r``, ``book_side_r``
     - 12, 1
     - 0
     - ``BOOK_SEL``
   * - ``book_loaded_r``
     - 1
     - 0
     - A book copy has completed since reset
   * - ``order_id_r``
     - 64
     - 0
     - ``ORDER_ID_HI`` and ``ORDER_ID_LO``
   * - ``order_info_r``
     - 79
     - 0
     - Order window
   * - ``pre_count_r``
     - 17 x 6
     - 0
     - Pre-counts, in the counter unit
   * - ``written_r``
     - 17
     - 0
     - Counter rows written since reset, in the counter unit
   * - ``next_r``, ``f1_flush_r``, ``f1_sel_r``, ``f1_pre_r``,
       ``f1_written_r``
     - 5, 1, 5, 6, 1
     - 0, 0, none, none, none
     - Round-robin pointer and the flush waiting for its write-back, in the
       counter unit
   * - ``recovery_r``
     - 16 x 12
     - none
     - Recovery FIFO entries
   * - ``recovery_rd_r``, ``recovery_wr_r``, ``recovery_level_r``
     - 4, 4, 5
     - 0
     - FIFO pointers and level
   * - ``irq_r``
     - 1
     - 0
     - ``o_irq``
   * - ``active_r``, ``pready_r``, ``pslverr_r``, ``prdata_r``
     - 1, 1, 1, 32
     - 0
     - Transfer in progress and its registered response
   * - ``counter_read_r``
     - 1
     - 0
     - First access cycle of a counter read, which selects the counter
       memory's sum for ``o_prdata``
   * - ``write_ok_r``
     - 1
     - 0
     - A legal write of ``CTRL`` or ``ORDER_ID_LO`` is in progress
   * - ``book_read_r``, ``book_word_r``
     - 1, 6
     - 0
     - Book window read in its first access cycle, and its word index
   * - ``book_req_r``, ``book_wait_r``, ``order_req_r``, ``order_wait_r``
     - 1 each
     - 0
     - Window request up, and window issued and awaiting its done pulse

Assertions
----------

The module ends with concurrent assertions for the APB protocol (``PENABLE``
only with ``PSEL``, setup followed by access, the transfer held while
``PREADY`` is low, ``PREADY`` only in an access cycle), a completion within
two to four cycles for every access but a window write, the recovery FIFO
level within 0 to 16, a post only with room and never with a flush, and the
window handshakes: issued only while requested, done only after issued, the
request and its fields held until issued, one window at a time and only
inside a transfer, and a book word index below 49. The counter unit checks
that no pre-count overflows, that reads are at least two cycles apart, that
a merged flush fits its pre-count and that the round robin never flushes the
row being written.
