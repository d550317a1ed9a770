# Desert-BPU

Desert-BPU is a decoupled branch prediction unit for a wide RV64GC
application core, written by hand in SystemVerilog. It predicts one 32-byte
fetch block per cycle with up to two branches per block, runs ahead of
instruction fetch through a 64-entry fetch target queue, and recovers its
global history, path history, return stack and loop counts exactly after
every redirect. The tables learn only at commit. A fetch-directed
prefetcher walks the queue ahead of fetch and requests the missing
instruction lines from the L2 through its own miss queue.

This is release 1.1, which adds an indirect target predictor. The `ID`
register reads 0x44420101: part 0x4442, release 1.1. The whole block is
placed and routed on ASAP7 at 575 MHz with positive setup and hold slack at
the slow and fast corners, and the routed netlist is proved equal to the
RTL.

```
                 +-----------------------+  lines  +------------------------+
   probe <-------|  prefetch scan:       |-------->|  miss queue: 16        |----> L2 request
   probe rsp --->|  prefetch pointer,    |         |  entries, 2 kept for   |<---- L2 fill
                 |  scan register,       |         |  demand, 2-beat skid   |----> refill
                 |  8-line filter        |         |  buffer, retiring      |<---- demand miss
                 +-----------+-----------+         |  window                |<---- invalidation
                             ^ final entries       +------------+-----------+
                             |                                  ^ redirect release
                 +-----------+----------------------------------+---+
   redirect ---->|  FTQ: 64 entries, BPU / fetch / commit pointers  |----> fetch request
   commit ------>|  fetch fields in flops, training meta memory     |----> fetch flush
                 +--------+-----------------------+--------------+--+
                   restart|                 s1..s3|        commit|u1
                          v                       |              v
  +---------+   +-------------------+            |    +-------------------+
  | micro-  |<->| next-PC mux, PC   |   s0 addr  |    | update pipeline   |
  | BTB 32  |   | s0 s1 s2 s3 valid |------+     |    | u1 flops, u2      |
  +---------+   | final select,     |      |     |    | decide, u3 memory |
                | override compare  |      v     |    +---------+---------+
                +---------+---------+  +--------------------+    |
                          |            | main BTB 512x4     |<---+
   +---------------+      |            | bimodal 8K         |<---+
   | history: 1024 |<---->|            | TAGE T1..T6        |<---+
   | bits, 33 folds|      |            | ITP T1..T5         |<---+
   | path history  |      |            +--------------------+    |
   | checkpoints   |      |            | loop predictor 32  |<---+
   +---------------+      +----------->| return stack 16+64 |<---+
                                       +--------------------+
                 +--------------------------------------------------+
   APB3 <------->|  registers: enables, table flush, status, errors, |
                 |  34 event counters of 64 bits                    |
                 +--------------------------------------------------+
```

## Features

- Micro-BTB of 32 entries that redirects a taken block with no bubble.
- Main BTB of 2,048 entries (512 sets x 4 ways) on ASAP7 register file
  macros, with RISC-V call, indirect call, return and pop-then-push kinds.
- TAGE over an 8K-entry bimodal base with six 1K-entry tagged tables
  (history lengths 4 to 640), useful counters, alternate-on-new switch and
  useful-counter reset by a failed-allocation counter. It overrides the
  micro-BTB with two bubbles.
- Indirect target predictor in the style of ITTAGE: the BTB target refined
  by five tagged tables of 256 entries (history lengths 4 to 640) that also
  hash a 16-bit path history of taken targets, with useful bits, its own
  allocation LFSR and failed-allocation counter. It predicts the target of
  indirect jumps and indirect calls and overrides the micro-BTB with two
  bubbles.
- 1,024-bit circular global history with 33 folded registers (18 for TAGE,
  15 for the indirect target predictor) and the path history,
  checkpointed per queue entry and restored exactly on a redirect.
- Loop predictor of 32 entries that overrides TAGE for fixed trip counts,
  with checkpointed speculative counts.
- Return address stack of 16 committed entries with drop-oldest overflow
  and one speculative slot per queue entry, restored exactly.
- Fetch target queue of 64 entries with a four-stage commit update
  pipeline.
- Fetch-directed instruction prefetcher that walks the final queue entries
  ahead of fetch and probes the instruction cache for each block's line,
  and for the next line when a taken 4-byte instruction runs into it. A
  filter of the last 8 lines probed drops repeats, and no probe is sent
  while a demand miss waits or the miss queue lacks room for its result.
