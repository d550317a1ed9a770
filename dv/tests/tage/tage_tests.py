"""TAGE unit tests: every s2 output and event pulse against the model."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from model.defs import CfiKind, Slot
from model.history import FOLD_BITS, TAGE_TABLES
from model.tage import S2_BITS
from tage_bench import CLOCK_NS, SWEEP_ROWS, Mismatch, TageBench
from tage_streams import (
    EMPTY,
    Adversary,
    Bias,
    ContextStream,
    PeriodicStream,
    ProgramStream,
    ScriptStream,
    SecondSlotStream,
    TripleStream,
)
from tage_types import UPDATE_BITS

PERIODIC_TABLE = 2  # T3, whose tag fold of width 10 a TTN pattern cancels
FOLDS_BITS = TAGE_TABLES * FOLD_BITS


# Clock, reset and sweep

def drive(dut, values):
    dut.pred_tage_s0_read_i.value = values.s0_read
    dut.pred_tage_s0_pc_i.value = values.s0_pc
    dut.hist_tage_s0_folds_i.value = values.s0_folds
    dut.pred_tage_s1_bim_taken_i.value = values.s1_bim
    dut.ftq_tage_u1_i.value = values.u1


def read_int(handle):
    value = handle.value
    if not value.is_resolvable:
        raise Mismatch(f"{handle._name} is {value}")
    return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)


def sample_s2(dut):
    return read_int(dut.tage_pred_s2_o)


async def settled_events(dut):
    """The event pulses under this cycle's inputs, as the next clock edge takes them.

    They are read after the drive because sweep_busy_i gates u2 without a flop,
    so a pulse read before it is raised is one that the first sweep cycle drops.
    """
    await ReadOnly()
    return tuple(read_int(handle) for handle in (dut.tage_alloc_o, dut.tage_alloc_fail_o, dut.tage_useful_reset_o))


async def run(bench, cycles, stop=None):
    """Cycles of sample, model step and drive; stop ends early when it returns true."""
    dut = bench.dut
    for _ in range(cycles):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        seen_s2 = sample_s2(dut)
        await FallingEdge(dut.clk_i)
        bench.compare_s2(seen_s2)
        drive(dut, bench.step())
        bench.compare_events(await settled_events(dut))
        if stop is not None and stop():
            return


async def sweep(bench):
    """The initialization sweep that follows every reset, then one quiet cycle."""
    dut = bench.dut
    bench.active = False
    for row in range(SWEEP_ROWS):
        await FallingEdge(dut.clk_i)
        dut.sweep_busy_i.value = 1
        dut.sweep_row_i.value = row
        drive(dut, bench.step())

        # Check that the events stay low through the sweep
        seen_events = await settled_events(dut)
        if any(seen_events):
            raise Mismatch(f"event pulse {seen_events} in sweep row {row}")
    await FallingEdge(dut.clk_i)
    dut.sweep_busy_i.value = 0
    dut.sweep_row_i.value = 0
    drive(dut, bench.step())
    bench.reset_model()
    bench.active = True


async def start(dut, seed, stream, **options):
    # The packing here must match the ports as the package declares them
    widths = {
        "ftq_tage_u1_i": UPDATE_BITS,
        "tage_pred_s2_o": S2_BITS,
        "hist_tage_s0_folds_i": FOLDS_BITS,
        "pred_tage_s0_pc_i": 38,
    }
    for name, width in widths.items():
        seen = len(getattr(dut, name))
        assert seen == width, f"{name} is {seen} bits, the bench packs {width}"

    bench = TageBench(dut, seed, stream, **options)
    dut.rst_ni.value = 0
    dut.sweep_busy_i.value = 0
    dut.sweep_row_i.value = 0
    bench.active = False
    drive(dut, bench.step())
    Clock(dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)
    for _ in range(4):
        await FallingEdge(dut.clk_i)
        drive(dut, bench.step())
    dut.rst_ni.value = 1
    for _ in range(2):
        await FallingEdge(dut.clk_i)
        drive(dut, bench.step())
    dut._log.info("reset released, sweeping %d rows", SWEEP_ROWS)
    await sweep(bench)
    return bench


async def flush(bench):
    """A table flush in mid-traffic. The sweep starts with blocks in s1 and s2 and
    commits in u1 to u3. The blocks finish from the old tables and are compared.
    Commits go on with training off early in the sweep, then pause so that some
    are left for after it."""
    dut = bench.dut
    bench.start_flush()
    dut._log.info("table flush at bench cycle %d, %d blocks queued", bench.cycle, len(bench.queue))
    for row in range(SWEEP_ROWS):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        seen_s2 = sample_s2(dut)
        await FallingEdge(dut.clk_i)
        bench.compare_s2(seen_s2)
        bench.pause_commits = row >= 8
        dut.sweep_busy_i.value = 1
        dut.sweep_row_i.value = row
        drive(dut, bench.step())
        bench.compare_events(await settled_events(dut))
    await FallingEdge(dut.clk_i)
    dut.sweep_busy_i.value = 0
    dut.sweep_row_i.value = 0
    bench.flush_model()
    bench.pause_commits = False
    bench.active = True
    drive(dut, bench.step())
    bench.compare_events(await settled_events(dut))
    bench.cover["flushes"] += 1
    bench.cover["queued_after_flush"] += len(bench.queue)


async def reset_in_traffic(bench):
    """Asserts reset at a random point inside a cycle, then sweeps again."""
    dut = bench.dut
    await RisingEdge(dut.clk_i)
    await Timer(bench.rng.randrange(1, CLOCK_NS * 1000), unit="ps")
    dut.rst_ni.value = 0
    dut._log.info("reset asserted in traffic at bench cycle %d", bench.cycle)
    bench.reset_model()
    bench.active = False
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        drive(dut, bench.step())
    dut.rst_ni.value = 1
    for _ in range(2):
        await FallingEdge(dut.clk_i)
        drive(dut, bench.step())
    await sweep(bench)


def report(dut, bench, label):
    dut._log.info("%s: %s", label, bench.summary())


def require(bench, **minimums):
    short = {name: (bench.cover[name], least) for name, least in minimums.items() if bench.cover[name] < least}
    assert not short, f"stimulus fell short of its cover points (seen, needed): {short}"


# Tests

@cocotb.test()
async def test_directed_training(dut):
    """One block at a time, each commit done before the next lookup: every training rule in turn."""
    pc_a = 0x12345678
    pc_b = 0x2345_6781
    slot_a = (Slot(True, pc_a & 0xF, CfiKind.COND, False, 0x100, 0), EMPTY)
    slots_b = (Slot(True, 2, CfiKind.COND, False, 0x200, 1), Slot(True, 9, CfiKind.COND, True, 0x300, 2))
    base_not_taken = (False, False)
    steps = [
        # A misprediction from the base allocates, then the weak entry meets the alternate-use counter
        (pc_a, slot_a, (True, None), base_not_taken),
        (pc_a, slot_a, (True, None), base_not_taken),
        (pc_a, slot_a, (True, None), base_not_taken),
        (pc_a, slot_a, (False, None), base_not_taken),
        (pc_a, slot_a, (False, None), base_not_taken),
        (pc_a, slot_a, (True, None), base_not_taken),
        (pc_a, slot_a, (True, None), base_not_taken),
        # Two slots in one block train together and merge their row writes
        (pc_b, slots_b, (False, True), base_not_taken),
        (pc_b, slots_b, (False, True), base_not_taken),
        (pc_b, slots_b, (True, None), base_not_taken),
        (pc_b, slots_b, (False, False), (True, True)),
        (pc_b, slots_b, (False, True), (True, True)),
        (pc_a, slot_a, (True, None), base_not_taken),
    ]
    stream = ScriptStream(steps)
    bench = await start(dut, 1, stream, latency=(6, 6), commit_rate=1.0)
    await run(bench, len(stream.steps) + 20)
    report(dut, bench, "directed training")
    assert stream.done()
    require(bench, compared=len(steps), commits=len(steps), alloc=4)


async def random_stream(dut, seed):
    bench = await start(dut, seed, ProgramStream(random.Random(seed)), latency=(6, 30))
    bench.idle_rate = 0.05
    await run(bench, 3000)
    report(dut, bench, f"random stream seed {seed}, first half")
    bench.latency = (6, 8)
    bench.commit_rate = 1.0
    await run(bench, 3000)
    report(dut, bench, f"random stream seed {seed}")
    require(bench, compared=5000, alloc=200, provider_t1=100, provider_t2=100, provider_t3=1,
            alt_prediction_used=10, read_row_in_write_cycle=10, back_to_back_same_row=5)


@cocotb.test()
async def test_random_stream_a(dut):
    """Random control-flow graph, random commit delays, wrong-path lookups."""
    await random_stream(dut, 11)


@cocotb.test()
async def test_random_stream_b(dut):
    """Second seed of the random stream."""
    await random_stream(dut, 12)


@cocotb.test()
async def test_random_stream_c(dut):
    """Third seed of the random stream."""
    await random_stream(dut, 13)


@cocotb.test()
async def test_periodic_fold_zero(dut):
    """A TTN history folds to zero at T3's tag width while the other folds stay live."""
    bench = await start(dut, 21, PeriodicStream(random.Random(21)), latency=(6, 12))
    zero_folds = []
    warm = bench.cycle + 40

    def watch(block):
        if block.s0_cycle > warm:
            zero_folds.append(block.folds.tables[PERIODIC_TABLE].tag == 0)

    bench.on_resolve = watch
    await run(bench, 6000)
    report(dut, bench, "periodic pattern")
    assert zero_folds and all(zero_folds), "the pattern did not fold to zero at T3's tag width"
    require(bench, compared=5900, provider_t3=500)


