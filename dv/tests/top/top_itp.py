# Indirect target predictor at the top level

import random
from collections import Counter

import cocotb

from model import CMD_ADDR, CMD_FLUSH, SWEEP_ROWS
from model.control import CTRL_ADDR, CTRL_ITP_EN, CTRL_RESET, CTRL_TAGE_EN
from model.itp import INDIRECT_KINDS, LONGEST, indirect_slot, trains
from top_backend import Knobs
from top_bench import CheckFailure
from top_cases import Harness, make_bench, required
from top_review import read_counters

DIRECTED_KNOBS = Knobs(ready_rate=0.95, replay_rate=0.003, commit_stall_rate=0.001)

# Later redirects and commits, so that more entries are live when the useful-bit reset comes
RESET_KNOBS = Knobs(
    ready_rate=0.95,
    replay_rate=0.003,
    commit_stall_rate=0.001,
    redirect_delay=(2, 20),
    redirect_tight_rate=0.1,
    commit_delay=(8, 24),
)

# Dispatches of the second half of a run whose target may be mispredicted, and how many it must commit
DISPATCH_MISS_LIMIT = 0.10
DISPATCH_MINIMUM = 300

# Commits whose target T5 mispredicted that a run must check
LONGEST_MISS_MINIMUM = 200

# Cycles run after the useful-bit reset, and around it for the cover points
RESET_TAIL = 1500
RESET_WINDOW = 16
RESET_IN_FLIGHT = 8

ITP_COUNTERS = ("ITP_PROVIDED", "ITP_ALLOCS", "ITP_ALLOC_FAILS", "ITP_USEFUL_RESETS")

# Lookups with two or more swept entries matching that a run must check after the reset and after the flush
SWEPT_MINIMUM = 2


class IndirectLog:
    """Indirect instructions of the true path: the redirects that corrected their target, and their commits."""

    def __init__(self, backend):
        self.redirects = []
        self.commits = []
        redirect_taken = backend.redirect_taken
        commit_taken = backend.commit_taken

        def redirected(cycle, entry, plan):
            inst = backend.path[plan.position]
            if inst.kind in INDIRECT_KINDS and plan.reason in ("taken", "target"):
                self.redirects.append((cycle, inst.pc))
            redirect_taken(cycle, entry, plan)

        def committed(cycle, entry):
            for position in range(entry.start_position, entry.end_position):
                inst = backend.path[position]
                if inst.kind in INDIRECT_KINDS:
                    self.commits.append((cycle, inst.pc))
            commit_taken(cycle, entry)

        backend.redirect_taken = redirected
        backend.commit_taken = committed

    def misses(self, pc, since=0):
        """(redirects, commits) of the instruction at pc from cycle since on."""
        redirects = sum(1 for cycle, where in self.redirects if where == pc and cycle >= since)
        commits = sum(1 for cycle, where in self.commits if where == pc and cycle >= since)
        return redirects, commits


