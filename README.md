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
| Standard cells outside the macros | below 50,000 | 61,970 (missed, see known issues) | `make synth` |
| Worst setup slack at 2.560 ns | not negative | +45 ps (layout estimate) | `make synth` |
| Latency, closing handshake of a one-event batch to its beat, idle priority-3 core with credit | at most 16 cycles | 15 cycles, closing handshake on even and on odd cycles | `make test` (`latency`) |
| Event rate in a 100,000-event run within the rate bound, with remaps, unmapped batches and credit writes | `o_s_tready` high every cycle | 100,061 events in 100,061 cycles, no stall | `make test` (`throughput`) |
| Line and branch coverage of the top-level tests | at least 90 % each | 99.2 % of lines, 98.7 % of branches | `make coverage` |
| Planted faults (deliberate test bugs) | 30, at most two waived | 27 killed, 2 proved equivalent, 1 waived | `make mutants` |

Cells per unit from `make synth`:

| Unit | Cells | Macros |
|---|---|---|
| `tio_ingress` | 2,105 | 10 |
| `tio_shadow` | 4,489 | 48 |
| `tio_coalescer` | 4,905 | 21 |
| `tio_kernel` | 16,775 | 4 |
| `tio_matcher` | 2,485 | 0 |
| `tio_queue_mgr` | 21,877 | 49 |
| `tio_egress` | 3,866 | 0 |
| `tio_csr` | 5,456 | 0 |

## Known issues

| Issue | Reason and state |
|---|---|
| Standard cells above the 50,000 target | `make synth` reports 61,970. The first full synthesis gave 70,292, and a second pass moved the per-slot fresh bits into spare bits of the forward map words and the kernel's pre-sum table into a register-file memory. The queue manager (21,877 cells, about 4,100 flops, mostly its eight 32-place rings and 16 counters) and the 14 multipliers (about 11,400 cells) are the largest parts left. Every ASAP7 flop also costs an inverter, since the flow keeps register polarity for the equivalence check. |
| `remap_burst` fails (known failure) | Map calls made while the stream is idle and the drain is still working through a long batch queue their markers behind its jobs, and the drain sends them to the queue manager in consecutive cycles. The queue manager needs them at least four cycles apart, and its assertion `a_mark_spacing` fires. The drain must pace marker entries. |
| Kernel proof at reduced widths only | `make formal` proves the factorized kernel equal to the direct form at 1-bit levels, 1-bit weights and 3-bit saturation, and the Booth multiplier alone at 8 x 6 bits. Wider kernel proofs ran past 15 minutes without an answer. Full-width correctness rests on the unit test (122,000 outputs checked) and the top-level tests. |
| Queue manager proof is bounded | `make formal` proves the queue manager's invariants at two cores, four slots and rings of four and two places, bounded at depth 24 from reset, in 13 minutes or more a task, which takes continuous integration past its half-hour aim. The proof sees only delivered records, so a record that is never delivered breaks none of its properties. |
| Cover points | `make coverage` measures lines and branches, but the test plan's cover points are not written as cover properties yet, so it reports none. The directed corner cases show that they reached their cycles through test checks instead. |
| Register writes during traffic | No test changes `INTEREST`, `CFG` or `THRESHOLD` while jobs are in flight. `SUB` and kernel sets are changed under traffic. |
| Remap engine retry | The top-level tests never make a map word write-back meet a remap engine write in one cycle, so those two retry branches are reached only by the unit's own checks during design. |
| Waived planted fault M030 | The descriptor count reset to all ones only moves the point at which an overloaded stream stalls (146 instead of 149 open batches), which the specification leaves free. |
| Layout figures not rerun on the final RTL | The layout figures below come from one run of `make pnr` made while the units were still changing. It has not been repeated on the RTL as committed, and paths between units are not timed after layout. |

## Layout

`make pnr` lays the block out unit by unit, because the whole block is past
40,000 cells. Every unit uses the one layout configuration (`syn/config.mk`)
and timing constraints (`syn/tio_obt.sdc`), at 2.560 ns with separate minimum
and maximum delays on every port, at the slow (WC) and fast (BC) corners. Each
routed netlist is proved equal to its RTL, and the synthesized netlist of the
whole block passes `smoke` in simulation and, started from unknown values,
leaves reset with every control output known. One run gave:

| Unit | Cells after layout | Macros | Worst setup slack WC / BC (ps) | Worst hold slack WC / BC (ps) | Router DRC | Equivalence |
|---|---|---|---|---|---|---|
| `tio_ingress` | 4,538 | 10 | 964.7 / 1304.2 | 51.5 / 22.6 | 0 | equal |
| `tio_shadow` | 12,431 | 48 | 893.4 / 1536.4 | 51.9 / 24.6 | 0 | equal |
| `tio_coalescer` | 13,544 | 21 | 258.0 / 1196.7 | 51.8 / 25.9 | 0 | equal |
| `tio_kernel` | 23,671 | 4 | 337.3 / 1268.5 | 42.1 / 17.0 | 0 | equal |
| `tio_matcher` | 4,026 | 0 | 263.4 / 1174.9 | 30.5 / 31.7 | 0 | equal |
| `tio_queue_mgr` | 34,442 | 49 | 591.1 / 1392.6 | 79.6 / 37.6 | 0 | equal |
| `tio_egress` | 4,566 | 0 | 356.3 / 964.4 | 30.7 / 30.8 | 0 | equal |
| `tio_csr` | 6,846 | 0 | 1191.7 / 1383.4 | 24.0 / 22.6 | 0 | equal |

Every net was routed in every unit. Cells after layout include the hold and
repair buffers that the unit-level port constraints bring.
