# Memory read gating, event counts of both slots and the useful-counter reset

import os
import re
from collections import Counter
from pathlib import Path

import cocotb
from cocotb.utils import get_sim_time

from model import COUNTER_NAMES, CTRL_ADDR, CTRL_RESET, FTQ_DEPTH
from model.control import CTRL_ITP_EN, CTRL_TAGE_EN
from top_backend import Knobs
from top_bench import RUN, CheckFailure
from top_cases import Harness, make_bench, required

# Prediction memories by the unit instance that holds them, and the units that an enable gates
PREDICTION_UNITS = ("btb", "bim", "tage", "itp")
UNIT_PATTERN = re.compile(r"\.u_(btb|bim|tage|itp)\b")
GATED_UNITS = ("tage", "itp")

# Cycles of each stretch with the fetch unit not ready
FULL_STRETCH = 1500

# Counters of the table events that can count both slots of one commit
SLOT_COUNTERS = ("TAGE_ALLOCS", "TAGE_ALLOC_FAILS", "USEFUL_RESETS", "LOOP_ALLOCS")
COUNTER_BASE = 0x040

# Cycles run after the useful-counter reset, and around it for the cover points
RESET_TAIL = 1500
RESET_WINDOW = 16
RESET_IN_FLIGHT = 8


class ReviewHarness(Harness):
    """The usual cycle loop, which also notes what each cycle allowed and did.

    Room is taken from the bench before its step, so it is counted from the
    pointers at the start of the cycle, as the s0 rule counts it, and it
    includes cycles whose s0 block a redirect or an override squashes.
    """

    def __init__(self, dut, bench):
        super().__init__(dut, bench)
        self.edge_cycles = {}
        self.room = set()
        self.fired = set()
        self.redirects = []
        self.resets = []
        self.live_at_reset = []
        self.double = Counter()
        self._count_double_events()

    def _count_double_events(self):
        """Counts the model's commits that raise an event for both slots."""
        model = self.bench.scoreboard.model
        commit_entry = model.commit_entry

        def counted(*args, **kwargs):
            result = commit_entry(*args, **kwargs)
            for name, count in result.events.items():
                if count >= 2:
                    self.double[name] += 1
                    self.bench.cover[f"{name}_both_slots"] += 1
            return result

        model.commit_entry = counted

    def can_fire(self):
        bench = self.bench
        if not bench.started or bench.phase != RUN or bench.sweeping:
            return False
        free = FTQ_DEPTH - (bench.bpu_seq - bench.commit_seq)
        return free >= 2 or (free >= 1 and bench.first_after_redirect)

    async def cycle_start(self):
        await super().cycle_start()
        self.edge_cycles[get_sim_time("ps")] = self.cycle

    async def cycle_end(self):
        room = self.can_fire()
        redirects = self.bench.stats["redirects"]
        resets = self.bench.scoreboard.cover["tage_useful_reset"]
        await super().cycle_end()
        if room:
            self.room.add(self.cycle)
        if self.dut.trace_s0_fire_o.value:
            self.fired.add(self.cycle)
        if self.bench.stats["redirects"] != redirects:
            self.redirects.append(self.cycle)
        if self.bench.scoreboard.cover["tage_useful_reset"] != resets:
            self.resets.append(self.cycle)
            self.live_at_reset.append(self.bench.bpu_seq - self.bench.commit_seq)


# RAM read log

def load_reads(harness):
    """Prediction memories by name with their unit, and the cycles of their reads."""
    path = Path(os.environ.get("TOP_READ_LOG", "ram_reads.log"))
    if not path.exists():
        raise CheckFailure(f"no RAM read log at {path}")
    memories = {}
    reads = {}
    for line in path.read_text().splitlines():
        fields = line.split()
        if fields[0] == "memory":
            match = UNIT_PATTERN.search(fields[1])
            if match:
                memories[fields[1]] = match.group(1)
                reads[fields[1]] = set()
        elif fields[0] == "read" and fields[2] in memories:
            edge = int(fields[1])
            cycle = harness.edge_cycles.get(edge)
            if cycle is None:
                raise CheckFailure(f"read of {fields[2]} at {edge} ps, which is no clock edge of the run")

            # The edge that takes a read closes the cycle before it
            reads[fields[2]].add(cycle - 1)
    return memories, reads


