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
  drop-oldest and resync, and per-core drop and conflation counters.
- Four strict priorities with round robin and aging, 16-bit credits, and a
  128-bit AXI4-Stream output with TDEST naming the core.
- APB4 registers, a C register header (`sw/tio_regs.h`) and a 512-cycle memory
  sweep after reset.

The specification is `doc/interface.rst`. `doc/design.rst` gives the units
and their contracts, each unit has a page of its own in `doc/`, and
`doc/verification.rst` describes the testbench, the reference models and the
test plan. `doc/design_review.rst` keeps the review findings.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | The design, `tio_obt.f` lists it in compile order. `rtl/ram/` holds the memory wrappers and the simulation models of the macros (`models.f`). |
| `dv/tb/` | Top-level testbench, bus-functional tasks and tests |
| `dv/model/` | C transaction model and C arbiter model, linked over DPI-C |
| `dv/unit/` | Unit testbenches of the kernel and the queue manager |
| `dv/tests/` | Test list, the Verilator subset, known failures |
| `dv/mutants/` | Planted faults (deliberate test bugs) and the proofs of the equivalent ones |
| `formal/` | Equivalence and property proofs |
| `syn/` | Timing constraints, synthesis and layout settings |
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
| `make coverage` | Line and branch coverage of the top-level tests in Verilator |
| `make formal` | The proofs of `formal/proofs.txt` |
| `make mutants` | Each planted fault of `dv/mutants/table.csv` on a copy of the RTL, against its test |
| `make pnr` | Release layout per unit at both corners, equivalence of each routed netlist, and runs of the synthesized netlist |

Which tool runs each step, and the versions used, are in `tools/README.rst`.

## Measured results

Each figure names the make target that measured it. Synthesis figures are at
the ASAP7 slow corner with the layout estimate of wire loads.

| Figure | Target | Measured | Target that measured it |
|---|---|---|---|
| Multipliers | exactly 14 | 14 (`tio_mult` instances, no other multiply) | `make synth` |
| Standard cells outside the macros | below 50,000 | 46,523 | `make synth` |
| Worst setup slack at 2.560 ns | not negative | +38 ps (layout estimate) | `make synth` |
| Latency, closing handshake of a one-event batch to its beat, idle priority-3 core with credit | at most 16 cycles | 15 cycles, closing handshake on even and on odd cycles | `make test` (`latency`) |
| Event rate in a 100,000-event run within the rate bound, with remaps, unmapped batches and credit writes | `o_s_tready` high every cycle | 100,061 events in 100,061 cycles, no stall | `make test` (`throughput`) |
| Line and branch coverage of the top-level tests | at least 90 % each | 99.2 % of lines, 98.7 % of branches | `make coverage` |
| Planted faults (deliberate test bugs) | 30, at most two waived | 27 killed, 2 proved equivalent, 1 waived | `make mutants` |

Cells per unit from `make synth` on commit d98de7e:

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

The top level adds 9 cells. The standard cells take 6,506.3 um2 and the 144
macros 34,112.6 um2.

## Known issues

