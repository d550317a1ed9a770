# Instruction cache and L2 models without the simulator

import random
import sys
from collections import deque
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
for path in (HERE / "top", HERE.parent):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from top_memory import (  # noqa: E402
    MISSING,
    MQ_IDS,
    NO_XLATE,
    PAGE_LINES,
    PRESENT,
    Memory,
    MemoryDrive,
    MemoryFailure,
    MemoryKnobs,
    MemorySample,
    Tags,
    decode_fill,
    fill_data,
)
from top_signals import Request  # noqa: E402


class Log:
    def info(self, *args):
        pass


def make_memory(seed=1, **settings):
    knobs = MemoryKnobs(**settings)
    memory = Memory(random.Random(f"{seed}:cache"), random.Random(f"{seed}:l2"), knobs, Log())
    memory.released(0)
    memory.cache.width_at = lambda pc: 4
    return memory


def request(vline, end_offset=3, upper=False, taken=False):
    start_pc = (vline << 5) | (16 if upper else 0)
    return Request(0, start_pc, end_offset, taken, start_pc + 16)


class StandIn:
    """A small miss queue in place of the design: demand misses only, in order through
    a two-beat skid buffer, with stale marking on an invalidation."""

    def __init__(self, rng, faults=()):
        self.rng = rng
        self.faults = set(faults)
        self.entries = {}
        self.request = None
        self.skid = deque()
        self.mid = False
        self.inval_before = False
        self.probe_vlines = deque()
        self.probe_rate = 0.3
        self.sent_lines = []
        self.dropped = 0

    def outputs(self):
        sample = MemorySample()
        sample.miss_ready = sum(1 for entry in self.entries.values()) < MQ_IDS - 1
        if self.request is not None:
            sample.l2_req_valid = True
            sample.l2_req = self.request
        sample.fill_ready = len(self.skid) < 2
        self._drop_stale()
        head = self.skid[0] if self.skid else None
        if head is not None and not (head["beat"] == 0 and self.inval_before):
            entry = self.entries[head["id"]]
            sample.refill_valid = True
            sample.refill = (entry["line"], head["beat"], head["data"], head["last"], head["error"], entry["demand"])
        sample.inval_ready = not self.mid and not sample.refill_valid
        if self.rng.random() < self.probe_rate:
            sample.probe_valid = True
            sample.probe_vline = 0x400 + self.rng.randrange(64)
        return sample

    def _drop_stale(self):
        while self.skid and self.entries[self.skid[0]["id"]]["stale"]:
            beat = self.skid.popleft()
            if beat["last"]:
                self.dropped += 1
                self._retire(beat["id"], dropped=True)

    def _retire(self, number, dropped=False):
        entry = self.entries[number]
        if dropped and entry["demand"] and "lose_reissue" not in self.faults:
            entry.update(state="wait", stale=False)
            return
        del self.entries[number]

    def update(self, cycle, sample, drive):
        self.inval_before = drive.inval_valid
        if drive.miss_valid and sample.miss_ready:
            number = min(set(range(MQ_IDS)) - set(self.entries))
            self.entries[number] = {"line": drive.miss_pline, "demand": True, "stale": False, "state": "wait"}
        if sample.l2_req_valid and drive.l2_req_ready:
            self.request = None
        elif self.request is not None and "change_request" in self.faults:
            pline, number, prefetch = self.request
            self.request = (pline ^ 1, number, prefetch)
        if self.request is None:
            waiting = [number for number, entry in self.entries.items() if entry["state"] == "wait"]
            if waiting:
                number = waiting[0]
                self.entries[number]["state"] = "issued"
                self.request = (self.entries[number]["line"], number, False)
        if drive.fill_valid and sample.fill_ready:
            beat = 0 if self.entries.get(drive.fill_id, {}).get("state") == "issued" else 1
            if drive.fill_id in self.entries:
                self.entries[drive.fill_id]["state"] = "fill"
            self.skid.append(
                {"id": drive.fill_id, "beat": beat, "data": drive.fill_data, "last": drive.fill_last, "error": drive.fill_error}
            )
        if sample.refill_valid and drive.refill_ready:
            beat = self.skid.popleft()
            self.mid = not beat["last"]
            if beat["last"]:
                self.sent_lines.append(self.entries[beat["id"]]["line"])
                self._retire(beat["id"])
        if drive.inval_valid and sample.inval_ready and "ignore_inval" not in self.faults:
            for entry in self.entries.values():
                if entry["state"] != "wait":
                    entry["stale"] = True


def run(memory, design, cycles, rng, lines=48, start=0):
    drive = MemoryDrive()
    for cycle in range(start, start + cycles):
        sample = design.outputs()
        memory.check(cycle, sample, drive)
        if not memory.cache.fetch_waiting and not memory.cache.quiesce and rng.random() < 0.5:
            memory.cache.fetch(cycle, request(0x400 + rng.randrange(lines)))
        following = memory.plan(cycle)
        design.update(cycle, sample, drive)
        drive = following
    return start + cycles