@cocotb.test()
async def test_useful_reset_in_burst(dut):
    """Aliasing contexts fill the useful counters, then every commit mispredicts until the reset."""
    rng = random.Random(31)
    stream = ContextStream(
        rng, count=8, histories=1, alias=True, bim="wrong",
        rule_maker=lambda: Adversary(Bias(rng, float(rng.random() < 0.5))),
    )
    bench = await start(dut, 31, stream, latency=(6, 8), commit_rate=1.0)

    # Build up useful entries until the failed-allocation counter is close to its limit
    await run(bench, 8000, stop=lambda: bench.tage.fail_ctr >= 250)
    dut._log.info("failed-allocation counter at %d after %d cycles", bench.tage.fail_ctr, bench.cycle)
    assert bench.tage.fail_ctr >= 250, "build-up did not bring the failed-allocation counter near 255"
    resets_before = bench.cover["useful_reset"]

    # Misprediction burst with a commit every cycle
    for rule in stream.rules():
        rule.enabled = True
    burst_start = bench.cover["commits"]
    await run(bench, 3000, stop=lambda: bench.cover["useful_reset"] > resets_before)
    burst_commits = bench.cover["commits"] - burst_start
    assert bench.cover["useful_reset"] > resets_before, "no useful-counter reset in the burst"
    dut._log.info("useful-counter reset after %d burst commits", burst_commits)
    assert burst_commits >= 5

    # Keep mispredicting across the reset, then let the contexts relearn
    await run(bench, 40)
    for rule in stream.rules():
        rule.enabled = False
    await run(bench, 1500)
    report(dut, bench, "useful reset in a burst")
    require(bench, useful_reset=1, alloc_fail=255, back_to_back_same_row=100)


