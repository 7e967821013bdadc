# Tioga-OBT

Tioga-OBT is a set of market-data blocks in SystemVerilog for ASAP7, on one
clock of 390.625 MHz. This repository holds two of them, each usable alone:
the book-event trigger `tio_obt` and the full-depth order-book builder
`tio_obb`, whose output stream is the trigger's input stream. A chained test
runs the builder's events straight into the trigger.

## Book-event trigger (tio_obt)

The trigger keeps a sixteen-level shadow of both sides of 512 hot instruments
out of 4,096, folds each batch of level events into one changed-level mask per
instrument, scores the instrument's book with a five-tap depth kernel, and
feeds conflating, drop-oldest queues to eight strategy cores at one event per
cycle.

```
             128-bit AXI4-Stream, one level event per cycle
                               |
                      +-----------------+      +------------------+
                      |  tio_ingress    |<-----| forward / reverse|
                      |  map, remap     |      | map memories     |
                      +-----------------+      +------------------+
                               | event, slot, kernel set, markers
                      +-----------------+      +------------------+
                      |  tio_shadow     |<---->| bid / ask rows   |
                      |  row update     |      | with batch masks |
                      +-----------------+      +------------------+
                               | post-event levels and masks
                      +-----------------+      +------------------+
                      |  tio_coalescer  |<---->| operand ring,    |
                      |  dirty list,    |      | batch queue      |
                      |  drain          |      +------------------+
                      +-----------------+
                   job |               | header (6 cycles later)
          +------------------+         |
          |  tio_kernel      |  d0..d4 |
          |  14 multipliers  |-------->+
          +------------------+         |
                      +-----------------+
                      |  tio_matcher    |  interest and threshold hits
                      +-----------------+
                               |
                      +-----------------+      +------------------+
                      |  tio_queue_mgr  |<---->| core state,      |
                      |  8 queues,      |      | subscriptions,   |
                      |  staged records |      | record store     |
                      +-----------------+      +------------------+
                               | grant / record
                      +-----------------+
                      |  tio_egress     |  priorities, aging, credits
                      +-----------------+
                               |
             128-bit AXI4-Stream, one delivery beat per cycle, TDEST = core

   APB4 ---> tio_csr: maps, kernel sets, subscriptions, priorities, credits,
             counters, reset sweep
```

### Release

This is release 1.0.1 of the trigger. Every feature below is in the RTL and
tested at the top level. Every wait of a core and of a remap marker has a
bound in the specification, and the known-issues list holds no data
corruption, no hang and no wait without a bound.

### Features

- 128-bit AXI4-Stream input of level events (update, insert, delete, resync),
  one per cycle, with batches closed by TLAST.
- 4,096-entry instrument map onto 512 hot slots and eight kernel sets, changed
  at batch boundaries by map calls over APB, with no stall of the stream.
- Shadow book of sixteen 20-bit levels per side and slot, with forwarding
  between back-to-back events on one slot.
- One job per touched slot and batch, with the batch's changed-level mask, in
  first-touch order. Batches of more than 64 slots are split.
- Depth kernel y_j = sum of w_i x_(i+j), j = 0..4, in the factorized form of
  VLSI-Friendly Filtering Algorithms for Deep Neural Networks (section 4.2,
  Algorithm 2), with exactly 14 multipliers, and the bid-minus-ask
  differences saturated to 32 bits.
- Per-core interest masks, output select and threshold, subscription bitmaps.
- Eight conflating queues of 32 records plus one staged record, with
  drop-oldest and resync. A pending record of a core without a staged
  record is staged within four cycles, plus three for each discarded place
  ahead of it, and a remap marker is applied within 42 cycles, whatever the
  job stream does. The queues of pending slots are
  kept in register-file memories, and a dropped record's state is written as
  resync at once.
- Four strict priorities with round robin and aging, 16-bit credits, and a
  128-bit AXI4-Stream output with TDEST naming the core.
- APB4 registers, a C register header (`sw/tio_regs.h`) and a 512-cycle memory
  sweep after reset. The 18 event counters (drops and conflations per core,
  unmapped events, batch splits) are 32 bits wide and live in a counter memory
  with small pre-counts, and a read returns the exact count of the events
  before its setup cycle.

