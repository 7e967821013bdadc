# Tioga-OBT

Tioga-OBT is a book-event trigger. It keeps a sixteen-level shadow of both
sides of 512 hot instruments out of 4,096, folds each batch of level events
into one changed-level mask per instrument, scores the instrument's book with a
five-tap depth kernel, and feeds conflating, drop-oldest queues to eight
strategy cores at one event per cycle. It runs on one clock of 390.625 MHz and
is written in SystemVerilog for ASAP7.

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

## Release

This is release 1.0 of Tioga-OBT. Every feature below is in the RTL and
tested at the top level. The known-issues list at the end holds no data
corruption and no hang of the block, but it holds one case in which a single
core's deliveries wait without a bound while a particular legal stream lasts.

## Features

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
  drop-oldest and resync. The queues of pending slots are kept in register-file
  memories, and a dropped record's state is written as resync at once.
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

## Repository

| Folder | Contents |
|---|---|
| `rtl/` | The design, `tio_obt.f` lists it in compile order. `rtl/ram/` holds the memory wrappers and the simulation models of the macros (`models.f`). |
| `dv/tb/` | Top-level testbench, bus-functional tasks, tests and testbench cover points |
| `dv/model/` | C transaction model and C arbiter model, linked over DPI-C |
| `dv/unit/` | Unit testbenches of the kernel, the queue manager (with its bound properties) and the counters |
| `dv/tests/` | Test list, the Verilator subset, known failures |
| `dv/coverage/` | Required cover points and the coverage exclusions |
| `dv/mutants/` | Planted faults (deliberate test bugs) and the proofs of the equivalent ones |
| `formal/` | Equivalence and property proofs |
| `syn/` | Timing constraints, port budgets, synthesis and layout settings |
| `sw/` | C register header |
| `scripts/` | Kernel matrix check, mutant draw, coverage and proof runners |
| `tools/` | Everything that names a particular tool, see `tools/README.rst` |

## Building and testing

The test command is `make lint elab test coverage formal mutants`, which
`.ci/run` calls after installing the Debian packages it needs.

| Target | What it does |
|---|---|
| `make lint` | Lint of the whole design with every warning enabled |
| `make elab` | Reads the whole design for synthesis and fails on any latch, combinational loop, undriven or multiply driven net |
| `make test` | Every test of `dv/tests/list.txt` in the simulator, and the tests of `dv/tests/verilator.txt` in Verilator |
| `make synth` | Synthesis at the ASAP7 slow corner with the macros, summary in `build/synth/summary.txt` |
| `make coverage` | Line and branch coverage of the top-level tests in Verilator, and the required cover points |
| `make formal` | The proofs of `formal/proofs.txt`, side by side on up to `NPROC` cores |
| `make mutants` | Each planted fault of `dv/mutants/table.csv` on a copy of the RTL, against its test |
| `make budgets` | Port budgets of the units from the whole block's synthesis, and the check that they add up at every boundary |
| `make pnr` | Release layout per unit at both corners under the port budgets, equivalence of each routed netlist, and runs of the synthesized netlist |

Which tool runs each step, and the versions used, are in `tools/README.rst`.

Continuous integration (`.ci/run`) runs the six stages in a fresh clone and
prints the wall time of each. On an 8-core machine of the reference kind, the
run of the release (a clean clone, every stage passing) took:

| Stage | Wall time | Aim |
|---|---|---|
| `make lint` | 2 s | lint, elaboration and tests within 10 minutes |
| `make elab` | under 1 s | |
| `make test` | 139 s | |
| `make coverage` | 21 s | coverage, proofs and planted faults within 30 minutes |
| `make formal` | 117 s | |
| `make mutants` | 98 s | |

On a machine with fewer cores `make test`, `make formal` and `make mutants`
take longer, since they run their jobs side by side on `NPROC` cores.

## Measured results

