Depth kernel
============

The depth kernel (``tio_kernel``) scores each slot job. For one side, with
x_i the quantity at level i, it forms the five outputs
y_j = w0 x_j + w1 x_(j+1) + ... + w4 x_(j+4) and delivers the saturated
differences d_j = sat32(y_j(bid) - y_j(ask)). What is seen at the block's
ports is defined in the Tioga-OBT interface specification, section Depth
kernel. This page explains how the unit computes it.

The direct form needs 25 multiplications per side. We use the Hankel-matrix
factorization of "VLSI-Friendly Filtering Algorithms for Deep Neural
Networks", section 4.2 (Algorithm 2, M = 5), which writes the five outputs as
Y = T(5x14) D(14) T(14x9) X. D(14) is diagonal and holds fourteen pre-sums of
the weights, so a set needs its pre-sums only once, when it is written. Per
side, the datapath is left with fourteen pre-additions of levels, fourteen
multiplications and five five-input sums. The bid and ask sides share the
fourteen multipliers on alternate cycles.

Datapath
--------

A job arrives as a one-cycle pulse with its kernel set and levels 0 to 8 of
both sides. In the job's own cycle the set table is read, the pre-adders work
on the bid levels, and the ask levels are registered. In the next cycle the
pre-adders work on the registered ask levels. Each pass then goes through the
fourteen multipliers, where operand a is a pre-added level sum and operand b
is a pre-sum. The output adders sum five products per output (see the table
T(5x14) below).

The bid pass result is kept in the accumulator. One cycle later the ask pass
arrives at the same adders, which now add the accumulator and subtract the
ask products, so the accumulator holds y(bid) - y(ask). The subtraction is
done by inverting the five products and adding a constant 5, which keeps each
output a single multi-operand sum and avoids a separate subtractor. The last
stage saturates the difference to 32 bits.

.. code-block:: text

   i_job_bid ──┐
               mux ── pre-adders ── 14 multipliers ── output adders ── acc ── saturate ── o_d
   i_job_ask ─ ask_r ┘  (14 x 24)    (24 x 14, 2 stages)   (5 x 36)    (5 x 36)   (5 x 32)
                                           │
   i_job_kset ── set table (memory, output held) ┘

The arithmetic is exact. A level is unsigned 20 bits, and the widest pre-add
(x8 - x4 - x5 - x6 - x7) needs 23 bits signed, so the 24-bit operand has a bit
to spare. The widest pre-sum (s3, four weights) needs 14 bits. A single y_j
can reach 5 x 2048 x (2^20 - 1) in magnitude, and the difference of two of
them needs 36 bits, so products and sums are carried at 36 bits. We form the
products modulo 2^36 and never use the upper two bits of the exact 38-bit
product, which is safe because the final difference always fits 36 bits and
two's complement addition is exact modulo the word size.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Width
     - Notes
   * - Level x_i
     - 20 unsigned
     - ``QTY_W``
   * - Pre-add a_k
     - 24 signed
     - ``PREADD_W``, range -4 (2^20 - 1) to 2 (2^20 - 1)
   * - Pre-sum s_k
     - 14 signed
     - ``PRESUM_W``, stored at 12, 13 or 14 bits
   * - Product, y_j, accumulator
     - 36 signed
     - ``SUM_W`` = 20 + 12 + 4, modulo 2^36
   * - d_j
     - 32 signed
     - ``DIFF_W``, saturated

Pipeline
--------

The core has six stages, so ``o_d_valid`` rises exactly ``KERNEL_LATENCY``
(6) cycles after ``i_job_valid``. Cycle 0 is the job's cycle.

