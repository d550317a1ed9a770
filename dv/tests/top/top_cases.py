# Top-level tests

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge, Timer

from model import CMD_ADDR, CMD_FLUSH, CTRL_ADDR, CTRL_ENABLES, CTRL_FREEZE, CTRL_RESET, FTQ_DEPTH, PARTS, SWEEP_ROWS
from model.control import CTRL_PF_EN, ERR_ADDR, EVENT_COUNTERS, ID_ADDR, ID_VALUE
from model.itp import indirect_slot
from top_backend import Knobs
from top_bench import RESET, CheckFailure, Bench
from top_memory import MemoryFailure, MemoryKnobs
from top_program import Program, random_program
from top_signals import Drive, Ports

CLOCK_PS = 1740
PROGRESS_CYCLES = 5000
STALL_LIMIT = 4000
MEMORY_SETTLE_CYCLES = 1500


def settings():
    """Stream, length and seed chosen by the pytest entry point."""
    return {
        "program": os.environ.get("TOP_PROGRAM", "random:1"),
        "cycles": int(os.environ.get("TOP_CYCLES", "20000")),
        "seed": int(os.environ.get("TOP_SEED", "1")),
    }


def required(*names):
    """Cover points of the test plus those the pytest entry point adds."""
    extra = os.environ.get("TOP_REQUIRE", "")
    return tuple(names) + tuple(name for name in extra.split(",") if name)


def load_program(name):
    if name.startswith("random:"):
        return random_program(int(name.split(":")[1]))
    return Program.load(name)