def check_reads(harness, off=None):
    """Reads in exactly the cycles with room, TAGE and ITP reads only where their enable is on.

    After the start, s0 always holds a block, so every cycle with room reads.
    The read of the last cycle is taken at an edge after the run, so that
    cycle is left out of the check for missing reads.
    """
    log = harness.log
    off = {unit: frozenset((off or {}).get(unit, ())) for unit in GATED_UNITS}
    memories, reads = load_reads(harness)
    units = Counter(memories.values())
    missing_units = [unit for unit in PREDICTION_UNITS if not units[unit]]
    if missing_units:
        raise CheckFailure(f"the read log lists no memory of {', '.join(missing_units)}")
    log.info("prediction memories: %s", ", ".join(f"{units[unit]} {unit}" for unit in PREDICTION_UNITS))

    # Count cycles without room after the start, the full stretches among them
    started = set(range(min(harness.room, default=0), harness.cycle + 1))
    no_room = started - harness.room
    log.info(
        "%d cycles with room, %d blocks fired, %d cycles without room after the start, "
        "%d with TAGE off, %d with the ITP off",
        len(harness.room),
        len(harness.fired),
        len(no_room),
        len(off["tage"]),
        len(off["itp"]),
    )
    failures = []
    for name in sorted(memories):
        unit = memories[name]
        cycles = reads[name]
        stray = sorted(cycles - harness.room)
        disabled_cycles = off.get(unit, frozenset())
        expected = harness.room - disabled_cycles
        skipped = sorted(cycle for cycle in expected - cycles if cycle < harness.cycle)
        disabled = sorted(cycles & disabled_cycles)
        log.info(
            "%s: %d reads, %d outside cycles with room, %d in cycles without room after the start",
            name,
            len(cycles),
            len(stray),
            len(cycles & no_room),
        )
        if stray:
            failures.append(f"{name} read in {len(stray)} cycles without room, first in cycle {stray[0]}")
        if skipped:
            failures.append(f"{name} not read in {len(skipped)} cycles with room, first {skipped[0]}")
        if disabled:
            failures.append(f"{name} read in {len(disabled)} s0 cycles with {unit} off, first {disabled[0]}")
    if failures:
        raise CheckFailure("memory reads: " + "; ".join(failures[:12]))


async def hold_fetch(harness, cycles):
    """Hold the fetch unit off, so the queue fills and nothing commits."""
    bench = harness.bench
    bench.fetch.stall_until = harness.cycle + cycles
    start = harness.cycle
    room_before = len(harness.room)
    await harness.run(cycles)
    full = cycles - (len(harness.room) - room_before)
    harness.log.info("cycle %d: fetch held off since cycle %d, %d cycles without room", harness.cycle, start, full)
    return full


