"""Cycle-by-cycle testbench of dbp_mq against the reference."""

import random
from collections import Counter, deque

from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from mq_model import EVENT_NAMES, Inputs, MqModel
from mq_types import (
    EVENTS,
    FILL_ERR,
    L2_FILL,
    L2_REQ,
    LINE_MASK,
    PF_LINE,
    REFILL,
    RELEASE,
    check_widths,
)

CLOCK_NS = 10
PROGRESS_CYCLES = 2000


class Mismatch(AssertionError):
    pass


class Probe:
    def __init__(self, line, idx, outcome=None):
        self.line = line
        self.idx = idx
        # None asks the cache's tags, as they stand in the cycle the probe is taken
        self.outcome = outcome


class PrefetchAgent:
    """Stands in for the prefetch scan: probes taken with room, answered two cycles later."""

    def __init__(self, rng):
        self.rng = rng
        self.queue = deque()
        self.stages = [None, None]
        self.p_probe = 0.0
        self.p_accept = 1.0
        self.pool = []
        self.taken = 0

    def reset(self):
        self.queue.clear()
        self.stages = [None, None]

    def inflight(self):
        return sum(1 for stage in self.stages if stage is not None)

    def due(self):
        return self.stages[1]

    def want(self):
        if self.queue:
            return self.queue[0]
        if self.pool and self.rng.random() < self.p_probe:
            self.queue.append(Probe(self.rng.choice(self.pool), self.rng.getrandbits(6)))
            return self.queue[0]
        return None

    def advance(self, accepted):
        self.stages = [accepted, self.stages[0]]


class CacheAgent:
    """Instruction cache: tags, demand misses, refill ready and invalidations."""

    def __init__(self, rng):
        self.rng = rng
        self.tags = set()
        self.pool = []
        self.p_miss = 0.0
        self.p_ready = 1.0
        self.p_inval = 0.0
        self.miss = None
        self.queue = deque()
        self.outstanding = {}
        self.inval = False
        self.beat0_error = None
        self.forced_ready = None
        self.answers = []
        self.installs = []
        self.inval_cycles = []

    def reset(self):
        self.miss = None
        self.queue.clear()
        self.outstanding.clear()
        self.inval = False
        self.beat0_error = None

    def pick_miss(self):
        if self.miss is not None:
            return
        if self.queue:
            self.miss = self.queue.popleft()
            return
        if not self.pool or self.rng.random() >= self.p_miss:
            return
        line = self.rng.choice(self.pool)
        if line not in self.tags and line not in self.outstanding:
            self.miss = line

    def ready(self):
        if self.forced_ready is not None:
            return self.forced_ready
        return int(self.rng.random() < self.p_ready)


class L2Agent:
    """L2 with random latency, out-of-order lines across IDs and random errors."""

    def __init__(self, rng):
        self.rng = rng
        self.p_ready = 1.0
        self.p_error = 0.0
        self.p_gap = 0.0
        self.latency = (3, 12)
        self.hold = False
        self.forced_ready = None
        self.pending = []
        self.current = None
        self.serial = 0
        self.taken = {}
        self.injected = deque()
        self.error_plan = deque()

    def reset(self):
        self.pending = []
        self.current = None
        self.injected.clear()

    def ready(self):
        if self.forced_ready is not None:
            return self.forced_ready
        return int(self.rng.random() < self.p_ready)

    def accept(self, presented, cycle, req):
        self.serial += 1
        self.taken[self.serial] = (presented, req["pline"])
        low, high = self.latency
        due = cycle + self.rng.randint(low, high)
        errors = [self.rng.random() < self.p_error, self.rng.random() < self.p_error]
        if self.error_plan:
            errors = list(self.error_plan.popleft())
        self.pending.append(dict(id=req["id"], line=req["pline"], serial=self.serial, due=due, errors=errors))

    def data(self, serial, line, beat):
        return ((line & LINE_MASK) << 64) | (serial << 8) | (beat << 4) | 0x5

    def offer(self, cycle):
        """The beat presented this cycle, or None."""
        if self.injected:
            return self.injected[0]
        if self.current is None:
            if self.hold:
                return None
            ready = [item for item in self.pending if item["due"] <= cycle]
            if not ready:
                return None
            item = self.rng.choice(ready)
            self.pending.remove(item)
            self.current = dict(item, beat=0)
        if self.current["beat"] == 1 and self.rng.random() < self.p_gap:
            return None
        item = self.current
        beat = item["beat"]
        return dict(
            id=item["id"],
            data=self.data(item["serial"], item["line"], beat),
            last=beat,
            error=int(item["errors"][beat]),
        )

    def taken_beat(self):
        if self.injected:
            self.injected.popleft()
            return
        if self.current["beat"] == 0:
            self.current["beat"] = 1
        else:
            self.current = None


