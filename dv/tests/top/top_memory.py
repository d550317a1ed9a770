# Instruction cache, L2 and fetch-miss models

from collections import Counter, deque
from dataclasses import dataclass, field

LINE_BYTES = 64
PLINE_WIDTH = 50
PLINE_MASK = (1 << PLINE_WIDTH) - 1
VLINE_WIDTH = 33
VLINE_MASK = (1 << VLINE_WIDTH) - 1
BEAT_WIDTH = 256
PROBE_LATENCY = 2
MQ_IDS = 16
PAGE_LINES = 64

# Halfword PC bits below the line address
LINE_SHIFT = 5
UPPER_CHUNK = 1 << 4
LAST_OFFSET = 15

PRESENT = 0
MISSING = 1
NO_XLATE = 2
OUTCOME_NAMES = {PRESENT: "present", MISSING: "missing", NO_XLATE: "no translation"}

# Fill data: line in bits 49:0, beat in bit 50, request stamp in 82:51, a mix of all three above
STAMP_SHIFT = 51
STAMP_WIDTH = 32
STAMP_MASK = (1 << STAMP_WIDTH) - 1
MIX_SHIFT = STAMP_SHIFT + STAMP_WIDTH
MIX_WIDTH = BEAT_WIDTH - MIX_SHIFT
WORD_MASK = (1 << 64) - 1


class MemoryFailure(AssertionError):
    pass


def fill_data(pline, stamp, beat):
    """Beat of a line as the L2 reads it for the request taken in cycle stamp."""
    word = ((pline << 13) ^ (stamp * 0x9E3779B97F4A7C15) ^ (beat * 0xC2B2AE3D27D4EB4F)) & WORD_MASK
    word = (word * 0xD6E8FEB86659FD93) & WORD_MASK
    mix = 0
    for shift in range(0, MIX_WIDTH, 64):
        mix |= (word ^ (shift * 0x100000001B3)) << shift
    mix &= (1 << MIX_WIDTH) - 1
    return (mix << MIX_SHIFT) | ((stamp & STAMP_MASK) << STAMP_SHIFT) | (beat << PLINE_WIDTH) | (pline & PLINE_MASK)


def decode_fill(data):
    """(line, beat, stamp) of fill data, or None when the data is not a beat the L2 made."""
    pline = data & PLINE_MASK
    beat = (data >> PLINE_WIDTH) & 1
    stamp = (data >> STAMP_SHIFT) & STAMP_MASK
    if fill_data(pline, stamp, beat) != data:
        return None
    return pline, beat, stamp


@dataclass
class MemoryKnobs:
    """Randomization and size of the instruction cache and L2 models."""

    sets: int = 64
    ways: int = 8
    probe_ready_rate: float = 0.8
    refill_ready_rate: float = 0.85
    l2_ready_rate: float = 0.8
    latency: tuple = (20, 40)
    line_gap_rate: float = 0.2
    beat_gap_rate: float = 0.1
    error_rate: float = 0.0
    inval_rate: float = 0.0
    untranslated_pages: set = field(default_factory=set)
    watchdog: int = 3000
    fetch_stall: bool = True


# Port values of one cycle

@dataclass
class MemorySample:
    """Outputs of the design on the cache and L2 ports."""

    probe_valid: bool = False
    probe_vline: int = 0
    miss_ready: bool = False
    l2_req_valid: bool = False
    l2_req: tuple = None
    fill_ready: bool = False
    refill_valid: bool = False
    refill: tuple = None
    inval_ready: bool = False
    values: dict = None
    ports: object = None


@dataclass
class MemoryDrive:
    """Inputs of the cache and L2 ports, held for one cycle."""

    probe_ready: bool = False
    probe_rsp_valid: bool = False
    probe_rsp_outcome: int = 0
    probe_rsp_pline: int = 0
    miss_valid: bool = False
    miss_pline: int = 0
    l2_req_ready: bool = False
    fill_valid: bool = False
    fill_id: int = 0
    fill_data: int = 0
    fill_last: bool = False
    fill_error: bool = False
    refill_ready: bool = False
    inval_valid: bool = False

    def values(self):
        return {
            "probe_ready_i": int(self.probe_ready),
            "probe_rsp_valid_i": int(self.probe_rsp_valid),
            "probe_rsp_outcome_i": self.probe_rsp_outcome,
            "probe_rsp_pline_i": self.probe_rsp_pline,
            "miss_valid_i": int(self.miss_valid),
            "miss_pline_i": self.miss_pline,
            "l2_req_ready_i": int(self.l2_req_ready),
            "fill_valid_i": int(self.fill_valid),
            "fill_id_i": self.fill_id,
            "fill_data_i": self.fill_data,
            "fill_last_i": int(self.fill_last),
            "fill_error_i": int(self.fill_error),
            "refill_ready_i": int(self.refill_ready),
            "inval_valid_i": int(self.inval_valid),
        }