# Data and tags

def test_fill_data_names_its_line_and_stamp():
    data = fill_data(0x3_FFFF_FFFF_FFFF, 123456, 1)
    assert data < 1 << 256
    assert decode_fill(data) == (0x3_FFFF_FFFF_FFFF, 1, 123456)
    assert decode_fill(data ^ (1 << 200)) is None
    assert fill_data(5, 7, 0) != fill_data(5, 8, 0) != fill_data(5, 7, 1)


def test_tags_replace_the_pseudo_lru_way():
    tags = Tags(64, 8)
    lines = [index * 64 for index in range(8)]
    for line in lines:
        assert tags.install(line) is None
    tags.touch(lines[0])
    evicted = tags.install(8 * 64)
    assert evicted not in (None, lines[0]) and evicted not in tags
    assert lines[0] in tags and 8 * 64 in tags and len(tags) == 8
    tags.clear()
    assert len(tags) == 0


# Probe port

def test_probe_answers_two_cycles_later_from_the_tags_of_its_cycle():
    memory = make_memory(probe_ready_rate=1.0, untranslated_pages={3})
    cache = memory.cache
    cache.tags.install(0x10)
    outcomes = {}
    drive = MemoryDrive()
    probes = {1: 0x10, 2: 0x11, 3: 3 * PAGE_LINES + 5}
    for cycle in range(8):
        sample = MemorySample()
        if cycle in probes:
            sample.probe_valid = True
            sample.probe_vline = probes[cycle]
        memory.check(cycle, sample, drive)
        drive = memory.plan(cycle)
        if drive.probe_rsp_valid:
            outcomes[cycle + 1] = (drive.probe_rsp_outcome, drive.probe_rsp_pline)
    assert outcomes == {3: (PRESENT, 0), 4: (MISSING, 0x11), 5: (NO_XLATE, 0)}


# Whole loop against the stand-in queue

def test_stand_in_runs_clean_with_errors_and_invalidations():
    rng = random.Random(5)
    memory = make_memory(error_rate=0.1, inval_rate=0.004)
    design = StandIn(random.Random(6))
    cycle = run(memory, design, 20000, rng)
    memory.cache.quiesce = True
    cycle = run(memory, design, 300, rng, start=cycle)
    assert memory.idle()
    memory.finish(cycle)
    stats = memory.cache.stats
    print(dict(stats), design.dropped)
    assert design.dropped > 0
    assert stats["demand_refills"] > 100
    assert stats["invalidations"] > 10
    assert stats["access_faults"] > 5
    assert stats["fetch_hits"] > 0 and stats["fetch_misses"] > 0
    assert stats["probe_present"] and stats["probe_missing"]
    assert memory.l2.stats["fill_lines"] == stats["demand_refills"] + design.dropped


def test_line_crossing_asks_for_both_lines():
    memory = make_memory()
    memory.cache.fetch(0, request(0x40, end_offset=15, upper=True, taken=True))
    assert memory.cache.waiting == {0x40, 0x41}
    memory.cache.width_at = lambda pc: 2
    memory.cache.fetch(1, request(0x80, end_offset=15, upper=True, taken=True))
    assert 0x81 not in memory.cache.waiting


@pytest.mark.parametrize(
    "fault, message",
    [
        ("ignore_inval", "installed after the invalidation"),
        ("lose_reissue", "has no refill|never answered"),
        ("change_request", "before it was taken"),
    ],
)
def test_stand_in_faults_are_caught(fault, message):
    rng = random.Random(7)
    memory = make_memory(inval_rate=0.01, watchdog=400)
    design = StandIn(random.Random(8), faults=[fault])
    with pytest.raises(MemoryFailure, match=message):
        cycle = run(memory, design, 20000, rng)
        memory.cache.quiesce = True
        cycle = run(memory, design, 300, rng, start=cycle)
        memory.finish(cycle)


# Refill checks on single beats

def refill_cycle(memory, cycle, beat, drive=None):
    sample = MemorySample(refill_valid=True, refill=beat)
    drive = drive or MemoryDrive(refill_ready=True)
    memory.check(cycle, sample, drive)


def beat(line, number, stamp=0, error=False, demand=False, last=None):
    return (line, number, fill_data(line, stamp, number), number == 1 if last is None else last, error, demand)


def test_refill_of_a_held_line_fails():
    memory = make_memory()
    memory.cache.tags.install(0x20)
    with pytest.raises(MemoryFailure, match="which the cache holds"):
        refill_cycle(memory, 1, beat(0x20, 0))