@cocotb.test()
async def test_useful_reset_second_slot(dut):
    """Only second slots fail to allocate, so the failed-allocation counter reaches its limit on a
    slot 1 failure and that slot raises the useful-counter reset."""
    stream = SecondSlotStream(random.Random(33))
    bench = await start(dut, 33, stream, latency=(6, 8), commit_rate=1.0)
    for _ in range(8):
        await run(bench, 2500, stop=lambda: bench.cover["useful_reset_slot1"] > 0)
        dut._log.info("after %d cycles: failed-allocation counter %d, %s",
                      bench.cycle, bench.tage.fail_ctr, bench.summary())
        if bench.cover["useful_reset_slot1"]:
            break
    assert bench.cover["useful_reset_slot1"], "no useful-counter reset raised by slot 1"

    # Keep training after the reset, so that allocations show the cleared counters
    await run(bench, 1000)
    report(dut, bench, "useful reset from the second slot")
    require(bench, useful_reset_slot1=1, alloc_fail=255, alloc=100)


@cocotb.test()
async def test_commit_meets_lookup(dut):
    """Commits write rows in the cycle they are looked up, one cycle before and one after."""
    rng = random.Random(41)
    stream = ContextStream(rng, count=5, histories=2, alias=False, order="cycle")
    pool = list(stream.contexts)
    bench = await start(dut, 41, stream, commit_rate=1.0)

    # A loop of period blocks brings each context back period cycles later
    for period in (6, 7, 8, 9, 10):
        stream.contexts = pool[:period]
        for latency in (6, 7, 8):
            bench.latency = (latency, latency)
            await run(bench, 300)
        dut._log.info("period %d: %s", period, bench.summary())

    # Aliasing contexts for consecutive commits to one row
    alias = ContextStream(rng, count=6, histories=1, alias=True, order="cycle")
    bench.stream = alias
    for latency in (6, 7, 8, 9):
        bench.latency = (latency, latency)
        await run(bench, 400)
    report(dut, bench, "commit meets lookup")
    require(bench, read_row_in_write_cycle_changed=50, read_row_after_write_cycle=100,
            back_to_back_same_row=200, alt_ctr_write_at_s1=20)