class ItpHarness(Harness):
    """The usual cycle loop, which also checks the allocation decision of every ITP commit.

    A commit that trains the ITP must raise exactly one of itp_alloc and
    itp_alloc_fail in its u2 cycle when its predicted target was wrong and its
    provider was not T5, and neither otherwise. The rule is checked on the
    design's events, beside the cycle-by-cycle comparison with the model.
    """

    def __init__(self, dut, bench):
        super().__init__(dut, bench)
        self.indirect = IndirectLog(bench.backend)
        self.sample = None
        self.decisions = {}
        self.checked = Counter()
        self.resets = []
        self.live_at_reset = []
        self.redirect_cycles = []
        self._wrap_sample()
        self._wrap_model()

    def _wrap_sample(self):
        sample = self.ports.sample

        def kept():
            self.sample = sample()
            return self.sample

        self.ports.sample = kept

    def _wrap_model(self):
        model = self.bench.scoreboard.model
        commit_entry = model.commit_entry

        def committed(commit, train=True):
            result = commit_entry(commit, train)
            meta = result.meta
            if train and trains(meta.enables.itp, meta.slots, commit.taken_cfi):
                wrong = meta.itp.predicted_target != commit.taken_cfi.target
                longest = meta.itp.provider == LONGEST
                self.decisions[self.cycle] = "longest_miss" if wrong and longest else "allocates" if wrong else "right"
            return result

        model.commit_entry = committed

    def fail(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.log.error("%s", message)
        raise CheckFailure(message)

    async def cycle_end(self):
        bench = self.bench
        redirects = bench.stats["redirects"]
        resets = bench.scoreboard.cover["itp_useful_reset"]
        await super().cycle_end()
        cycle = self.cycle
        if bench.stats["redirects"] != redirects:
            self.redirect_cycles.append(cycle)
        if bench.scoreboard.cover["itp_useful_reset"] != resets:
            self.resets.append(cycle)
            self.live_at_reset.append(bench.bpu_seq - bench.commit_seq)

        # Allocation decision of the commit in u2, seen on the design's events
        decision = self.decisions.pop(cycle, None)
        if decision is None:
            return
        events = self.sample.events
        raised = events.get("itp_alloc", 0) + events.get("itp_alloc_fail", 0)
        if raised != int(decision == "allocates"):
            self.fail(f"ITP commit ({decision.replace('_', ' ')}) raised {raised} allocation events")
        self.checked[decision] += 1

    def report_decisions(self):
        self.log.info(
            "ITP commits checked: %s",
            ", ".join(f"{name.replace('_', ' ')} {count}" for name, count in sorted(self.checked.items())) or "none",
        )


class SweptWatch:
    """Lookups of an indirect slot whose tags match swept ITP entries in two or more tables.

    A swept entry was last written by the sweep after a reset or a table flush
    and never by training. It must be neither the provider nor the alternate,
    so a block that ends with its indirect slot is never sent to target 0.
    """

    def __init__(self, harness):
        self.harness = harness
        self.phase = "reset"
        self.checked = Counter()
        model = harness.bench.scoreboard.model
        lookup = model.lookup
        flush = model.flush

        def looked_up(*args, **kwargs):
            result = lookup(*args, **kwargs)
            self._check(model, result)
            return result

        def flushed():
            flush()
            self.phase = "flush"

        model.lookup = looked_up
        model.flush = flushed

    def _check(self, model, lookup):
        slot = indirect_slot(lookup.meta.slots)
        if slot is None or not lookup.itp_rows:
            return
        swept = {
            table + 1
            for table, (row, tag) in enumerate(lookup.itp_rows)
            if not model.itp.tables[table][row].valid and model.itp.tables[table][row].tag == tag
        }
        if len(swept) < 2:
            return
        meta = lookup.itp.meta
        final = lookup.final
        if meta.provider in swept or meta.alt in swept:
            self.harness.fail(
                f"block at {final.start_pc << 1:#x} takes swept T{meta.provider} as provider "
                f"and T{meta.alt} as alternate (swept and matching: {sorted(swept)})"
            )
        ends = final.pred.taken and final.pred.end_offset == final.slot_offset[slot]
        if ends and final.pred.next_pc == 0:
            self.harness.fail(f"block at {final.start_pc << 1:#x} predicts target 0 from swept ITP entries")
        self.checked[self.phase] += 1
        self.harness.bench.cover[f"itp_swept_match_after_{self.phase}"] += 1


def indirect_pcs(program):
    return {inst.pc: inst for inst in program.insts.values() if inst.kind in INDIRECT_KINDS}


async def run_plain(dut, cover, knobs=DIRECTED_KNOBS):
    bench, config = make_bench(dut, knobs)
    harness = ItpHarness(dut, bench)
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.drain()
    harness.report_decisions()
    harness.finish(required(*cover))
    return harness


@cocotb.test()
async def dispatch_path(dut):
    """An interpreter's dispatch jump, whose target only the path history tells."""
    bench, config = make_bench(dut, DIRECTED_KNOBS)
    harness = ItpHarness(dut, bench)
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.drain()
    harness.report_decisions()
    harness.finish(required("itp_provided_ijump", "itp_beats_btb"))

    # The jump with the most targets is the dispatch
    jumps = indirect_pcs(bench.program)
    dispatch = max(jumps.values(), key=lambda inst: len(inst.targets))
    period = dispatch.behaviour.partition("=")[2].split(",")
    commonest = max(Counter(period).values()) / len(period)
    half = harness.cycle // 2
    misses, dispatches = harness.indirect.misses(dispatch.pc, half)
    everywhere = harness.indirect.misses(dispatch.pc)
    share = misses / dispatches if dispatches else 1.0
    dut._log.info(
        "dispatch at %#x: %d of %d targets mispredicted over the run, %d of %d (%.3f) from cycle %d; "
        "a predictor blind to the path is wrong in at least %.3f",
        dispatch.pc << 1,
        everywhere[0],
        everywhere[1],
        misses,
        dispatches,
        share,
        half,
        1.0 - commonest,
    )
    if dispatches < DISPATCH_MINIMUM:
        raise CheckFailure(f"only {dispatches} dispatches committed in the second half (at least {DISPATCH_MINIMUM})")
    if share > DISPATCH_MISS_LIMIT:
        raise CheckFailure(
            f"dispatch target mispredicted in {misses} of {dispatches} dispatches of the second half "
            f"(at most {DISPATCH_MISS_LIMIT:.2f})"
        )


@cocotb.test()
async def indirect_kinds(dut):
    """Jump tables as indirect jumps and calls through jalr as kind 7, in the BTB, the ITP and the counters."""
    harness = await run_plain(
        dut,
        (
            "redirect_kind_ijump",
            "redirect_kind_icall",
            "slot_kind_jump",
            "slot_kind_call",
            "slot_kind_ijump",
            "slot_kind_icall",
            "itp_provided_ijump",
            "itp_provided_icall",
        ),
    )
    values = await read_counters(harness, ("REDIRECTS3", "REDIRECTS7", "COMMITS") + ITP_COUNTERS)
    idle = [name for name in ("REDIRECTS3", "REDIRECTS7", "COMMITS", "ITP_PROVIDED") if not values[name]]
    if idle:
        raise CheckFailure(f"counters that the program must reach stayed at zero: {', '.join(idle)}")


@cocotb.test()
async def weak_provider(dut):
    """A provider of confidence 0 whose alternate gives the target, right and wrong."""
    harness = await run_plain(
        dut, ("itp_weak_provider_alt_wrong", "itp_weak_provider_alt_right", "itp_alloc", "itp_target_replaced")
    )
    if not harness.checked["allocates"] or not harness.checked["right"]:
        raise CheckFailure(f"allocation decisions checked: {dict(harness.checked)}")


@cocotb.test()
async def longest_miss(dut):
    """A function pointer with eight random targets, whose misses from T5 neither allocate nor count."""
    harness = await run_plain(dut, ("itp_longest_miss", "itp_provider_t5"))
    checked = harness.checked["longest_miss"]
    if checked < LONGEST_MISS_MINIMUM:
        raise CheckFailure(f"only {checked} commits with a target mispredicted by T5 (at least {LONGEST_MISS_MINIMUM})")
    await read_counters(harness, ITP_COUNTERS)


@cocotb.test()
async def own_lfsr(dut):
    """ITP allocations with TAGE off and on, and commits that allocate in both predictors."""
    bench, config = make_bench(dut, DIRECTED_KNOBS)
    harness = ItpHarness(dut, bench)
    await harness.power_on()
    cycles = config["cycles"]

    # TAGE off for the middle third, so that only the ITP allocates there
    await harness.run(cycles // 3)
    harness.apb.write(CTRL_ADDR, CTRL_RESET & ~CTRL_TAGE_EN)
    await harness.run(cycles // 3)
    harness.apb.write(CTRL_ADDR, CTRL_RESET)
    before = bench.scoreboard.cover["tage_alloc"]
    await harness.run(cycles // 3)
    await harness.drain()
    harness.report_decisions()
    harness.finish(
        required("itp_alloc_tage_off", "tage_and_itp_alloc", "itp_model_alloc_second", "tage_off_block", "tage_on_again")
    )
    after = bench.scoreboard.cover["tage_alloc"] - before
    dut._log.info("%d commits allocated in TAGE after it was enabled again", after)
    if not after:
        raise CheckFailure("no TAGE allocation after TAGE was enabled again")
    await read_counters(harness, ("TAGE_ALLOCS", "TAGE_ALLOC_FAILS") + ITP_COUNTERS)


@cocotb.test()
async def itp_enable(dut):
    """CTRL.ITP_EN cleared and set under traffic, for long stretches and for a few cycles."""
    bench, config = make_bench(dut, Knobs(replay_rate=0.01, back_to_back_rate=0.2))
    harness = ItpHarness(dut, bench)
    await harness.power_on()
    rng = random.Random(f"{config['seed']}:itp_enable")
    cycles = config["cycles"]
    writes = []
    while harness.cycle < cycles * 8 // 10:
        await harness.run(rng.randint(100, cycles // 8))
        writes.append(harness.apb.write(CTRL_ADDR, CTRL_RESET & ~CTRL_ITP_EN))
        await harness.run(rng.randint(1, 4) if rng.random() < 0.4 else rng.randint(40, cycles // 10))
        writes.append(harness.apb.write(CTRL_ADDR, CTRL_RESET))
    await harness.run(max(0, cycles - harness.cycle))
    await harness.drain()
    dut._log.info("%d CTRL writes", len(writes))
    harness.report_decisions()
    harness.finish(
        required("itp_off_block", "itp_on_again", "itp_target_masked", "itp_off_commit", "redirect_across_enable_change")
    )
    for transfer in writes:
        if not transfer.done or transfer.slverr:
            raise CheckFailure(f"{transfer} did not complete without error")


@cocotb.test()
async def useful_reset(dut):
    """Failed ITP allocations in a burst of indirect mispredictions reach the useful-bit reset."""
    bench, config = make_bench(dut, RESET_KNOBS)
    harness = ItpHarness(dut, bench)
    await harness.power_on()

    # Run to the reset, then on while the cleared bits are set again
    await harness.run_until(lambda: harness.resets, config["cycles"], "ITP useful-bit reset")
    await harness.run(RESET_TAIL)
    await harness.drain()
    for cycle, live in zip(harness.resets, harness.live_at_reset):
        near = [other for other in harness.redirect_cycles if abs(other - cycle) <= RESET_WINDOW]
        harness.log.info(
            "ITP useful-bit reset in cycle %d with %d entries live and %d redirects within %d cycles",
            cycle,
            live,
            len(near),
            RESET_WINDOW,
        )
        if near:
            bench.cover["itp_useful_reset_near_redirect"] += 1
        if live >= RESET_IN_FLIGHT:
            bench.cover["itp_useful_reset_blocks_in_flight"] += 1
    harness.report_decisions()
    harness.finish(
        required(
            "itp_useful_reset",
            "itp_alloc_fail",
            "itp_useful_reset_near_redirect",
            "itp_useful_reset_blocks_in_flight",
        )
    )
    await read_counters(harness, ITP_COUNTERS)


@cocotb.test()
async def swept_entries(dut):
    """An indirect jump whose tags match swept entries in four tables, right after reset and after a flush."""
    bench, config = make_bench(dut, DIRECTED_KNOBS)
    harness = ItpHarness(dut, bench)
    watch = SweptWatch(harness)
    await harness.power_on()
    cycles = config["cycles"]

    # Run until the jump has been looked up against swept entries, then flush
    await harness.run_until(lambda: watch.checked["reset"] >= SWEPT_MINIMUM, cycles // 2, "swept match after reset")
    harness.apb.write(CMD_ADDR, CMD_FLUSH)
    await harness.run(SWEEP_ROWS)
    await harness.run_until(lambda: watch.checked["flush"] >= SWEPT_MINIMUM, cycles // 2, "swept match after the flush")
    await harness.run(max(0, cycles - harness.cycle))
    await harness.drain()
    dut._log.info(
        "lookups against two or more matching swept entries: %d after reset, %d after the flush",
        watch.checked["reset"],
        watch.checked["flush"],
    )
    harness.report_decisions()
    harness.finish(required("itp_swept_match_after_reset", "itp_swept_match_after_flush", "flush"))
