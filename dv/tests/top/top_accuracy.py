# Conditional-branch accuracy of the design

import json
import os
import sys
from collections import Counter
from pathlib import Path

import cocotb

from model import CfiKind
from model.control import CTRL_ADDR, CTRL_ITP_EN, CTRL_LOOP_EN, CTRL_RESET
from model.itp import INDIRECT_KINDS
from top_backend import BenchError, Knobs
from top_bench import Bench, CheckFailure
from top_cases import Harness, load_program, required, settings
from top_program import DynInst, Program

ACCURACY_DIR = Path(__file__).resolve().parents[2] / "accuracy"
if str(ACCURACY_DIR) not in sys.path:
    sys.path.insert(0, str(ACCURACY_DIR))

from traces import LOOKAHEAD, read_trace  # noqa: E402

# Steady fetch and resolution, so that only the predictor sets the figures
ACCURACY_KNOBS = Knobs(
    ready_rate=1.0,
    ready_stall_rate=0.0,
    redirect_delay=(0, 4),
    commit_delay=(0, 10),
    commit_stall_rate=0.0,
    replay_rate=0.0,
    confirm_rate=0.0,
    back_to_back_rate=0.0,
)

# Cycles allowed per instruction of a trace before the run counts as hung
CYCLES_PER_INSTRUCTION = 4

COND = int(CfiKind.COND)
INDIRECT = tuple(int(kind) for kind in INDIRECT_KINDS)


class TracePath:
    """The true path of a recorded stream, with the interface of TruePath."""

    def __init__(self, stream):
        self.stream = stream
        self.base = 0
        self.cache = {}
        self.widths = None

    def __len__(self):
        return len(self.stream)

    def __getitem__(self, position):
        if position < self.base:
            raise IndexError(f"true-path position {position} was trimmed")
        inst = self.cache.get(position)
        if inst is not None:
            return inst
        stream = self.stream
        if position >= len(stream):
            raise BenchError(f"the backend walked past the end of trace {stream.name} ({len(stream)} instructions)")
        taken = bool(stream.taken[position])
        next_pc = stream.next_pc[position]
        inst = DynInst(
            stream.pc[position],
            2 * stream.size[position],
            CfiKind(stream.kind[position]),
            taken,
            next_pc if taken else 0,
            next_pc,
        )
        self.cache[position] = inst
        return inst

    def width_at(self, pc):
        """Bytes of the instruction at a halfword address, where the trace executes one."""
        if self.widths is None:
            self.widths = dict(zip(self.stream.pc, self.stream.size))
        size = self.widths.get(pc)
        return None if size is None else 2 * size

    def trim(self, position):
        if position > self.base:
            for old in range(self.base, position):
                self.cache.pop(old, None)
            self.base = position

    def conditionals(self, count):
        """Conditional branches among the first count instructions."""
        kinds = self.stream.kind
        return sum(1 for position in range(min(count, len(kinds))) if kinds[position] == COND)

    def indirects(self, count):
        """Indirect jumps and calls among the first count instructions."""
        kinds = self.stream.kind
        return sum(1 for position in range(min(count, len(kinds))) if kinds[position] in INDIRECT)