@cocotb.test()
async def test_correlated_triples(dut):
    """Third branch a function of the first two, at distances that need the longer tables."""
    stream = TripleStream(random.Random(51), groups=6)
    bench = await start(dut, 51, stream)
    third = {"seen": 0, "tage": 0, "base": 0}
    warm = bench.cycle + 4000

    def score(block):
        if block.spec.label == "third" and block.s0_cycle > warm:
            third["seen"] += 1
            third["tage"] += block.pred.taken[0] == block.directions[0]
            third["base"] += block.bim_taken[0] == block.directions[0]

    bench.on_resolve = score
    await run(bench, 8000)
    report(dut, bench, "correlated triples")
    dut._log.info("third branches after warm-up: %s", third)
    require(bench, compared=7900, provider_t3=50)
    # The stimulus is only worth its cycles if the tagged tables learn the correlation
    assert third["seen"] > 50
    assert third["tage"] >= third["base"] + third["seen"] // 10, third


@cocotb.test()
async def test_allocation_invariant(dut):
    """Allocations skip useful entries; every context is probed after each phase."""
    rng = random.Random(61)
    stream = ContextStream(
        rng, count=12, histories=2, alias=True, order="random", bim="wrong",
        rule_maker=lambda: Bias(rng, rng.choice((0.0, 1.0, 0.8))),
    )
    bench = await start(dut, 61, stream, latency=(6, 20))
    for phase in range(4):
        await run(bench, 1200)

        # Probe every context with commits held, so each entry's state shows at s2
        bench.pause_commits = True
        stream.order = "cycle"
        await run(bench, len(stream.contexts) + 4)
        stream.order = "random"
        bench.pause_commits = False
        dut._log.info("phase %d: %s", phase, bench.summary())
    report(dut, bench, "allocation invariant")
    require(bench, alloc_past_useful=20, alloc_fail=50, alloc_second=50)


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset at a random point in traffic, twice, with a lookup in the first cycle after each sweep."""
    seed = 71
    bench = await start(dut, seed, ProgramStream(random.Random(seed)), latency=(6, 12))
    for round_number in range(3):
        await run(bench, 1500)
        report(dut, bench, f"round {round_number}")
        if round_number < 2:
            await reset_in_traffic(bench)
            compared = bench.cover["compared"]
            await run(bench, 3)
            assert bench.cover["compared"] == compared + 1, "the first block after the sweep was not compared"
    require(bench, compared=4000, alloc=100)



@cocotb.test()
async def test_alloc_both_slots(dut):
    """One commit mispredicts both slots from the base, so both allocate and the count is 2."""
    pc_b = 0x2345_6781
    slots_b = (Slot(True, 2, CfiKind.COND, False, 0x200, 1), Slot(True, 9, CfiKind.COND, True, 0x300, 2))
    pc_c = 0x3456_7812
    slots_c = (Slot(True, 4, CfiKind.COND, False, 0x400, 0), Slot(True, 12, CfiKind.COND, False, 0x500, 3))
    steps = [
        (pc_b, slots_b, (False, False), (True, True)),
        (pc_c, slots_c, (True, None), (False, False)),
        (pc_c, slots_c, (False, True), (True, False)),
        (pc_b, slots_b, (False, False), (True, True)),
    ]
    stream = ScriptStream(steps)
    bench = await start(dut, 81, stream, latency=(6, 6), commit_rate=1.0)
    await run(bench, len(stream.steps) + 20)
    report(dut, bench, "allocation for both slots")
    assert stream.done()
    require(bench, compared=len(steps), commits=len(steps), alloc_both_slots=2)


@cocotb.test()
async def test_disabled_and_untrained(dut):
    """Blocks with TAGE disabled are not read and train nothing, and commits with
    training off change nothing, the LFSR included."""
    seed = 91
    bench = await start(dut, seed, ProgramStream(random.Random(seed)), latency=(6, 20))
    bench.idle_rate = 0.05
    await run(bench, 1000)
    bench.disable_rate = 0.3
    bench.untrain_rate = 0.2
    await run(bench, 4000)
    report(dut, bench, "TAGE disabled and training off")
    require(bench, compared=3000, alloc=200, alloc_second=20, tage_disabled_blocks=500,
            tage_disabled_commits=300, untrained_commits=300)


@cocotb.test()
async def test_table_flush(dut):
    """Table flushes in mid-traffic leave the tables as after reset but keep the LFSR."""
    seed = 101
    bench = await start(dut, seed, ProgramStream(random.Random(seed)), latency=(6, 16))
    for round_number in range(3):
        await run(bench, 1500)
        report(dut, bench, f"round {round_number}")
        second_before = bench.cover["alloc_second"]
        await flush(bench)
        compared = bench.cover["compared"]
        await run(bench, 3)
        assert bench.cover["compared"] > compared, "no block compared right after the sweep"
        await run(bench, 1500)
        assert bench.cover["alloc_second"] > second_before, "no LFSR-chosen allocation after the flush"
    require(bench, flushes=3, queued_after_flush=3, untrained_commits=10, compared=7000, alloc=300)
