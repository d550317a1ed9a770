"""Directed and random tests of the miss queue."""

import cocotb

from mq_bench import MqBench, Probe
from mq_model import FILL1, FILLED, ISSUED, RETIRING, WAIT

LINE_A = 0x2_0000_1000
LINE_B = 0x2_0000_1001
LINE_C = 0x3_FFFF_FFC0
LINE_D = 0x1_2345_6789
POOL = [0x100 + n for n in range(40)]


# Shared steps
async def started(dut, name, seed):
    bench = MqBench(dut, name, seed)
    await bench.start()
    return bench


def prefetch(bench, line, idx=0):
    bench.pf.queue.append(Probe(line, idx, "missing"))


def demand(bench, line):
    bench.cache.queue.append(line)


def requests_for(bench, line):
    return [request for request in bench.requests if request[1] == line]


def refills_for(bench, line):
    return [refill for refill in bench.refills if refill[1] == line]


def entry_of(bench, line, states):
    for number, entry in enumerate(bench.model.entries):
        if entry.line == line and entry.state in states:
            return number
    return None


async def wait_state(bench, line, states, limit=60):
    await bench.run_until(lambda: entry_of(bench, line, states) is not None, limit, f"line {line:#x} in {states}")
    return entry_of(bench, line, states)


async def occupy_request(bench, line=LINE_D):
    """Hold the L2 request register with a prefetch of line so that later entries wait."""
    bench.l2.forced_ready = 0
    prefetch(bench, line, 63)
    await wait_state(bench, line, (ISSUED,))


async def answered(bench, line, limit=300):
    """Run until the demand miss of line has had its demand refill."""
    await bench.run_until(
        lambda: line not in bench.cache.outstanding and bench.cache.miss != line and line not in bench.cache.queue,
        limit,
        f"demand refill of line {line:#x}",
    )


def expect_one_request(bench, line, prefetch_hint, label):
    found = requests_for(bench, line)
    bench.expect(len(found) == 1, f"{label}: {len(found)} L2 requests for line {line:#x}, expected 1")
    bench.expect(
        found[0][3] == prefetch_hint,
        f"{label}: prefetch hint {found[0][3]}, expected {prefetch_hint}",
    )


def expect_demand_refill(bench, line, label, error=False):
    last = [refill for refill in refills_for(bench, line) if refill[2]]
    bench.expect(len(last) == 1, f"{label}: {len(last)} demand refills of line {line:#x}, expected 1")
    bench.expect(last[0][3] == error, f"{label}: demand refill error {last[0][3]}, expected {error}")


# Demand meeting a prefetch of its line
@cocotb.test()
async def test_merge_waiting(dut):
    """A demand miss merges into a waiting prefetch, which then issues as a demand."""
    bench = await started(dut, "merge_waiting", 101)
    await occupy_request(bench)
    prefetch(bench, LINE_A, 5)
    await wait_state(bench, LINE_A, (WAIT,))
    demand(bench, LINE_A)
    await bench.run_until(lambda: bench.events["demand_miss"] == 1, 20, "demand miss taken")
    await bench.run(3)
    entry = bench.model.entries[entry_of(bench, LINE_A, (WAIT,))]
    bench.expect(entry.demand, "merged entry has no demand flag")
    bench.l2.forced_ready = None
    await answered(bench, LINE_A)
    await bench.drain()
    expect_one_request(bench, LINE_A, 0, "merge_waiting")
    expect_demand_refill(bench, LINE_A, "merge_waiting")
    bench.expect(bench.events["demand_late"] == 0, "merge before issue counted as late")
    bench.summary()


