# Desert-BPU

Desert-BPU is a decoupled branch prediction unit for a wide RV64GC
application core, written by hand in SystemVerilog. It predicts one 32-byte
fetch block per cycle with up to two branches per block, runs ahead of
instruction fetch through a 64-entry fetch target queue, and recovers its
global history, return stack and loop counts exactly after every redirect.
The tables learn only at commit.

```
                 +--------------------------------------------------+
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
   | bits, 18 folds|      |            +--------------------+    |
   | checkpoints   |      |            | loop predictor 32  |<---+
   +---------------+      +----------->| return stack 16+64 |<---+
                                       +--------------------+
                 +--------------------------------------------------+
   APB3 <------->|  registers: enables, table flush, status, errors, |
                 |  19 event counters of 64 bits                    |
                 +--------------------------------------------------+
```

## Features

- Micro-BTB of 32 entries that redirects a taken block with no bubble.
- Main BTB of 2,048 entries (512 sets x 4 ways) on ASAP7 register file
  macros, with RISC-V call, return and pop-then-push kinds.
- TAGE over an 8K-entry bimodal base with six 1K-entry tagged tables
  (history lengths 4 to 640), useful counters, alternate-on-new switch and
  useful-counter reset by a failed-allocation counter. It overrides the
  micro-BTB with two bubbles.
- 1,024-bit circular global history with 18 folded registers,
  checkpointed per queue entry and restored exactly on a redirect.
- Loop predictor of 32 entries that overrides TAGE for fixed trip counts,
  with checkpointed speculative counts.
- Return address stack of 16 committed entries with drop-oldest overflow
  and one speculative slot per queue entry, restored exactly.
- Fetch target queue of 64 entries with a four-stage commit update
  pipeline.
- APB3 register unit with enables for the micro-BTB, TAGE, loop predictor
  and return stack, a table-flush command, sticky errors with the offending
  index and 19 tear-free 64-bit event counters. The C header
  `include/dbp_regs.h` gives the register map.

The interfaces and every prediction and training rule are specified in
`doc/interface.rst` and `doc/prediction.rst`. `doc/microarchitecture.rst`
describes the pipeline, `doc/verification.rst` the testbench and
`doc/design_review.rst` the review of the plan.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | Design, one module per file, `rtl/dbp.f` lists it |
| `include/` | C register header |
| `dv/` | Reference model, testbenches, checkers, macro models, mutants, accuracy study |
| `dv/tests/cases/` | Programs and streams the project writes |
| `doc/` | Specification and user guide (reStructuredText) |
| `syn/` | Timing constraints |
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

`make synth` synthesizes the whole design at the slow corner,
`make accuracy` runs the accuracy study on the model, `make accuracy-rtl`
the short-trace study on the RTL and `make formal-planted` the deliberate
faults that show every proved assertion can fire. None of these is part of
`make ci`.

## Measured results

Each figure names the make target that measured it. The targets are the
requirement's, and a figure below its target fails its test.

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Prediction rate | one block per cycle whenever the queue has room | s0 fired in every cycle with room: 3,490 of 3,490 and 7,109 of 7,109 | `make test` (`targets-tight_loop-401`, `targets-random26-402`) |
| Micro-BTB taken hit | no bubble | 0 bubbles after 5,650 taken hits | `make test` (same cases) |
| TAGE override | at most two bubbles | 2 bubbles after each of 1,509 overrides | `make test` (same cases) |
| Redirect to first corrected fetch | at most two cycles | 2 cycles at most over 734 redirects; two cycles after the freeing commit in the full-queue case that the specification states | `make test` (same cases, `queue_full-tight_loop-302`) |
| Accuracy, TAGE path against gshare | at least 25% fewer conditional mispredictions | 27.3% fewer over all workloads (16.29 against 22.39 per 1,000 instructions), 27.4% on the RISC-V programs, 26.7% on the synthetic streams, 20 blocks in flight | `make accuracy` |
| Loop predictor on nested loops, model | (reported, no target) | 1.40 to 1.17 conditional mispredictions per 1,000 instructions (16.6% fewer) over `loops`, `matrix` and the nested-loop stream, 20 blocks in flight | `make accuracy-loop` |
| Accuracy, TAGE path on the RTL against gshare, short traces | (reported; the target is judged on the model) | 42.5% fewer conditional mispredictions (100.52 against 174.93 per 1,000 conditional branches) over the first 50,000 instructions of each of the 10 workloads, with the loop predictor off; the model in the same harness gives 43.2% | `make accuracy-rtl` |
| Loop predictor on nested loops, RTL | (reported, no target) | 13.81 to 8.95 conditional mispredictions per 1,000 conditional branches (35.2% fewer) over `loops`, `matrix` and the nested-loop stream, `CTRL.LOOP_EN` 0 against 1 | `make accuracy-rtl` |
| Line and branch coverage of `rtl/` | 90% of lines and 90% of branches, with every cover point of the test plan | 100.0% of lines (1,766), 99.8% of branches (628 of 629; the counter carry into bit 32, which is proved instead); all 108 cover points hit | `make coverage` |
| Mutants | 30 one-line faults, every one killed or at most two waived | 30 of 30 killed, none waived | `make mutants` |
| Proofs | ordering, nothing lost or duplicated, ownership, progress within a bound, allocation rule, register port | every property proved by k-induction at small sizes, and 15 planted faults caught | `make formal`, `make formal-planted` |
| Clock | 575 MHz (1.739 ns) at the slow corner | met by the layout estimate with 2.5 ps of worst setup slack, on the path from a BTB way memory's read register into the loop predictor's s2 lookup register; 191,174 cells including 61 register file macros, 44,289 µm² in all. The netlist before layout buffers its high-fanout nets shows −851 ps. | `make synth` |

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

`make test` runs 241 tests: the top level against the reference model
(38 cases, directed and random on fixed seeds, with backpressure, illegal
indices, a full queue, back-to-back redirects, reset in mid-traffic, a
random initial state, enable changes and table flushes under traffic), the
register and reset tests, the memory read, per-slot event and
useful-counter reset cases, requests that meet on one entry, row or port,
cases kept from long runs on new seeds, one RTL accuracy case on a
committed short trace, the unit testbenches of the fetch target queue and
TAGE, unit tests of the history manager, loop predictor, return stack and
memory wrapper, and the model's own tests.

## Known issues

| Item | Reason |
|---|---|
| No layout run | `make pnr`, the equivalence check and the gate-level test are release steps and have not been run. `make synth` gives the layout estimate, and the netlist paths before buffering are far from closing on high-fanout nets. |
| Swept TAGE entries hold tag 0 | Blocks whose tag hash is 0 hit them right after reset, as the specification says, and then defer to the alternate while the counters are weak. |
| Confirming redirects from the backend model | The backend model sends a legal `CfiNone` redirect when a fall-through block ends with a 4-byte instruction at offset 14. The design handles it; it only costs test traffic. |
| Mutant rows are 18 control and 12 datapath | Each unit's share was split with its control half rounded up, so the table holds a little over half control lines. Rows are never removed to even this out. |
| Five assertions fire only in the proofs | The planted faults of the pointer order, reservations and progress properties are caught by the testbench's own checks first, which end the simulation before the bound checker fires. The proofs show that each of these assertions fires. |
| Duplicated restore registers | `dbp_hist` and `dbp_loop` each register the same redirect fields for the cycle of their checkpoint read. |