class AccuracyBench(Bench):
    """The top-level bench, with every legal redirect classified against its entry's final prediction."""

    def __init__(self, program, seed, knobs, log, stream=None):
        super().__init__(program, seed, knobs, log)
        if stream is not None:
            self.path = TracePath(stream)
            self.backend.path = self.path
        self.misses = {"direction": [], "btb": [], "indirect": []}
        self.other_kinds = Counter()
        self.occupancy_sum = 0
        self.occupancy_cycles = 0
        self.ahead_at_redirect = []
        self.pending_writes = {}
        self.training_delay = []

    def step(self, cycle, sample, drive):
        planned = self.planned_redirect
        final = None
        if planned is not None:
            final = self.scoreboard.final(planned[0].idx)
        ahead = self.bpu_seq - planned[0].seq - 1 if planned is not None else 0
        redirects = self.stats["redirects"]
        commits = self.stats["commits"]
        committed_seq = self.commit_seq
        drive = super().step(cycle, sample, drive)

        # Classify the redirect that the design took in this cycle
        if self.stats["redirects"] != redirects:
            self._classify(planned[1], final, ahead)

        # Count the blocks that fire s0 up to the u3 write of a commit, which predict without its training
        if self.stats["commits"] != commits:
            self.pending_writes[cycle + 3] = committed_seq
        seq = self.pending_writes.pop(cycle, None)
        if seq is not None:
            self.training_delay.append(self.bpu_seq - seq)

        # Sample the blocks predicted and not yet committed
        if self.started:
            self.occupancy_sum += self.bpu_seq - self.commit_seq
            self.occupancy_cycles += 1
        return drive

    def _classify(self, plan, final, ahead):
        redirect = plan.redirect
        if redirect.replay:
            return
        if redirect.kind != CfiKind.COND:
            self.other_kinds[CfiKind(redirect.kind).name.lower()] += 1
            if redirect.kind in INDIRECT_KINDS:
                self.misses["indirect"].append(plan.position)
            return
        self.ahead_at_redirect.append(ahead)
        for slot in range(2):
            if (
                final.slot_valid[slot]
                and final.slot_offset[slot] == redirect.offset
                and final.slot_kind[slot] == CfiKind.COND
            ):
                # A right direction with a wrong target is a BTB miss
                if final.slot_taken[slot] == bool(redirect.taken):
                    break
                self.misses["direction"].append(plan.position)
                return
        self.misses["btb"].append(plan.position)

    def figures(self):
        """Figures over the committed instructions, which are a prefix of the true path."""
        instructions = self.backend.commit_position
        direction = sum(1 for position in self.misses["direction"] if position < instructions)
        btb = sum(1 for position in self.misses["btb"] if position < instructions)
        conditional = direction + btb
        cover = self.coverage()
        ahead = self.ahead_at_redirect
        delay = self.training_delay
        figures = {
            "program": self.program.name,
            "seed": self.seed,
            "cycles": self.stats["cycles"],
            "committed_blocks": self.backend.committed_blocks,
            "committed_instructions": instructions,
            "redirects": self.stats["redirects"],
            "cond_direction_misses": direction,
            "cond_btb_misses": btb,
            "other_redirects": dict(sorted(self.other_kinds.items())),
            "direction_mpki": 1000.0 * direction / instructions if instructions else 0.0,
            "conditional_mpki": 1000.0 * conditional / instructions if instructions else 0.0,
            "loop_overrides": cover["loop_override"],
            "loop_beats_tage": cover["loop_beats_tage"],
            "loop_override_wrong": cover["loop_model_override_wrong"],
            "mean_blocks_in_flight": self.occupancy_sum / self.occupancy_cycles if self.occupancy_cycles else 0.0,
            "mean_blocks_ahead_at_redirect": sum(ahead) / len(ahead) if ahead else 0.0,
            "mean_training_delay": sum(delay) / len(delay) if delay else 0.0,
            "training_delays": {str(blocks): count for blocks, count in sorted(Counter(delay).items())},
        }
        if isinstance(self.path, TracePath):
            branches = self.path.conditionals(instructions)
            figures["cond_branches"] = branches
            figures["direction_per_kilobranch"] = 1000.0 * direction / branches if branches else 0.0
            figures["conditional_per_kilobranch"] = 1000.0 * conditional / branches if branches else 0.0
            indirects = self.path.indirects(instructions)
            indirect = sum(1 for position in self.misses["indirect"] if position < instructions)
            figures["indirect_branches"] = indirects
            figures["indirect_target_misses"] = indirect
            figures["indirect_per_kilobranch"] = 1000.0 * indirect / indirects if indirects else 0.0
            figures["itp_provided"] = cover["itp_provided_ijump"] + cover["itp_provided_icall"]
        return figures


def write_figures(dut, figures):
    for name, value in figures.items():
        dut._log.info("%s: %s", name, f"{value:.2f}" if isinstance(value, float) else value)
    Path(os.environ.get("TOP_FIGURES", "figures.json")).write_text(json.dumps(figures, indent=2) + "\n")
    if figures["committed_instructions"] == 0:
        raise CheckFailure("no instruction committed")


@cocotb.test()
async def accuracy(dut):
    """Conditional mispredictions per 1000 committed instructions on one program."""
    config = settings()
    program = load_program(config["program"])
    bench = AccuracyBench(program, config["seed"], ACCURACY_KNOBS, dut._log)
    dut._log.info(
        "accuracy of %s (%d instructions), seed %d, %d cycles",
        program.name,
        len(program.insts),
        config["seed"],
        config["cycles"],
    )
    harness = Harness(dut, bench)
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.drain()
    harness.finish(required("loop_override"))
    write_figures(dut, bench.figures())


async def write_ctrl(harness, value):
    """Writes CTRL during the sweep after reset and reads it back, before the start redirect."""
    bench = harness.bench
    agent = getattr(bench, "apb", None)
    if agent is None:
        raise CheckFailure("the bench has no APB agent, so CTRL cannot be written")
    write = agent.write(CTRL_ADDR, value)
    read = agent.read(CTRL_ADDR)
    while not read.done:
        if bench.started:
            raise CheckFailure(f"CTRL write of {value:#x} had not completed at the start redirect")
        await harness.run(1)
    if write.slverr or read.slverr or read.rdata != value:
        raise CheckFailure(f"CTRL write of {value:#x}: {write}; read back: {read}")
    harness.log.info("CTRL set to %#x in cycle %d, before the start", value, write.access_cycle)


