# Desert-BPU

Desert-BPU is a decoupled branch prediction unit for a wide RV64GC
application core, written by hand in SystemVerilog. It predicts one 32-byte
fetch block per cycle with up to two branches per block, runs ahead of
instruction fetch through a 64-entry fetch target queue, and recovers its
global history, path history, return stack and loop counts exactly after
every redirect. The tables learn only at commit. A fetch-directed
prefetcher walks the queue ahead of fetch and requests the missing
instruction lines from the L2 through its own miss queue.

This is release 1.2. It adds the fetch-directed instruction prefetcher and
its miss queue, with new ports to the instruction cache and the L2, the
`CTRL.PF_EN` enable, the `ERR.FILL` error and counters 24 to 33. Release
1.1 added the indirect target predictor. The `ID` register reads
0x44420102 (part 0x4442, release 1.2). The whole block is placed and routed
on ASAP7 at 575 MHz with positive setup and hold slack at the slow and fast
corners, and the routed netlist is proved equal to the RTL.

```
                 +-----------------------+  missing  +------------------------+
  cache probe <--|  prefetch scan:       |   lines   |  miss queue:           |--> L2 request
  probe resp. -->|  prefetch pointer,    |---------->|  16 entries, 2 kept    |<-- L2 fill
                 |  scan register,       |           |  for demand misses,    |--> cache refill
                 |  8-line filter,       |<----------|  age matrix, 2-beat    |<-- cache demand miss
                 |  probe pipeline       |   room    |  skid buffer, retiring |<-- cache invalidation
                 +-----------+-----------+           |  window                |
                             ^ final entries         +-----------+------------+
                             |                                   ^ redirect release
                 +-----------+-----------------------------------+------+
   redirect ---->|  FTQ: 64 entries, BPU / fetch / commit pointers      |----> fetch request
   commit ------>|  fetch fields in flops, training meta memory         |----> fetch flush
                 +--------+-----------------------+----------------+----+
                   restart|                 s1..s3^          commit|u1
                          v                       |                v
  +---------+   +-------------------+             |      +-------------------+
  | micro-  |<->| next-PC mux, PC   |-------------+      | update pipeline   |
  | BTB 32  |   | s0 s1 s2 s3 valid |                    | u1 flops, u2      |
  +---------+   | final select,     |                    | decide, u3 memory |
                | override compare  |                    +---------+---------+
                +---------+---------+                              |
                          |   s0 address  +--------------------+   |
                          +-------------->| main BTB 512x4     |<--+
   +---------------+      |               | bimodal 8K         |<--+
   | history: 1024 |<---->|               | TAGE T1..T6        |<--+
   | bits, 33 folds|      |               | ITP T1..T5         |<--+
   | path history  |      |               +--------------------+   |
   | checkpoints   |      |               | loop predictor 32  |<--+
   +---------------+      +-------------->| return stack 16+64 |<--+
                                          +--------------------+
                 +---------------------------------------------------+
   APB3 <------->|  registers: enables, table flush, status, errors, |
                 |  34 event counters of 64 bits                     |
                 +---------------------------------------------------+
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
  and one speculative slot per queue entry, restored exactly on a redirect.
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
  install opens no second request. A redirect frees the waiting
  prefetches that only its flushed blocks wanted, and a request the L2 has
  taken runs to completion. After a `fence.i` invalidation, no line read
  before it is installed.
- APB3 register unit with enables for the micro-BTB, TAGE, loop predictor,
  return stack, indirect target predictor and prefetcher, a table-flush
  command, sticky errors with the offending index or fill ID and 34
  tear-free 64-bit event counters. The C header `include/dbp_regs.h` gives
  the register map.

The interfaces and every prediction and training rule are specified in
`doc/interface.rst` and `doc/prediction.rst`. `doc/microarchitecture.rst`
describes the pipeline, `doc/verification.rst` the testbench and
`doc/design_review.rst` the review of the plan.

## Prefetch ports

Release 1.2 adds the ports below to `dbp_top`. The redirect, commit and
register ports are unchanged. The fetch request (`fetch_req_t`, 91 bits)
now also carries the kind and length that the prediction gives the taken
instruction, and your backend must redirect a taken instruction whose kind
or length differs, even when its target is right (`doc/interface.rst`,
Redirect). The block owns neither the instruction
cache nor the instruction TLB and reaches them through these ports. A line
is 64 bytes and moves as two 32-byte beats. A transfer takes place in a
cycle in which its valid and ready are both high, and every valid, ready
and payload that the block drives on these ports comes from its registers.
The payload types are packed structs of `dbp_pkg`, with their widths in
bits given in parentheses.

| Group | Port | Direction | Width or type | Meaning |
|---|---|---|---|---|
| Probe | `bpu_ic_probe_valid_o` | out | 1 | Probe valid |
| Probe | `ic_bpu_probe_ready_i` | in | 1 | The instruction cache takes the probe |
| Probe | `bpu_ic_probe_o` | out | `vline_t` (33) | Virtual line to look up, PC bits 37:5 |
| Probe | `ic_bpu_probe_rsp_valid_i` | in | 1 | Probe response valid, two cycles after the probe was taken |
| Probe | `ic_bpu_probe_rsp_i` | in | `probe_rsp_t` (52) | Outcome (present, missing or no translation) and the physical line |
| Demand miss | `ic_bpu_miss_valid_i` | in | 1 | Demand miss valid |
| Demand miss | `bpu_ic_miss_ready_o` | out | 1 | Demand miss taken |
| Demand miss | `ic_bpu_miss_i` | in | `pline_t` (50) | Physical line of the miss, address bits 55:6 |
| L2 request | `bpu_l2_req_valid_o` | out | 1 | Request valid |
| L2 request | `l2_bpu_req_ready_i` | in | 1 | The L2 takes the request |
| L2 request | `bpu_l2_req_o` | out | `l2_req_t` (55) | Physical line, miss-queue entry as the 4-bit ID, prefetch hint |
| L2 fill | `l2_bpu_fill_valid_i` | in | 1 | Fill beat valid |
| L2 fill | `bpu_l2_fill_ready_o` | out | 1 | Fill beat taken |
| L2 fill | `l2_bpu_fill_i` | in | `l2_fill_t` (262) | ID, 32 bytes of data, last-beat and error flags |
| Refill | `bpu_ic_refill_valid_o` | out | 1 | Refill beat valid |
| Refill | `ic_bpu_refill_ready_i` | in | 1 | The instruction cache takes the beat |
| Refill | `bpu_ic_refill_o` | out | `refill_t` (310) | Physical line, beat number, data, and the last-beat, error and demand flags |
| Invalidation | `ic_bpu_inval_valid_i` | in | 1 | Invalidate the whole instruction cache, as for `fence.i` |
| Invalidation | `bpu_ic_inval_ready_o` | out | 1 | Invalidation taken |

The demand-miss, fill and invalidation readys rise when the block leaves
reset, together with `apb_pready_o`, and do not wait for the
initialization sweep. The table flush leaves the prefetcher and the miss
queue alone. The registers gain these fields:

| Register | Field | Meaning |
|---|---|---|
| `ID` | all | 0x44420102 |
| `CTRL` | `PF_EN` (bit 5, reset 1) | The prefetch scan probes the lines of queued blocks. Demand misses are handled the same way with it clear. |
| `ERR` | `FILL` (bit 2), `FILL_ID` (bits 27:24) | A fill beat was dropped as a protocol error, and the ID of the first such beat |
| `CNT_LO[n]`, `CNT_HI[n]` | *n* = 24 to 33 | `PF_PROBES`, `PF_PRESENT`, `PF_NO_XLATE`, `PF_ISSUED`, `PF_FLUSHED`, `DEMAND_MISSES`, `DEMAND_LATE`, `FILL_ERRORS`, `STALE_DROPS` and `FILL_PROTOCOL_ERRORS` |

`doc/interface.rst` (section Instruction prefetch) gives every field, the
cycle timing, the outcome where two rules meet on one entry, and the rules
that your instruction cache and L2 must keep.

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
slang), `make elab` (the synthesis tool's design rule check), `make
coverage` (every cocotb test on Verilator with assertions on, built with
line and branch coverage of `rtl/`, and the cover points of the test plan),
`make formal` (SymbiYosys proofs at small sizes, then top-level tests with
every bound checker in the team's simulator) and `make mutants` (52
one-line faults, each run against its test). The coverage run fails on any
failing test, so it is also CI's test run. `make test` runs the same tests
without coverage and is not part of `make ci`. `.ci/run` installs what
these need, ccache included, and calls `make ci`. On a clean clone with an
empty `HOME`, `.ci/run` took 14 minutes on 8 cores.

The release steps run outside `make ci`. `make pnr` synthesizes the whole
block and takes it through placement, clock tree, routing and extraction
with the stock OpenROAD-flow-scripts for ASAP7, from `syn/config.mk` and
`syn/dbp.sdc`. `syn/pnr_check.py` then fails on a missing report or
section, an unparsed line, an unrouted net, a router DRC violation, a
negative setup or hold slack at either corner, a port without an input or
output delay in the final constraints, or a corner with no setup or hold
path from `rst_ni`. `make equiv` proves the
routed netlist equal to the RTL, `make gate-test` runs one top-level test on
the synthesized netlist, and `make gate-reset` starts that netlist from
unknown values and checks its control outputs through reset.
`tools/README.rst` tells which tool runs each step.

The targets below also run outside `make ci`. `make synth` synthesizes the
whole design at the slow corner, `make accuracy` runs the accuracy study on
the model, `make accuracy-loop` its loop-predictor study, `make
accuracy-rtl` the short-trace study on the RTL and `make formal-planted`
the deliberate faults that show every proved assertion can fire.

`make prefetch` counts demand misses and fetch stall cycles per 1,000
instructions on the RTL with `CTRL.PF_EN` clear and then set, over two
large programs with the instruction-cache and L2 models. It needs the same
cross compiler and QEMU as `make accuracy`.

`make model` checks the two Murphi models of the miss queue in
`dv/protocol/` with rumur (Debian package `rumur`) and needs a C compiler.
`mq_messages.m` treats every transfer as one message, and `mq_pipeline.m`
follows the queue cycle by cycle through its compare and write stages,
budget, request register, skid buffer and retiring window. Both run at
three entries, one of them kept for demand misses, and two lines, and the
target fails if either model finds an error or runs past five minutes. The
models leave out reset, the recent-line filter and the FTQ scan (their
prefetcher may offer any line in any cycle instead), probes without
translation, fill protocol errors from a faulty L2, and the counters and
the error register. A redirect in them frees one waiting prefetch entry
per cycle. `dv/protocol/README.rst` gives their properties and the
decisions taken from them.

## Measured results

Each figure names the make target that measured it. The targets are the
requirement's, and a figure below its target fails its test. The
synthesis, layout, equivalence and gate-level rows were measured on the
RTL and constraints of this tree.

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Prediction rate | one block per cycle whenever the queue has room | s0 fired in every cycle with room: 3,488 of 3,488, 7,198 of 7,198 and 4,434 of 4,434, all with the ITP and the prefetcher enabled and fetch waiting for its own cache misses | `make test` (`targets-tight_loop-401`, `targets-random26-402`, `targets-itp_dispatch-403`) |
| Micro-BTB taken hit | no bubble | 0 bubbles after 7,758 taken hits | `make test` (same cases) |
| TAGE or ITP override | at most two bubbles | 2 bubbles after each of 2,471 overrides, 996 of them to an ITP target | `make test` (same cases) |
| Redirect to first corrected fetch | at most two cycles | 2 cycles at most over 745 redirects; two cycles after the freeing commit in the full-queue case that the specification states | `make test` (same cases, `queue_full-tight_loop-302`) |
| Accuracy, TAGE path against gshare | at least 25% fewer conditional mispredictions | 28.6% fewer over all 14 workloads (12.52 against 17.53 per 1,000 instructions), 29.0% on the RISC-V programs, 26.7% on the synthetic streams, 20 blocks in flight | `make accuracy` |
| Indirect targets with the ITP, model | (reported, no target) | 897.20 to 337.43 target mispredictions per 1,000 indirect jumps and calls (62.4% fewer), ITP off (the BTB target alone) against on, over the 114,388 of `dispatch`, `fptr`, `interp`, `switch` and `vcall`, 20 blocks in flight; conditional mispredictions unchanged | `make accuracy` |
| Loop predictor on nested loops, model | (reported, no target) | 1.40 to 1.17 conditional mispredictions per 1,000 instructions (16.6% fewer) over `loops`, `matrix` and the nested-loop stream, 20 blocks in flight | `make accuracy-loop` |
| Accuracy, TAGE path on the RTL against gshare, short traces | (reported; the target is judged on the model) | 43.7% fewer conditional mispredictions (94.91 against 168.54 per 1,000 conditional branches) over the first 50,000 instructions of each of the 14 workloads, with the loop predictor off; the model in the same harness gives 42.8% | `make accuracy-rtl` |
| Indirect targets with the ITP, RTL, short traces | (reported, no target) | 907.22 to 474.48 target mispredictions per 1,000 indirect jumps and calls (47.7% fewer) over 10,325 in the five programs, `CTRL.ITP_EN` 0 against 1 with `LOOP_EN` 0; the model in the same harness gives 896.95 to 469.73 (47.6%) | `make accuracy-rtl` |
| Loop predictor on nested loops, RTL | (reported, no target) | 13.44 to 10.46 conditional mispredictions per 1,000 conditional branches (22.2% fewer) over `loops`, `matrix` and the nested-loop stream, `CTRL.LOOP_EN` 0 against 1 | `make accuracy-rtl` |
| Clock, synthesis | 575 MHz (1.739 ns) at the slow corner | met by the layout estimate with 86 ps of worst setup slack, with input and output delays on every port, on the path from the redirect port through the queue's redirect check into its release counter; 235,981 cells including 130 register file macros, 43,389 of them registers, 64,378 µm² in all | `make synth` |
| Layout, slow corner (WC) | no negative setup or hold slack at 575 MHz | worst setup slack +58.2 ps (the s2 block's history snapshot into a folded history register, the override's restore), worst hold slack +50.6 ps, after extraction; from `rst_ni` into the reset synchronizer +906.6 ps setup and +152.8 ps hold | `make pnr` |
| Layout, fast corner (BC) | no negative setup or hold slack at 575 MHz | worst setup slack +290.5 ps, worst hold slack +13.2 ps; from `rst_ni` +878.2 ps setup and +196.2 ps hold | `make pnr` |
| Routing | every net routed, no router DRC violation | 282,251 signal nets, none unrouted, 0 violations, 0 antenna violations | `make pnr` |
| Layout size | (reported, no target) | 277,723 cells and 130 register file macros (fakeregfile_64x64), 68,613 µm² of cells and macros on a 384.0 × 384.0 µm die at 45% core utilization | `make pnr` |
| Equivalence | routed netlist equal to the RTL, macros compared at their pins | equivalent, proved in 95 s on 4 threads (the netlist after routing with its clock tree, buffers and hold cells, tap and filler cells aside) | `make equiv` |
| Gate-level test | the synthesized netlist passes one top-level test against the reference model | `top_prefetch.mixed_traffic` on random program 72, seed 1124, with the cache and L2 models: passed in 1,321 cycles with 0 output mismatches against the RTL run beside it, over 165 probes, 126 prefetch requests and 16 demand requests to the L2 with fills out of order, 202 refill beats and 6 invalidations, with counters 24 to 33 equal to the prefetch model under traffic and at rest (`PF_ISSUED` 126, `DEMAND_MISSES` 14, `DEMAND_LATE` 3, `STALE_DROPS` 41) | `make gate-test` |
| Reset from unknown values | the netlist leaves reset with every control output known | request valid, flush valid, both readys, `apb_pready_o`, `apb_pslverr_o`, the probe, L2 request and refill valids and the demand-miss, fill and invalidation readys known in every cycle during reset and for 764 cycles after, the readys rising in the cycle after the initialization sweep, and the first request after the start carrying the start PC | `make gate-reset` |
| Line and branch coverage of `rtl/` | 90% of lines and 90% of branches, with every cover point of the test plan | 100.0% of lines (2,391), 99.9% of branches (868 of 869; the counter carry into bit 32, which is proved instead), with every line and branch of `dbp_pf` (90, 47) and `dbp_mq` (226, 103) hit; all 232 cover points hit; four points excluded, the package's two checkpoint-offset functions, which only elaboration evaluates | `make coverage` |
| Mutants | 30 one-line faults, every one killed or at most two waived | 52 rows: the 30 of release 1.0, 10 drawn on the indirect target predictor and 12 drawn on the prefetch scan, the miss queue and the lines changed for them (7 control, 5 datapath). 51 killed, and M052, equivalent at the ports, waived with its reason | `make mutants` |
| Proofs | ordering, nothing lost or duplicated, ownership, progress within a bound, allocation rule, register port | every property proved by k-induction at small sizes, among them the ITP's allocation rule, each commit training with its own entry's meta, and the miss queue's one live entry per line, no demand entry freed without its refill and no stale beat passed on (depth 6); 25 planted faults, the six of the miss queue and the scan caught | `make formal`, `make formal-planted` |
| Protocol models | no line with two live requests, every demand miss taken answered by one refill of its line, no line read before an invalidation installed after it, no deadlock, each model within five minutes | `mq_messages` 666,304 states in 14 s and `mq_pipeline` 4,915,582 states in 151 s on 8 threads, no error, at three entries (one kept for demand misses) and two lines | `make model` |
| Prefetch figure | (reported, no target) | demand misses per 1,000 instructions 59.54 to 13.53 on `large_phases` and 62.22 to 14.63 on `large_walk`, fetch stall cycles per 1,000 instructions 2,160.7 to 334.8 and 2,247.9 to 360.8, `CTRL.PF_EN` 0 against 1, over 120,000 instructions each (IPC 0.40 to 1.24 and 0.38 to 1.19). Cache model 32 KiB, 8 ways, 64-byte lines, tree pseudo-LRU; L2 latency 20 to 40 cycles with fills out of order; probe, refill and L2 ready 0.8, 0.85 and 0.8; no errors or invalidations | `make prefetch` |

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

`make test` runs 484 tests. Every top-level test runs with models of the
instruction cache and the L2, and in all but five of them fetch waits for
its own misses. The tests are the top level against the reference model
(46 cases, directed and random on fixed seeds, with backpressure, illegal
indices, a full queue, BTB aliases of another kind with the right target,
back-to-back redirects, reset in mid-traffic, a random initial state,
enable changes and table flushes under traffic, and the return stack
checked against the true path's after every redirect), the
indirect target predictor's cases (one for each review finding I1 to I5,
enable changes under traffic and a useful-bit reset in a burst of
mispredictions), the prefetch cases (24, with the miss queue compared with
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
| Five top-level cases run with fetch not waiting for its misses | `counters_model-alloc_fail-708`, `useful_reset-useful_reset-905`, `slot_events-alloc_fail_two_slots-906`, `useful_reset-itp_useful_reset-1208` and `meetings-random51-1101` time one event against the blocks in flight, and the cold-start stalls of fetch moved those events out of their runs. In these cases fetch keeps its own random backpressure and does not wait for its misses, while the cache model still raises and checks every demand miss (`CASE_MEMORY` in `dv/tests/test_top.py`). Every other top-level case runs with fetch waiting. |
| A demand miss for a line already in the queue waits while no entry is free | The demand port's ready is formed from registers, so it cannot compare the line in its own cycle, and it is low whenever the budget has no free entry. Such a miss is taken, and merges, once an entry frees. |
| A demand miss can starve under very frequent invalidations | Each invalidation marks an issued demand entry stale, including one whose request still waits in the request register, and the entry is requested again only after its stale line has drained. When invalidations come closer together than a demand round trip (the L2 taking the request, its latency and the refill port), the same miss can be sent again and again without being answered. A soak run with an invalidation every five cycles or so and a slow L2 held one miss for over 3,000 cycles, with the design and the model in step every cycle. The specification gives no forward-progress bound for that case, and `fence.i` does not come that often. |
| A demand miss can wait three cycles for probe responses | Room for probes is cut in the cycle after a demand miss waited, so a probe can still be taken in the miss's first cycle and a third response can follow, one more than `ProbeLatency`. |
| A BTB alias of another kind costs a redirect even where no state differs | The backend redirects every taken instruction whose kind or length differs from the request's, including an indirect call predicted from a direct call's way with the same target, a jump from an indirect jump's way, or a length difference of a kind that does not push, although none of these changes the return stack or the histories. Such an alias needs the same BTB set, tag, offset and target. |
| The true-path return-stack check sees the top and count only | The trace shows the top and count of the return stack, so after a redirect the entries below the top are compared with the reference model but not with the true path. Outside `test_top.py` the check runs, but a case that makes no such check does not fail. |
| The loop predictor raises mispredictions on the RTL's short trace of `loops` | `make accuracy-rtl` on this tree gives 20.21 conditional mispredictions per 1,000 conditional branches on `loops` with `CTRL.LOOP_EN` set against 16.79 with it clear, although 2,224 loop overrides saved 25 mispredictions and caused 22. The nested-loop workloads as a whole still gain 22.2%. The difference comes from the other predictions of that run and was not investigated further. |
| Mutant M052 is waived | The fault writes the wide-end bit as 1 when s1 writes an entry. s2 or a redirect rewrites the bit before the entry can enter the scan window, and the scan reads no entry outside the window, so no port sees the fault. |
| A scan pointer clamped one cycle late is seen only by the unit testbench | A fault that moves the prefetch pointer to the final pointer, instead of the window's end, when fetch has run ahead of the final pointer delays the scan by one cycle. The prefetch scan's unit testbench catches it (the checker's window and pointer-step assertions), but the top-level cases never reach that pointer state, so no top-level check sees it. It is not a mutant row. |
| Equivalence leaves clock and reset glitches unchecked | The equivalence tool's control rule finds no RTL partner for the last stage of the reset synchronizer and gives no answer, so the job uses its plain control check instead, which accepts clocks through buffers and inverters only and clears from the reset input or its synchronizer only. `tools/README.rst` gives the settings. |
| Gate-level test runs beside the RTL in a short case | The netlist has none of the testbench's observation points, so the RTL runs on the same inputs and supplies them, while every port checked against the model comes from the netlist and is compared with the RTL's in every cycle. The netlist simulates over 50 times slower with cocotb loaded, so the netlist run is `mixed_traffic`, which needs about 1,300 cycles, rather than a long random case. |
| Swept TAGE entries hold tag 0 | Blocks whose tag hash is 0 hit them right after reset, as the specification says, and then defer to the alternate while the counters are weak. |
| Three TAGE cases run with the ITP disabled | `directed-alloc_fail-212`, `counters_model-alloc_fail-708` and `useful_reset-useful_reset-905` pick their next victim with an indirect jump that must keep mispredicting. With the ITP enabled it learns that jump, so the failed allocations and the useful-counter reset near a redirect that these cases exist to reach no longer happen. They write `CTRL` with `ITP_EN` clear during the sweep after reset, and every other case runs with the ITP enabled. |
| Thin setup margin at the slow corner | The routed layout leaves 58.2 ps at the slow corner, on the path from the s2 block's history snapshot into a folded history register of the history manager. The layout estimate of `make synth` leaves 86 ps, on the path from the redirect port into the queue's release counter. Synthesis trades spare slack for area, so a small RTL change can move the worst path. The loop training path that was closest in release 1.1 was not pipelined. |
| Power grid via warnings near the macros | In the layout of this tree the power grid step logs 19 distinct warnings that no via was inserted between M4 and M5 and 231 that vias were removed (174 between M2 and M5). `syn/pnr_check.py` does not read them, and no release 1.0 log is kept to compare. |
| ITP useful-bit reset not reached by the long traces | Over the long traces of `make accuracy` the ITP made 30,073 allocations with 87 failures and TAGE 86,455 with 6, so neither useful reset fires outside the directed tests (`run.py --useful`). |
| Confirming redirects from the backend model | The backend model redirects every block that is not taken, ends at offset 15 and holds a 4-byte instruction at offset 14, naming that instruction with its own kind (`CfiNone` or a not-taken `CfiCond`) and the next PC at offset 0 of the next chunk. The interface does not require this redirect when the request's next PC is offset 0 of the next chunk, which holds for every such request that the design sends, so the redirect confirms a correct block. The entry is rewritten to end at offset 14 and every younger entry is predicted again. The top-level cases therefore never commit such a block as it was predicted, and its commit never invalidates an unconfirmed BTB slot at offset 15, which a commit of the block as predicted would do. |
| A taken BTB alias at offset 0 behind a 4-byte instruction at offset 15 has no required redirect | After a block falls through from a 4-byte instruction at offset 15, the next block starts at offset 0 of the next chunk and its first instruction is at offset 1. A BTB way of an aliasing chunk at offset 0 hits there, so the design can send a taken request that ends at offset 0 with that way's kind and target. No rule of the interface's misprediction test names an instruction of this block, so the interface requires no redirect although the block leaves the correct path, and the backend model stops with "left its block". A directed program reaches this request: a 4-byte instruction at offset 15 of chunk 0x80000000 falls through into chunk 0x80000020, and a `j` at offset 0 of chunk 0xc0004020 has the same BTB set and tag. No case in the suite reaches it. With a copy of the testbench whose backend redirects that block at offset 0 with `CfiNone`, `taken` and `replay` low and the next PC at offset 1, the design and the model agree, and the commit invalidates the alias way. |
| The accuracy model's front end skips one required redirect | The model's front end that `make accuracy` runs does not redirect a block that is not taken when its end offset lies below 15 inside a 4-byte instruction and its next PC is the address after that instruction, although the interface calls that instruction mispredicted. Such a block needs a BTB slot of an aliasing chunk that lies one halfword into the instruction, claims 2 bytes and cuts the block. The effect on the figures was not measured. |
| Mutant rows are 30 control and 22 datapath | Each unit's share was split with its control half rounded up, so the table holds a little over half control lines. Rows are never removed to even this out. |
| Five assertions fire only in the proofs | The planted faults of the pointer order, reservations and progress properties are caught by the testbench's own checks first, which end the simulation before the bound checker fires. The proofs show that each of these assertions fires. |