IDLE_DRIVE = MemoryDrive()

OUTPUT_PORTS = (
    "probe_valid_o",
    "probe_vline_o",
    "miss_ready_o",
    "l2_req_valid_o",
    "l2_req_pline_o",
    "l2_req_id_o",
    "l2_req_prefetch_o",
    "fill_ready_o",
    "refill_valid_o",
    "refill_pline_o",
    "refill_beat_o",
    "refill_data_o",
    "refill_last_o",
    "refill_error_o",
    "refill_demand_o",
    "inval_ready_o",
)

TRACE_PORTS = (
    "trace_pf_probe_idx_o",
    "trace_release_valid_o",
    "trace_release_first_o",
    "trace_release_count_o",
    "trace_fetch_ptr_o",
    "trace_final_ptr_o",
)


class MemoryPorts:
    """Reads and writes the cache and L2 ports of dbp_tb."""

    def __init__(self, dut):
        missing = [name for name in OUTPUT_PORTS + tuple(IDLE_DRIVE.values()) if not hasattr(dut, name)]
        if missing:
            raise MemoryFailure(f"the testbench wrapper lacks the cache and L2 ports {', '.join(missing)}")
        self.dut = dut
        self.handles = {name: getattr(dut, name) for name in OUTPUT_PORTS + tuple(IDLE_DRIVE.values())}
        self.trace_handles = None
        self.last = {}
        self.full = False

    def watch(self):
        """Read every port and the prefetch trace outputs in each cycle, for observers."""
        dut = self.dut
        missing = [name for name in TRACE_PORTS if not hasattr(dut, name)]
        if missing:
            raise MemoryFailure(f"the testbench wrapper lacks the trace outputs {', '.join(missing)}")
        self.trace_handles = {name: getattr(dut, name) for name in TRACE_PORTS}
        self.full = True

    def sample(self):
        handle = self.handles
        sample = MemorySample()
        sample.probe_valid = bool(handle["probe_valid_o"].value)
        if sample.probe_valid:
            sample.probe_vline = int(handle["probe_vline_o"].value)
        sample.miss_ready = bool(handle["miss_ready_o"].value)
        sample.l2_req_valid = bool(handle["l2_req_valid_o"].value)
        if sample.l2_req_valid:
            sample.l2_req = (
                int(handle["l2_req_pline_o"].value),
                int(handle["l2_req_id_o"].value),
                bool(handle["l2_req_prefetch_o"].value),
            )
        sample.fill_ready = bool(handle["fill_ready_o"].value)
        sample.refill_valid = bool(handle["refill_valid_o"].value)
        if sample.refill_valid:
            sample.refill = (
                int(handle["refill_pline_o"].value),
                int(handle["refill_beat_o"].value),
                int(handle["refill_data_o"].value),
                bool(handle["refill_last_o"].value),
                bool(handle["refill_error_o"].value),
                bool(handle["refill_demand_o"].value),
            )
        sample.inval_ready = bool(handle["inval_ready_o"].value)
        sample.ports = self
        if self.full:
            sample.values = self.values()
        return sample

    def values(self):
        """Every output port and prefetch trace output, as integers."""
        if not self.full:
            self.watch()
        values = {name: self._number(self.handles[name].value) for name in OUTPUT_PORTS}
        values.update({name: self._number(trace.value) for name, trace in self.trace_handles.items()})
        return values

    @staticmethod
    def _number(value):
        """A payload may hold unknown bits while its valid is low, which reads as -1."""
        return int(value) if value.is_resolvable else -1

    def drive(self, drive):
        values = (drive or IDLE_DRIVE).values()
        last = self.last
        for name, value in values.items():
            if last.get(name) != value:
                self.handles[name].value = value
                last[name] = value

    def idle(self):
        self.last = {}
        self.drive(IDLE_DRIVE)


