"""Directed and random tests of the prefetch scan."""

import cocotb

from pf_bench import PfBench, translate
from pf_model import IDX_MASK, LAST_OFFSET, MISSING, NO_XLATE, PRESENT, PTR_MASK, Entry


def lower(line):
    """Start PC of the lower chunk of a line."""
    return line << 5


def upper(line):
    """Start PC of the upper chunk of a line."""
    return (line << 5) | 0x10


async def started(dut, name, seed=1):
    bench = PfBench(dut, name, seed)
    await bench.start()
    return bench


def expect_probes(bench, since, wanted, label):
    got = bench.probed_since(since)
    bench.expect(got == wanted, f"{label}: probes {fmt(got)}, expected {fmt(wanted)}")


def fmt(probes):
    return ", ".join(f"{idx}:{line:#x}" for idx, line in probes)


@cocotb.test()
async def test_in_order_scan(dut):
    """Final entries are probed in order, one per cycle, from the cycle after their read."""
    bench = await started(dut, "in_order_scan")
    start = bench.cycle
    for i in range(10):
        bench.queue.append(Entry(lower(0x100 + i)))
    await bench.run(14)
    expect_probes(bench, start, [(i, 0x100 + i) for i in range(10)], "scan")
    cycles = [when for when, _, _ in bench.probes]
    bench.expect(cycles == list(range(start + 1, start + 11)), f"probe cycles {cycles}")
    bench.summary()


@cocotb.test()
async def test_filter(dut):
    """A line among the last eight probed is skipped until an invalidation clears them."""
    bench = await started(dut, "filter")
    start = bench.cycle
    body = [0x200, 0x201, 0x202]
    for i in range(9):
        bench.queue.append(Entry(lower(body[i % 3])))
    await bench.run(14)
    expect_probes(bench, start, [(i, body[i]) for i in range(3)], "loop body")

    # Eight other lines push the body out of the filter
    start = bench.cycle
    for i in range(8):
        bench.queue.append(Entry(lower(0x300 + i)))
    bench.queue.append(Entry(lower(body[0])))
    bench.queue.append(Entry(lower(0x307)))
    await bench.run(14)
    expect_probes(
        bench, start, [(9 + i, 0x300 + i) for i in range(8)] + [(17, body[0])], "after eight lines"
    )

    # The cycle after an invalidation every line is probed again
    bench.inval = 1
    await bench.step()
    bench.inval = 0
    start = bench.cycle
    bench.queue.append(Entry(lower(0x307)))
    bench.queue.append(Entry(lower(0x307)))
    await bench.run(6)
    expect_probes(bench, start, [(19, 0x307)], "after the invalidation")
    bench.summary()


@cocotb.test()
async def test_next_line(dut):
    """A taken 4-byte instruction at offset 15 of the upper chunk also needs the next line."""
    bench = await started(dut, "next_line")
    start = bench.cycle
    cases = [
        (Entry(upper(0x400), LAST_OFFSET, 1, 1), [0x400, 0x401]),
        (Entry(lower(0x410), LAST_OFFSET, 1, 1), [0x410]),
        (Entry(upper(0x420), LAST_OFFSET, 1, 0), [0x420]),
        (Entry(upper(0x430), LAST_OFFSET, 0, 1), [0x430]),
        (Entry(upper(0x440), LAST_OFFSET - 1, 1, 1), [0x440]),
        # The next line already probed, then the first line already probed
        (Entry(upper(0x400), LAST_OFFSET, 1, 1), []),
        (Entry(upper(0x44F), LAST_OFFSET, 1, 1), [0x44F, 0x450]),
        (Entry(upper(0x450), LAST_OFFSET, 1, 1), [0x451]),
        (Entry(upper(0x3F), LAST_OFFSET, 1, 1), [0x3F, 0x40]),
    ]
    wanted = []
    for idx, (entry, lines) in enumerate(cases):
        bench.queue.append(entry)
        wanted += [(idx, line) for line in lines]
    await bench.run(30)
    expect_probes(bench, start, wanted, "next line")
    bench.summary()


@cocotb.test()
async def test_fetch_passes(dut):
    """Fetch passing the pointer drops the scan register and moves the pointer to fetch."""
    bench = await started(dut, "fetch_passes")
    bench.ready = 0
    for i in range(12):
        bench.queue.append(Entry(lower(0x500 + i)))
    await bench.run(5)
    bench.expect(int(dut.bpu_ic_probe_valid_o.value) == 1, "no probe of entry 0 while the cache waits")
    bench.queue.fetch(6)
    await bench.step()
    bench.expect(bench.last[1].probe_valid == 0, "probe of a fetched entry")
    bench.ready = 1
    start = bench.cycle
    await bench.run(10)
    expect_probes(bench, start, [(i, 0x500 + i) for i in range(6, 12)], "after fetch")

    # Fetch one entry ahead of the final pointer, as when it takes a block in s1
    start = bench.cycle
    bench.queue.fetch(bench.queue.live() + 2)
    await bench.run(3)
    bench.queue.append(Entry(lower(0x520)))
    bench.queue.append(Entry(lower(0x521)))
    bench.queue.append(Entry(lower(0x522)))
    await bench.run(5)
    expect_probes(bench, start, [(14, 0x522)], "fetch ahead of final")
    bench.summary()