class MqBench:
    def __init__(self, dut, name, seed, entries=16):
        check_widths(dut)
        self.dut = dut
        self.name = name
        self.seed = seed
        self.log = dut._log
        self.rng = random.Random(seed)
        self.noise = random.Random(seed ^ 0x5EED)
        self.model = MqModel(entries=entries)
        self.pf = PrefetchAgent(self.rng)
        self.cache = CacheAgent(self.rng)
        self.l2 = L2Agent(self.rng)
        self.p_release = 0.0
        self.release = None
        self.cycle = 0
        self.rst_n = 0
        self.stats = Counter()
        self.events = Counter()
        self.requests = []
        self.refills = []
        self.history = deque(maxlen=8)
        self.last = None
        self.next_progress = PROGRESS_CYCLES
        self.last_inval = -1
        self.req_since = None

    # Clock and reset
    async def start(self):
        self.log.info("%s: seed %d, clock %d ns", self.name, self.seed, CLOCK_NS)
        self.drive(Inputs(rst_n=1))
        Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start(start_high=False)
        # Give reset an edge to act on before the first clock edge, because the flops start random
        await Timer(1, unit="ns")
        self.dut.rst_ni.value = 0
        await self.reset(3)

    async def reset(self, cycles=3):
        self.log.info("%s: cycle %d, reset for %d cycles", self.name, self.cycle, cycles)
        self.rst_n = 0
        self.pf.reset()
        self.cache.reset()
        self.l2.reset()
        self.release = None
        self.req_since = None
        await self.run(cycles)
        self.rst_n = 1
        self.log.info("%s: cycle %d, reset released", self.name, self.cycle)

    # Stimulus of one cycle
    def compose(self):
        model = self.model
        inp = Inputs(rst_n=self.rst_n)
        if not self.rst_n:
            # Random requests in reset must all be refused
            inp.miss_valid = self.noise.getrandbits(1)
            inp.miss_line = self.noise.getrandbits(50)
            inp.fill_valid = self.noise.getrandbits(1)
            inp.fill_id = self.noise.getrandbits(4)
            inp.fill_last = self.noise.getrandbits(1)
            inp.inval_valid = self.noise.getrandbits(1)
            inp.refill_ready = self.noise.getrandbits(1)
            inp.req_ready = self.noise.getrandbits(1)
            return inp, model.outputs(inp), None

        # Probe results and the budget they hold
        pf = self.pf
        inp.inflight = pf.inflight()
        due = pf.due()
        inp.due = int(due is not None)
        if due is not None and due.outcome == "missing":
            inp.pf_valid, inp.pf_idx, inp.pf_line = 1, due.idx, due.line

        # Release of a redirect
        release = self.release
        self.release = None
        if release is None and self.p_release and self.rng.random() < self.p_release:
            release = (self.rng.getrandbits(6), self.rng.randint(1, 63))
        if release is not None:
            inp.release_valid = 1
            inp.release_first, inp.release_count = release

        # Cache requests
        cache = self.cache
        cache.pick_miss()
        if cache.miss is not None:
            inp.miss_valid, inp.miss_line = 1, cache.miss
        if not cache.inval and cache.p_inval and self.rng.random() < cache.p_inval:
            cache.inval = True
        inp.inval_valid = int(cache.inval)

        # L2 side
        inp.req_ready = self.l2.ready()
        beat = self.l2.offer(self.cycle)
        if beat is not None:
            inp.fill_valid = 1
            inp.fill_id, inp.fill_data = beat["id"], beat["data"]
            inp.fill_last, inp.fill_error = beat["last"], beat["error"]

        # The cache withdraws its miss in the cycle it takes the last beat of that line
        out = model.outputs(inp)
        inp.refill_ready = cache.ready()
        if (
            inp.miss_valid
            and inp.refill_ready
            and out.refill_valid
            and out.refill_last
            and out.refill_line == inp.miss_line
        ):
            inp.miss_valid = 0
            self.stats["miss_withdrawn"] += 1

        # A probe is taken only with room
        probe = pf.want()
        accepted = None
        if probe is not None and out.room and self.rng.random() < pf.p_accept:
            accepted = pf.queue.popleft()
            if accepted.outcome is None:
                accepted.outcome = "present" if accepted.line in cache.tags else "missing"
        return inp, out, accepted

    def drive(self, inp):
        dut = self.dut
        noise = self.noise
        dut.rst_ni.value = inp.rst_n
        dut.ic_bpu_miss_valid_i.value = inp.miss_valid
        dut.ic_bpu_miss_i.value = inp.miss_line if inp.miss_valid else noise.getrandbits(50)
        if inp.pf_valid:
            dut.pf_mq_line_i.value = PF_LINE.pack(valid=1, idx=inp.pf_idx, pline=inp.pf_line)
        else:
            dut.pf_mq_line_i.value = noise.getrandbits(PF_LINE.width - 1)
        dut.pf_mq_inflight_i.value = inp.inflight
        dut.pf_mq_due_i.value = inp.due
        if inp.release_valid:
            dut.ftq_mq_release_i.value = RELEASE.pack(
                valid=1, first=inp.release_first, count=inp.release_count
            )
        else:
            dut.ftq_mq_release_i.value = noise.getrandbits(RELEASE.width - 1)
        dut.l2_bpu_req_ready_i.value = inp.req_ready
        dut.l2_bpu_fill_valid_i.value = inp.fill_valid
        if inp.fill_valid or not inp.rst_n:
            dut.l2_bpu_fill_i.value = L2_FILL.pack(
                id=inp.fill_id, data=inp.fill_data, last=inp.fill_last, error=inp.fill_error
            )
        else:
            dut.l2_bpu_fill_i.value = noise.getrandbits(L2_FILL.width)
        dut.ic_bpu_refill_ready_i.value = inp.refill_ready
        dut.ic_bpu_inval_valid_i.value = inp.inval_valid

    # Checks
    def fail(self, message):
        model = self.model
        states = " ".join(
            f"{number}:{entry.state}{'D' if entry.demand else ''}{'S' if entry.stale else ''}"
            for number, entry in enumerate(model.entries)
            if entry.state != "free"
        )
        detail = f"{self.name} cycle {self.cycle}: {message}\n  entries: {states or 'none'}"
        for line in self.history:
            detail += "\n  earlier: " + line
        self.log.error("%s", detail)
        raise Mismatch(detail)

    def expect(self, condition, message):
        if not condition:
            self.fail(message)

    def read(self):
        dut = self.dut
        seen = {}
        seen["miss_ready"] = int(dut.bpu_ic_miss_ready_o.value)
        seen["room"] = int(dut.mq_pf_room_o.value)
        seen["inval_pf"] = int(dut.mq_pf_inval_o.value)
        seen["req_valid"] = int(dut.bpu_l2_req_valid_o.value)
        seen["req"] = L2_REQ.unpack(dut.bpu_l2_req_o.value.to_unsigned())
        seen["fill_ready"] = int(dut.bpu_l2_fill_ready_o.value)
        seen["refill_valid"] = int(dut.bpu_ic_refill_valid_o.value)
        seen["refill"] = REFILL.unpack(dut.bpu_ic_refill_o.value.to_unsigned())
        seen["inval_ready"] = int(dut.bpu_ic_inval_ready_o.value)
        seen["events"] = EVENTS.unpack(dut.mq_reg_events_o.value.to_unsigned())
        seen["err"] = FILL_ERR.unpack(dut.mq_reg_err_o.value.to_unsigned())
        return seen

    def compare(self, inp, exp, seen):
        if not inp.rst_n:
            busy = [
                name
                for name in ("miss_ready", "req_valid", "fill_ready", "refill_valid", "inval_ready", "inval_pf")
                if seen[name]
            ]
            self.expect(not busy, f"ports active in reset: {busy}")
            return
        for name in ("miss_ready", "room", "inval_pf", "req_valid", "fill_ready", "refill_valid", "inval_ready"):
            self.expect(seen[name] == getattr(exp, name), f"{name} {seen[name]}, expected {getattr(exp, name)}")
        if exp.req_valid:
            wanted = dict(pline=exp.req_line, id=exp.req_id, prefetch=exp.req_prefetch)
            self.expect(seen["req"] == wanted, f"L2 request {seen['req']}, expected {wanted}")
        if exp.refill_valid:
            wanted = dict(
                pline=exp.refill_line,
                beat=exp.refill_beat,
                data=exp.refill_data,
                last=exp.refill_last,
                error=exp.refill_error,
                demand=exp.refill_demand,
            )
            if seen["refill"] != wanted:
                diff = {k: (seen["refill"][k], v) for k, v in wanted.items() if seen["refill"][k] != v}
                self.fail(f"refill differs (seen, expected): {diff}")

    def compare_events(self, seen):
        """Events and the fill error report come out in the cycle they happen."""
        model = self.model
        self.expect(seen["events"] == model.events, f"events {seen['events']}, expected {model.events}")
        valid = int(model.err is not None)
        err = dict(valid=valid, id=model.err if valid else seen["err"]["id"])
        self.expect(seen["err"] == err, f"fill error report {seen['err']}, expected {err}")

    # End-to-end rules of the cache and the L2
    def observe(self, inp, exp, accepted):
        cache, l2 = self.cache, self.l2
        cycle = self.cycle
        if exp.inval_pf:
            cache.tags.clear()
            cache.inval = False
            self.last_inval = cycle
            cache.inval_cycles.append(cycle)
        if inp.miss_valid and exp.miss_ready:
            cache.outstanding[inp.miss_line] = cycle
            cache.miss = None
            self.stats["demand_misses"] += 1
        # A request counts from the first cycle it is presented, because an
        # invalidation in that cycle makes its entry stale
        if exp.req_valid and self.req_since is None:
            self.req_since = cycle
        if exp.req_valid and inp.req_ready:
            line = exp.req_line
            for serial, (taken, other) in l2.taken.items():
                if other == line and taken > self.last_inval and serial in self.open_serials():
                    self.fail(f"second live L2 request for line {line:#x}")
            l2.accept(self.req_since, cycle, dict(pline=exp.req_line, id=exp.req_id, prefetch=exp.req_prefetch))
            self.requests.append((cycle, exp.req_line, exp.req_id, exp.req_prefetch))
            self.req_since = None
        if inp.fill_valid and exp.fill_ready:
            l2.taken_beat()
        if exp.refill_valid and inp.refill_ready:
            self.check_refill(exp)
        self.pf.advance(accepted)
        if accepted is not None:
            self.stats["probes"] += 1
            self.stats[f"probe_{accepted.outcome}"] += 1

    def open_serials(self):
        serials = {item["serial"] for item in self.l2.pending}
        if self.l2.current is not None:
            serials.add(self.l2.current["serial"])
        return serials

    def check_refill(self, exp):
        cache = self.cache
        line = exp.refill_line
        serial = (exp.refill_data >> 8) & ((1 << 56) - 1)
        taken, requested = self.l2.taken.get(serial, (None, None))
        self.expect(requested == line, f"refill of line {line:#x} carries data of serial {serial}")
        self.expect(
            taken > self.last_inval,
            f"refill of line {line:#x} requested from cycle {taken}, before the invalidation at {self.last_inval}",
        )
        if exp.refill_beat == 0:
            self.expect(line not in cache.tags, f"refill of line {line:#x}, which the cache holds")
            cache.beat0_error = bool(exp.refill_error)
            return
        if exp.refill_demand:
            self.expect(line in cache.outstanding, f"demand refill of line {line:#x} that no miss waits for")
            del cache.outstanding[line]
            cache.answers.append((self.cycle, line, bool(exp.refill_error or cache.beat0_error)))
        else:
            self.expect(
                line not in cache.outstanding,
                f"last beat of line {line:#x} without the demand flag while its demand miss waits",
            )
        if not exp.refill_error and not cache.beat0_error:
            cache.tags.add(line)
            cache.installs.append((self.cycle, line))
            if cache.miss == line:
                cache.miss = None
        self.refills.append((self.cycle, line, bool(exp.refill_demand), bool(exp.refill_error or cache.beat0_error)))
        cache.beat0_error = None

    # One cycle
    async def step(self):
        await FallingEdge(self.dut.clk_i)
        inp, exp, accepted = self.compose()
        self.drive(inp)
        await ReadOnly()
        seen = self.read()
        self.compare(inp, exp, seen)
        line = f"cycle {self.cycle}"
        if inp.rst_n:
            self.observe(inp, exp, accepted)
            if inp.miss_valid and exp.miss_ready:
                line += f" miss {inp.miss_line:#x}"
            if inp.pf_valid:
                line += f" probe line {inp.pf_line:#x}"
            if exp.req_valid and inp.req_ready:
                line += f" request {exp.req_id}"
            if inp.fill_valid and exp.fill_ready:
                line += f" fill {inp.fill_id}.{inp.fill_last}"
            if exp.refill_valid and inp.refill_ready:
                line += f" refill {exp.refill_line:#x}.{exp.refill_beat}"
            if exp.inval_pf:
                line += " invalidation"
            self.stats["cycles"] += 1
        self.history.append(line)
        self.model.advance(inp, exp)
        if inp.rst_n:
            self.compare_events(seen)
            for name in EVENT_NAMES:
                self.events[name] += self.model.events[name]
            if self.model.err is not None:
                self.events["err_reports"] += 1
        self.last = (inp, exp, seen)
        self.cycle += 1
        if self.cycle >= self.next_progress:
            self.next_progress += PROGRESS_CYCLES
            self.progress()

    def progress(self):
        self.log.info(
            "%s: cycle %d, %d requests, %d refills, %d demand misses, %d probes",
            self.name,
            self.cycle,
            len(self.requests),
            len(self.refills),
            self.stats["demand_misses"],
            self.stats["probes"],
        )

    def summary(self):
        self.progress()
        self.log.info(
            "%s: events %s",
            self.name,
            ", ".join(f"{key} {self.events[key]}" for key in sorted(self.events)),
        )

    # Steps for directed tests
    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return
            await self.step()
        if not condition():
            self.fail(f"{what} not seen within {limit} cycles")

    async def drain(self, limit=2000):
        """Stop new traffic and wait for every entry to free and every miss to be answered."""
        self.pf.p_probe = 0.0
        self.cache.p_miss = 0.0
        self.cache.p_inval = 0.0
        self.p_release = 0.0
        self.l2.hold = False
        self.l2.p_ready = 1.0
        self.l2.forced_ready = None
        self.cache.forced_ready = None
        self.cache.p_ready = 1.0
        model = self.model
        await self.run_until(
            lambda: all(entry.state == "free" for entry in model.entries)
            and model.write is None
            and model.request is None
            and not model.skid
            and self.cache.miss is None
            and not self.pf.queue
            and self.pf.inflight() == 0
            and not self.cache.inval,
            limit,
            "empty queue after drain",
        )
        # Let the events of the last cycles reach their registers
        await self.run(2)
        self.expect(not self.cache.outstanding, f"demand misses never answered: {self.cache.outstanding}")