# Tags with tree pseudo-LRU replacement

class Tags:
    def __init__(self, sets, ways):
        if ways & (ways - 1) or sets & (sets - 1):
            raise ValueError("sets and ways must be powers of two")
        self.sets = sets
        self.ways = ways
        self.levels = ways.bit_length() - 1
        self.clear()

    def clear(self):
        self.where = {}
        self.lines = [[None] * self.ways for _ in range(self.sets)]
        self.plru = [0] * self.sets

    def __contains__(self, pline):
        return pline in self.where

    def __len__(self):
        return len(self.where)

    def _touch(self, index, way):
        bits = self.plru[index]
        node = 0
        for level in range(self.levels - 1, -1, -1):
            right = (way >> level) & 1
            # Point the node at the other half, which is now the older one
            if right:
                bits &= ~(1 << node)
            else:
                bits |= 1 << node
            node = 2 * node + 1 + right
        self.plru[index] = bits

    def _victim(self, index):
        bits = self.plru[index]
        node = 0
        for _ in range(self.levels):
            node = 2 * node + 1 + ((bits >> node) & 1)
        return node - (self.ways - 1)

    def touch(self, pline):
        way = self.where.get(pline)
        if way is not None:
            self._touch(pline & (self.sets - 1), way)

    def install(self, pline):
        """Place a line and return the line it evicted, or None."""
        index = pline & (self.sets - 1)
        lines = self.lines[index]
        way = lines.index(None) if None in lines else self._victim(index)
        evicted = lines[way]
        if evicted is not None:
            del self.where[evicted]
        lines[way] = pline
        self.where[pline] = way
        self._touch(index, way)
        return evicted


# Instruction cache

