"""Cycle model of the prefetch scan, with the packed structs of its ports."""

from collections import deque
from dataclasses import dataclass, field

PC_WIDTH = 38
PTR_MASK = 0x7F
IDX_MASK = 0x3F
DEPTH = 64
LINE_SHIFT = 5
LINE_MASK = (1 << (PC_WIDTH - LINE_SHIFT)) - 1
PLINE_WIDTH = 50
FILTER_DEPTH = 8
PROBE_LATENCY = 2
LAST_OFFSET = 15

PRESENT = 0
MISSING = 1
NO_XLATE = 2
OUTCOME_NAMES = {PRESENT: "present", MISSING: "missing", NO_XLATE: "no translation"}


@dataclass
class Entry:
    """Fetch fields of one queue entry."""

    start_pc: int
    end_offset: int = LAST_OFFSET
    taken: int = 0
    end_wide: int = 0

    def pack(self):
        return (self.start_pc << 6) | (self.end_offset << 2) | (self.taken << 1) | self.end_wide

    def lines(self):
        first = (self.start_pc >> LINE_SHIFT) & LINE_MASK
        upper_chunk = (self.start_pc >> 4) & 1
        if self.taken and self.end_wide and self.end_offset == LAST_OFFSET and upper_chunk:
            return [first, (first + 1) & LINE_MASK]
        return [first]


def pack_ptrs(fetch_ptr, final_ptr):
    return ((fetch_ptr & PTR_MASK) << 7) | (final_ptr & PTR_MASK)


def pack_rsp(outcome, pline):
    return (outcome << PLINE_WIDTH) | pline


def unpack_line(word):
    return dict(valid=word >> 56, idx=(word >> PLINE_WIDTH) & IDX_MASK, pline=word & ((1 << PLINE_WIDTH) - 1))


def unpack_events(word):
    return dict(probe=(word >> 2) & 1, present=(word >> 1) & 1, no_xlate=word & 1)


@dataclass
class Inputs:
    """Everything the scan sees in one cycle."""

    rst_n: int = 1
    pf_en: int = 1
    fetch_ptr: int = 0
    final_ptr: int = 0
    room: int = 1
    ready: int = 1
    rsp_valid: int = 0
    rsp_outcome: int = 0
    rsp_pline: int = 0
    inval: int = 0


@dataclass
class Expected:
    probe_valid: int = 0
    probe_line: int = 0
    probe_idx: int = 0
    load: bool = False
    read_idx: int = 0
    inflight: int = 0
    due: int = 0
    line: dict = field(default_factory=lambda: dict(valid=0, idx=0, pline=0))
    events: dict = field(default_factory=lambda: dict(probe=0, present=0, no_xlate=0))


class ScanModel:
    """The scan as the specification states it, one call per cycle."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.ptr = 0
        self.entry_valid = False
        self.entry_ptr = 0
        self.entry = None
        self.first_done = False
        self.filter = deque(maxlen=FILTER_DEPTH)
        self.flight = [None, None]

    def window(self, inp):
        """Length of [fetch_ptr, final_ptr) and its end, empty while fetch runs ahead."""
        length = (inp.final_ptr - inp.fetch_ptr) & PTR_MASK
        if length > DEPTH:
            return 0, inp.fetch_ptr
        return length, inp.final_ptr

    def evaluate(self, inp, table):
        """Outputs of this cycle and the state at its end; table maps an index to an Entry."""
        exp = Expected()
        if not inp.rst_n:
            self.reset()
            return exp
        length, end = self.window(inp)

        def inside(ptr):
            return ((ptr - inp.fetch_ptr) & PTR_MASK) < length

        live = self.entry_valid and inside(self.entry_ptr)
        fire = finish = done = False
        if live:
            lines = self.entry.lines()
            line = lines[1] if self.first_done else lines[0]
            hit = line in self.filter
            exp.probe_valid = int(inp.pf_en and not hit and inp.room)
            exp.probe_line = line
            exp.probe_idx = self.entry_ptr & IDX_MASK
            fire = bool(exp.probe_valid and inp.ready)
            done = bool(inp.pf_en and (hit or fire))
            finish = done and (self.first_done or len(lines) == 1)

        # Pointer clamps, from the fetch pointer as origin
        distance = (self.ptr - inp.fetch_ptr) & PTR_MASK
        ptr = self.ptr
        if distance > DEPTH:
            ptr = inp.fetch_ptr
        elif distance > length:
            ptr = end
        exp.load = bool(inp.pf_en and inside(ptr) and (not live or finish))
        exp.read_idx = ptr & IDX_MASK

        # Probe response and the in-flight stages
        due = self.flight[1]
        exp.inflight = sum(stage is not None for stage in self.flight)
        exp.due = int(due is not None)
        if due is not None and inp.rsp_valid:
            if inp.rsp_outcome == MISSING:
                exp.line = dict(valid=1, idx=due, pline=inp.rsp_pline)
            exp.events["present"] = int(inp.rsp_outcome == PRESENT)
            exp.events["no_xlate"] = int(inp.rsp_outcome == NO_XLATE)
        exp.events["probe"] = int(fire)

        # State at the end of the cycle
        if inp.inval:
            self.filter.clear()
        elif fire:
            self.filter.append(exp.probe_line)
        self.flight = [exp.probe_idx if fire else None, self.flight[0]]
        if exp.load:
            self.entry_valid = True
            self.entry_ptr = ptr
            self.entry = table(ptr & IDX_MASK)
            self.first_done = False
            self.ptr = (ptr + 1) & PTR_MASK
        else:
            self.ptr = ptr
            if finish or not live:
                self.entry_valid = False
            elif done:
                self.first_done = True
        return exp