@cocotb.test()
async def test_merge_issued(dut):
    """A demand miss merging into an issued prefetch counts as late and gets the refill."""
    bench = await started(dut, "merge_issued", 102)
    bench.l2.hold = True
    prefetch(bench, LINE_A, 7)
    await bench.run_until(lambda: len(requests_for(bench, LINE_A)) == 1, 30, "request for line A")
    demand(bench, LINE_A)
    await bench.run(6)
    bench.expect(bench.events["demand_late"] == 1, "late demand not counted")
    bench.l2.hold = False
    await answered(bench, LINE_A)
    await bench.drain()
    expect_one_request(bench, LINE_A, 1, "merge_issued")
    expect_demand_refill(bench, LINE_A, "merge_issued")
    bench.expect(bench.events["pf_issued"] == 1, "prefetch request not counted")
    bench.summary()


@cocotb.test()
async def test_merge_filling(dut):
    """Demand misses meeting a prefetch between its beats and with both beats buffered."""
    bench = await started(dut, "merge_filling", 103)
    for line, state in ((LINE_A, FILL1), (LINE_B, FILLED)):
        bench.cache.forced_ready = 0
        bench.l2.p_gap = 1.0 if state == FILL1 else 0.0
        prefetch(bench, line, 9)
        await wait_state(bench, line, (state,))
        demand(bench, line)
        await bench.run(4)
        bench.l2.p_gap = 0.0
        bench.cache.forced_ready = None
        await answered(bench, line)
        expect_one_request(bench, line, 1, f"merge in {state}")
        expect_demand_refill(bench, line, f"merge in {state}")
    await bench.drain()
    bench.expect(bench.events["demand_late"] == 2, f"{bench.events['demand_late']} late demands, expected 2")
    bench.summary()


@cocotb.test()
async def test_merge_retiring(dut):
    """A demand miss for a retiring line opens a new entry instead of merging."""
    bench = await started(dut, "merge_retiring", 104)
    prefetch(bench, LINE_A, 11)
    await bench.run_until(lambda: len(refills_for(bench, LINE_A)) == 1, 60, "refill of line A")
    bench.expect(entry_of(bench, LINE_A, (RETIRING,)) is not None, "line A not retiring after its last beat")
    # The cache lost the line again at once, so it misses on it while the entry retires
    bench.cache.tags.discard(LINE_A)
    demand(bench, LINE_A)
    await answered(bench, LINE_A)
    await bench.drain()
    found = requests_for(bench, LINE_A)
    bench.expect(len(found) == 2 and found[1][3] == 0, f"requests for line A {found}, expected a demand after the prefetch")
    expect_demand_refill(bench, LINE_A, "merge_retiring")
    bench.summary()


@cocotb.test()
async def test_merge_stale(dut):
    """A demand miss for a stale prefetch opens a new entry, and the stale line is dropped."""
    bench = await started(dut, "merge_stale", 105)
    bench.l2.hold = True
    prefetch(bench, LINE_A, 13)
    await bench.run_until(lambda: len(requests_for(bench, LINE_A)) == 1, 30, "request for line A")
    bench.cache.inval = True
    await bench.run_until(lambda: bench.cache.inval_cycles, 10, "invalidation taken")
    await bench.run(1)
    bench.expect(bench.model.entries[entry_of(bench, LINE_A, (ISSUED,))].stale, "issued entry not stale")
    demand(bench, LINE_A)
    await bench.run(4)
    bench.l2.hold = False
    await answered(bench, LINE_A)
    await bench.drain()
    bench.expect(len(requests_for(bench, LINE_A)) == 2, "demand for a stale line did not request it again")
    bench.expect(len(refills_for(bench, LINE_A)) == 1, "stale line reached the cache")
    bench.expect(bench.events["stale_drop"] == 1, "stale line not counted")
    expect_demand_refill(bench, LINE_A, "merge_stale")
    bench.summary()


