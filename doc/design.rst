Tioga-OBT design
================

The block is a single pipeline on one clock. Events run through the ingress,
shadow and coalescer at one per cycle. The coalescer drains each closed batch
as slot jobs at one per two cycles through the depth kernel, the matcher and
the queue manager, and the egress sends one delivery beat per cycle. The
external behaviour is in the Tioga-OBT interface specification. This page
gives the units, what passes between them and when, and the budgets. Each
unit has a page of its own for its internals.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Rate
     - Holds
   * - Ingress and map
     - ``tio_ingress``
     - 1 event per cycle
     - forward map, reverse map, fresh bits, remap engine
   * - Shadow
     - ``tio_shadow``
     - 1 event per cycle
     - bid and ask row banks with batch masks, forwarding
   * - Coalescer
     - ``tio_coalescer``
     - 1 event per cycle in, 1 job per 2 cycles out
     - dirty list, operand ring, batch descriptors, drain
   * - Depth kernel
     - ``tio_kernel``
     - 1 job per 2 cycles
     - pre-sum table, 14 multipliers
   * - Matcher
     - ``tio_matcher``
     - 1 job per 2 cycles
     - interest and threshold hits
   * - Queue manager
     - ``tio_queue_mgr``
     - 1 job per 2 cycles, 1 grant per cycle
     - subscriptions, per-core state memories, queue memories, staged
       records, record store
   * - Arbiter and egress
     - ``tio_egress``
     - 1 beat per cycle
     - priorities, aging, round robin, credits, output buffer
   * - Registers
     - ``tio_csr``
     - APB4
     - configuration registers, counter memory, kernel weight memory,
       register decode, reset sweep

Shared types, widths and register addresses are in ``tio_pkg``. Every memory
sits behind ``tio_ram_1r1w`` or ``tio_ram_1rw``, both with a read latency of
one cycle. A read of the address written in the same cycle returns undefined
data, so every unit bypasses that case itself.

Streams between units
---------------------

None of the internal streams can be stalled. The ingress alone decides when an
event enters, and every later unit takes what it is given at its rate.

Ingress to shadow and coalescer (``event_t``)
   One beat per cycle at most. A mapped beat carries the event with its slot,
   kernel set and fresh bit. A beat with ``mapped`` clear carries no book
   change. It closes a batch (``last``), carries remap markers, or both.
   Events for unmapped instruments without ``last`` are dropped in the
   ingress. Markers apply ahead of the beat they ride on. They ride on the
   first beat after the boundary, or on a later one when the remap engine has
   not yet read the instrument's forward word, but always ahead of any beat on
   the entered or left slot. Several marker-only beats can arrive between two
   batches, and a marker can arrive after mapped beats of the open batch. The
   coalescer applies every marker ahead of every job of the batch whose beat
   carries it. A beat with markers and ``mapped`` clear, sent before any
   mapped event of the batch, is a marker set of its own, and several may
   arrive in a row. Any other beat carries at most one marker set per batch.

Shadow to coalescer (``upd_t``)
   Every beat comes out exactly two cycles after it went in, with the slot's
   levels 0 to 8 of both sides and both batch masks as they stand after the
   event. The coalescer tells the shadow, in the cycle after a beat enters,
   which sides of the beat's slot the open batch had already touched before
   it (``o_touched``), so that the shadow starts a side's batch mask from zero
   on its first touch.

Coalescer to kernel and matcher
   A job is a one-cycle pulse with the kernel set and levels 0 to 8 of both
   sides, at least two cycles after the previous one, from flops in the
   coalescer or from its operand ring. Its header (slot,
   instrument, seq, mask) follows exactly ``KERNEL_LATENCY`` cycles later, in
   the cycle in which the kernel presents the job's five differences. A
   marker travels on the header's timeline. When a marker and a header share a
   cycle, the marker applies first.

Matcher to queue manager (``job_t``)
   One cycle after the header, with one hit bit per core (interest or
   threshold hit, not yet gated by the subscription). Markers are delayed
   with the jobs. The queue manager keeps up to two markers in its marker
   bank and pulses ``o_mark_free`` when an entry retires. The drain keeps one
   credit per free entry, two after reset. It takes one when the first entry
   of a batch with markers leaves its read register or is bypassed, and gets
   one back with each pulse. Without a credit it holds that entry and every
   entry behind it. Markers can therefore arrive in consecutive cycles, and
   never more than two are in the bank or on their way to it. A marker that
   has waited 16 cycles for a write makes the queue manager pulse
   ``o_mark_gap``, and the drain then starts no job for three cycles. The gap
   reaches the queue manager 8 to 10 cycles after the pulse.

Queue manager and egress
   ``o_staged`` tells which cores have a staged record. The egress grants at
   most one core per cycle, combinationally from ``o_staged``, credits, room
   and an order of the cores that it keeps in flops, and the queue manager
   answers with the record in the next cycle (``record_t``). It never refuses
   a grant.