- Miss queue of 16 entries in flops, the block's only path to the L2 for
  instruction lines, which takes the cache's demand misses as well as the
  prefetches, so a line is requested once. Two entries are kept for demand
  misses, a demand miss merges into a prefetch of its line, fills pass to
  the cache through a two-beat skid buffer, and each installed line stays
  in a retiring window for two cycles so that a probe that raced the
  install opens no second request. After a `fence.i` invalidation, no
  line read before it is installed.
- APB3 register unit with enables for the micro-BTB, TAGE, loop predictor,
  return stack, indirect target predictor and prefetcher, a table-flush
  command, sticky errors with the offending index or fill ID and 34
  tear-free 64-bit event counters. The C header `include/dbp_regs.h` gives
  the register map.

The interfaces and every prediction and training rule are specified in
`doc/interface.rst` and `doc/prediction.rst`. `doc/microarchitecture.rst`
describes the pipeline, `doc/verification.rst` the testbench and
`doc/design_review.rst` the review of the plan.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Design, one module per file, `rtl/dbp.f` lists it |
| `include/` | C register header |
| `dv/` | Reference model, testbenches, checkers, macro models, instruction-cache and L2 models, mutants, accuracy study |
| `dv/protocol/` | Murphi models of the miss queue, run by `make model` |
| `dv/tests/cases/` | Programs and streams the project writes |
| `doc/` | Specification and user guide (reStructuredText) |
| `syn/` | Timing constraints, layout configuration and hooks, and the layout sign-off check |
| `tools/` | Everything that names the team's synthesis, layout, simulation and equivalence tools; see `tools/README.rst` |

## Running