The specification is `doc/interface.rst`. `doc/design.rst` gives the units,
their contracts and the cell budget, each unit has a page of its own in
`doc/`, and `doc/verification.rst` describes the testbench, the reference
models, the test plan, the cover points and the planted faults.
`doc/design_review.rst` keeps the review findings with the check behind each.

### Measured results

Each figure names the make target that measured it. Synthesis figures are at
the ASAP7 slow corner with the layout estimate of wire loads, from the release
RTL (commit 2cafb2c).

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Multipliers | exactly 14 | 14 (`tio_mult` instances, no other multiply) | `make synth` |
| Standard cells outside the macros | below 50,000 | 48,345 | `make synth` |
| Worst setup slack at 2.560 ns | not negative | +30.0 ps (layout estimate) | `make synth` |
| Latency, closing handshake of a one-event batch to its beat, idle priority-3 core with credit | at most 16 cycles | 16 cycles, closing handshake on even and on odd cycles | `make test` (`latency`) |
| Event rate in a 100,000-event run within the rate bound, with remaps, unmapped batches and credit writes | `o_s_tready` high every cycle | 100,061 events in 100,061 cycles, no stall | `make test` (`throughput`) |
| Staging of a pending record behind a job stream on its head slot | within the bound of the specification (4 cycles) | `head_stream`: 366 beats, widest spacing 3 cycles | `make test` |
| Remap markers behind a core that drops on every job | applied within 42 cycles | `marker_drops`: 64 map calls, `o_s_tready` high | `make test` |
| Delivery rate of one core with records waiting and credit | one beat every two cycles, never more | 32 beats in cycles C + 3 to C + 65 after a `CREDIT` write completing in cycle C, none in consecutive cycles under a full-rate stream | `make test` (`core_rate`) |
| Line and branch coverage of the top-level tests | at least 90 % each | 98.8 % of lines, 99.1 % of branches | `make coverage` |
| Required cover points | every one hit | 37 of 37 | `make coverage` |
| Planted faults (deliberate test bugs) | 30, at most two waived | 31 rows: 29 killed, 1 proved equivalent, 1 waived | `make mutants` |

### Known issues

| Issue | Reason and state |
|---|---|
| Map calls under a core that drops or restages after every job | Such a core leaves no write cycle for remap markers, so a marker that has waited 16 cycles holds the job stream for 3 cycles, which bounds it at 42 cycles. At the highest event rate these cycles are made up only when the stream slows. The specification allows 64 such map calls without a pause in the stream (`marker_drops` makes 64), and more can make `o_s_tready` fall. |
| Coalescer above its cell budget | The register of the bypass operands (363 flops, about 740 cells), which removed the hold miss of the bypass path, puts `tio_coalescer` above its budget of 5,100 cells. The block's total stays within its budget and the 50,000-cell target. |
| Unit layouts assume a balanced block clock tree | The port budgets count every unit's ports from the median clock latency of its own registers, and allow 40 ps of skew between units. No layout of the whole block builds or checks that tree. |
| Kernel proof at reduced widths only | `make formal` proves the factorized kernel equal to the direct form at 1-bit levels, 1-bit weights and 3-bit saturation, and the Booth multiplier alone at 8 x 6 bits. Wider kernel proofs ran past 15 minutes without an answer. Full-width correctness rests on the unit test (122,000 outputs checked) and the top-level tests. |
| Queue manager proof is partly bounded | `make formal` proves by induction that a slot is never pending twice in one core, that resync comes with an all-ones mask and that a granted record carries its slot's latest seq, at two cores and four slots with queues of two and four places. The kept levels, live places, marker discards, seq order, staging progress, the head staging bound of four cycles and the marker bound are checked from reset to 40 cycles (queue of two) and 32 cycles (queue of four), and progress with every staged core granted to 64 cycles. The marker bound is proved with markers asking for a gap after 2 cycles instead of 16, so that a whole wait fits the depth. Grant progress is the egress's and is not proved. |
| Waived planted fault M030 | The descriptor count reset to all ones only moves the point at which an overloaded stream stalls (146 instead of 149 open batches), which the specification leaves free. |
| Drop counts are bounded, not exact, at the top level | The reference model checks `DROPS` against a lower and an upper bound, because it cannot see when the block stages a record. A record taken for staging and discarded by a marker behind the job of that cycle, which is then not dropped, is checked exactly only in the queue manager's unit test (`case_stage_discard_sweep` in `qm_unit`). |
| Reference model keeps eight `J` values per core | A beat's D is checked against the `J` of the last `CFG` write completed before its grant, from a history of eight writes per core. More than eight `CFG` writes to one core between a grant and its beat make the model report a wrong D although the block is right. No test of the list meets this, since all of them pass. |

