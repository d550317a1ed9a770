"""Cycle reference of the miss queue."""

import copy
from dataclasses import dataclass

FREE = "free"
WAIT = "wait"
ISSUED = "issued"
FILL1 = "fill1"
FILLED = "filled"
RETIRING = "retiring"

FTQ_ENTRIES = 64

EVENT_NAMES = (
    "pf_issued",
    "pf_flushed",
    "demand_miss",
    "demand_late",
    "fill_error",
    "stale_drop",
    "fill_protocol_error",
)


@dataclass
class Entry:
    state: str = FREE
    line: int = 0
    idx: int = 0
    demand: bool = False
    stale: bool = False
    error: bool = False
    retire_left: int = 0
    stamp: int = 0


@dataclass
class Beat:
    id: int
    beat: int
    data: int
    last: bool
    error: bool


@dataclass
class Inputs:
    rst_n: int = 1
    miss_valid: int = 0
    miss_line: int = 0
    pf_valid: int = 0
    pf_idx: int = 0
    pf_line: int = 0
    inflight: int = 0
    due: int = 0
    release_valid: int = 0
    release_first: int = 0
    release_count: int = 0
    req_ready: int = 0
    fill_valid: int = 0
    fill_id: int = 0
    fill_data: int = 0
    fill_last: int = 0
    fill_error: int = 0
    refill_ready: int = 0
    inval_valid: int = 0


@dataclass
class Outputs:
    miss_ready: int = 0
    room: int = 0
    inval_pf: int = 0
    req_valid: int = 0
    req_line: int = 0
    req_id: int = 0
    req_prefetch: int = 0
    fill_ready: int = 0
    refill_valid: int = 0
    refill_line: int = 0
    refill_beat: int = 0
    refill_data: int = 0
    refill_last: int = 0
    refill_error: int = 0
    refill_demand: int = 0
    inval_ready: int = 0


@dataclass
class Write:
    """Decision of the compare stage, written in the next cycle."""

    open: bool
    entry: int
    line: int
    demand: bool
    idx: int