def test_refill_beats_out_of_order_fail():
    memory = make_memory()
    with pytest.raises(MemoryFailure, match="while no line is mid-way"):
        refill_cycle(memory, 1, beat(0x20, 1))
    memory = make_memory()
    refill_cycle(memory, 1, beat(0x20, 0))
    with pytest.raises(MemoryFailure, match="while line 0x20 waits"):
        refill_cycle(memory, 2, beat(0x21, 0))
    memory = make_memory()
    with pytest.raises(MemoryFailure, match="last flag set"):
        refill_cycle(memory, 1, beat(0x20, 0, last=True))
    memory = make_memory()
    with pytest.raises(MemoryFailure, match="data of line 0x21"):
        refill_cycle(memory, 1, (0x20, 0, fill_data(0x21, 0, 0), False, False, False))


def test_refill_payload_change_while_held_fails():
    memory = make_memory()
    refill_cycle(memory, 1, beat(0x20, 0), MemoryDrive(refill_ready=False))
    with pytest.raises(MemoryFailure, match="changed while held"):
        refill_cycle(memory, 2, beat(0x20, 0, stamp=1))


def test_error_line_is_not_installed_and_demand_answers_once():
    memory = make_memory()
    cache = memory.cache
    cache.fetch(0, request(0x20))
    memory.plan(0)
    memory.check(1, MemorySample(miss_ready=True), MemoryDrive(miss_valid=True, miss_pline=0x20))
    refill_cycle(memory, 2, beat(0x20, 0, stamp=1, demand=True, error=True))
    refill_cycle(memory, 3, beat(0x20, 1, stamp=1, demand=True))
    assert 0x20 not in cache.tags and not cache.fetch_waiting and cache.stats["access_faults"] == 1
    refill_cycle(memory, 4, beat(0x20, 0, stamp=2, demand=True))
    with pytest.raises(MemoryFailure, match="no demand miss outstanding"):
        refill_cycle(memory, 5, beat(0x20, 1, stamp=2, demand=True))


def test_waiting_miss_is_withdrawn_while_its_line_is_mid_way():
    memory = make_memory(refill_ready_rate=1.0)
    cache = memory.cache
    cache.fetch(0, request(0x30))
    memory.check(0, MemorySample(), MemoryDrive())
    drive = memory.plan(0)
    assert drive.miss_valid and drive.miss_pline == 0x30
    refill_cycle(memory, 1, beat(0x30, 0, stamp=1), drive)
    drive = memory.plan(1)
    assert not drive.miss_valid and drive.refill_ready
    assert cache.stats["miss_withdrawn_mid_line"] == 1
    refill_cycle(memory, 2, beat(0x30, 1, stamp=1), drive)
    assert 0x30 in cache.tags and not cache.fetch_waiting


def test_watchdog_catches_a_miss_never_answered():
    memory = make_memory(watchdog=50)
    memory.cache.fetch(0, request(0x30))
    drive = memory.plan(0)
    memory.check(1, MemorySample(miss_ready=True), drive)
    with pytest.raises(MemoryFailure, match="has no refill"):
        for cycle in range(2, 60):
            memory.check(cycle, MemorySample(), memory.plan(cycle - 1))


# L2

def test_l2_answers_each_request_with_two_back_to_back_beats():
    memory = make_memory(l2_ready_rate=1.0, line_gap_rate=0.5, beat_gap_rate=0.0)
    l2 = memory.l2
    drive = MemoryDrive(l2_req_ready=True)
    requests = {0: (0x100, 3, True), 1: (0x200, 4, False), 2: (0x300, 5, True)}
    beats = []
    for cycle in range(120):
        sample = MemorySample(fill_ready=True)
        if cycle in requests:
            sample.l2_req_valid = True
            sample.l2_req = requests[cycle]
        memory.check(cycle, sample, drive)
        if drive.fill_valid:
            beats.append((cycle, drive.fill_id, decode_fill(drive.fill_data), drive.fill_last))
        drive = memory.plan(cycle)
    assert len(beats) == 6
    for first, second in zip(beats[::2], beats[1::2]):
        assert first[1] == second[1] and second[0] == first[0] + 1
        assert not first[3] and second[3]
        stamp = first[2][2]
        assert 20 <= first[0] - stamp <= 41 and requests[stamp][1] == first[1]
    assert l2.idle()


def test_l2_refuses_a_reused_id_and_drops_everything_on_reset():
    memory = make_memory(l2_ready_rate=1.0)
    drive = MemoryDrive(l2_req_ready=True)
    memory.check(0, MemorySample(l2_req_valid=True, l2_req=(0x100, 3, True)), drive)
    with pytest.raises(MemoryFailure, match="still outstanding"):
        memory.check(1, MemorySample(l2_req_valid=True, l2_req=(0x200, 3, True)), drive)
    memory.reset(2)
    assert memory.l2.idle() and memory.cache.idle()


def test_l2_fault_beats_carry_an_idle_id():
    memory = make_memory(l2_ready_rate=1.0, line_gap_rate=0.0)
    memory.l2.inject_fault("orphan")
    drive = memory.plan(0)
    assert drive.fill_valid and drive.fill_last and not drive.l2_req_ready
    memory.check(1, MemorySample(fill_ready=True), drive)
    assert memory.l2.fault_log == [(1, "orphan", drive.fill_id)]