### Layout

`make pnr` lays the block out unit by unit, because the whole block is past
40,000 cells. Every unit uses the one layout configuration (`syn/config.mk`)
and timing constraints (`syn/tio_obt.sdc`), at 2.560 ns with separate minimum
and maximum delays on every port, at the slow (WC) and fast (BC) corners. Each
routed netlist is proved equal to its RTL, and the synthesized netlist of the
whole block passes `smoke` in simulation and, started from unknown values,
leaves reset with every control output known.

#### Port budgets

A path between two units is timed in two halves, one in each unit's layout.
`make budgets` (also run by `make pnr`) shares the period at every boundary
from a synthesis of the whole block with the units kept apart, in which
every net, also one into register or macro pins, is buffered to the fan-out
limit of the budget constraints. The maximum
delays of the two sides must add up to at least the period plus 100 ps, which
holds 60 ps of wire and 40 ps of skew between the two units' registers.
A port that is registered on both sides needs almost none of the period, and
a path that runs through a unit from one boundary to the next gets the time
between its two budgets.

Both bounds count from the clock at the unit's registers, since the block's
clock tree is taken to reach the registers of every unit at one time within
that skew. After the tree is built, the maximum delays take the median
register latency of the unit (WC), and the minimum delays take the clock
arrival at that median register at each corner. Every minimum delay between
units is -20 ps, which means a driver holds its outputs until 20 ps after its
own edge and a receiver accepts data from 20 ps before its own edge. The two
must add up to at most -40 ps at every boundary, which `make budgets` checks.
The block's own ports keep their figures on the clock pin (inputs 50 ps
minimum and 500 ps maximum, outputs 0 ps and 500 ps).

For example, the queue manager's registers are clocked about 490 ps after its
clock pin. When the minimum delays counted from the pin, its layout padded
every input from another unit by about that much to meet hold, with 16 hold
buffers on `i_grant_core` alone.

#### Results

`make pnr PNR_CORES=2 NPROC=3` on commit 90361e6 gave the figures below,
with every unit laid out in the same run. The trigger's RTL is that of
release 1.0.1 except for the memory wrapper, which now takes its macro choice
from a package shared with the builder and was proved equivalent for every
configuration, and the port budgets now come from a synthesis that also
buffers nets into register and macro pins. Slacks are the worst at each
corner. Cells do not count fill and tap cells, and include the hold and
repair buffers.

| Unit | Cells | Macros | Setup WC / BC (ps) | Hold WC / BC (ps) | Router DRC | Unrouted nets | Equivalence | Minutes |
|---|---|---|---|---|---|---|---|---|
| `tio_matcher` | 4,096 | 0 | 280.3 / 569.1 | 29.4 / 3.1 | 0 | 0 | equal | 2.1 |
| `tio_egress` | 4,564 | 0 | 173.2 / 334.1 | 40.4 / 5.5 | 0 | 0 | equal | 1.8 |
| `tio_csr` | 5,161 | 2 | 45.8 / 156.6 | 23.0 / 3.8 | 0 | 0 | equal | 1.9 |
| `tio_ingress` | 4,060 | 10 | 313.9 / 524.6 | 42.6 / 5.5 | 0 | 0 | equal | 2.0 |
| `tio_shadow` | 11,694 | 48 | 460.4 / 689.9 | 33.9 / 8.9 | 0 | 0 | equal | 4.0 |
| `tio_coalescer` | 9,586 | 23 | 187.4 / 557.1 | 37.4 / 7.6 | 0 | 0 | equal | 2.3 |
| `tio_kernel` | 21,460 | 4 | 128.4 / 287.0 | 40.7 / 10.4 | 0 | 0 | equal | 4.0 |
| `tio_queue_mgr` | 17,341 | 57 | 173.9 / 425.9 | 44.8 / 6.6 | 0 | 0 | equal | 5.1 |