@cocotb.test()
async def test_redirect_back(dut):
    """A redirect that frees entries past the pointer moves it back to the final pointer."""
    bench = await started(dut, "redirect_back")
    for i in range(20):
        bench.queue.append(Entry(lower(0x600 + i)))
    await bench.run_until(lambda: len(bench.probes) >= 12, 40, "twelve probes")
    bench.ready = 0
    await bench.run(2)

    # Final pointer back behind the pointer, fetch still behind it
    bench.queue.final_ptr = 8
    await bench.step()
    bench.ready = 1
    start = bench.cycle
    bench.queue.append(Entry(lower(0x700)))
    bench.queue.append(Entry(lower(0x701)))
    await bench.run(6)
    expect_probes(bench, start, [(8, 0x700), (9, 0x701)], "after the final pointer moved back")

    # A redirect moves fetch and final together
    bench.queue.redirect(4)
    await bench.step()
    start = bench.cycle
    bench.queue.append(Entry(lower(0x710)))
    await bench.run(5)
    expect_probes(bench, start, [(4, 0x710)], "after the redirect")
    bench.summary()


@cocotb.test()
async def test_full_window(dut):
    """With 64 final entries ahead of fetch the pointer stays at the end of the window."""
    bench = await started(dut, "full_window")
    for i in range(64):
        bench.queue.append(Entry(lower(0x800 + i)))
    await bench.run(70)
    bench.expect(bench.queue.live() == 64, "window not full")
    bench.expect(len(bench.probes) == 64, f"{len(bench.probes)} probes over a full window")
    count = len(bench.probes)
    await bench.run(20)
    bench.expect(len(bench.probes) == count, "entries probed again with the window full")
    bench.queue.fetch(1)
    bench.queue.append(Entry(lower(0x900)))
    await bench.run(4)
    expect_probes(bench, bench.cycle - 4, [(0, 0x900)], "entry reused after the full window")
    bench.summary()


@cocotb.test()
async def test_pf_en_clear(dut):
    """With PF_EN clear nothing is probed and the pointer still follows fetch."""
    bench = await started(dut, "pf_en_clear")
    bench.pf_en = 0
    for i in range(10):
        bench.queue.append(Entry(lower(0xA00 + i)))
    await bench.run(8)
    bench.expect(not bench.probes, "probe with PF_EN clear")
    bench.queue.fetch(3)
    await bench.run(2)
    bench.pf_en = 1
    start = bench.cycle
    await bench.run(4)
    bench.expect(bench.probed_since(start)[:1] == [(3, 0xA03)], "scan does not resume at fetch")

    # Clearing it stops the next probe at once, and the probes in flight still answer
    bench.pf_en = 0
    await bench.step()
    bench.expect(bench.last[1].probe_valid == 0, "probe in the cycle PF_EN is clear")
    await bench.run(4)
    bench.expect(bench.last[1].inflight == 0, "probes still in flight")
    bench.pf_en = 1
    await bench.run(10)
    idxs = [idx for idx, _ in bench.probed_since(start)]
    bench.expect(idxs == list(range(3, 10)), f"entries probed {idxs}")
    bench.summary()


@cocotb.test()
async def test_room_low(dut):
    """No probe is valid without room in the miss queue."""
    bench = await started(dut, "room_low")
    bench.room = 0
    for i in range(6):
        bench.queue.append(Entry(lower(0xB00 + i)))
    await bench.run(6)
    bench.expect(not bench.probes, "probe without room")
    start = bench.cycle
    for _ in range(12):
        bench.room ^= 1
        await bench.step()
        bench.expect(bench.last[1].probe_valid == bench.room, "probe valid does not follow room")
    expect_probes(bench, start, [(i, 0xB00 + i) for i in range(6)], "with room")
    bench.summary()


@cocotb.test()
async def test_demand_wait(dut):
    """The queue takes room away in the cycle after a demand miss waited."""
    bench = await started(dut, "demand_wait")
    waited = False
    for i in range(40):
        bench.queue.append(Entry(lower(0xC00 + i)))
    for _ in range(200):
        if len(bench.probes) == 40:
            break
        bench.room = int(not waited)
        await bench.step()
        if waited:
            bench.expect(bench.last[1].probe_valid == 0, "probe after a demand miss waited")
        waited = bench.rng.random() < 0.4
    bench.expect(len(bench.probes) == 40 and bench.queue.live() == 40, "scan did not finish")
    bench.summary()