class ICache:
    """Probe, demand-miss, refill and invalidation sides of the instruction cache."""

    def __init__(self, rng, knobs, log):
        self.rng = rng
        self.knobs = knobs
        self.log = log
        self.tags = Tags(knobs.sets, knobs.ways)
        self.stats = Counter()
        self.events = Counter()
        self.quiesce = False
        self.width_at = lambda pc: None
        self.reset(0)

    def reset(self, cycle):
        self.tags.clear()
        self.probes = deque()
        self.miss = None
        self.miss_since = None
        self.wanted = deque()
        self.waiting = set()
        self.outstanding = {}
        self.refill_line = None
        self.refill_first = None
        self.held = None
        self.inval_pending = False
        self.inval_before = False
        self.miss_before = None
        self.last_inval = -1

    # Translation

    def translate(self, vline):
        """Physical line of a virtual line, or None when its page has no translation."""
        if (vline // PAGE_LINES) in self.knobs.untranslated_pages:
            return None
        return vline & VLINE_MASK

    def probe_outcome(self, vline):
        pline = self.translate(vline)
        if pline is None:
            return NO_XLATE, 0
        if pline in self.tags:
            return PRESENT, 0
        return MISSING, pline

    # Requests from the testbench

    def invalidate(self):
        """Raise an invalidation of the whole cache, held until the design takes it."""
        self.inval_pending = True

    # Fetch side

    def fetch_lines(self, request):
        """Physical lines a fetch request reads: its own, and the next one for a 4-byte
        instruction in the last halfword of the line."""
        vline = (request.start_pc >> LINE_SHIFT) & VLINE_MASK
        lines = [vline]
        if request.end_offset == LAST_OFFSET and request.start_pc & UPPER_CHUNK:
            end_pc = (request.start_pc & ~0xF) | LAST_OFFSET
            if self.width_at(end_pc) == 4:
                lines.append((vline + 1) & VLINE_MASK)
                self.stats["fetch_line_crossings"] += 1
        return lines

    def fetch(self, cycle, request):
        """Look up the lines of a fetch request taken in this cycle, after its installs."""
        self.stats["fetch_requests"] += 1
        for vline in self.fetch_lines(request):
            # A demand fetch walks the page tables, so every line has a translation here
            pline = vline
            if pline in self.tags:
                self.tags.touch(pline)
                self.stats["fetch_hits"] += 1
                continue
            self.stats["fetch_misses"] += 1
            if pline not in self.waiting:
                self.waiting.add(pline)
                self.wanted.append(pline)

    @property
    def fetch_waiting(self):
        return bool(self.waiting) and self.knobs.fetch_stall

    # Checks of one cycle

    def fail(self, cycle, text):
        raise MemoryFailure(f"cycle {cycle}: instruction cache: {text}")

    def check(self, cycle, sample, drive):
        events = self.events
        if drive.probe_rsp_valid:
            if drive.probe_rsp_outcome == PRESENT:
                events["pf_present"] += 1
            elif drive.probe_rsp_outcome == NO_XLATE:
                events["pf_no_xlate"] += 1

        # Answer probes from the tags as they stand at the start of the cycle
        if sample.probe_valid and drive.probe_ready:
            events["pf_probe"] += 1
            outcome, pline = self.probe_outcome(sample.probe_vline)
            self.probes.append((cycle + PROBE_LATENCY, outcome, pline))
            self.stats[f"probe_{OUTCOME_NAMES[outcome].replace(' ', '_')}"] += 1

        # Take the demand miss
        miss_taken = None
        if drive.miss_valid and sample.miss_ready:
            pline = drive.miss_pline
            if pline in self.outstanding:
                self.fail(cycle, f"second demand miss for line {pline:#x} taken while one is outstanding")
            self.outstanding[pline] = cycle
            events["mq_demand_miss"] += 1
            miss_taken = pline
            self.miss = None
            self.miss_since = None
            self.stats["demand_misses"] += 1

        # Take the invalidation
        inval_taken = drive.inval_valid and sample.inval_ready
        if inval_taken:
            if self.refill_line is not None:
                self.fail(cycle, f"invalidation taken while line {self.refill_line:#x} is mid-way on the refill port")
            if sample.refill_valid:
                self.fail(cycle, "invalidation taken while a refill beat is presented")
            self.tags.clear()
            self.last_inval = cycle
            self.inval_pending = False
            self.stats["invalidations"] += 1

        self._check_refill(cycle, sample, drive)
        self.inval_before = drive.inval_valid
        self.miss_before = miss_taken
        self._check_watchdog(cycle)

    def _check_refill(self, cycle, sample, drive):
        held = self.held
        beat = sample.refill
        if held is not None:
            # A first beat leaves after an invalidation was valid, and any beat of a line
            # leaves while a demand miss for it merges, to come back with the demand flag
            if not sample.refill_valid:
                if held[1] == 0 and self.inval_before:
                    self.stats["first_beat_withdrawn"] += 1
                elif held[0] == self.miss_before:
                    self.stats["beat_withdrawn_for_merge"] += 1
                else:
                    self.fail(cycle, f"refill beat {held[1]} of line {held[0]:#x} withdrawn before it was taken")
            elif beat != held:
                rising = beat[:5] == held[:5] and beat[5] and not held[5] and beat[0] in self.outstanding
                if not rising:
                    self.fail(
                        cycle, f"refill beat changed while held: {self._beat_text(held)} became {self._beat_text(beat)}"
                    )
                self.stats["demand_flag_rose"] += 1
        elif sample.refill_valid and beat[1] == 0 and self.inval_before:
            self.fail(cycle, f"first beat of line {beat[0]:#x} presented in the cycle after an invalidation was valid")
        self.held = None
        if not sample.refill_valid:
            return
        if not drive.refill_ready:
            self.held = beat
            return
        pline, number, data, last, error, demand = beat
        decoded = decode_fill(data)
        if decoded is None:
            self.fail(cycle, f"refill data of line {pline:#x} beat {number} is no beat the L2 sent")
        if decoded[0] != pline or decoded[1] != number:
            self.fail(
                cycle,
                f"refill of line {pline:#x} beat {number} carries the data of line {decoded[0]:#x} beat {decoded[1]}",
            )
        stamp = decoded[2]
        if number == 0:
            if self.refill_line is not None:
                self.fail(cycle, f"first beat of line {pline:#x} while line {self.refill_line:#x} waits for its last beat")
            if last:
                self.fail(cycle, f"first beat of line {pline:#x} has the last flag set")
            if pline in self.tags:
                self.fail(cycle, f"refill of line {pline:#x}, which the cache holds")
            self.refill_line = pline
            self.refill_first = (stamp, error)
            self.stats["refill_beats"] += 1
            return
        if self.refill_line != pline:
            shown = "no line" if self.refill_line is None else f"line {self.refill_line:#x}"
            self.fail(cycle, f"second beat of line {pline:#x} while {shown} is mid-way")
        if not last:
            self.fail(cycle, f"second beat of line {pline:#x} has the last flag clear")
        first_stamp, first_error = self.refill_first
        if stamp != first_stamp:
            self.fail(cycle, f"beats of line {pline:#x} come from L2 reads of cycles {first_stamp} and {stamp}")
        self.refill_line = None
        self.refill_first = None
        self.stats["refill_beats"] += 1
        self._line_done(cycle, pline, stamp, error or first_error, demand)

    @staticmethod
    def _beat_text(beat):
        pline, number, data, last, error, demand = beat
        decoded = decode_fill(data)
        source = "unknown data" if decoded is None else f"data of line {decoded[0]:#x} read in cycle {decoded[2]}"
        return f"(line {pline:#x}, beat {number}, {source}, last {int(last)}, error {int(error)}, demand {int(demand)})"

    def _line_done(self, cycle, pline, stamp, error, demand):
        """Last beat taken: install the line unless it carries an error, and answer the demand miss."""
        if self.miss == pline:
            self.fail(cycle, f"last beat of line {pline:#x} taken while its demand miss is presented")
        if error:
            self.stats["error_lines"] += 1
        else:
            if stamp <= self.last_inval:
                self.fail(
                    cycle,
                    f"line {pline:#x} read by the L2 for a request taken in cycle {stamp} installed after "
                    f"the invalidation of cycle {self.last_inval}",
                )
            self.tags.install(pline)
            self.waiting.discard(pline)
            self.stats["installs"] += 1
        if demand:
            if self.outstanding.pop(pline, None) is None:
                self.fail(cycle, f"demand refill of line {pline:#x} with no demand miss outstanding for it")
            self.stats["demand_refills"] += 1
            if error:
                # An access fault for fetch: the block still goes on, and the next fetch of the line misses again
                self.stats["access_faults"] += 1
            self.waiting.discard(pline)
        elif pline in self.outstanding:
            self.fail(cycle, f"refill of line {pline:#x} without the demand flag while its demand miss is outstanding")
        else:
            self.stats["prefetch_refills"] += 1

    def _check_watchdog(self, cycle):
        limit = self.knobs.watchdog
        if self.miss_since is not None and cycle - self.miss_since > limit:
            self.fail(cycle, f"demand miss for line {self.miss:#x} presented since cycle {self.miss_since} and not taken")
        for pline, taken in self.outstanding.items():
            if cycle - taken > limit:
                self.fail(cycle, f"demand miss for line {pline:#x} taken in cycle {taken} has no refill")

    # Inputs of the next cycle

    def plan(self, cycle, drive):
        following = cycle + 1
        knobs = self.knobs
        rng = self.rng
        drive.probe_ready = rng.random() < knobs.probe_ready_rate
        if self.probes and self.probes[0][0] == following:
            _, outcome, pline = self.probes.popleft()
            drive.probe_rsp_valid = True
            drive.probe_rsp_outcome = outcome
            drive.probe_rsp_pline = pline

        # Present the next demand miss, unless its line arrived or is on the refill port
        if self.miss is None and not self.quiesce:
            self._next_miss(following)
        if self.miss is not None:
            drive.miss_valid = True
            drive.miss_pline = self.miss

        # Withdraw a miss that waited while its line is mid-way on the refill
        # port, so the last beat of that line can be taken in any cycle
        drive.refill_ready = rng.random() < knobs.refill_ready_rate
        waited = self.miss_since is not None and self.miss_since < following
        if self.miss is not None and waited and self.refill_line == self.miss:
            drive.miss_valid = False
            self.wanted.appendleft(self.miss)
            self.waiting.add(self.miss)
            self.miss = None
            self.miss_since = None
            self.stats["miss_withdrawn_mid_line"] += 1

        if not self.inval_pending and knobs.inval_rate and rng.random() < knobs.inval_rate:
            self.invalidate()
        drive.inval_valid = self.inval_pending
        if self.fetch_waiting:
            self.stats["fetch_stall_cycles"] += 1

    def _next_miss(self, following):
        deferred = []
        while self.wanted:
            pline = self.wanted.popleft()
            if pline not in self.waiting:
                continue
            if pline in self.tags:
                self.waiting.discard(pline)
                continue
            if pline in self.outstanding or pline == self.refill_line:
                deferred.append(pline)
                continue
            self.miss = pline
            self.miss_since = following
            break
        self.wanted.extendleft(reversed(deferred))

    def idle(self):
        return not (self.outstanding or self.miss is not None or self.refill_line is not None or self.probes)

    def finish(self, cycle):
        if self.outstanding:
            lines = ", ".join(f"{pline:#x} (cycle {taken})" for pline, taken in self.outstanding.items())
            self.fail(cycle, f"demand misses never answered: {lines}")
        if self.miss is not None:
            self.fail(cycle, f"demand miss for line {self.miss:#x} never taken")


# L2

@dataclass
class L2Line:
    id: int
    pline: int
    prefetch: bool
    stamp: int
    due: int
    error_beat: int | None


@dataclass(frozen=True)
class FillBeat:
    id: int
    data: int
    last: bool
    error: bool
    line: L2Line | None = None
    fault: str | None = None


class L2:
    """Takes line requests and returns two beats per line after a random latency."""

    def __init__(self, rng, knobs, log):
        self.rng = rng
        self.knobs = knobs
        self.log = log
        self.stats = Counter()
        self.events = Counter()
        self.fault_log = []
        self.reset(0)

    def reset(self, cycle):
        self.pending = {}
        self.sending = None
        self.presented = None
        self.held_request = None
        self.faults = []
        self.last_id = None
        self.last_fault_id = None

    def inject_fault(self, kind):
        """Send one beat that breaks the fill protocol, between lines: "orphan", a beat
        with an ID that has nothing outstanding, or "extra", a beat with the ID of
        the line just finished. Both carry the last flag, so that no state of the
        entry can take them as a first beat. "unasked" is a whole line for the
        request that waits on the request channel, which the L2 has not taken."""
        if kind not in ("orphan", "extra", "unasked"):
            raise ValueError(f"unknown fill fault {kind}")
        self.faults.append(kind)

    def fail(self, cycle, text):
        raise MemoryFailure(f"cycle {cycle}: L2: {text}")

    @staticmethod
    def _request_text(request):
        if request is None:
            return "none"
        pline, number, prefetch = request
        return f"(line {pline:#x}, ID {number}, prefetch {int(prefetch)})"

    def check(self, cycle, sample, drive):
        # Requests stay stable until taken
        if self.held_request is not None and sample.l2_req != self.held_request:
            self.fail(
                cycle,
                f"request {self._request_text(self.held_request)} changed to "
                f"{self._request_text(sample.l2_req)} before it was taken",
            )
        self.held_request = None
        if sample.l2_req_valid:
            if drive.l2_req_ready:
                self._take(cycle, sample.l2_req)
            else:
                self.held_request = sample.l2_req

        # Fill beat taken
        if drive.fill_valid and sample.fill_ready:
            beat = self.presented
            self.presented = None
            self.stats["fill_beats"] += 1
            if beat.fault is not None:
                self.last_fault_id = beat.id
                self.events["mq_fill_protocol_error"] += 1
                self.fault_log.append((cycle, beat.fault, beat.id))
                self.log.info("cycle %d: L2 fill fault %s with ID %d taken", cycle, beat.fault, beat.id)
            elif beat.last:
                self.sending = None
                self.stats["fill_lines"] += 1
                if beat.line.error_beat is not None:
                    self.events["mq_fill_error"] += 1

    def _take(self, cycle, request):
        pline, number, prefetch = request
        if number in self.pending or (self.sending is not None and self.sending.id == number):
            self.fail(cycle, f"request {self._request_text(request)} while ID {number} is still outstanding")
        low, high = self.knobs.latency
        error_beat = None
        if self.knobs.error_rate and self.rng.random() < self.knobs.error_rate:
            error_beat = self.rng.randrange(2)
        self.pending[number] = L2Line(number, pline, prefetch, cycle, cycle + self.rng.randint(low, high), error_beat)
        self.stats["l2_prefetch_requests" if prefetch else "l2_demand_requests"] += 1
        if prefetch:
            self.events["mq_pf_issued"] += 1

    def plan(self, cycle, drive):
        # Hold requests off while a fault beat waits, so that its ID cannot be reissued under it
        fault_waiting = bool(self.faults) or (self.presented is not None and self.presented.fault is not None)
        drive.l2_req_ready = not fault_waiting and self.rng.random() < self.knobs.l2_ready_rate
        if self.presented is None:
            self.presented = self._next_beat(cycle + 1)
        beat = self.presented
        if beat is not None:
            drive.fill_valid = True
            drive.fill_id = beat.id
            drive.fill_data = beat.data
            drive.fill_last = beat.last
            drive.fill_error = beat.error

    def _line_beat(self, line, number):
        return FillBeat(line.id, fill_data(line.pline, line.stamp, number), number == 1, line.error_beat == number, line)

    def _next_beat(self, following):
        rng = self.rng
        knobs = self.knobs

        # Second beat of the line under way, after an optional valid gap
        if self.sending is not None:
            if rng.random() < knobs.beat_gap_rate:
                return None
            return self._line_beat(self.sending, 1)

        # Fault beats go between lines
        if self.faults:
            kind = self.faults[0]
            number = None
            if kind == "orphan":
                free = [number for number in range(MQ_IDS) if number not in self.pending]
                if free:
                    number = rng.choice(free)
            elif kind == "unasked":
                # Send both beats, so that the channel still carries whole lines. The
                # request ready stays low until the last of them is taken.
                if self.held_request is not None and self.held_request[1] not in self.pending:
                    number = self.held_request[1]
                    self.faults[0] = "unasked_last"
                    return FillBeat(number, fill_data(0, 0, 0), False, False, None, kind)
            elif kind == "unasked_last":
                number = self.last_fault_id
                if number is not None:
                    self.faults.pop(0)
                    return FillBeat(number, fill_data(0, 0, 1), True, False, None, "unasked")
            elif self.last_id is not None and self.last_id not in self.pending:
                number = self.last_id
            if number is not None:
                self.faults.pop(0)
                return FillBeat(number, fill_data(0, 0, 1), True, False, None, kind)

        if rng.random() < knobs.line_gap_rate:
            return None
        due = [line for line in self.pending.values() if line.due <= following]
        if not due:
            return None
        line = min(due, key=lambda item: item.due)
        del self.pending[line.id]
        self.sending = line
        self.last_id = line.id
        return self._line_beat(line, 0)

    def idle(self):
        return not self.pending and self.sending is None and self.presented is None and not self.faults


# Both models on the wrapper's ports

PORT_EVENTS = (
    "pf_probe",
    "pf_present",
    "pf_no_xlate",
    "mq_pf_issued",
    "mq_demand_miss",
    "mq_fill_error",
    "mq_fill_protocol_error",
)
QUEUE_EVENTS = ("mq_pf_flushed", "mq_demand_late", "mq_stale_drop")
MEMORY_EVENTS = PORT_EVENTS + QUEUE_EVENTS

# Cycles from a transfer to its event on trace_events_o
EVENT_DELAY = {name: 0 for name in PORT_EVENTS}


class Memory:
    """The instruction cache and the L2 beside the bench, checked and planned once per cycle.

    Observers: every callable added with add_observer(fn) is called once per
    cycle, after the cycle's outputs are sampled and checked, as fn(cycle,
    values). values maps each cache and L2 port of dbp_tb (inputs as driven
    in the cycle, outputs as sampled) and the prefetch trace outputs
    trace_pf_probe_idx_o, trace_release_valid_o, trace_release_first_o,
    trace_release_count_o, trace_fetch_ptr_o and trace_final_ptr_o to its
    integer value, and each prefetch and miss-queue event of trace_events_o
    (pf_probe to mq_fill_protocol_error) to its count in the cycle. Observers
    see reset cycles too, with "reset" set to 1.

    The models are cache, l2 and the fetch side of the cache (cache.fetch,
    cache.fetch_waiting), and their settings are knobs, which can be changed
    between cycles. cache.invalidate() raises an invalidation and
    l2.inject_fault("orphan", "extra" or "unasked") a fill protocol fault. event_model,
    when set to fn(cycle), gives the prefetch and miss-queue events that the
    bench expects in each cycle, in place of those the ports show.
    """

    def __init__(self, rng_cache, rng_l2, knobs, log):
        self.knobs = knobs
        self.log = log
        self.cache = ICache(rng_cache, knobs, log)
        self.l2 = L2(rng_l2, knobs, log)
        self.observers = []
        self.event_model = None
        self.seen_events = {}
        self.due_events = {}
        self.ports = None
        self.in_reset = True

    def add_observer(self, observer):
        self.observers.append(observer)
        if self.ports is not None:
            self.ports.watch()

    def attach(self, ports):
        self.ports = ports
        if self.observers:
            ports.watch()

    def reset(self, cycle):
        self.in_reset = True
        self.due_events = {}
        self.cache.reset(cycle)
        self.l2.reset(cycle)

    def released(self, cycle):
        self.in_reset = False

    def check(self, cycle, sample, drive, events=None):
        """Checks of one cycle, on the outputs sampled and the inputs driven in it."""
        drive = drive or IDLE_DRIVE
        self.cache.events = Counter()
        self.l2.events = Counter()
        self.seen_events = {name: count for name, count in (events or {}).items() if name in MEMORY_EVENTS}
        if sample is None:
            raise MemoryFailure(f"cycle {cycle}: no sample of the cache and L2 ports")
        if self.in_reset:
            busy = [
                name
                for name, value in (
                    ("probe valid", sample.probe_valid),
                    ("L2 request valid", sample.l2_req_valid),
                    ("refill valid", sample.refill_valid),
                    ("miss ready", sample.miss_ready),
                    ("fill ready", sample.fill_ready),
                    ("invalidation ready", sample.inval_ready),
                )
                if value
            ]
            if busy:
                raise MemoryFailure(f"cycle {cycle}: {', '.join(busy)} high during reset")
        else:
            self.cache.check(cycle, sample, drive)
            self.l2.check(cycle, sample, drive)
            for name, count in (self.cache.events + self.l2.events).items():
                self.due_events.setdefault(cycle + EVENT_DELAY[name], Counter())[name] += count
        self._notify(cycle, sample, drive)

    def plan(self, cycle):
        """Inputs of the next cycle."""
        drive = MemoryDrive()
        if not self.in_reset:
            self.cache.plan(cycle, drive)
            self.l2.plan(cycle, drive)
        return drive

    def expected_events(self, cycle):
        """Prefetch and miss-queue events of the cycle that the ports show.

        The flushed, late and stale-drop events depend on the queue's own state,
        so they are taken as seen unless event_model, called as fn(cycle), gives
        every prefetch and miss-queue event of the cycle.
        """
        if self.event_model is not None:
            return Counter(self.event_model(cycle))
        expected = self.due_events.pop(cycle, Counter())
        for name in QUEUE_EVENTS:
            expected[name] = self.seen_events.get(name, 0)
        return expected

    def _notify(self, cycle, sample, drive):
        if not self.observers:
            return
        if sample.values is None and sample.ports is not None:
            sample.values = sample.ports.values()
        values = dict(sample.values or {})
        values.update(drive.values())
        values.update({name: self.seen_events.get(name, 0) for name in MEMORY_EVENTS})
        values["reset"] = int(self.in_reset)
        for observer in self.observers:
            observer(cycle, values)

    def idle(self):
        return self.cache.idle() and self.l2.idle()

    def finish(self, cycle):
        self.cache.finish(cycle)

    def report(self):
        stats = self.cache.stats + self.l2.stats
        knobs = self.knobs
        settings = (
            f"cache {knobs.sets * knobs.ways * LINE_BYTES // 1024} KiB {knobs.ways}-way tree PLRU, "
            f"probe ready {knobs.probe_ready_rate}, refill ready {knobs.refill_ready_rate}, "
            f"L2 ready {knobs.l2_ready_rate}, latency {knobs.latency[0]} to {knobs.latency[1]}, "
            f"line gaps {knobs.line_gap_rate}, beat gaps {knobs.beat_gap_rate}, errors {knobs.error_rate}, "
            f"invalidations {knobs.inval_rate}"
        )
        counts = ", ".join(f"{name} {stats[name]}" for name in sorted(stats))
        return [settings, counts]