Each figure names the make target that measured it. Synthesis figures are at
the ASAP7 slow corner with the layout estimate of wire loads, from the release
RTL (commit fb294e6, the same synthesis that the release `make pnr` run below
starts with).

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Multipliers | exactly 14 | 14 (`tio_mult` instances, no other multiply) | `make synth` |
| Standard cells outside the macros | below 50,000 | 46,523 | `make synth` |
| Area | | 6,506 um2 of standard cells and 34,113 um2 of macros (144), 40,619 um2 in all | `make synth` |
| Worst setup slack at 2.560 ns | not negative | +38 ps (layout estimate) | `make synth` |
| Latency, closing handshake of a one-event batch to its beat, idle priority-3 core with credit | at most 16 cycles | 15 cycles, closing handshake on even and on odd cycles | `make test` (`latency`) |
| Event rate in a 100,000-event run within the rate bound, with remaps, unmapped batches and credit writes | `o_s_tready` high every cycle | 100,061 events in 100,061 cycles, no stall | `make test` (`throughput`) |
| Line and branch coverage of the top-level tests | at least 90 % each | 98.8 % of lines, 99.3 % of branches | `make coverage` |
| Required cover points | every one hit | 34 of 34 | `make coverage` |
| Planted faults (deliberate test bugs) | 30, at most two waived | 31 rows: 28 killed, 2 proved equivalent, 1 waived | `make mutants` |

Cells per unit from `make synth` (the budget per unit is in the design
document, section Cell budget):

| Unit | Cells | Macros |
|---|---|---|
| `tio_ingress` | 1,954 | 10 |
| `tio_shadow` | 4,477 | 48 |
| `tio_coalescer` | 4,801 | 23 |
| `tio_kernel` | 16,808 | 4 |
| `tio_matcher` | 2,449 | 0 |
| `tio_queue_mgr` | 8,561 | 57 |
| `tio_egress` | 3,782 | 0 |
| `tio_csr` | 3,682 | 2 |
| top level | 9 | 0 |

## Known issues

| Issue | Reason and state |
|---|---|
| Layout of three units misses by a few picoseconds | After two attempts, `make pnr` still reports -35.5 ps of setup slack at WC in the queue manager, -6.9 ps of setup slack at WC in the register unit and -7.8 ps of hold slack at BC in the coalescer (the first attempt missed in four units, by up to -76 ps of setup and -130 ps of hold). Every miss is on a path between units that the port budgets share out. The queue manager path runs from the egress grant (`i_grant_core`) into the lane queue counters, the register unit path from `prio_r` through the egress grant into the queue manager, and the coalescer hold path from `i_upd` through the drain's bypass multiplexer to the kernel. Registering the grant before the lane counters, the priorities in the egress, and the bypass operands in the coalescer would remove them, at the cost of one cycle of latency for the grant and the bypass. |
| Unit layouts assume a balanced block clock tree | The port budgets count every unit's ports from the median clock latency of its own registers, and allow 40 ps of skew between units. No layout of the whole block builds or checks that tree. |
| Kernel proof at reduced widths only | `make formal` proves the factorized kernel equal to the direct form at 1-bit levels, 1-bit weights and 3-bit saturation, and the Booth multiplier alone at 8 x 6 bits. Wider kernel proofs ran past 15 minutes without an answer. Full-width correctness rests on the unit test (122,000 outputs checked) and the top-level tests. |
| Queue manager proof is partly bounded | `make formal` proves by induction that a slot is never pending twice in one core, that resync comes with an all-ones mask and that a granted record carries its slot's latest seq, at two cores and four slots with queues of two and four places. The kept levels, live places, marker discards, seq order and staging progress are checked from reset to 40 cycles (queue of two) and 32 cycles (queue of four), and progress with every staged core granted to 64 cycles. Grant progress is the egress's and is not proved. |
| A core's queue can starve behind a full-rate job stream on its head slot | A job on a lane's head slot every two cycles (a legal stream of two-event batches on one instrument) holds that lane's stagings for as long as it lasts, because the staging waits for a job on the head slot to fold in first. The core then gets no beat, its queue fills and drops with resync, and delivery resumes as soon as the stream leaves the slot for one job. A lane that drops or restages after every job at the full job rate likewise holds its markers, so the drain holds the next marker and the jobs behind it until the stream pauses. No level is lost without resync, but the wait has no bound while such a stream lasts. Letting the committing job stage the head record it folds into would remove the wait. |
| Marker entries and the operand ring space | A map call at an idle stream takes an operand ring entry for its markers without the space check that holds events back. Map calls are one at a time and the drain returns marker credits within a few cycles of the last job, so the ring cannot fill this way at the call rate the register sequence allows, but no test or proof bounds it. |
| Planted fault M006 is killed from a random start only | The matcher's marker valid resetting to one is seen only by `smoke_random_init` and `random_init`, through the drain's credit assertion. No test with a fixed start state resets right after a marker batch. |
| Waived planted fault M030 | The descriptor count reset to all ones only moves the point at which an overloaded stream stalls (146 instead of 149 open batches), which the specification leaves free. |