Registers to units
   Map calls, kernel set writes and credit returns are one-cycle pulses.
   Subscription and reverse-map accesses are requests held until a one-cycle
   acknowledge. Configuration registers are plain outputs, except the
   priorities, which the egress gets as they will hold in the next cycle. After reset the
   register unit runs a 512-cycle sweep (``o_init``, ``o_init_addr``) in which
   every unit writes zero into row ``o_init_addr`` of each of its 512-row
   memories.

Units to registers (counter events)
   The units keep no counters. The ingress (``o_unmapped_inc``), the
   coalescer (``o_split_inc``) and the queue manager (``o_drop_inc`` and
   ``o_conflation_inc``, one bit per core) send a one-cycle pulse for each
   event, and the register unit counts them in its counter memory.

Latency budget
--------------

The target is 16 cycles from the closing handshake of a one-event batch
(cycle 0) to the delivery beat, for an idle core of priority 3 holding credit.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
     - Output valid in cycle
   * - Input register and map read
     - 2
     - 2 (``o_ev_valid``)
   * - Shadow read and modify
     - 2
     - 4 (``o_upd_valid``)
   * - Drain bypass of an idle coalescer, from a register of the shadow
       result
     - 1
     - 5 (``o_job_valid``)
   * - Kernel (pre-add, two multiply stages, output add, ask one cycle after
       bid, difference and saturation)
     - 6
     - 11 (``o_d_valid``)
   * - Threshold compare
     - 1
     - 12 (matcher ``o_job_valid``)
   * - State update, with the staged record loaded directly by the job
     - 2
     - 14 (``o_staged``)
   * - Alignment to the two-cycle state schedule (the schedule is anchored
       to each job, so this cycle is not spent)
     - 0
     - 14
   * - Grant, record store read and output buffer
     - 2
     - 16 (``o_m_tvalid``)

In release 1.0 the bypass took the shadow result in its own cycle. That
path ran from the shadow's flops through the coalescer's ports to the kernel,
and its part in the coalescer was too short for the minimum delays between
units and too long to pad (coalescer page, section Bypass). The register
spends the one cycle that the target left, so no other step of this path can
take a cycle more.

Flow control
------------

Back-pressure runs one way. A full core queue drops rather than stalls, and
egress back-pressure only fills the queues. The only stall in the chain is
``o_s_tready``, which falls while the operand ring or the descriptor queue
has ``INGRESS_HEADROOM`` free entries or fewer. That headroom covers every
event accepted and still between the stream port and the coalescer, plus one
for a split, so an accepted event always finds its entries. A beat that
carries markers alone (a map call at an idle stream) takes entries too, so
the ingress sends it only in a cycle in which an event accepted one cycle
earlier would have passed the same check. It then takes the place of that
event, and the headroom covers it as well. While the ring is full the markers
wait, and ``MAP_BUSY`` stays set, until the drain has freed the entries.

Cell budget
-----------

Area comes first, and the target is fewer than 50,000 standard cells outside
the macros with exactly 14 multipliers. On ASAP7 every flop bit costs about
three cells (the flop, the inverter that keeps its polarity and the enable
multiplexer), so wide stores that are not read in parallel live in memories
behind the RAM wrappers, even where they are smaller than the wrapper's
default of 4,096 bits. The budget below leaves about 1,200 cells of reserve,
and the top level takes 9 cells.
The measured figures come from ``make synth``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Budget
     - Measured
     - Stores kept in memories instead of flops
   * - Ingress and map
     - 2,200
     - 1,927
     - forward and reverse maps (the unmapped counter became an event)
   * - Shadow
     - 4,800
     - 4,472
     - bid and ask rows with the batch masks
   * - Coalescer
     - 5,100
     - 5,544
     - operand, header and batch rings, marker flags (the split counter
       became an event)
   * - Depth kernel
     - 17,200
     - 16,863
     - pre-sum table of the eight kernel sets
   * - Matcher
     - 2,600
     - 2,443
     - none
   * - Queue manager
     - 9,000
     - 8,576
     - state rows, subscriptions, record store and the eight queues of
       pending slots (one 32 x 46 register file each, which replaced 2,304
       flops and two read ports a queue), drop and conflation counters moved
       to the register unit
   * - Arbiter and egress
     - 4,000
     - 3,748
     - none
   * - Registers
     - 3,900
     - 3,742
     - the 18 counters (one 32 x 46 register file with a 4- or 5-bit
       pre-count per counter) and the weights of the eight kernel sets (one
       32 x 46 register file, which replaced 480 flops)
   * - Total
     - 48,800
     - 47,324
     -

The coalescer is 444 cells above its budget because of the register of the
bypass operands (363 flops, coalescer page, section Bypass). The total stays
within the budget and the target.

The largest flop stores left are the dirty list of the open batch (704
flops, searched by every event), the bypass operands of the coalescer (363
flops), the per-core configuration that the matcher
reads for all cores at once (552 flops), the 14 multipliers' pipeline
registers (1,274 flops) and the egress output buffer (516 flops).

The 160 marker flags of the drain sit on two register-file macros (a 128x64
and a 32x46) that use one column each, which ``make synth`` reports as the
least used macros. Kept in flops they take about 790 cells and 255 um2 less
area in all, but the equivalence check of the routed coalescer then gave no
answer within its time, so the release keeps them on macros.