@cocotb.test()
async def read_gating(dut):
    """Memories are read only in cycles in which a block can fire s0."""
    bench, config = make_bench(dut)
    harness = ReviewHarness(dut, bench)
    await harness.power_on()
    cycles = config["cycles"]
    full = 0
    for _ in range(2):
        await harness.run(cycles // 4)
        full += await hold_fetch(harness, FULL_STRETCH)
    await harness.run(cycles // 4)
    await harness.drain()
    harness.finish(required())
    if full < FULL_STRETCH:
        raise CheckFailure(f"only {full} cycles without room while fetch was held off")
    check_reads(harness)


@cocotb.test()
async def tage_off_reads(dut):
    """Blocks that enter s0 with TAGE off read no TAGE memory."""
    bench, config = make_bench(dut)
    harness = ReviewHarness(dut, bench)
    await harness.power_on()
    cycles = config["cycles"]

    # Turn TAGE off for a stretch that holds a full queue, then on again
    await harness.run(cycles // 4)
    off = harness.apb.write(CTRL_ADDR, CTRL_RESET & ~CTRL_TAGE_EN)
    await harness.run(cycles // 4)
    await hold_fetch(harness, FULL_STRETCH // 2)
    on = harness.apb.write(CTRL_ADDR, CTRL_RESET)
    await harness.run(cycles // 4)
    await harness.drain()
    harness.finish(required("tage_off_block", "tage_off_commit_trains_base"))
    for transfer in (off, on):
        if not transfer.done or transfer.slverr:
            raise CheckFailure(f"{transfer} did not complete without error")
    tage_off = {cycle for cycle in harness.room if not bench.enables_at(cycle).tage}
    if not tage_off:
        raise CheckFailure("no cycle had TAGE off")
    check_reads(harness, {"tage": tage_off})


@cocotb.test()
async def itp_off_reads(dut):
    """Blocks that enter s0 with the ITP off read no ITP memory, and the others read them all."""
    bench, config = make_bench(dut)
    harness = ReviewHarness(dut, bench)
    await harness.power_on()
    cycles = config["cycles"]

    # Turn the ITP off twice, once for a stretch that holds a full queue and once for a few cycles
    await harness.run(cycles // 4)
    writes = [harness.apb.write(CTRL_ADDR, CTRL_RESET & ~CTRL_ITP_EN)]
    await harness.run(cycles // 4)
    await hold_fetch(harness, FULL_STRETCH // 2)
    writes.append(harness.apb.write(CTRL_ADDR, CTRL_RESET))
    await harness.run(cycles // 8)
    writes.append(harness.apb.write(CTRL_ADDR, CTRL_RESET & ~CTRL_ITP_EN))
    writes.append(harness.apb.write(CTRL_ADDR, CTRL_RESET))
    await harness.run(cycles // 8)
    await harness.drain()
    harness.finish(required("itp_off_block", "itp_on_again"))
    for transfer in writes:
        if not transfer.done or transfer.slverr:
            raise CheckFailure(f"{transfer} did not complete without error")
    itp_off = {cycle for cycle in harness.room if not bench.enables_at(cycle).itp}
    if not itp_off:
        raise CheckFailure("no cycle had the ITP off")
    check_reads(harness, {"itp": itp_off})


# Event counts of both slots

async def read_counters(harness, names):
    """Each counter over APB, against the bench's count for the cycle of the read, with the values read."""
    agent = harness.apb
    pairs = []
    for name in names:
        number = COUNTER_NAMES.index(name)
        pairs.append((name, agent.read(COUNTER_BASE + 8 * number), agent.read(COUNTER_BASE + 8 * number + 4)))
    await harness.run_until(lambda: agent.idle, 20 * len(names), "counter reads")
    wrong = []
    values = {}
    for name, low, high in pairs:
        if low.slverr or high.slverr:
            wrong.append(f"{name} read with an error")
            continue
        value = (high.rdata << 32) | low.rdata
        values[name] = value
        expected = harness.bench.counter_value(name, low.setup_cycle)
        harness.log.info("counter %s: %d, model %d", name, value, expected)
        if value != expected:
            wrong.append(f"{name} {value}, model {expected}")
    if wrong:
        raise CheckFailure("counters over APB differ: " + "; ".join(wrong))
    return values


@cocotb.test()
async def slot_events(dut):
    """Table events that count both slots of one commit, per cycle and in the counters."""
    knobs = Knobs(ready_rate=0.95, replay_rate=0.003, commit_stall_rate=0.001)
    bench, config = make_bench(dut, knobs)
    harness = ReviewHarness(dut, bench)
    await harness.power_on()
    await harness.run(config["cycles"])
    await harness.drain()
    harness.log.info("commits with an event for both slots: %s", dict(harness.double) or "none")
    harness.finish(required())
    if os.environ.get("TOP_EVENTS") != "table":
        await read_counters(harness, SLOT_COUNTERS)


@cocotb.test()
async def useful_reset(dut):
    """Failed allocations in a burst of mispredictions reach the useful-counter reset."""
    knobs = Knobs(ready_rate=0.95, replay_rate=0.003, commit_stall_rate=0.001)
    bench, config = make_bench(dut, knobs)
    harness = ReviewHarness(dut, bench)
    await harness.power_on()

    # Run to the reset, then on while the cleared counters train again
    await harness.run_until(lambda: harness.resets, config["cycles"], "useful-counter reset")
    await harness.run(RESET_TAIL)
    await harness.drain()

    # Note what was in flight at each reset
    for cycle, live in zip(harness.resets, harness.live_at_reset):
        near = [other for other in harness.redirects if abs(other - cycle) <= RESET_WINDOW]
        harness.log.info(
            "useful-counter reset in cycle %d with %d entries live and %d redirects within %d cycles",
            cycle,
            live,
            len(near),
            RESET_WINDOW,
        )
        if near:
            bench.cover["useful_reset_near_redirect"] += 1
        if live >= RESET_IN_FLIGHT:
            bench.cover["useful_reset_blocks_in_flight"] += 1
    harness.finish(required("tage_useful_reset", "useful_reset_near_redirect", "useful_reset_blocks_in_flight"))
    if os.environ.get("TOP_EVENTS") != "table":
        await read_counters(harness, SLOT_COUNTERS)