# Probe racing an install
@cocotb.test()
async def test_probe_race(dut):
    """A probe taken up to the install cycle reports missing, and its line is dropped."""
    bench = await started(dut, "probe_race", 106)
    for offset, line in ((-2, LINE_A), (-1, LINE_B), (0, LINE_C)):
        bench.cache.forced_ready = 0
        prefetch(bench, line, 17)
        await wait_state(bench, line, (FILLED,))
        await bench.run_until(lambda: bench.model.skid and bench.model.skid[0].beat == 0, 10, "first beat at the head")
        bench.cache.forced_ready = 1
        await bench.run(1)
        bench.cache.forced_ready = 0
        # The last beat leaves in the next cycle; take the probe offset cycles before
        for cycle in (-2, -1, 0):
            if cycle == offset:
                bench.pf.queue.append(Probe(line, 18, "missing"))
            if cycle == 0:
                bench.cache.forced_ready = 1
            await bench.run(1)
            bench.cache.forced_ready = 0 if cycle < 0 else None
        await bench.run(6)
        found = requests_for(bench, line)
        bench.expect(len(found) == 1, f"probe {offset} cycles before the install requested line {line:#x} again")
    await bench.drain()
    bench.summary()


# Invalidation
@cocotb.test()
async def test_inval_waiting(dut):
    """Waiting prefetches are freed, a waiting demand stays and issues."""
    bench = await started(dut, "inval_waiting", 107)
    await occupy_request(bench)
    prefetch(bench, LINE_A, 1)
    prefetch(bench, LINE_B, 2)
    demand(bench, LINE_C)
    await wait_state(bench, LINE_C, (WAIT,))
    await wait_state(bench, LINE_B, (WAIT,))
    bench.cache.inval = True
    await bench.run_until(lambda: bench.cache.inval_cycles, 10, "invalidation taken")
    await bench.run(1)
    bench.expect(entry_of(bench, LINE_A, (WAIT,)) is None, "waiting prefetch A survived the invalidation")
    bench.expect(entry_of(bench, LINE_B, (WAIT,)) is None, "waiting prefetch B survived the invalidation")
    bench.expect(entry_of(bench, LINE_C, (WAIT,)) is not None, "waiting demand freed by the invalidation")
    bench.l2.forced_ready = None
    await answered(bench, LINE_C)
    await bench.drain()
    bench.expect(not requests_for(bench, LINE_A) and not requests_for(bench, LINE_B), "freed prefetch requested")
    bench.expect(not refills_for(bench, LINE_D), "stale line D reached the cache")
    bench.summary()


@cocotb.test()
async def test_inval_skid(dut):
    """Beats buffered before an invalidation are dropped, and a waiting first beat is withdrawn."""
    bench = await started(dut, "inval_skid", 108)
    bench.cache.forced_ready = 0
    prefetch(bench, LINE_A, 3)
    await wait_state(bench, LINE_A, (FILLED,))
    await bench.run(2)
    bench.expect(bench.last[1].refill_valid and bench.last[1].refill_beat == 0, "first beat not presented")
    bench.cache.inval = True
    await bench.step()
    bench.expect(not bench.last[1].inval_ready, "invalidation taken with a first beat presented")
    await bench.step()
    bench.expect(not bench.last[1].refill_valid, "first beat still presented after the invalidation request")
    bench.expect(bench.last[1].inval_pf, "invalidation not taken once the first beat was withdrawn")
    bench.cache.forced_ready = None
    await bench.drain()
    bench.expect(not refills_for(bench, LINE_A), "buffered line reached the cache after the invalidation")
    bench.expect(bench.events["stale_drop"] == 1, "stale line not counted")
    bench.summary()


@cocotb.test()
async def test_inval_mid_line(dut):
    """An invalidation waits until the line on the refill port ends."""
    bench = await started(dut, "inval_mid_line", 109)
    bench.cache.forced_ready = 0
    prefetch(bench, LINE_A, 3)
    await wait_state(bench, LINE_A, (FILLED,))
    await bench.run_until(lambda: bench.last[1].refill_valid, 10, "first beat")
    bench.cache.forced_ready = 1
    await bench.step()
    bench.cache.forced_ready = 0
    bench.cache.inval = True
    await bench.run(5)
    bench.expect(not bench.cache.inval_cycles, "invalidation taken mid-line")
    bench.cache.forced_ready = 1
    await bench.step()
    bench.expect(not bench.last[1].inval_ready, "invalidation taken with the last beat")
    await bench.step()
    bench.expect(bench.last[1].inval_pf, "invalidation not taken after the line ended")
    bench.cache.forced_ready = None
    await bench.drain()
    bench.expect(len(refills_for(bench, LINE_A)) == 1, "line A did not finish before the invalidation")
    bench.summary()