class MqModel:
    def __init__(self, entries=16, reserve=2, retire_cycles=2, skid_depth=2):
        self.size = entries
        self.reserve = reserve
        self.retire_cycles = retire_cycles
        self.skid_depth = skid_depth
        self.reset()

    def reset(self):
        self.entries = [Entry() for _ in range(self.size)]
        self.write = None
        self.request = None
        self.skid = []
        self.demand_wait = False
        self.inval_seen = False
        self.mid_line = False
        self.events = {name: 0 for name in EVENT_NAMES}
        self.err = None
        self.stamp = 0
        # Notes of the last cycle for the tests
        self.last_decision = None
        self.last_freed = set()

    # Views
    def free_count(self):
        return sum(1 for entry in self.entries if entry.state == FREE)

    def budget(self, inflight):
        opening = 1 if self.write is not None and self.write.open else 0
        return self.free_count() - opening - inflight

    def live(self, number):
        return self.entries[number].state != FREE

    def lines(self, states):
        return [entry.line for entry in self.entries if entry.state in states]

    def head_status(self):
        """Presented, dropped or held, for the beat at the head of the skid buffer."""
        if not self.skid:
            return None, False, False
        head = self.skid[0]
        entry = self.entries[head.id]
        merging = self.write is not None and not self.write.open and self.write.entry == head.id
        first_held = head.beat == 0 and self.inval_seen
        present = not entry.stale and not merging and not first_held
        drop = entry.stale and not merging
        return head, present, drop

    # Outputs of one cycle from the state and the inputs that the rules name
    def outputs(self, inp):
        out = Outputs()
        reset = not inp.rst_n
        budget = self.budget(inp.inflight)
        out.miss_ready = int(not reset and not inp.due and budget >= 1)
        out.room = int(budget >= 1 + self.reserve and not self.demand_wait)
        if self.request is not None:
            out.req_valid = 1
            out.req_line, out.req_id, out.req_prefetch = self.request
        out.fill_ready = int(not reset and len(self.skid) < self.skid_depth)
        head, present, _ = self.head_status()
        if present:
            entry = self.entries[head.id]
            out.refill_valid = 1
            out.refill_line = entry.line
            out.refill_beat = head.beat
            out.refill_data = head.data
            out.refill_last = int(head.last)
            out.refill_error = int(head.error)
            out.refill_demand = int(entry.demand)
        first_out = present and head.beat == 0
        out.inval_ready = int(not reset and not self.mid_line and not first_out)
        out.inval_pf = int(inp.inval_valid and out.inval_ready)
        return out

    # Compare stage
    def compare(self, kind, line, idx):
        """Decision for the line in C: None (dropped) or a Write."""
        entries = self.entries
        write = self.write
        opening = write.line if write is not None and write.open else None
        if kind == "prefetch":
            # A merge in W counts too: its entry may have turned stale without its demand flag yet
            if write is not None and write.line == line:
                return None
            for entry in entries:
                if entry.state != FREE and entry.line == line and not (entry.stale and not entry.demand):
                    return None
        else:
            if opening == line:
                return Write(False, write.entry, line, True, 0)
            for number, entry in enumerate(entries):
                if (
                    entry.state not in (FREE, RETIRING)
                    and not entry.stale
                    and entry.line == line
                ):
                    return Write(False, number, line, True, 0)
        taken = write.entry if write is not None and write.open else None
        for number, entry in enumerate(entries):
            if entry.state == FREE and number != taken:
                return Write(True, number, line, kind == "demand", idx if kind == "prefetch" else 0)
        raise AssertionError(f"no free entry for a {kind} line {line:#x}")

    def demand_match(self, line):
        for number, entry in enumerate(self.entries):
            if entry.state == WAIT and entry.line == line:
                return number
        return None

    # Next state
    def advance(self, inp, out):
        if not inp.rst_n:
            self.reset()
            return
        cur = self.entries
        nxt = copy.deepcopy(cur)
        events = {name: 0 for name in EVENT_NAMES}
        err = None
        write = self.write

        # Compare stage
        decision = None
        kept = set()
        if inp.miss_valid and out.miss_ready:
            events["demand_miss"] = 1
            decision = self.compare("demand", inp.miss_line, 0)
            match = self.demand_match(inp.miss_line)
            if match is not None:
                kept.add(match)
        elif inp.pf_valid:
            decision = self.compare("prefetch", inp.pf_line, inp.pf_idx)
        self.last_decision = decision

        # Write stage
        if write is not None:
            target = nxt[write.entry]
            if write.open:
                self.stamp += 1
                nxt[write.entry] = Entry(
                    state=WAIT,
                    line=write.line,
                    idx=write.idx,
                    demand=write.demand,
                    stamp=self.stamp,
                )
            else:
                kept.add(write.entry)
                before = cur[write.entry]
                if before.state in (ISSUED, FILL1, FILLED) and not before.demand:
                    events["demand_late"] = 1

        # Redirect and invalidation
        freed = set()
        if inp.release_valid:
            for number, entry in enumerate(cur):
                offset = (entry.idx - inp.release_first) % FTQ_ENTRIES
                if (
                    entry.state == WAIT
                    and not entry.demand
                    and offset < inp.release_count
                    and number not in kept
                ):
                    freed.add(number)
            events["pf_flushed"] = len(freed)
        inval = inp.inval_valid and out.inval_ready
        retired = set()
        if inval:
            for number, entry in enumerate(cur):
                if entry.state == WAIT and not entry.demand and number not in kept:
                    freed.add(number)
                elif entry.state in (ISSUED, FILL1, FILLED):
                    nxt[number].stale = True
                elif entry.state == RETIRING:
                    retired.add(number)
        self.last_freed = freed

        # Issue
        presented = self.request
        taken = self.request is not None and inp.req_ready
        if taken and self.request[2]:
            events["pf_issued"] = 1
        if self.request is None or taken:
            waiting = [
                number
                for number, entry in enumerate(cur)
                if entry.state == WAIT and number not in freed
            ]
            if waiting:
                chosen = min(waiting, key=lambda n: (not cur[n].demand, cur[n].stamp))
                self.request = (cur[chosen].line, chosen, int(not cur[chosen].demand))
                nxt[chosen].state = ISSUED
            else:
                self.request = None

        # Fill from the L2
        pushed = None
        if inp.fill_valid and out.fill_ready:
            number = inp.fill_id
            state = cur[number].state if number < self.size else None
            unasked = presented is not None and presented[1] == number
            if unasked:
                events["fill_protocol_error"] = 1
                err = inp.fill_id
            elif state == ISSUED and not inp.fill_last:
                pushed = Beat(number, 0, inp.fill_data, False, bool(inp.fill_error))
                nxt[number].state = FILL1
                nxt[number].error = cur[number].error or bool(inp.fill_error)
            elif state == FILL1 and inp.fill_last:
                pushed = Beat(number, 1, inp.fill_data, True, bool(inp.fill_error))
                nxt[number].state = FILLED
                nxt[number].error = cur[number].error or bool(inp.fill_error)
                if nxt[number].error:
                    events["fill_error"] = 1
            else:
                events["fill_protocol_error"] = 1
                err = inp.fill_id

        # Skid buffer output
        head, present, drop = self.head_status()
        if present and inp.refill_ready:
            self.skid.pop(0)
            if head.last:
                entry = cur[head.id]
                if entry.error:
                    nxt[head.id].state = FREE
                else:
                    nxt[head.id].state = RETIRING
                    nxt[head.id].retire_left = self.retire_cycles - 1
            if head.last:
                self.mid_line = False
            elif head.beat == 0:
                self.mid_line = True
        elif drop:
            self.skid.pop(0)
            if head.last:
                events["stale_drop"] = 1
                if cur[head.id].demand:
                    nxt[head.id].state = WAIT
                    nxt[head.id].stale = False
                    nxt[head.id].error = False
                else:
                    nxt[head.id].state = FREE
        if pushed is not None:
            self.skid.append(pushed)

        # Retiring window
        for number, entry in enumerate(cur):
            if entry.state != RETIRING:
                continue
            if number in retired or entry.retire_left == 0:
                nxt[number].state = FREE
            else:
                nxt[number].retire_left = entry.retire_left - 1

        # Frees, then the merged demand flag
        for number in freed:
            nxt[number].state = FREE
        if write is not None and not write.open:
            nxt[write.entry].demand = True

        # Registers
        self.entries = nxt
        self.write = decision
        self.demand_wait = bool(inp.miss_valid and not out.miss_ready)
        self.inval_seen = bool(inp.inval_valid)
        self.events = events
        self.err = err