class Harness:
    def __init__(self, dut, bench):
        self.dut = dut
        self.bench = bench
        self.apb = bench.apb
        self.ports = Ports(dut)
        self.log = dut._log
        self.cycle = 0
        self.drive = Drive()
        self.rng = random.Random(bench.seed)
        self.last_commit_count = 0
        self.last_commit_cycle = 0
        self.last_progress = 0
        self.ctrl_write = None

    async def power_on(self, reset_cycles=4):
        self.ports.idle()

        # Give reset an edge to act on before the first clock edge, because the flops can start random
        self.dut.rst_ni.value = 1
        await Timer(1, unit="ps")
        self.dut.rst_ni.value = 0
        await Timer(1, unit="ps")
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_PS, unit="ps").start())
        self.bench.reset_asserted(0)
        await self.run(reset_cycles)
        await self.release()

        # A case can set CTRL during the sweep, so that every block after the start takes it
        ctrl = os.environ.get("TOP_START_CTRL")
        if ctrl:
            self.ctrl_write = self.apb.write(CTRL_ADDR, int(ctrl, 0))
            self.log.info("CTRL set to %s during the sweep", ctrl)

    async def cycle_start(self):
        await RisingEdge(self.dut.clk_i)
        self.cycle += 1
        self.drive.apb = self.apb.drive()
        self.ports.drive(self.drive)

    async def cycle_end(self):
        await ReadOnly()
        sample = self.ports.sample()
        try:
            self.drive = self.bench.step(self.cycle, sample, self.drive)
        except CheckFailure as failure:
            self.log.error("%s", failure)
            raise
        self._progress()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.cycle_start()
            await self.cycle_end()

    async def assert_reset(self):
        await self.cycle_start()
        await Timer(self.rng.randint(1, CLOCK_PS - 10), unit="ps")
        self.dut.rst_ni.value = 0
        self.bench.reset_asserted(self.cycle)
        await self.cycle_end()

    async def release(self):
        await self.cycle_start()
        await Timer(self.rng.randint(1, CLOCK_PS - 10), unit="ps")
        self.dut.rst_ni.value = 1
        self.bench.reset_released(self.cycle)
        await self.cycle_end()

    def _progress(self):
        bench = self.bench
        if bench.started:
            commits = bench.backend.committed_blocks
            if commits != self.last_commit_count:
                self.last_commit_count = commits
                self.last_commit_cycle = self.cycle
            elif self.cycle - self.last_commit_cycle > STALL_LIMIT:
                raise CheckFailure(f"cycle {self.cycle}: no commit for {STALL_LIMIT} cycles")
        else:
            self.last_commit_cycle = self.cycle
        if self.cycle - self.last_progress >= PROGRESS_CYCLES:
            self.last_progress = self.cycle
            stats = bench.stats
            self.log.info(
                "cycle %d: %d blocks, %d commits, %d redirects, %d overrides",
                self.cycle,
                stats["blocks"],
                stats["commits"],
                stats["redirects"],
                stats["overrides"],
            )

    async def run_until(self, condition, limit, what):
        """Run until the condition holds, at most limit cycles."""
        for _ in range(limit):
            if condition():
                return
            await self.run(1)
        raise CheckFailure(f"cycle {self.cycle}: no {what} within {limit} cycles")

    async def settle_memory(self, limit=MEMORY_SETTLE_CYCLES):
        """Let the demand misses and lines in flight finish, with no new demand miss raised,
        then check that every demand miss was answered."""
        bench = self.bench
        if bench.phase == RESET:
            return
        memory = bench.memory
        memory.cache.quiesce = True
        start = self.cycle
        while not memory.idle() and self.cycle - start < limit:
            await self.run(1)
        memory.cache.quiesce = False
        try:
            memory.finish(self.cycle)
        except MemoryFailure as failure:
            self.log.error("%s", failure)
            raise CheckFailure(str(failure)) from None
        self.log.info("cycle %d: cache and L2 settled after %d cycles", self.cycle, self.cycle - start)

    async def drain(self, cycles=12):
        """Stop new transfers and let every expectation settle."""
        self.bench.quiet = True
        await self.run(cycles)
        await self.settle_memory()
        self.bench.quiet = False
        bench = self.bench
        if bench.phase != RESET:
            pending = {
                "u2": bench.expected_u2,
                "u3": bench.expected_u3,
                "error": bench.expected_errors,
                "table event": bench.scoreboard.pending_events(),
            }
            for name, items in pending.items():
                if items:
                    raise CheckFailure(f"cycle {self.cycle}: {name} expectations left at the end: {items}")
            bench.check_counts(self.cycle)
        self.log.info(
            "events, model and seen: %s",
            ", ".join(
                f"{name} {bench.event_totals[counter]}/{bench.seen_totals[name]}"
                for name, counter in EVENT_COUNTERS.items()
                if bench.event_totals[counter] or bench.seen_totals[name]
            ),
        )

    def finish(self, cover=()):
        bench = self.bench
        write = self.ctrl_write
        if write is not None and (not write.done or write.slverr or write.access_cycle >= bench.ready_cycle):
            raise CheckFailure(f"{write} did not complete without error before the start")
        for line in bench.report():
            self.log.info("%s", line)
        counts = bench.coverage()
        self.log.info("cover points: %s", ", ".join(f"{name} {counts[name]}" for name in sorted(counts)))
        missing = [name for name in cover if counts[name] == 0]
        if missing:
            raise CheckFailure(f"cover points not hit: {', '.join(missing)}")
        if bench.backend.committed_blocks == 0:
            raise CheckFailure("no block committed")


def make_bench(dut, knobs=None, program=None):
    config = settings()
    program = program or load_program(config["program"])
    memory_knobs = MemoryKnobs(fetch_stall=os.environ.get("TOP_MEMORY") != "no_stall")
    bench = Bench(program, config["seed"], knobs or Knobs(), dut._log, memory_knobs)
    bench.debug = bool(os.environ.get("TOP_DEBUG"))
    dut._log.info(
        "program %s (%d instructions), seed %d, %d cycles",
        program.name,
        len(program.insts),
        config["seed"],
        config["cycles"],
    )
    return bench, config


STREAM_COVER = (
    "read_meets_write_same_row",
    "read_after_write_same_row",
    "override_after_hit",
    "override_after_miss",
    "redirect_taken",
    "redirect_replay",
    "replay_void",
    "btb_alloc_invalid",
    "bim_train_taken",
    "bim_train_not_taken",
)