@cocotb.test()
async def test_inval_demand(dut):
    """A demand line issued before an invalidation is requested again and answered once."""
    bench = await started(dut, "inval_demand", 110)
    bench.l2.hold = True
    demand(bench, LINE_A)
    await bench.run_until(lambda: len(requests_for(bench, LINE_A)) == 1, 30, "request for line A")
    bench.cache.inval = True
    await bench.run_until(lambda: bench.cache.inval_cycles, 10, "invalidation taken")
    bench.l2.hold = False
    await answered(bench, LINE_A)
    await bench.drain()
    found = requests_for(bench, LINE_A)
    bench.expect(len(found) == 2 and found[1][3] == 0, f"requests for line A {found}, expected two demand requests")
    bench.expect(bench.events["stale_drop"] == 1, "stale line not counted")
    expect_demand_refill(bench, LINE_A, "inval_demand")
    bench.summary()


# Redirect release
@cocotb.test()
async def test_redirect_release(dut):
    """A redirect frees waiting prefetches of its range and keeps demand and merging entries."""
    bench = await started(dut, "redirect_release", 111)
    await occupy_request(bench)
    prefetch(bench, LINE_A, 60)
    prefetch(bench, LINE_B, 2)
    prefetch(bench, LINE_C, 10)
    await wait_state(bench, LINE_C, (WAIT,))
    bench.release = (62, 5)
    await bench.run(2)
    bench.expect(bench.events["pf_flushed"] == 1, f"{bench.events['pf_flushed']} flushed, expected 1")
    bench.expect(entry_of(bench, LINE_B, (WAIT,)) is None, "prefetch of entry 2 not freed")
    bench.expect(entry_of(bench, LINE_A, (WAIT,)) is not None, "prefetch of entry 60 freed")

    # A demand in the compare stage keeps its line
    demand(bench, LINE_A)
    bench.release = (60, 1)
    await bench.step()
    bench.expect(bench.last[0].miss_valid and bench.last[2]["miss_ready"], "demand miss not taken with the release")
    await bench.run(2)
    bench.expect(entry_of(bench, LINE_A, (WAIT,)) is not None, "line in the compare stage freed")

    # A demand merging in the write stage keeps its line
    demand(bench, LINE_C)
    await bench.step()
    bench.expect(bench.last[0].miss_valid and bench.last[2]["miss_ready"], "demand miss for line C not taken")
    bench.release = (10, 1)
    await bench.run(2)
    bench.expect(entry_of(bench, LINE_C, (WAIT,)) is not None, "line merging in the write stage freed")
    bench.expect(bench.events["pf_flushed"] == 1, "an entry with a demand counted as flushed")
    bench.l2.forced_ready = None
    await answered(bench, LINE_C)
    await bench.drain()
    bench.expect(not requests_for(bench, LINE_B), "freed prefetch requested")
    bench.summary()


# Full queue
@cocotb.test()
async def test_full_queue(dut):
    """Demand misses take every entry and then wait, prefetches leave two free."""
    bench = await started(dut, "full_queue", 112)
    bench.l2.hold = True
    for n in range(20):
        prefetch(bench, 0x4000 + n, n)
    await bench.run(60)
    busy = sum(1 for entry in bench.model.entries if entry.state != "free")
    bench.expect(busy == 14, f"prefetches hold {busy} entries, expected 14")
    bench.pf.queue.clear()
    for n in range(4):
        demand(bench, 0x5000 + n)
    await bench.run(30)
    busy = sum(1 for entry in bench.model.entries if entry.state != "free")
    bench.expect(busy == 16, f"{busy} entries busy, expected 16")
    bench.expect(bench.events["demand_miss"] == 2, f"{bench.events['demand_miss']} demand misses taken, expected 2")
    bench.expect(not bench.last[2]["miss_ready"], "demand miss ready with a full queue")
    bench.l2.hold = False
    await bench.drain()
    bench.expect(bench.events["demand_miss"] == 4, "waiting demand misses not taken after the queue drained")
    bench.summary()