`make ci` is the test command. It runs `make lint` (Verilator `-Wall` and
slang), `make test` (every cocotb test on Verilator, with assertions on),
`make elab` (the synthesis tool's design rule check), `make coverage`
(line and branch coverage of `rtl/` over the whole suite, with the cover
points of the test plan), `make formal` (SymbiYosys proofs at small sizes,
then top-level tests with every bound checker in the team's simulator) and
`make mutants` (30 one-line faults, each run against its test). `.ci/run`
installs what these need and calls `make ci`.

The release steps run outside `make ci`. `make pnr` synthesizes the whole
block and takes it through placement, clock tree, routing and extraction
with the stock OpenROAD-flow-scripts for ASAP7, from `syn/config.mk` and
`syn/dbp.sdc`. `syn/pnr_check.py` then fails on a missing report or
section, an unparsed line, an unrouted net, a router DRC violation or a
negative setup or hold slack at either corner. `make equiv` proves the
routed netlist equal to the RTL, `make gate-test` runs one top-level test on
the synthesized netlist, and `make gate-reset` starts that netlist from
unknown values and checks its control outputs through reset.
`tools/README.rst` tells which tool runs each step.

`make synth` synthesizes the whole design at the slow corner,
`make accuracy` runs the accuracy study on the model, `make accuracy-rtl`
the short-trace study on the RTL and `make formal-planted` the deliberate
faults that show every proved assertion can fire. `make prefetch` counts
demand misses and fetch stall cycles per 1,000 instructions on the RTL
with `CTRL.PF_EN` clear and set, over two large programs with the
instruction-cache and L2 models, and needs the same cross compiler and
QEMU as `make accuracy`. `make model` checks the two Murphi models of the
miss queue in `dv/protocol/` with rumur (Debian package `rumur`), as
`dv/protocol/README.rst` describes. None of these is part of `make ci`.

## Measured results

Each figure names the make target that measured it. The targets are the
requirement's, and a figure below its target fails its test. The layout,
equivalence and gate-level rows were measured on the RTL of this tree,
with the prefetcher, and `make pnr` ran as its layout and check steps after
`make synth`.

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Prediction rate | one block per cycle whenever the queue has room | s0 fired in every cycle with room: 3,488 of 3,488, 7,198 of 7,198 and 4,434 of 4,434, all with the ITP and the prefetcher enabled and fetch waiting for its own cache misses | `make test` (`targets-tight_loop-401`, `targets-random26-402`, `targets-itp_dispatch-403`) |
| Micro-BTB taken hit | no bubble | 0 bubbles after 7,758 taken hits | `make test` (same cases) |
| TAGE or ITP override | at most two bubbles | 2 bubbles after each of 2,471 overrides, 996 of them to an ITP target | `make test` (same cases) |
| Redirect to first corrected fetch | at most two cycles | 2 cycles at most over 745 redirects; two cycles after the freeing commit in the full-queue case that the specification states | `make test` (same cases, `queue_full-tight_loop-302`) |
| Accuracy, TAGE path against gshare | at least 25% fewer conditional mispredictions | 28.6% fewer over all 14 workloads (12.52 against 17.53 per 1,000 instructions), 29.0% on the RISC-V programs, 26.7% on the synthetic streams, 20 blocks in flight | `make accuracy` |
| Indirect targets with the ITP, model | (reported, no target) | 897.20 to 338.23 target mispredictions per 1,000 indirect jumps and calls (62.3% fewer), ITP off (the BTB target alone) against on, over the 114,388 of `dispatch`, `fptr`, `interp`, `switch` and `vcall`, 20 blocks in flight; conditional mispredictions unchanged | `make accuracy` |
| Loop predictor on nested loops, model | (reported, no target) | 1.40 to 1.17 conditional mispredictions per 1,000 instructions (16.6% fewer) over `loops`, `matrix` and the nested-loop stream, 20 blocks in flight | `make accuracy-loop` |
| Accuracy, TAGE path on the RTL against gshare, short traces | (reported; the target is judged on the model) | 43.2% fewer conditional mispredictions (96.53 against 169.96 per 1,000 conditional branches) over the first 50,000 instructions of each of the 14 workloads, with the loop predictor off; the model in the same harness gives 43.9% | `make accuracy-rtl` |
| Indirect targets with the ITP, RTL, short traces | (reported, no target) | 908.18 to 471.28 target mispredictions per 1,000 indirect jumps and calls (48.1% fewer) over 10,325 in the five programs, `CTRL.ITP_EN` 0 against 1 with `LOOP_EN` 0; the model in the same harness gives 896.16 to 472.45 (47.3%) | `make accuracy-rtl` |
| Loop predictor on nested loops, RTL | (reported, no target) | 13.81 to 8.95 conditional mispredictions per 1,000 conditional branches (35.2% fewer) over `loops`, `matrix` and the nested-loop stream, `CTRL.LOOP_EN` 0 against 1 | `make accuracy-rtl` |
| Line and branch coverage of `rtl/` | 90% of lines and 90% of branches, with every cover point of the test plan | 100.0% of lines (2,350), 99.9% of branches (835 of 836; the counter carry into bit 32, which is proved instead), with every line and branch of `dbp_pf` (86, 44) and `dbp_mq` (205, 77) hit; all 228 cover points hit; four points excluded, the package's two checkpoint-offset functions, which only elaboration evaluates | `make coverage` |
| Mutants | 30 one-line faults, every one killed or at most two waived | 52 rows: the 30 of release 1.0, 10 drawn on the indirect target predictor and 12 drawn on the prefetch scan, the miss queue and the lines changed for them (7 control, 5 datapath). 51 killed, and M052, equivalent at the ports, waived with its reason | `make mutants` |
| Proofs | ordering, nothing lost or duplicated, ownership, progress within a bound, allocation rule, register port | every property proved by k-induction at small sizes, among them the ITP's allocation rule, each commit training with its own entry's meta, and the miss queue's one live entry per line, no demand entry freed without its refill and no stale beat passed on (depth 6); 25 planted faults, the six of the miss queue and the scan caught | `make formal`, `make formal-planted` |
| Clock, synthesis | 575 MHz (1.739 ns) at the slow corner | met by the layout estimate with 29.1 ps of worst setup slack, with the prefetcher and the input and output delays of its ports, on the path from the redirect port into the queue's release count; 243,919 cells including 130 register file macros, 42,990 of them registers, 64,692 µm² in all | `make synth` |
| Prefetch figure | (reported, no target) | demand misses per 1,000 instructions 59.54 to 13.53 on `large_phases` and 62.22 to 14.63 on `large_walk`, fetch stall cycles per 1,000 instructions 2,160.7 to 334.8 and 2,247.9 to 360.8, `CTRL.PF_EN` 0 against 1, over 120,000 instructions each (IPC 0.40 to 1.24 and 0.38 to 1.19). Cache model 32 KiB, 8 ways, 64-byte lines, tree pseudo-LRU; L2 latency 20 to 40 cycles with fills out of order; probe, refill and L2 ready 0.8, 0.85 and 0.8; no errors or invalidations | `make prefetch` |
| Layout, slow corner (WC) | no negative setup or hold slack at 575 MHz | worst setup slack +39.1 ps (demand-miss valid port into the miss queue's write stage), worst hold slack +55.9 ps, after extraction | `make pnr` |
| Layout, fast corner (BC) | no negative setup or hold slack at 575 MHz | worst setup slack +280.3 ps, worst hold slack +10.5 ps | `make pnr` |
| Routing | every net routed, no router DRC violation | 291,263 signal nets, none unrouted, 0 violations, 0 antenna violations | `make pnr` |
| Layout size | (reported, no target) | 286,197 cells and 130 register file macros (fakeregfile_64x64), 68,760 µm² of cells and macros on a 385.0 × 385.0 µm die at 45% utilization | `make pnr` |
| Equivalence | routed netlist equal to the RTL, macros compared at their pins | equivalent, proved in 142 s on 4 threads (the netlist after routing with its clock tree, buffers and hold cells, tap and filler cells aside) | `make equiv` |
| Gate-level test | the synthesized netlist passes one top-level test against the reference model | `top_regs.counters_model` on `itp_dispatch`, seed 706, for 3,000 cycles with the cache and L2 models: passed with 0 output mismatches against the RTL run beside it, the prefetch ports included, over 85 probes, 39 prefetch requests to the L2, 5 demand misses and 84 refill beats. This run has no invalidation, and its new counters are compared with the bench's counts rather than with the prefetch model | `make gate-test` |
| Reset from unknown values | the netlist leaves reset with every control output known | request valid, flush valid, both readys, `apb_pready_o`, `apb_pslverr_o`, the probe, L2 request and refill valids and the demand-miss, fill and invalidation readys known in every cycle during reset and for 764 cycles after, the readys rising in the cycle after the initialization sweep, and the first request after the start carrying the start PC | `make gate-reset` |

The accuracy study runs on the reference model, which the RTL matches bit
for bit in every top-level test. `make accuracy-rtl` runs the RTL with its
scoreboard over short traces and the gshare over the same committed
instructions with the training delays measured on the RTL. The traces come from RISC-V programs in
`dv/tests/cases/programs/`, compiled with `gcc-riscv64-unknown-elf` and
run under QEMU user mode (`qemu-riscv64` from Debian's `qemu-user`), which
stands in for Spike, which is not served here. Synthetic streams add
correlated branch triples, nested fixed-count loops and deep recursion.
`make accuracy` and `make accuracy-rtl` need those two Debian packages.
The short traces of the programs are kept in `dv/tests/cases/traces/`, so
one RTL accuracy case runs in `make test` without them.

`make test` runs 444 tests. Every top-level test runs with models of the
instruction cache and the L2, and in all but five of them fetch waits for
its own misses. The tests are the top level against the reference model
(44 cases, directed and random on fixed seeds, with backpressure, illegal
indices, a full queue, back-to-back redirects, reset in mid-traffic, a
random initial state, enable changes and table flushes under traffic), the
indirect target predictor's cases (one for each review finding I1 to I5,
enable changes under traffic and a useful-bit reset in a burst of
mispredictions), the prefetch cases (20, with the miss queue compared with
its model in every cycle, one for each review finding P1 to P5 and three
from the protocol models), the register and reset tests, the memory read,
per-slot event and useful-counter reset cases, requests that meet on one
entry, row or port, cases kept from long runs on new seeds, RTL accuracy
cases on committed short traces, the unit testbenches of the fetch target
queue, TAGE, the miss queue and the prefetch scan, unit tests of the
history manager, loop predictor, return stack and memory wrapper, tests of
the instruction-cache and L2 models, and the model's own tests.

## Known issues

| Item | Reason |
|---|---|
| CI takes about 53 minutes | `.ci/run` on a clean clone took 53 minutes (tests 11, coverage about 18, mutants about 22; the mutants alone took 26 minutes in a second run after one row was moved), while a full layout shared the machine for part of the first run. Every top-level test now runs the cache and L2 models, and the prefetcher added 104 tests and 12 mutant rows. Nothing was moved out of CI. |
| Five top-level cases run with fetch not waiting for its misses | `counters_model-alloc_fail-708`, `useful_reset-useful_reset-905`, `slot_events-alloc_fail_two_slots-906`, `useful_reset-itp_useful_reset-1208` and `meetings-random51-1101` time one event against the blocks in flight, and the cold-start stalls of fetch moved those events out of their runs. In these cases fetch keeps its own random backpressure and does not wait for its misses, while the cache model still raises and checks every demand miss (`CASE_MEMORY` in `dv/tests/test_top.py`). Every other top-level case runs with fetch waiting. |
| A demand miss for a line already in the queue waits while no entry is free | The demand port's ready is formed from registers, so it cannot compare the line in its own cycle, and it is low whenever the budget has no free entry. Such a miss is taken, and merges, once an entry frees. |
| A demand miss can wait three cycles for probe responses | Room for probes is cut in the cycle after a demand miss waited, so a probe can still be taken in the miss's first cycle and a third response can follow, one more than `ProbeLatency`. |
| Mutant M052 is waived | The fault writes the wide-end bit as 1 when s1 writes an entry. s2 or a redirect rewrites the bit before the entry can enter the scan window, and the scan reads no entry outside the window, so no port sees the fault. |
| A scan pointer clamped one cycle late is not seen | A fault that moves the prefetch pointer to the final pointer, instead of the window's end, when fetch has run ahead of the final pointer delays the scan by one cycle, and no check or test sees it. It was found while planting faults for the proofs and is not a mutant row. |
| Release 1.2 not yet declared | The layout, equivalence and reset checks pass with the prefetcher, but the gate-level test still runs `counters_model` on `itp_dispatch`, which has no invalidation and compares the new counters with the bench's counts, not with the prefetch model. The `ID` register reads release 1.1 until that run is done. |
| Equivalence leaves clock and reset glitches unchecked | The equivalence tool's control rule finds no RTL partner for the last stage of the reset synchronizer and gives no answer, so the job uses its plain control check instead, which accepts clocks through buffers and inverters only and clears from the reset input or its synchronizer only. `tools/README.rst` gives the settings. |
| Gate-level test runs beside the RTL for 3,000 cycles | The netlist has none of the testbench's observation points, so the RTL runs on the same inputs and supplies them, while every port checked against the model comes from the netlist and is compared with the RTL's in every cycle. The netlist simulates over 50 times slower with cocotb loaded, so the run is cut from 15,000 cycles. |
| Swept TAGE entries hold tag 0 | Blocks whose tag hash is 0 hit them right after reset, as the specification says, and then defer to the alternate while the counters are weak. |
| Three TAGE cases run with the ITP disabled | `directed-alloc_fail-212`, `counters_model-alloc_fail-708` and `useful_reset-useful_reset-905` pick their next victim with an indirect jump that must keep mispredicting. With the ITP enabled it learns that jump, so the failed allocations and the useful-counter reset near a redirect that these cases exist to reach no longer happen. They write `CTRL` with `ITP_EN` clear during the sweep after reset, and every other case runs with the ITP enabled. |
| Thin setup margin at the slow corner | The layout estimate of `make synth` leaves 29.1 ps with the prefetcher and the delays of its ports (72.3 ps before those delays were set, 2.45 ps in release 1.1), and the routed layout leaves 39.1 ps at the slow corner, on the path from the demand-miss valid port through the miss queue's line compares into its write stage. Synthesis trades spare slack for area, so a small RTL change can move the worst path. The loop training path that was closest in release 1.1 was not pipelined. |
| Power grid via warnings near the macros | The router logs 93 warnings that no via was inserted between M4 and M5 and about 96 removed vias around the macros. `syn/pnr_check.py` does not read them, and no release 1.0 log is kept to compare. |
| ITP useful-bit reset not reached by the long traces | Over the long traces of `make accuracy` the ITP made 30,073 allocations with 87 failures and TAGE 86,455 with 6, so neither useful reset fires outside the directed tests (`run.py --useful`). |
| Confirming redirects from the backend model | The backend model sends a legal `CfiNone` redirect when a fall-through block ends with a 4-byte instruction at offset 14. The design handles it; it only costs test traffic. |
| Mutant rows are 30 control and 22 datapath | Each unit's share was split with its control half rounded up, so the table holds a little over half control lines. Rows are never removed to even this out. |
| Five assertions fire only in the proofs | The planted faults of the pointer order, reservations and progress properties are caught by the testbench's own checks first, which end the simulation before the bound checker fires. The proofs show that each of these assertions fires. |