## Layout

`make pnr` lays the block out unit by unit, because the whole block is past
40,000 cells. Every unit uses the one layout configuration (`syn/config.mk`)
and timing constraints (`syn/tio_obt.sdc`), at 2.560 ns with separate minimum
and maximum delays on every port, at the slow (WC) and fast (BC) corners. Each
routed netlist is proved equal to its RTL, and the synthesized netlist of the
whole block passes `smoke` in simulation and, started from unknown values,
leaves reset with every control output known.

### Port budgets

A path between two units is timed in two halves, one in each unit's layout.
`make budgets` (also run by `make pnr`) shares the period at every boundary
from a synthesis of the whole block with the units kept apart. The maximum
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

### Results

`make pnr PNR_CORES=6 NPROC=6` on commit 5d85b11 (the release RTL, with the
final port budgets) gave the figures below in 8 minutes 12 seconds in all. Slacks are the worst at each
corner. Cells do not count fill and tap cells, and include the hold and
repair buffers.

| Unit | Cells | Macros | Setup WC / BC (ps) | Hold WC / BC (ps) | Router DRC | Unrouted nets | Equivalence | Minutes |
|---|---|---|---|---|---|---|---|---|
| `tio_matcher` | 4,026 | 0 | 304.3 / 696.3 | 33.3 / 3.0 | 0 | 0 | equal | 0.7 |
| `tio_egress` | 4,412 | 0 | 155.5 / 568.2 | 39.2 / 4.9 | 0 | 0 | equal | 0.8 |
| `tio_csr` | 5,190 | 2 | -6.9 / 116.3 | 27.6 / 4.0 | 0 | 0 | equal | 0.8 |
| `tio_ingress` | 3,960 | 10 | 100.6 / 189.1 | 44.4 / 2.1 | 0 | 0 | equal | 0.9 |
| `tio_shadow` | 11,578 | 48 | 108.9 / 433.5 | 26.1 / 13.1 | 0 | 0 | equal | 1.3 |
| `tio_coalescer` | 8,919 | 23 | 4.1 / 78.3 | 17.1 / -7.8 | 0 | 0 | equal | 0.9 |
| `tio_kernel` | 21,493 | 4 | 125.9 / 329.6 | 38.4 / 8.4 | 0 | 0 | equal | 1.2 |
| `tio_queue_mgr` | 16,951 | 57 | -35.5 / 292.2 | 30.5 / 6.3 | 0 | 0 | equal | 1.5 |

The whole block's synthesized netlist passed `gate_smoke` and
`gate_reset_from_x`. Three units miss by a few picoseconds, which are listed
under known issues. The budget step also reports 38 nets from `o_job_bid` of
the coalescer to the kernel that miss by up to 297 ps on synthesis times.
Both sides met their budgets after layout (coalescer +4.1 ps, kernel
+125.9 ps at WC), so these boundaries meet.