@cocotb.test()
async def stream(dut):
    """Random stream with backpressure, replays and commit delays."""
    bench, config = make_bench(dut)
    harness = Harness(dut, bench)
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.drain()
    harness.finish(required(*STREAM_COVER))


@cocotb.test()
async def directed(dut):
    """Directed program with light backpressure."""
    knobs = Knobs(ready_rate=0.95, replay_rate=0.003, commit_stall_rate=0.001)
    bench, config = make_bench(dut, knobs)
    harness = Harness(dut, bench)
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.drain()
    harness.finish(required("redirect_taken"))


@cocotb.test()
async def illegal(dut):
    """Dropped redirects and commits raise errors and change nothing."""
    knobs = Knobs(illegal_redirect_rate=0.02, illegal_commit_rate=0.02, same_entry_rate=0.05)
    bench, config = make_bench(dut, knobs)
    bench.start_with_commit = True
    harness = Harness(dut, bench)
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.drain()
    harness.finish(
        required("illegal_redirect", "illegal_commit", "commit_before_start", "commit_and_redirect_same_entry")
    )


@cocotb.test()
async def queue_full(dut):
    """Redirects with the queue full, including the wait for a commit."""
    knobs = Knobs(
        ready_rate=1.0,
        ready_stall_rate=0.0,
        commit_stall_rate=0.03,
        commit_stall_cycles=(80, 200),
        replay_rate=0.02,
        redirect_delay=(0, 30),
        chase_full_rate=1.0,
        defer_while_waiting=True,
        back_to_back_rate=0.0,
    )
    bench, config = make_bench(dut, knobs)
    harness = Harness(dut, bench)
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.drain()
    harness.finish(required("redirect_queue_full"))


@cocotb.test()
async def back_to_back(dut):
    """Redirects in consecutive cycles and replays of older entries."""
    knobs = Knobs(replay_rate=0.05, back_to_back_rate=0.6, redirect_tight_rate=0.6)
    bench, config = make_bench(dut, knobs)
    harness = Harness(dut, bench)
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.drain()
    harness.finish(required("redirect_back_to_back", "replay_empty", "commit_and_redirect"))


