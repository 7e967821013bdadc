Arbiter and egress
==================

The egress (``tio_egress``) decides every cycle which core sends the next
delivery beat, keeps the per-core credit counts, and drives the delivery
stream. The rule it implements is in the Tioga-OBT interface specification,
section Arbitration and credits. This page explains how the logic is built
around that rule and why.

The unit has three parts. The arbiter looks at the staged vector from the
queue manager and the credit counts and grants at most one core per cycle.
The queue manager answers a grant with the record exactly one cycle later.
The record is written into a four-beat output buffer whose head drives the
stream port.

Arbitration
-----------

A core requests when it has a staged record and its credit count is not
zero. We keep a flop per core that says whether the count is zero
(``credit_nz_r``), so the request is one AND gate behind ``i_staged``.

Each core has a wait counter (``wait_r``, 8 bits, saturating). It counts the
cycles in which the core requested and was not granted, and it clears in any
cycle in which the core was granted or did not request. The two top bits of
the counter are the number of whole 64-cycle periods waited, capped at 3 by
the saturation, and the effective priority is ``PRIO`` plus that number,
capped at 3. For example, a core of ``PRIO`` 1 that has waited 130 cycles
has effective priority 3, and the same core at 127 cycles has 2.

The effective priorities are kept in flops (``eff_prio_r``, two bits a core).
Every cycle we form the next level of each core both ways ahead of the grant,
from the priority that holds in the next cycle (``i_prio_nxt``, from the
register unit) and either a cleared or a raised wait count, and the grant
picks one of the two. A ``PRIO`` write that completes in cycle t therefore
takes part in the picks from cycle t+1, and no add or compare of the
priority lies between the register unit's flops and the grant.

The arbiter serves the highest effective level that has a request, and
within a level it takes the lowest requesting core at or above the level's
pointer, wrapping to the lowest requesting core if there is none. Both rules
together put the eight cores in one order, which depends on flops only: the
levels and the four pointers. We decode that order while the staged vector is
still on its way from the queue manager. ``ahead[c][d]`` is set when core d
goes before core c, either at a higher level, or at the same level with d at
or above the pointer and c below it, or with both on the same side of the
pointer and d the lower number. When ``i_staged`` arrives, core c is granted
if it requests, there is room, and no requesting core is ahead of it.

For example, let cores 2, 5 and 6 have level 3 and the level 3 pointer be 5.
The order at level 3 is 5, 6, 2. If cores 2 and 6 request, core 6 is
granted, because only core 5 is ahead of it.

.. list-table::
   :header-rows: 1

   * - Step in the grant cycle
     - Logic
   * - Request
     - ``i_staged AND credit_nz_r``
   * - Cores ahead
     - per core, the requests ANDed with its row of ``ahead``, OR-reduced
   * - Grant
     - AND with the core's request and room, encode to ``o_grant_core``

``o_grant_valid`` and ``o_grant_core`` are combinational in the grant cycle,
as the queue manager needs them in the same cycle. The path from the queue
manager's flops to the grant is four to five gate levels, with the encode.

The pointer of the granted level moves to the granted core plus one, and the
other pointers stay. All four pointers start at core 0.

Credits
-------

Each core has a 16-bit count that starts at zero. A credit write arrives as a
one-cycle pulse (``i_credit_valid``, ``i_credit_core``, ``i_credit_n``) in the
cycle in which the APB write completes, so a read that follows at once sees the
new count. The grant settles last in the cycle, so we form both outcomes
ahead of it, the count plus the write and the count plus the write minus one,
and the grant only selects between them. A result above 65,535 is held at
65,535 and ``o_credit_overflow`` is pulsed for that core in the same cycle.

Note that a grant and a write in one cycle both apply. A core at 65,535 that
is granted and receives one credit in the same cycle ends at 65,535 without
an overflow.

Output buffer
-------------

The buffer holds four beats: the head register that drives ``o_m_tdata`` and
``o_m_tdest``, and three places behind it. We grant only while the beats in
the buffer plus the beat granted in the previous cycle (still on its way from
the queue manager) are fewer than four. This is ``o_arb_room``. A record
therefore always finds a free place when it arrives, and ``i_m_tready`` only
reaches the buffer, never the arbiter.

With ``i_m_tready`` high the buffer holds one beat and one is in flight, so
a grant is possible every cycle. When the sink stalls, two more grants fit
before ``o_arb_room`` falls. For example, if the sink stalls in cycle 10
while beats stream at full rate, grants are still made in cycles 10 and 11,
``o_arb_room`` is low from cycle 12, and the buffer holds four beats from
cycle 13 until the sink takes one.

A beat granted in cycle g arrives as a record in cycle g+1 and is valid on
the stream port in cycle g+2 if the buffer was empty. Beats leave in grant
order.

Reset
-----

Every control flop is reset: the wait counters, effective priorities,
pointers, credit counts, the buffer pointers and fill counts, and the head
valid flag. The beat payload in the buffer is not reset, because it is only
read behind a valid flag. While ``i_rst_n`` is low the room signal is forced
low, so no grant is made, and ``o_m_tvalid`` is forced low even in the first
reset cycle, when the flops still hold their old values.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Meaning
   * - ``i_prio_nxt``
     - in
     - ``PRIO`` of every core as it holds in the next cycle, from the
       register unit
   * - ``i_credit_valid``, ``i_credit_core``, ``i_credit_n``
     - in
     - Credit write pulse
   * - ``o_credit``
     - out
     - Credit counts, for register reads
   * - ``o_credit_overflow``
     - out
     - One-cycle pulse per core when a count saturates
   * - ``i_staged``
     - in
     - Cores with a staged record, from flops in the queue manager
   * - ``o_grant_valid``, ``o_grant_core``
     - out
     - Grant of this cycle
   * - ``i_rec_valid``, ``i_rec``
     - in
     - Record of the previous cycle's grant
   * - ``o_m_tvalid`` ... ``o_m_tlast``
     - 
     - Delivery stream, see the specification's section Delivery beats
   * - ``o_arb_staged``, ``o_arb_credit``, ``o_arb_grant``, ``o_arb_room``
     - out
     - Observation outputs of this cycle

Registers
---------

.. list-table::
   :header-rows: 1

   * - Register
     - Bits
     - Reset
     - Meaning
   * - ``wait_r``
     - 8 per core
     - 0
     - Cycles of request without grant, saturating
   * - ``eff_prio_r``
     - 2 per core
     - 0
     - Effective priority of the core
   * - ``pointer_r``
     - 3 per level
     - 0
     - Round-robin pointer of each effective priority
   * - ``credit_r``
     - 16 per core
     - 0
     - Credit count
   * - ``credit_nz_r``
     - 1 per core
     - 0
     - Credit count not zero
   * - ``granted_r``
     - 1
     - 0
     - A grant was made in the previous cycle
   * - ``fill_r``
     - 3
     - 0
     - Beats in the buffer, head included
   * - ``head_r``, ``buf_r``
     - 129 each
     - none
     - Beat payload

Assertions
----------

The module ends with concurrent assertions for the stream handshake (a valid
beat and its payload hold until accepted), a one-hot grant, a grant only to a
requesting core and only with room, a grant in every cycle with room and a
request, a record exactly one cycle after each grant and for the granted
core, no record into a full buffer, a fill count that matches the buffer,
and an effective priority of every core that equals ``PRIO`` raised by its
wait count.