| Issue | Reason and state |
|---|---|
| `remap_burst` fails (known failure) | Map calls made while the stream is idle and the drain is still working through a long batch queue their markers behind its jobs, and the drain sends them to the queue manager in consecutive cycles. The queue manager needs them at least four cycles apart, and its assertion `a_mark_spacing` fires. The drain must pace marker entries. |
| Kernel proof at reduced widths only | `make formal` proves the factorized kernel equal to the direct form at 1-bit levels, 1-bit weights and 3-bit saturation, and the Booth multiplier alone at 8 x 6 bits. Wider kernel proofs ran past 15 minutes without an answer. Full-width correctness rests on the unit test (122,000 outputs checked) and the top-level tests. |
| Queue manager proof is bounded | `make formal` proves the queue manager's invariants at two cores, four slots and rings of four and two places, bounded at depth 24 from reset, in 13 minutes or more a task, which takes continuous integration past its half-hour aim. The proof sees only delivered records, so a record that is never delivered breaks none of its properties. |
| Cover points | `make coverage` measures lines and branches, but the test plan's cover points are not written as cover properties yet, so it reports none. The directed corner cases show that they reached their cycles through test checks instead. |
| Register writes during traffic | No test changes `INTEREST`, `CFG` or `THRESHOLD` while jobs are in flight. `SUB` and kernel sets are changed under traffic. |
| Remap engine retry | The top-level tests never make a map word write-back meet a remap engine write in one cycle, so those two retry branches are reached only by the unit's own checks during design. |
| Waived planted fault M030 | The descriptor count reset to all ones only moves the point at which an overloaded stream stalls (146 instead of 149 open batches), which the specification leaves free. |
| Queue manager setup at WC, -35.5 ps | Path from `i_grant_core[2]` (egress grant) to `g_lane[0].u_lane.count_r[4]`. The input budget is 1,373 ps after the clock, the lane counter logic takes about 720 ps, and 13 hold buffers take about 330 ps. Six sit on the input net and seven at the counter's D pin, where they fix hold for other registers, because the unit's clock tree spreads its registers from 230 to 497 ps. Registering the grant in the queue manager before the lane counters would remove the path. |
| Register unit setup at WC, -4.1 ps | Path from `prio_r[14]` through `o_prio[14]`, which feeds the egress grant and from there `i_grant_core` of the queue manager. The register unit gets 114 ps for a flop, its inverter and an output buffer (125 ps after layout). The egress side of the same port has more than 1,000 ps to spare, so registering `i_prio` in the egress (a configuration value) would take the register unit out of the chain. |
| Coalescer hold at BC, -7.8 ps | Path from `i_upd[128]` to `o_job_ask[96]` through the drain's bypass multiplexer (shadow to coalescer to kernel). A path through a unit needs 40 ps of minimum delay, plus 13 ps here between the early and late clock arrival at the reference register, and has 27.6 ps of setup slack at WC, so the repair stopped. Taking the bypass operands from a register in the coalescer would remove the path. |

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

Both bounds count from the clock at the unit's registers, since the block's
clock tree reaches the registers of every unit at one time within that skew.
After the tree is built, the maximum delays take the median register latency
of the unit (WC), and the minimum delays take the clock arrival at that median
register at each corner. Every minimum delay between units is -20 ps, which
means a driver holds its outputs until 20 ps after its own edge and a
receiver accepts data from 20 ps before its own edge. The two must add up to
at most -40 ps at every boundary, which `make budgets` checks. The block's
own ports keep their figures on the clock pin (inputs 50 ps minimum and
500 ps maximum, outputs 0 ps and 500 ps).

For example, the queue manager's registers are clocked about 490 ps after its
clock pin. When the minimum delays counted from the pin, its layout padded
every input from another unit by about that much to meet hold, with 16 hold
buffers on `i_grant_core` alone.

### Results

`make pnr PNR_CORES=4 NPROC=4` on commit d98de7e gave the figures below in
8 minutes 48 seconds in all. Slacks are the worst at each corner. Cells do not
count fill and tap cells, and include the hold and repair buffers.

| Unit | Cells | Macros | Setup WC / BC (ps) | Hold WC / BC (ps) | Router DRC | Unrouted nets | Equivalence | Minutes |
|---|---|---|---|---|---|---|---|---|
| `tio_matcher` | 4,026 | 0 | 304.3 / 696.3 | 33.3 / 3.0 | 0 | 0 | equal | 0.7 |
| `tio_egress` | 4,412 | 0 | 155.4 / 495.9 | 38.0 / 4.9 | 0 | 0 | equal | 0.8 |
| `tio_csr` | 5,263 | 2 | -4.1 / 128.5 | 41.6 / 5.8 | 0 | 0 | equal | 0.8 |
| `tio_ingress` | 3,960 | 10 | 100.6 / 189.1 | 44.4 / 2.1 | 0 | 0 | equal | 0.8 |
| `tio_shadow` | 11,578 | 48 | 108.9 / 433.5 | 26.1 / 13.1 | 0 | 0 | equal | 1.6 |
| `tio_coalescer` | 8,919 | 23 | 4.1 / 78.3 | 17.1 / -7.8 | 0 | 0 | equal | 1.0 |
| `tio_kernel` | 21,493 | 4 | 125.9 / 329.6 | 38.4 / 8.4 | 0 | 0 | equal | 1.1 |
| `tio_queue_mgr` | 16,951 | 57 | -35.5 / 292.2 | 30.5 / 6.3 | 0 | 0 | equal | 1.7 |

The whole block's synthesized netlist passed `gate_smoke` and
`gate_reset_from_x`. Three units miss, which are listed under known issues.
The budget step also reports 38 nets from `o_job_bid` of the coalescer to the
kernel that miss by up to 297 ps on synthesis times. Both sides met their
budgets after layout (coalescer +4.1 ps, kernel +125.9 ps at WC), so these
boundaries meet.