.. list-table::
   :header-rows: 1

   * - Cycle
     - Bid pass
     - Ask pass
     - Registers loaded at the end of the cycle
   * - 0
     - table read, pre-add of ``i_job_bid``
     -
     - set table output (178 bits, held until the next job's read),
       ``ask_r`` (9 x 20), ``preadd_r`` (14 x 24)
   * - 1
     - multiplier stage 1
     - pre-add of ``ask_r``
     - per multiplier: lower 18 product bits and their carry, upper 18
       columns as two carry-save rows; ``preadd_r``
   * - 2
     - multiplier stage 2
     - multiplier stage 1
     - products (14 x 36); multiplier stage 1
   * - 3
     - output adders, y(bid)
     - multiplier stage 2
     - ``acc_r`` = y(bid) (5 x 36); products
   * - 4
     -
     - output adders, ``acc_r`` - y(ask)
     - ``acc_r`` = y(bid) - y(ask)
   * - 5
     - saturation
     -
     - ``d_r`` (5 x 32)
   * - 6
     - ``o_d_valid``, ``o_d``
     -
     -

Only the six-bit valid shift register is reset. The datapath registers load
every cycle, except ``presum_r``, which loads on a job. Jobs must be at least
two cycles apart. A second job in cycle 1 would find the pre-adders busy with
the first job's ask pass and would overwrite ``presum_r`` before that pass
reads it in cycle 2. Jobs exactly two cycles apart do not collide. The next
job loads ``presum_r`` and ``preadd_r`` at the end of cycle 2, after the ask
pass has read them, and its bid result is written to the accumulator at the
end of cycle 5, when the saturation stage has already read the difference.

After synthesis the tightest stage is the output adder stage. The pass select
(``valid_r[4]``) fans out to the inversion of 25 products and to the
accumulator select ahead of a seven-operand 36-bit sum. Synthesis meets the
clock there with ripple adders, so there is room to trade area for speed if
the layout needs it.

Multiplier
----------

``tio_mult`` is the only multiplier in the design, and the kernel has
fourteen instances of it. Operand b (the pre-sum) is recoded into seven
radix-4 Booth digits in {-2, -1, 0, 1, 2}. Each digit selects 0, a or 2a,
inverted for a negative digit, as one 25-bit partial product row. The +1 of
each negative digit and a constant that removes the rows' sign bits share an
eighth row, so no row needs sign extension (the top bit of each row is
inverted instead). The eight rows go through four levels of 3:2 carry-save
adders (8, 6, 4, 3, 2 rows), written as explicit sum and majority terms so
that synthesis maps them onto full adders. The first stage also adds the
lower half of the two remaining rows, which saves one register per column
against carrying both rows. The second stage adds the upper half with the
carry.

The five pre-sums that are single weights are stored at 12 bits and
sign-extended on the way to the multipliers, so synthesis knows that the top
Booth digit of those five multipliers is zero or a sign and trims it.

Pre-sums and the set table
--------------------------

``tio_kernel_presum`` forms the fourteen pre-sums of a set as it is written.
The table keeps eight sets in a register-file memory, each pre-sum at the
width its sum needs (178 bits per set instead of 196). In flops the table and
its read select took about 4,800 cells, four times the area of the macro rows.
A job reads its set's row in its own cycle, and the memory's output register
holds the row for both passes, because the next job reads no earlier than two
cycles later.

.. include:: kernel_matrices.rst

Only a written flag per set is reset. A set that has not been written since
reset reads as zero pre-sums, which is what a set of zero weights holds, so
every job of an unwritten set gives d_j = 0.

A set write takes effect at the end of its cycle. A job in the same cycle as
the write still reads the old pre-sums, and a job in any later cycle reads
the new ones. Reading the row being written would return undefined data, so a
write that meets a job's read is held for one cycle, in which no job can
come. Set writes come from register writes and are never in consecutive
cycles. Both passes of a job use the row held on the memory's output, so a
write can never give a job's bid and ask passes different weights. For example, with a job in cycle 10 and a write to
the same set in cycle 11 (between the job's two passes), the job uses the old
weights for both sides and a job in cycle 12 uses the new ones.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Type
     - Meaning
   * - ``i_kset_wr_valid``
     - ``logic``
     - One-cycle set write
   * - ``i_kset_wr_sel``
     - ``kset_t``
     - Set written
   * - ``i_kset_wr_weights``
     - ``weights_t``
     - w0 to w4, index i holds w_i, two's complement
   * - ``i_job_valid``
     - ``logic``
     - One-cycle job, at least two cycles after the previous one
   * - ``i_job_kset``
     - ``kset_t``
     - Set used by the job
   * - ``i_job_bid``, ``i_job_ask``
     - ``side_levels_t``
     - Levels 0 to 8 of each side, index i holds level i
   * - ``o_d_valid``
     - ``logic``
     - ``KERNEL_LATENCY`` cycles after ``i_job_valid``
   * - ``o_d``
     - ``diffs_t``
     - d0 to d4, index j holds d_j

Checks
------

The printed M = 5 matrices do not hold as printed. The printed T(14x9) has
fifteen rows, its rows 8 and 9 repeat rows 4 and 5, row 13 is a bare x8, and
the last row is x8 - x4 - x5 - x6 - x7 shifted four columns to the right. The
printed T(5x14) does not put a one where w_j is part of s_k. With the printed
pre-sums kept, the right T(5x14) has exactly that structure, and T(14x9)
follows from it as the unique solution of the fifteen tap-pair equations.
``scripts/kernel_matrices.py`` does this. It checks the printed matrices
against the direct form and reports how they fail, derives the corrected
ones, checks that all their entries are 0, +1 or -1, checks them term by term
and on 20,055 integer vectors (random levels and weights, and the corners of
both ranges), and writes the tables above. ``--check`` fails if the tables in
the repository are out of date.

The unit testbench (``dv/unit/kernel``, test ``kernel_unit``) compares every
result against a direct-form model in the testbench and fails on any
mismatch, on a missing or extra ``o_d_valid``, and when a directed case did
not run or fewer than 122,000 outputs were checked. It covers jobs and writes
in the first cycle after reset, full books on one side against empty ones
with all weights +2047 and all -2048, a three-tap set, one level at a time
through every tap, results at exactly 2^31 - 1 and -2^31 and one step past
each, set writes in a job's own cycle and between its two passes under
back-to-back jobs, reset with jobs in flight, and about 24,000 random jobs
with random gaps and writes.

The formal proofs in ``formal/kernel`` use the equivalence checker and come
in two parts. ``kernel.eqy`` shows that the core, together with the pre-sum
formation, equals a test-only direct-form kernel at 1-bit levels, 1-bit
weights (-1 or 0) and 3-bit saturation, by k-induction over eight cycles.
The direct form defines no result for a job that had another job in the
cycle before or after it, because the contract does not. At these widths
every pre-add term, pre-sum, output sum, the bid and ask alternation, the
difference and both saturation limits are exercised, but a pre-sum never
reaches a +2 Booth digit. ``mult.eqy`` therefore proves ``tio_mult`` on its
own against a behavioural two-stage multiplier at 8 x 6 bits with the product
cut to 12 bits, which covers every Booth digit and the split of the final
add. Both run from the repository root:

.. code-block:: text

   eqy -f formal/kernel/kernel.eqy -d build/formal/kernel
   eqy -f formal/kernel/mult.eqy -d build/formal/mult

The kernel proof does not finish at wider operands. With 2-bit weights the
solver ran for more than ten minutes, and with 4-bit levels and weights for
more than fifteen, without an answer, because the identity between the
factorized and the direct sums of products is hard for SAT. The multiplier
proof also passes at 12 x 8 bits in about five minutes and does not finish
at the full 24 x 14 bits within 15 minutes.

Results
-------

.. list-table::
   :header-rows: 1

   * - Check
     - Result
   * - Matrix script
     - printed matrices wrong in 18 of 25 terms; corrected matrices exact
   * - Unit test, simulator and Verilator, seed 1
     - passed, 122,390 outputs checked
   * - ``kernel.eqy``
     - proved, under a minute
   * - ``mult.eqy``
     - proved, a few seconds
   * - Synthesis of the kernel alone, ASAP7 slow corner, 2.56 ns
     - 22,012 cells, of which 3,709 registers; the clock is met by the
       layout estimate