The release RTL of 1.0.1 (commit 2cafb2c) had also passed every unit under
the earlier budgets, with the worst setup slack at +78.1 ps (WC, register
unit) and the worst hold slack at +2.7 ps (BC, register unit).

The whole block's synthesized netlist passed `gate_smoke` and
`gate_reset_from_x`. Release 1.0 missed in three units (-35.5 ps of setup at
WC in the queue manager, -6.9 ps in the register unit and -7.8 ps of hold at
BC in the coalescer). Release 1.0.1 removes them in the RTL: the egress
decides the order of the cores from flops before the staged vector arrives,
the register unit hands the egress the priorities of the next cycle, and the
coalescer takes its bypass job from registers of the shadow result, which
costs the one spare cycle of latency (16 cycles). The budget step still
reports one net from the coalescer to the kernel that misses by 13 ps on
synthesis times, and both units meet after layout.

## Order-book builder (tio_obb)

The builder keeps every live order of one feed in a two-bank d-left order
table (32,768 live orders rated), sums the orders into price levels per
instrument and side (32 stored levels, deeper orders counted), and sends a
level event in the trigger's format for every change that the top sixteen
levels of a side see. It takes order messages at one slot every two cycles.

```
        256-bit AXI4-Stream, one order message per beat, TLAST closes a packet
                               |
                    +---------------------+
                    |  tio_obb_ingress    |  decode and checks, slots,
                    |  slot scheduler     |  maintenance, credits, sweep
                    +---------------------+
                               | one slot every two cycles, ids mixed
                    +---------------------+      +---------------------+
                    |  tio_obb_orders     |<---->| valid bits and keys |
                    |  two-bank d-left    |      | in 256-bucket tiles,|
                    |  table, clear list  |      | payload, epochs     |
                    +---------------------+      +---------------------+
                               | level operation
                    +---------------------+      +---------------------+
                    |  tio_obb_levels     |<---->| side rows of 32     |
                    |  rank, shift, state |      | levels, headers     |
                    +---------------------+      +---------------------+
                               | result: event or publish side
                    +---------------------+
                    |  tio_obb_egress     |  hold register, FIFO,
                    |                     |  publish serializer
                    +---------------------+
                               |
        128-bit AXI4-Stream of level events, the trigger's input format

   APB4 ---> tio_obb_csr: control, counters, recovery FIFO and interrupt,
             book and order read windows
```

### Release

This is release 1.0 of the builder. Every unit, message and error rule of
its plan is in the RTL and tested at the top level, in both simulators, with
line and branch coverage, cover points, proofs and planted faults in
continuous integration. Before the release the RTL of every unit was read
against the specification for data corruption, waits without a bound,
missing features and state read before it is written. No data corruption and
no hang was found, and the three rate and bound faults that the reading
showed are recorded in the third review of `doc/obb_design_review.rst`. Its
layout at reduced sizes meets every check of the release flow (see Layout of
the builder), and its cell count stays above the aim after two attempts (see
known issues).

### Features

- 256-bit AXI4-Stream input, one message per beat: ADD, MODIFY, REDUCE,
  DELETE, CLEAR, PUBLISH and CLEAR_ALL, with 64-bit order ids, 32-bit prices
  and quantities and 48-bit sequence numbers. Malformed messages are dropped,
  counted, and still close their packet.
- Order table of two banks of 4,096 buckets of eight ways, with a Feistel mix
  of the order id for each bank, the insert rule of the specification, CLEAR
  by epochs with a clear list of 16 instruments, and a sweep that runs in the
  bank tiles that message slots leave idle.
