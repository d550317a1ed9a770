# Conditional-branch accuracy of the design

import json
import os
from collections import Counter
from pathlib import Path

import cocotb

from model import CfiKind
from top_backend import Knobs
from top_bench import Bench, CheckFailure
from top_cases import Harness, load_program, required, settings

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


class AccuracyBench(Bench):
    """The top-level bench, with every legal redirect classified against its entry's final prediction."""

    def __init__(self, program, seed, knobs, log):
        super().__init__(program, seed, knobs, log)
        self.misses = {"direction": 0, "btb": 0}
        self.other_kinds = Counter()
        self.loop_overrides_wrong = 0
        self.occupancy_sum = 0
        self.occupancy_cycles = 0
        self.ahead_at_redirect = []

    def step(self, cycle, sample, drive):
        planned = self.planned_redirect
        final = None
        if planned is not None:
            final = self.scoreboard.final(planned[0].idx)
        ahead = self.bpu_seq - planned[0].seq - 1 if planned is not None else 0
        redirects = self.stats["redirects"]
        drive = super().step(cycle, sample, drive)

        # Classify the redirect that the design took in this cycle
        if self.stats["redirects"] != redirects:
            self._classify(planned[1].redirect, final, ahead)

        # Sample the blocks predicted and not yet committed
        if self.started:
            self.occupancy_sum += self.bpu_seq - self.commit_seq
            self.occupancy_cycles += 1
        return drive

    def _classify(self, redirect, final, ahead):
        if redirect.replay:
            return
        if redirect.kind != CfiKind.COND:
            self.other_kinds[CfiKind(redirect.kind).name.lower()] += 1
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
                self.misses["direction"] += 1
                return
        self.misses["btb"] += 1

    def figures(self):
        instructions = self.backend.committed_insts
        direction = self.misses["direction"]
        conditional = direction + self.misses["btb"]
        cover = self.coverage()
        ahead = self.ahead_at_redirect
        return {
            "program": self.program.name,
            "seed": self.seed,
            "cycles": self.stats["cycles"],
            "committed_blocks": self.backend.committed_blocks,
            "committed_instructions": instructions,
            "redirects": self.stats["redirects"],
            "cond_direction_misses": direction,
            "cond_btb_misses": self.misses["btb"],
            "other_redirects": dict(sorted(self.other_kinds.items())),
            "direction_mpki": 1000.0 * direction / instructions if instructions else 0.0,
            "conditional_mpki": 1000.0 * conditional / instructions if instructions else 0.0,
            "loop_overrides": cover["loop_override"],
            "loop_beats_tage": cover["loop_beats_tage"],
            "loop_override_wrong": cover["loop_model_override_wrong"],
            "mean_blocks_in_flight": self.occupancy_sum / self.occupancy_cycles if self.occupancy_cycles else 0.0,
            "mean_blocks_ahead_at_redirect": sum(ahead) / len(ahead) if ahead else 0.0,
        }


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

    # Report the figures and keep them beside the run
    figures = bench.figures()
    for name, value in figures.items():
        dut._log.info("%s: %s", name, f"{value:.2f}" if isinstance(value, float) else value)
    Path(os.environ.get("TOP_FIGURES", "figures.json")).write_text(json.dumps(figures, indent=2) + "\n")
    if figures["committed_instructions"] == 0:
        raise CheckFailure("no instruction committed")