@cocotb.test()
async def short_trace(dut):
    """Conditional mispredictions per 1000 conditional branches over a recorded trace."""
    trace = Path(os.environ["TOP_TRACE"])
    seed = int(os.environ.get("TOP_SEED", "1"))
    ctrl_text = os.environ.get("TOP_CTRL", "")
    ctrl = int(ctrl_text, 0) if ctrl_text else None
    stream = read_trace(trace)
    program = Program(stream.name, {}, {}, stream.pc[0])
    bench = AccuracyBench(program, seed, ACCURACY_KNOBS, dut._log, stream)
    target = len(stream) - LOOKAHEAD
    if target <= 0:
        raise CheckFailure(f"trace {trace.name} is shorter than the {LOOKAHEAD} instructions of lookahead")
    dut._log.info(
        "accuracy of trace %s: %d instructions, %d to commit, seed %d, CTRL %s",
        stream.name,
        len(stream),
        target,
        seed,
        "as after reset" if ctrl is None else f"{ctrl:#x}",
    )
    harness = Harness(dut, bench)
    await harness.power_on()
    if ctrl is not None:
        await write_ctrl(harness, ctrl)

    # Run until the trace is committed up to the lookahead
    limit = harness.cycle + CYCLES_PER_INSTRUCTION * target + 1000
    while bench.backend.commit_position < target:
        if harness.cycle >= limit:
            raise CheckFailure(
                f"cycle {harness.cycle}: only {bench.backend.commit_position} of {target} instructions committed"
            )
        await harness.run(1)
    await harness.drain()
    harness.finish(required())

    # Check that no disabled part gave a prediction
    figures = bench.figures()
    figures["trace"] = trace.name
    figures["ctrl"] = ctrl
    enables = CTRL_RESET if ctrl is None else ctrl
    if not enables & CTRL_LOOP_EN and figures["loop_overrides"]:
        raise CheckFailure(f"{figures['loop_overrides']} slots took the loop prediction with LOOP_EN clear")
    if not enables & CTRL_ITP_EN and figures["itp_provided"]:
        raise CheckFailure(f"{figures['itp_provided']} blocks took the ITP target with ITP_EN clear")
    write_figures(dut, figures)


# CTRL bit of the prefetcher, set after reset
CTRL_PF_EN = 1 << 5

# Cycles allowed per instruction of a prefetch run, where every line can miss
PREFETCH_CYCLES_PER_INSTRUCTION = 12


@cocotb.test()
async def prefetch_trace(dut):
    """Demand misses and fetch stall cycles over a recorded trace, with PF_EN as TOP_PF_EN gives it."""
    trace = Path(os.environ["TOP_TRACE"])
    seed = int(os.environ.get("TOP_SEED", "1"))
    prefetch = os.environ.get("TOP_PF_EN", "1") == "1"
    count = int(os.environ.get("TOP_INSTRUCTIONS", "0"))
    stream = read_trace(trace)
    program = Program(stream.name, {}, {}, stream.pc[0])
    bench = AccuracyBench(program, seed, ACCURACY_KNOBS, dut._log, stream)
    target = len(stream) - LOOKAHEAD
    if count:
        target = min(target, count)
    if target <= 0:
        raise CheckFailure(f"trace {trace.name} is shorter than the {LOOKAHEAD} instructions of lookahead")
    dut._log.info(
        "prefetch run of trace %s: %d instructions to commit, seed %d, PF_EN %d",
        stream.name,
        target,
        seed,
        prefetch,
    )
    harness = Harness(dut, bench)
    await harness.power_on()
    ctrl = CTRL_RESET | CTRL_PF_EN if prefetch else CTRL_RESET & ~CTRL_PF_EN
    await write_ctrl(harness, ctrl)

    # Run until the trace is committed, and take the figures before the drain
    limit = harness.cycle + PREFETCH_CYCLES_PER_INSTRUCTION * target + 1000
    while bench.backend.commit_position < target:
        if harness.cycle >= limit:
            raise CheckFailure(
                f"cycle {harness.cycle}: only {bench.backend.commit_position} of {target} instructions committed"
            )
        await harness.run(1)
    cache = bench.memory.cache.stats
    l2 = bench.memory.l2.stats
    figures = {
        "trace": trace.name,
        "pf_en": int(prefetch),
        "committed_instructions": bench.backend.commit_position,
        "cycles": bench.stats["cycles"],
        "fetch_requests": cache["fetch_requests"],
        "fetch_misses": cache["fetch_misses"],
        "demand_misses": cache["demand_misses"],
        "fetch_stall_cycles": cache["fetch_stall_cycles"],
        "probes_present": cache["probe_present"],
        "probes_missing": cache["probe_missing"],
        "prefetch_requests": l2["l2_prefetch_requests"],
        "prefetch_refills": cache["prefetch_refills"],
        "redirects": bench.stats["redirects"],
        "memory_settings": bench.memory.report()[0],
    }
    await harness.drain()
    harness.finish(required())
    write_figures(dut, figures)