@cocotb.test()
async def test_inflight(dut):
    """The in-flight count and the due flag follow the accepted probes."""
    bench = await started(dut, "inflight")
    for i in range(8):
        bench.queue.append(Entry(lower(0xD00 + i)))
    await bench.step()
    pattern = [1, 1, 1, 0, 1, 0, 0, 0, 1, 1, 0, 0]
    seen = []
    for ready in pattern:
        bench.ready = ready
        await bench.step()
        seen.append((int(dut.pf_mq_inflight_o.value), int(dut.pf_mq_due_o.value)))
    accepted = [ready for ready in pattern]
    wanted = []
    for cycle in range(len(pattern)):
        one = accepted[cycle - 1] if cycle >= 1 else 0
        two = accepted[cycle - 2] if cycle >= 2 else 0
        wanted.append((one + two, two))
    bench.expect(seen == wanted, f"in flight and due {seen}, expected {wanted}")
    bench.summary()


@cocotb.test()
async def test_responses(dut):
    """Present and untranslated lines are counted, a missing line goes to the queue."""
    bench = await started(dut, "responses")
    outcomes = {}
    for i in range(12):
        line = 0xE00 + i
        outcomes[line] = (PRESENT, MISSING, NO_XLATE)[i % 3]
        bench.queue.append(Entry(lower(line)))
    bench.outcome_of = lambda line: (outcomes[line], translate(line))
    await bench.run(20)
    missing = [(i, translate(0xE00 + i)) for i in range(12) if i % 3 == 1]
    got = [(idx, pline) for _, idx, pline in bench.lines]
    bench.expect(got == missing, f"lines to the queue {got}, expected {missing}")
    bench.expect(bench.events == {"probe": 12, "present": 4, "no_xlate": 4}, f"events {bench.events}")
    bench.summary()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """A reset drops the probes in flight, and the scan starts over from entry 0."""
    bench = await started(dut, "reset_mid_traffic")
    for i in range(30):
        bench.queue.append(Entry(lower(0xF00 + i)))
    await bench.run(10)
    bench.expect(bench.last[1].inflight == 2, "no probes in flight before the reset")
    bench.queue.redirect(0)
    await bench.reset(2)
    start = bench.cycle
    bench.queue.append(Entry(lower(0xF80)))
    await bench.run(3)
    expect_probes(bench, start, [(0, 0xF80)], "first cycles after reset")
    bench.expect(all(when < start - 2 for when, _, _ in bench.lines), "line from before the reset")
    bench.summary()


@cocotb.test()
async def test_random(dut):
    """Random queue traffic, redirects, stalls, invalidations and enables against the model."""
    bench = await started(dut, "random", seed=77)
    rng = bench.rng
    queue = bench.queue
    outcomes = (PRESENT, MISSING, NO_XLATE)
    bench.outcome_of = lambda line: (outcomes[line % 3], translate(line))
    for cycle in range(20000):
        if cycle % 5000 == 4999:
            queue.redirect(0)
            await bench.reset(rng.randrange(1, 4))
        live = queue.live()
        if live < 64 and live <= 64 and rng.random() < 0.6:
            line = rng.randrange(0x40) + 0x1000 * rng.randrange(4)
            wide = rng.random() < 0.3
            start_pc = upper(line) if rng.random() < 0.5 else lower(line)
            queue.append(Entry(start_pc, LAST_OFFSET if wide else rng.randrange(16), int(wide), int(wide)))
        if rng.random() < 0.3 and live <= 64:
            queue.fetch(1)
        if rng.random() < 0.02:
            back = rng.randrange(8)
            queue.redirect(queue.fetch_ptr - back if rng.random() < 0.5 else queue.final_ptr - back)
        elif rng.random() < 0.02 and live <= 64 and live > 0:
            queue.final_ptr = (queue.final_ptr - rng.randrange(1, 3)) & PTR_MASK
        # Rewrite an entry that is not final, as s1 does
        free = (queue.final_ptr + rng.randrange(2, 60)) & IDX_MASK
        if ((free - queue.fetch_ptr) & PTR_MASK) >= queue.live():
            queue.entries[free] = Entry(rng.getrandbits(38))
        bench.ready = int(rng.random() < 0.7)
        bench.room = int(rng.random() < 0.8)
        bench.pf_en = int(rng.random() < 0.97) if bench.pf_en else int(rng.random() < 0.2)
        bench.inval = int(rng.random() < 0.01)
        await bench.step()
    bench.expect(len(bench.probes) > 2000, f"only {len(bench.probes)} probes")
    bench.summary()