@cocotb.test()
async def test_out_of_order_fills(dut):
    """Lines return in any order, each refilled with its own line and data."""
    bench = await started(dut, "out_of_order_fills", 113)
    bench.l2.latency = (1, 40)
    for n in range(12):
        prefetch(bench, 0x6000 + n, n)
    await bench.drain()
    lines = [refill[1] for refill in bench.refills]
    bench.expect(sorted(lines) == [0x6000 + n for n in range(12)], f"refilled lines {lines}")
    bench.expect(lines != sorted(lines), "lines came back in request order")
    bench.summary()


@cocotb.test()
async def test_fill_errors(dut):
    """Errors on demand and prefetch lines pass to the cache and free the entry at once."""
    bench = await started(dut, "fill_errors", 114)
    bench.l2.p_error = 1.0
    demand(bench, LINE_A)
    await answered(bench, LINE_A)
    expect_demand_refill(bench, LINE_A, "demand error", error=True)
    await bench.run(1)
    bench.expect(entry_of(bench, LINE_A, (RETIRING,)) is None, "line with an error retires")
    prefetch(bench, LINE_B, 4)
    await bench.run_until(lambda: refills_for(bench, LINE_B), 60, "refill of line B")
    bench.l2.p_error = 0.0
    # Nothing was installed, so the line is prefetched again at once
    prefetch(bench, LINE_B, 5)
    await bench.drain()
    bench.expect(len(requests_for(bench, LINE_B)) == 2, "line with an error blocked a new prefetch")
    bench.expect(bench.events["fill_error"] == 2, f"{bench.events['fill_error']} fill errors, expected 2")
    bench.summary()


@cocotb.test()
async def test_protocol_errors(dut):
    """Unknown IDs and beats out of order are taken, dropped, counted and reported."""
    bench = await started(dut, "protocol_errors", 115)
    bench.l2.hold = True
    prefetch(bench, LINE_A, 3)
    await bench.run_until(lambda: len(requests_for(bench, LINE_A)) == 1, 30, "request for line A")
    entry = requests_for(bench, LINE_A)[0][2]
    other = (entry + 5) % 16
    bad = [
        dict(id=other, data=1, last=0, error=0),
        dict(id=entry, data=2, last=1, error=0),
    ]
    bench.l2.injected.extend(bad)
    await bench.run(6)
    bench.expect(bench.events["fill_protocol_error"] == 2, "bad beats not counted")
    bench.expect(bench.events["err_reports"] == 2, "bad beats not reported")
    bench.expect(bench.model.entries[entry].state == ISSUED, "bad beat changed the entry")
    bench.l2.hold = False
    await bench.run_until(lambda: refills_for(bench, LINE_A), 60, "refill of line A")
    bench.l2.injected.append(dict(id=entry, data=3, last=1, error=0))
    await bench.run(6)
    bench.expect(bench.events["fill_protocol_error"] == 3, "beat after a last beat not counted")
    bench.expect(bench.last[2]["err"]["valid"] == 0, "report held longer than a cycle")
    await bench.drain()
    bench.summary()


# Backpressure, reset and random traffic
def random_traffic(bench, probe=0.4, miss=0.1, inval=0.0, release=0.0, error=0.0):
    bench.pf.pool = POOL
    bench.pf.p_probe = probe
    bench.cache.pool = POOL
    bench.cache.p_miss = miss
    bench.cache.p_inval = inval
    bench.p_release = release
    bench.l2.p_error = error
    bench.l2.latency = (2, 30)