@cocotb.test()
async def reset_traffic(dut):
    """Resets in mid-traffic, each followed by a start in the first ready cycle."""
    bench, config = make_bench(dut)
    harness = Harness(dut, bench)
    await harness.power_on()
    rng = random.Random(config["seed"])
    for _ in range(3):
        await harness.run(rng.randint(config["cycles"] // 8, config["cycles"] // 4))
        await harness.assert_reset()
        await harness.run(rng.randint(0, 3))
        await harness.release()
        await harness.run(600)
    await harness.run(config["cycles"] // 4)
    await harness.drain()
    harness.finish(required("start"))
    if bench.cover["start"] < 4:
        raise CheckFailure(f"only {bench.cover['start']} starts seen")


@cocotb.test()
async def targets(dut):
    """Throughput, bubble and redirect-latency figures against the targets."""
    knobs = Knobs(
        ready_rate=1.0,
        ready_stall_rate=0.0,
        commit_delay=(0, 2),
        commit_stall_rate=0.0,
        replay_rate=0.0,
        redirect_delay=(0, 4),
    )
    bench, config = make_bench(dut, knobs)
    harness = Harness(dut, bench)
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.drain()
    harness.finish(required())

    # Targets of the requirements
    stats = bench.stats
    log = dut._log
    taken_hits = bench.gaps["taken_hit"]
    overrides = bench.gaps["override"]
    itp_overrides = bench.gaps["itp_override"]
    latency = bench.redirect_latency
    log.info(
        "throughput: s0 fired in %d of %d cycles with room (%d blocks in %d cycles)",
        stats["blocks"],
        stats["room_cycles"],
        stats["blocks"],
        stats["cycles"],
    )
    failures = []
    if not taken_hits or max(taken_hits) > 0:
        failures.append(f"micro-BTB taken hits {len(taken_hits)}, max bubbles {max(taken_hits, default=None)} (target 0)")
    if overrides and max(overrides) > 2:
        failures.append(f"override bubbles max {max(overrides)} (target 2)")
    if itp_overrides and max(itp_overrides) > 2:
        failures.append(f"bubbles after an override by an ITP target max {max(itp_overrides)} (target 2)")
    if not latency or max(latency) > 2:
        failures.append(f"redirect to first request max {max(latency, default=None)} cycles (target 2)")
    if config["program"].startswith("random") and not overrides:
        failures.append("no override measured")
    log.info(
        "figures: micro-BTB taken hit bubbles max %s over %d, override bubbles max %s over %d "
        "(ITP targets max %s over %d), redirect latency max %s over %d",
        max(taken_hits, default="-"),
        len(taken_hits),
        max(overrides, default="-"),
        len(overrides),
        max(itp_overrides, default="-"),
        len(itp_overrides),
        max(latency, default="-"),
        len(latency),
    )
    if failures:
        raise CheckFailure("; ".join(failures))


@cocotb.test()
async def register_port(dut):
    """Reads, writes and read-backs of a read-only, a read-write, a write-one-to-clear
    and an unmapped address, under traffic."""
    bench, config = make_bench(dut)
    harness = Harness(dut, bench)
    await harness.power_on()
    await harness.run(600)

    # Address: read value, value read back after writing the pattern, error
    pattern = 0xA5A5A5A5
    expected = {
        ID_ADDR: (ID_VALUE, ID_VALUE, False),
        CTRL_ADDR: (CTRL_RESET, pattern & (CTRL_ENABLES | CTRL_PF_EN | CTRL_FREEZE), False),
        ERR_ADDR: (0, 0, False),
        0xFFC: (0, 0, True),
    }
    transfers = []
    for address in expected:
        transfers.append((address, harness.apb.read(address), harness.apb.write(address, pattern), harness.apb.read(address)))
    await harness.run_until(lambda: harness.apb.idle, 40, "end of the APB transfers")
    for address, first, write, second in transfers:
        before, after, error = expected[address]
        for transfer, data in ((first, before), (write, None), (second, after)):
            if transfer.slverr != error or (data is not None and transfer.rdata != data):
                shown = "" if data is None else f" and data {data:#010x}"
                raise CheckFailure(f"{transfer} (expected error {int(error)}{shown})")
            dut._log.info("%s", transfer)
    await harness.run(200)
    await harness.drain()
    harness.finish()


def set_part(ctrl, part, on):
    bit = 1 << PARTS.index(part)
    return ctrl | bit if on else ctrl & ~bit


ENABLE_COVER = (
    tuple(f"{part}_off_block" for part in PARTS)
    + tuple(f"{part}_on_again" for part in PARTS)
    + ("redirect_across_enable_change", "ubtb_off_override")
)

# Random programs hold calls, loops and correlated branches, so every part has work
ENABLE_COVER_RANDOM = (
    "ubtb_off_hit_masked",
    "tage_provider_masked",
    "tage_off_commit_trains_base",
    "loop_off_commit",
    "ras_off_commit",
    "itp_off_commit",
)


@cocotb.test()
async def enables(dut):
    """Each part turned off and on again at random points under traffic."""
    knobs = Knobs(replay_rate=0.01, back_to_back_rate=0.2)
    bench, config = make_bench(dut, knobs)
    harness = Harness(dut, bench)
    await harness.power_on()
    rng = random.Random(f"{config['seed']}:enables")
    cycles = config["cycles"]

    # Plan off windows per part, long ones and ones of a few cycles, free to overlap
    changes = {}
    for part in PARTS:
        for window in range(4):
            start = rng.randint(cycles // 10, cycles * 8 // 10)
            length = rng.randint(1, 4) if window == 0 else rng.randint(40, cycles // 8)
            changes.setdefault(start, []).append((part, -1))
            changes.setdefault(start + length, []).append((part, 1))

    # Write CTRL at each change, whatever is in flight
    off = {part: 0 for part in PARTS}
    ctrl = CTRL_RESET
    now = 0
    writes = 0
    for when in sorted(changes):
        await harness.run(when - now)
        now = when
        for part, step in changes[when]:
            off[part] -= step
        value = CTRL_RESET
        for part in PARTS:
            value = set_part(value, part, off[part] == 0)
        if value != ctrl:
            harness.apb.write(CTRL_ADDR, value)
            ctrl = value
            writes += 1
    await harness.run(cycles - now)
    dut._log.info("%d CTRL writes", writes)
    await harness.drain()
    extra = ENABLE_COVER_RANDOM if config["program"].startswith("random") else ()
    harness.finish(required(*ENABLE_COVER, *extra))


# Flushes tried for an indirect block in flight, and cycles waited for one before each
INDIRECT_FLUSH_TRIES = 8
INDIRECT_WAIT_CYCLES = 200

FLUSH_COVER = (
    "flush_queue_full",
    "flush_redirect_in_sweep",
    "flush_commit_in_sweep",
    "flush_commit_after_sweep",
    "flush_commit_untrained",
    "flush_ignored_busy",
    "flush_resumed",
    "flush_block_finishes_in_sweep",
)


@cocotb.test()
async def table_flush(dut):
    """Table flushes under traffic, with the queue full and commits held past the sweep."""
    knobs = Knobs(replay_rate=0.005, back_to_back_rate=0.0)
    bench, config = make_bench(dut, knobs)
    harness = Harness(dut, bench)
    await harness.power_on()
    rng = random.Random(f"{config['seed']}:flush")
    cycles = config["cycles"]
    await harness.run(cycles // 5)

    # Flush with commits flowing through the sweep
    harness.apb.write(CMD_ADDR, CMD_FLUSH)
    await harness.run(SWEEP_ROWS + rng.randint(200, 600))

    # Flush with every entry live, commits held until after the sweep and
    # redirects until the middle of it
    for _ in range(6):
        backend = bench.backend
        backend.commit_hold_until = harness.cycle + SWEEP_ROWS + rng.randint(200, 300)
        backend.redirect_hold_until = harness.cycle + rng.randint(200, 500)
        await harness.run_until(lambda: bench.bpu_seq - bench.commit_seq >= FTQ_DEPTH - 1, 150, "full queue")
        harness.apb.write(CMD_ADDR, CMD_FLUSH)
        await harness.run(SWEEP_ROWS + rng.randint(300, 600))
        if bench.cover["flush_queue_full"] and bench.cover["flush_commit_after_sweep"]:
            break

    # A second write during the sweep is ignored
    harness.apb.write(CMD_ADDR, CMD_FLUSH)
    await harness.run(rng.randint(10, SWEEP_ROWS - 10))
    harness.apb.write(CMD_ADDR, CMD_FLUSH)
    await harness.run(SWEEP_ROWS + rng.randint(200, 600))

    # Flush again with a block of an indirect slot in s1 to s3, where the case asks for it
    if "flush_indirect_in_flight" in required():
        for _ in range(INDIRECT_FLUSH_TRIES):
            if bench.cover["flush_indirect_in_flight"]:
                break
            for _ in range(INDIRECT_WAIT_CYCLES):
                if any(block.lookup and indirect_slot(block.lookup.meta.slots) is not None for block in bench.pipeline):
                    break
                await harness.run(1)
            harness.apb.write(CMD_ADDR, CMD_FLUSH)
            await harness.run(SWEEP_ROWS + rng.randint(50, 150))

    await harness.run(max(0, cycles - harness.cycle))
    await harness.drain()
    harness.finish(required(*FLUSH_COVER))
    if bench.cover["flush"] < 3:
        raise CheckFailure(f"only {bench.cover['flush']} table flushes seen")