- Level book of 32 levels per instrument side (price, 32-bit quantity, order
  count), best first, with deep orders counted in the header, exhaustion
  judged after the whole message, and instrument states unbuilt, marked and
  posted.
- 128-bit AXI4-Stream output of level events in message order, TLAST on the
  last event of each packet, PUBLISH as 32 resync events.
- APB4 registers: counters of every message and error kind, a recovery
  request FIFO of 16 instruments with an interrupt, and book and order read
  windows filled in the slot pipeline. The C register header is
  `sw/tio_obb_regs.h`.

The specification is `doc/obb_interface.rst`, `doc/obb_design.rst` gives the
units and the slot schedule, each unit has a page of its own
(`doc/obb_ingress.rst`, `doc/obb_orders.rst`, `doc/obb_levels.rst`,
`doc/obb_egress.rst`, `doc/obb_registers.rst`), `doc/obb_model.rst` describes
the reference model, `doc/obb_verification.rst` the testbench and test plan,
`doc/obb_formal.rst` the proofs, and `doc/obb_design_review.rst` the review
findings with the check behind each.

### Measured results

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Slot rate, 100,000 random messages, output ready, a CLEAR every 512 slots | one slot every two cycles, no other stall than maintenance slots | 124,171 slots in 248,339 cycles (2.000 cycles a slot) | `make test` (`obb_throughput`) |
| CLEARs back to back, clear list with room | one slot every two cycles | 12 CLEARs in 20 cycles, against 21 for 12 ADDs | `make test` (`obb_review_clear_burst`) |
| Latency, handshake of a packet's last message (an ADD at a new best price, idle block) to its beat with TLAST | at most 14 cycles | 9 to 10 cycles, both phases | `make test` (`obb_latency`) |
| Capacity, 32,768 live orders through 1,000,000 messages of churn | no failed insert | 0 FULL with random ids and with sequential ids | `make test` (`obb_capacity_random`, `obb_capacity_sequential`) |
| Input hold of a CLEAR in a recovery burst | at most 2 x 4,096 + 64 = 8,256 cycles, and 8,525 with order window reads served during the hold (specification) | 7,046 cycles (`obb_recovery_burst`), 8,193 cycles (`obb_clear_list`), 8,231 cycles with 134 order reads served (`obb_review_clear_hold_polls`) | `make test` |
| Window write under full-rate traffic | within 64 cycles | at most 62 cycles (`obb_windows_traffic`, order reads that give way to a held CLEAR), 33 cycles (`obb_window_rate`) | `make test` |
| Link held by the trigger in the chained test (map calls under a core that drops on every job) | the link held, with every book and event comparison made | 2,604 of 10,571 cycles of the stretch (24.6 %), longest stall 18 cycles | `make test` (`chain_hold`) |
| Line and branch coverage of the top-level tests | at least 90 % each | 100.0 % of lines, 99.7 % of branches | `make coverage` |
| Required cover points | every one hit | 65 of 65 | `make coverage` |
| Proofs at small sizes, each property also an assertion in the simulator | | 4 of 4 pass: the scheduler's maintenance bound and the egress's event order and TLAST by induction, the order table (19 cycles) and level book (16 cycles) bounded | `make formal` |
| Planted faults (deliberate test bugs) | 30, at most two waived | 31 rows: 27 killed, 2 proved equivalent, 2 waived | `make mutants` |
| Standard cells outside the macros, default sizes | below 45,000 | 80,193 (commit 54556e9) | `make synth` (`make synth-obb`) |
| Worst setup slack at 2.560 ns | not negative | +91.0 ps (layout estimate) | `make synth` (`make synth-obb`) |
| Macros, default sizes | | 529 macros, 1,284,097 um2, 98.6 % of their bits used | `make synth` (`make synth-obb`) |

### Known issues