async def refresh(bench, cycles, every=400):
    """Invalidate from time to time so that the pool keeps missing."""
    for _ in range(cycles // every):
        await bench.run(every)
        bench.cache.inval = True


@cocotb.test()
async def test_backpressure(dut):
    """Long refill and request stalls under mixed traffic."""
    bench = await started(dut, "backpressure", 116)
    random_traffic(bench)
    bench.cache.p_ready = 0.2
    bench.l2.p_ready = 0.3
    bench.l2.p_gap = 0.3
    await refresh(bench, 4000)
    await bench.drain()
    bench.summary()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Resets in mid-traffic, each followed by an access in the first cycle."""
    bench = await started(dut, "reset_mid_traffic", 117)
    random_traffic(bench, inval=0.01, release=0.02, error=0.05)
    bench.cache.p_ready = 0.7
    for round_number in range(8):
        await bench.run(bench.rng.randint(20, 300))
        bench.cache.tags.clear()
        await bench.reset(bench.rng.randint(1, 4))
        line = 0x7000 + round_number
        bench.cache.queue.appendleft(line)
        await bench.step()
        bench.expect(bench.last[0].miss_valid and bench.last[2]["miss_ready"], "first access after reset not taken")
        bench.expect(bench.last[2]["fill_ready"] and bench.last[2]["inval_ready"], "ports not ready after reset")
    await bench.drain()
    bench.summary()


@cocotb.test()
async def test_random(dut):
    """Seeded random traffic of every kind."""
    bench = await started(dut, "random", 118)
    random_traffic(bench, probe=0.5, miss=0.15, inval=0.005, release=0.03, error=0.03)
    bench.cache.p_ready = 0.8
    bench.l2.p_ready = 0.8
    bench.l2.p_gap = 0.1
    await refresh(bench, 12000, every=1500)
    await bench.drain()
    bench.summary()
    for name in ("demand_late", "stale_drop", "pf_flushed", "fill_error", "pf_issued"):
        bench.expect(bench.events[name] > 0, f"random traffic never produced {name}")


# Counterexamples of the protocol model
@cocotb.test()
async def test_probe_meets_stale_merge(dut):
    """A probe result meeting a W merge into an entry just made stale is dropped."""
    bench = await started(dut, "probe_meets_stale_merge", 119)
    bench.l2.forced_ready = 0
    prefetch(bench, LINE_B, 20)
    await wait_state(bench, LINE_B, (ISSUED,))

    # Probe taken at t-1, demand miss and invalidation taken at t
    bench.pf.queue.append(Probe(LINE_B, 21, "missing"))
    await bench.step()
    bench.expect(bench.pf.stages[0] is not None, "second probe of line B not taken")
    demand(bench, LINE_B)
    bench.cache.inval = True
    bench.l2.forced_ready = 1
    await bench.step()
    inp, exp, seen = bench.last
    bench.expect(inp.miss_valid and exp.miss_ready and exp.inval_pf, "demand miss and invalidation not taken together")

    # The result arrives while W merges the demand into the stale entry
    await bench.step()
    bench.expect(bench.last[0].pf_valid, "probe result not in the cycle of the merge")
    await bench.run(1)
    owners = [entry for entry in bench.model.entries if entry.line == LINE_B and entry.state != "free"]
    bench.expect(len(owners) == 1, f"{len(owners)} entries hold line B, expected 1")
    bench.l2.forced_ready = None
    await answered(bench, LINE_B)
    await bench.drain()
    found = requests_for(bench, LINE_B)
    bench.expect(len(found) == 2 and found[1][3] == 0, f"requests for line B {found}, expected the stale one and a demand")
    bench.expect(len(refills_for(bench, LINE_B)) == 1, "line B refilled more than once")
    expect_demand_refill(bench, LINE_B, "probe_meets_stale_merge")
    bench.summary()


@cocotb.test()
async def test_reissue_clears_error(dut):
    """A demand line reissued after a stale fill with an error retires after its clean fill."""
    bench = await started(dut, "reissue_clears_error", 120)
    bench.l2.hold = True
    bench.l2.error_plan.append((False, True))
    demand(bench, LINE_A)
    await bench.run_until(lambda: len(requests_for(bench, LINE_A)) == 1, 30, "request for line A")
    bench.cache.inval = True
    await bench.run_until(lambda: bench.cache.inval_cycles, 10, "invalidation taken")
    bench.cache.forced_ready = 0
    bench.l2.hold = False
    await bench.run_until(lambda: len(requests_for(bench, LINE_A)) == 2, 80, "second request for line A")
    bench.expect(bench.events["fill_error"] == 1, "error of the stale fill not counted")

    # Take the clean line, with a probe of it in the install cycle
    await wait_state(bench, LINE_A, (FILLED,))
    await bench.run_until(lambda: bench.last[1].refill_valid, 10, "first beat")
    bench.cache.forced_ready = 1
    await bench.step()
    bench.cache.forced_ready = 0
    await bench.step()
    bench.cache.forced_ready = 1
    bench.pf.queue.append(Probe(LINE_A, 22, "missing"))
    await bench.step()
    bench.cache.forced_ready = None
    bench.expect(refills_for(bench, LINE_A) and not bench.refills[-1][3], "clean line A not refilled")
    bench.expect(bench.pf.stages[0] is not None, "probe not taken in the install cycle")
    bench.expect(entry_of(bench, LINE_A, (RETIRING,)) is not None, "clean fill of line A does not retire")
    await bench.drain()
    bench.expect(len(requests_for(bench, LINE_A)) == 2, "line A requested again after its install")
    bench.summary()


@cocotb.test()
async def test_miss_withdrawn(dut):
    """The cache withdraws a waiting miss when it takes the last beat of that line."""
    bench = await started(dut, "miss_withdrawn", 121)
    bench.cache.forced_ready = 0
    prefetch(bench, LINE_A, 23)
    await wait_state(bench, LINE_A, (FILLED,))
    await bench.run_until(lambda: bench.last[1].refill_valid, 10, "first beat")
    bench.cache.forced_ready = 1
    await bench.step()
    bench.cache.forced_ready = 0

    # A probe due in two cycles holds the demand miss off for one cycle
    bench.pf.queue.append(Probe(LINE_B, 24, "present"))
    await bench.run(2)
    demand(bench, LINE_A)
    await bench.step()
    bench.expect(bench.last[0].miss_valid and not bench.last[1].miss_ready, "demand miss not waiting")
    bench.cache.forced_ready = 1
    await bench.step()
    bench.expect(not bench.last[0].miss_valid, "demand miss not withdrawn at the install")
    bench.expect(bench.last[1].refill_last, "last beat not taken with the withdrawal")
    bench.cache.forced_ready = None
    await bench.drain()
    bench.expect(bench.events["demand_miss"] == 0, "withdrawn demand miss taken")
    bench.expect(LINE_A in bench.cache.tags, "line A not installed")
    bench.summary()


@cocotb.test()
async def test_merge_holds_refill(dut):
    """A presented last beat steps aside for the cycle of a merge and returns with the demand flag."""
    bench = await started(dut, "merge_holds_refill", 122)
    bench.cache.forced_ready = 0
    prefetch(bench, LINE_C, 25)
    await wait_state(bench, LINE_C, (FILLED,))
    await bench.run_until(lambda: bench.last[1].refill_valid, 10, "first beat")
    bench.cache.forced_ready = 1
    await bench.step()
    bench.cache.forced_ready = 0
    await bench.step()
    bench.expect(bench.last[1].refill_valid and bench.last[1].refill_last, "last beat not presented")
    demand(bench, LINE_C)
    await bench.step()
    bench.expect(bench.last[2]["refill_valid"] and not bench.last[2]["refill"]["demand"], "last beat changed with the miss")
    await bench.step()
    bench.expect(not bench.last[2]["refill_valid"], "last beat presented in the cycle of the merge")
    await bench.step()
    bench.expect(bench.last[2]["refill_valid"] and bench.last[2]["refill"]["demand"], "last beat back without the demand flag")
    bench.cache.forced_ready = None
    await answered(bench, LINE_C)
    await bench.drain()
    expect_demand_refill(bench, LINE_C, "merge_holds_refill")
    bench.summary()