| Issue | Reason and state |
|---|---|
| Standard cells above the aim | After two attempts (167,881, then 79,607 standard cells) `make synth` gives 80,193 against the aim of fewer than 45,000, after the fixes of the CLEAR rate and hold added about 600. The second attempt cut the level book's row copies and split the order table's buckets into valid bits, keys and payload, so that the sweep touches only the valid bits. |
| Order table and level book proofs bounded | The scheduler and the egress are proved by induction. The order table (19 cycles) and the level book (16 cycles) are bounded proofs at small sizes with the restrictions listed in the proof page: within those bounds no clear-list entry leaves and no row fills. A level book check of one operation from any consistent side, which would reach full rows, did not finish within ten minutes. Every property of these proofs also runs as an assertion in the simulator. |
| CLEAR hold bound with order window reads | An order window read that meets the sweep's tile keeps the sweep from stepping in its slot. While a CLEAR waits, a read gives its slot to the sweep for up to 56 cycles and then takes at most one slot in 32, so the specification states the hold as at most 8,525 cycles with reads served during it, against 8,256 without them. |
| Sweep round under order window polling | Outside a held CLEAR an order read keeps its maintenance slot, so that every maintenance request is served within 16 slots. While software reads the order window in a loop and every message reads the sweep's tile, the sweep can stand still and clear-list entries stay. A CLEAR that then needs an entry to leave is held within the bound above. The specification states the exception. |
| A planted removal of the sweep's write forwarding is not observed at the ports | The slot after a sweep step's write-back reads the old bucket but judges its ways while the list entry is still there, so it frees the same dead ways itself. No row of the mutant table plants this removal, and no equivalence proof settles it. The forwarding stays in the RTL. The forwarding of a message's write into the sweep is planted (BM031) and killed by `obb_review_sweep_meets_add`. |
| A removal that finds no level is not reached at the top level | The specification makes it unreachable from the ports while the order table and the level book agree. The level book's unit test covers it. |

### Layout of the builder

`make pnr-obb`, which `make pnr` also runs after the trigger, lays the
builder out at reduced memory sizes, 256 instruments and 256 buckets, with
the same logic widths. The synthesis script gives every module the reduced
sizes, and `syn/tio_obb_reduced.sv`, a wrapper outside `rtl/`, gives the
netlist a top of its own for the gate-level runs. At these sizes the builder
has about 90,000 cells, past 40,000, so it is laid out unit by unit under
port budgets, as the trigger is, from one configuration
(`syn/tio_obb_config.mk`) and one set of constraints (`syn/tio_obb.sdc`) at
2.560 ns, at the WC and BC corners, with separate minimum and maximum delays
on every port. Each routed netlist is proved equal to its RTL, and the
synthesized netlist of the reduced block runs `smoke` in the builder's
testbench and, started from unknown values, must leave reset with every
control output known.

The level book's row macros are stacked in bit order
(`syn/tio_obb_macro_place.tcl` asks the shared column placement for that
order), so that each level's logic sits beside its own macros. The repair after global routing keeps hold slack in
hand for detailed routing (25 ps, 40 ps in the order table and 30 ps in the
level book, see `syn/tio_obb_config.mk`).

The figures below come from three runs of `make pnr-obb` on the release RTL
(commit 6824e57 and later commits that change only documents and layout
settings): `OBB_PNR_UNITS="tio_obb_levels tio_obb_csr"` on commit 6824e57,
`OBB_PNR_UNITS="tio_obb_ingress tio_obb_egress"` on commit 6824e57 and
`OBB_PNR_UNITS=tio_obb_orders` on commit db40687. Each run synthesizes the
reduced block, derives the port budgets of every unit and runs the
gate-level tests.

| Unit | Cells | Macros | Setup WC / BC (ps) | Hold WC / BC (ps) | Router DRC | Unrouted nets | Equivalence | Minutes |
|---|---|---|---|---|---|---|---|---|
| `tio_obb_ingress` | 5,915 | 0 | 267.4 / 369.1 | 43.7 / 25.7 | 0 | 0 | equal | 1.8 |
| `tio_obb_csr` | 5,168 | 0 | 365.0 / 428.1 | 45.7 / 25.3 | 0 | 0 | equal | 1.6 |
| `tio_obb_egress` | 9,129 | 0 | 552.3 / 657.9 | 59.1 / 24.4 | 0 | 0 | equal | 1.8 |
| `tio_obb_levels` | 45,442 | 164 | 189.7 / 347.7 | 1.0 / 12.3 | 0 | 0 | equal | 10.5 |
| `tio_obb_orders` | 63,367 | 66 | 206.9 / 552.6 | 22.2 / 10.3 | 0 | 0 | equal | 4.2 |

The netlist of the whole reduced block passed `gate_smoke` and
`gate_reset_from_x` in every run. The first attempt, on an earlier RTL, left
the level book unrouted (its macros sorted by name put every column against
one cluster of row logic) and missed setup in the order table by 83 ps, on a
budget taken from a net into 162 macro pins that the budget synthesis had
left unbuffered. Later runs missed hold at BC by a few picoseconds in the
order table with less slack kept in hand, and in the level book on two paths
from the register unit straight to its outputs, which the RTL no longer has.

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | The trigger, listed by `tio_obt.f` in compile order. `rtl/obb/` holds the builder, listed by `tio_obb.f`. `rtl/ram/` holds the memory wrappers and the simulation models of the macros (`models.f`). |
| `dv/tb/`, `dv/model/`, `dv/unit/` | The trigger's testbench, C transaction and arbiter models, and unit testbenches |
| `dv/obb/` | The builder's testbench (`tb/`), C reference model (`model/`), unit testbenches of the order table and the level book (`unit/`) and the chained test with the trigger (`chain/`) |
| `dv/common/` | The APB4 master and bus checks that the testbenches of both blocks share |
| `dv/gate/` | Gate-level runs of both blocks' netlists |
| `dv/tests/` | Test list of both blocks, the Verilator subset, known failures |
| `dv/coverage/` | Required cover points and coverage exclusions of each block |
| `dv/mutants/` | Planted faults (deliberate test bugs) of each block and the proofs of the equivalent ones |
| `formal/` | Equivalence and property proofs |
| `syn/` | Timing constraints, port budgets, synthesis and layout settings |
| `sw/` | C register headers |
| `scripts/` | Kernel matrix check, mutant draw, coverage and proof runners |
| `tools/` | Everything that names a particular tool, see `tools/README.rst` |

## Building and testing

The test command is `make lint elab test coverage formal mutants`, which
`.ci/run` calls after installing the Debian packages it needs. Every target
covers both blocks.

| Target | What it does |
|---|---|
| `make lint` | Lint of each block with every warning enabled |
| `make elab` | Reads each block for synthesis and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | Self-tests of both reference models, every test of `dv/tests/list.txt` in the simulator, and the tests of `dv/tests/verilator.txt` in Verilator |
| `make synth` | Synthesis of both blocks at the ASAP7 slow corner with the macros, summaries in `build/synth/summary.txt` and `build/synth_obb/summary.txt` (`make synth-obb` for the builder alone) |
| `make coverage` | Line and branch coverage of each block's top-level tests in Verilator, and the required cover points |
| `make formal` | The proofs of `formal/proofs.txt`, side by side on up to `NPROC` cores |
| `make mutants` | Each planted fault of `dv/mutants/table.csv` and `dv/mutants/obb_table.csv` on a copy of the RTL, against its test |
| `make budgets` | Port budgets of the trigger's units and the check that they add up at every boundary |
| `make pnr` | Release layout of the trigger, then of the builder (`make pnr-obb`), per unit at both corners under the port budgets, equivalence of each routed netlist, and runs of the synthesized netlists |

Which tool runs each step, and the versions used, are in `tools/README.rst`.

Continuous integration (`.ci/run`) runs the six stages in a fresh clone and
prints the wall time of each. On an 8-core machine of the reference kind, a
run on a clean clone of commit 4c1b69f (every stage passing, 219 test runs,
14 minutes in all) took:

| Stage | Wall time | Aim |
|---|---|---|
| `make lint` | 8 s | lint, elaboration and tests within 10 minutes |
| `make elab` | under 1 s | |
| `make test` | 361 s | |
| `make coverage` | 127 s | coverage, proofs and planted faults within 30 minutes |
| `make formal` | 154 s | |
| `make mutants` | 194 s | |

On a machine with fewer cores `make test`, `make formal` and `make mutants`
take longer, since they run their jobs side by side on `NPROC` cores.
