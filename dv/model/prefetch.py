# Prefetch scan and miss queue

from collections import Counter, deque
from dataclasses import dataclass
from enum import IntEnum

from .control import PF_COUNTERS
from .defs import FTQ_IDX_MASK, LAST_OFFSET

PROBE_LATENCY = 2
PF_FILTER_DEPTH = 8
MQ_ENTRIES = 16
MQ_DEMAND_RESERVE = 2
MQ_RETIRE_CYCLES = PROBE_LATENCY
SKID_DEPTH = 2

LINE_OFFSET_WIDTH = 5
VLINE_WIDTH = 33
VLINE_MASK = (1 << VLINE_WIDTH) - 1
PLINE_WIDTH = 50
PLINE_MASK = (1 << PLINE_WIDTH) - 1
BEAT_WIDTH = 256

FTQ_PTR_MASK = 0x7F



class Outcome(IntEnum):
    PRESENT = 0
    MISSING = 1
    NO_XLATE = 2


class State(IntEnum):
    FREE = 0
    WAIT = 1
    ISSUED = 2
    FILL1 = 3
    FILLED = 4
    RETIRING = 5


class PrefetchError(AssertionError):
    """The stimulus or the rules left the model with no legal next state."""


# Lines of a fetch block

def line_a(start_pc):
    return (start_pc >> LINE_OFFSET_WIDTH) & VLINE_MASK


def needs_line_b(start_pc, end_offset, taken, end_wide):
    """A taken 4-byte CFI at the last halfword of a line's upper chunk runs into the next line."""
    return bool(taken) and end_offset == LAST_OFFSET and bool((start_pc >> 4) & 1) and bool(end_wide)


def block_lines(start_pc, end_offset, taken, end_wide):
    first = line_a(start_pc)
    if needs_line_b(start_pc, end_offset, taken, end_wide):
        return (first, (first + 1) & VLINE_MASK)
    return (first,)


def in_window(idx, fetch_ptr, final_ptr):
    """Entry idx lies in [fetch_ptr, final_ptr), pointers 7 bits with wrap."""
    span = (final_ptr - fetch_ptr) & FTQ_PTR_MASK
    if span >= 64:
        return False
    return ((idx - fetch_ptr) & FTQ_IDX_MASK) < span


# Port payloads

@dataclass(frozen=True)
class L2Request:
    line: int
    id: int
    prefetch: bool


@dataclass(frozen=True)
class FillBeat:
    id: int
    data: int
    last: bool
    error: bool


@dataclass(frozen=True)
class SkidBeat:
    id: int
    beat: int
    data: int
    last: bool
    error: bool


@dataclass(frozen=True)
class Refill:
    line: int
    beat: int
    data: int
    last: bool
    error: bool
    demand: bool


@dataclass
class Inputs:
    """What crossed the queue's ports in one cycle, valids as driven."""

    miss_valid: bool = False
    miss_line: int = 0
    probe_taken: bool = False
    probe_idx: int = 0
    rsp_valid: bool = False
    rsp_outcome: Outcome = Outcome.PRESENT
    rsp_line: int = 0
    release: tuple | None = None
    req_ready: bool = False
    fill_valid: bool = False
    fill: FillBeat | None = None
    refill_ready: bool = False
    inval_valid: bool = False


@dataclass(frozen=True)
class Outputs:
    miss_ready: bool = False
    fill_ready: bool = False
    inval_ready: bool = False
    room: bool = False
    request: L2Request | None = None
    refill: Refill | None = None


QUIET = Outputs()


@dataclass
class Entry:
    state: State = State.FREE
    line: int = 0
    idx: int = 0
    demand: bool = False
    prefetch: bool = False
    stale: bool = False
    error: bool = False
    requested: bool = False
    age: int = 0
    retire_until: int = 0

    @property
    def live(self):
        return self.state != State.FREE


@dataclass(frozen=True)
class Write:
    """The W stage: a line that opens an entry or merges a demand miss into one."""

    entry: int
    line: int
    merge: bool
    demand: bool
    idx: int = 0


@dataclass
class Step:
    """What the queue did in one cycle, for the scoreboard and the cover points."""

    events: Counter
    miss_taken: bool = False
    c_kind: str | None = None
    c_result: str | None = None
    c_entry: int | None = None
    merge_state: State | None = None
    request_taken: L2Request | None = None
    loaded: int | None = None
    fill_taken: bool = False
    fill_error: str | None = None
    refill_taken: Refill | None = None
    dropped: SkidBeat | None = None
    inval_taken: bool = False
    freed_by_release: tuple = ()
    freed_by_inval: tuple = ()
    staled: tuple = ()
    reissued: int | None = None
    retired: int | None = None


# Miss queue

class MissQueue:
    def __init__(self):
        self.reset()

    def reset(self):
        self.active = False
        self.cycle = 0
        self.entries = [Entry() for _ in range(MQ_ENTRIES)]
        self.write = None
        self.request = None
        self.skid = deque()
        self.midway = False
        self.inval_last = False
        self.demand_wait = False
        self.probes = deque([None] * PROBE_LATENCY, maxlen=PROBE_LATENCY)
        self.next_age = 0
        self.error_id = None
        self.totals = Counter()

    def start(self, cycle):
        """The block leaves reset in this cycle."""
        self.reset()
        self.active = True
        self.cycle = cycle

    # Budget

    def free_count(self):
        return sum(1 for entry in self.entries if entry.state == State.FREE)

    def inflight(self):
        return sum(1 for probe in self.probes if probe is not None)

    def due(self):
        return self.probes[0]

    def spare(self):
        opening = int(self.write is not None and not self.write.merge)
        return self.free_count() - opening - self.inflight()

    # Outputs of the cycle, all from registered state

    def head_refill(self):
        """The head beat as presented, whether it is dropped, and whether it is held back."""
        if not self.skid:
            return None, False
        head = self.skid[0]
        entry = self.entries[head.id]
        blocked = self.write is not None and self.write.merge and self.write.entry == head.id
        if blocked:
            return None, False
        if entry.stale:
            return None, True
        if head.beat == 0 and self.inval_last:
            return None, False
        refill = Refill(entry.line, head.beat, head.data, head.last, head.error, entry.demand)
        return refill, False

    def outputs(self):
        if not self.active:
            return QUIET
        spare = self.spare()
        refill, _ = self.head_refill()
        first_beat = refill is not None and refill.beat == 0
        return Outputs(
            miss_ready=self.due() is None and spare >= 1,
            fill_ready=len(self.skid) < SKID_DEPTH,
            inval_ready=not self.midway and not first_beat,
            room=spare >= 1 + MQ_DEMAND_RESERVE and not self.demand_wait,
            request=self.request,
            refill=refill,
        )

    # One clock cycle

    def step(self, inputs):
        """Apply the transfers of the cycle and move to the next. Returns a Step."""
        if not self.active:
            return Step(Counter())
        now = self.cycle
        out = self.outputs()
        step = Step(Counter())
        events = step.events
        entries = self.entries
        write = self.write

        # Probe results due now
        due = self.due()
        if due is not None and not inputs.rsp_valid:
            raise PrefetchError(f"cycle {now}: no probe response {PROBE_LATENCY} cycles after the probe")
        if due is None and inputs.rsp_valid:
            raise PrefetchError(f"cycle {now}: probe response with no probe taken {PROBE_LATENCY} cycles earlier")
        missing = None
        if due is not None:
            outcome = Outcome(inputs.rsp_outcome)
            if outcome == Outcome.PRESENT:
                events["PF_PRESENT"] += 1
            elif outcome == Outcome.NO_XLATE:
                events["PF_NO_XLATE"] += 1
            else:
                missing = (inputs.rsp_line & PLINE_MASK, due)
        if inputs.probe_taken:
            events["PF_PROBES"] += 1

        # Stage C: a demand miss ahead of a probe result
        step.miss_taken = inputs.miss_valid and out.miss_ready
        decision = None
        demand_match = None
        if step.miss_taken:
            if missing is not None:
                raise PrefetchError(f"cycle {now}: demand miss taken while a probe result is due")
            events["DEMAND_MISSES"] += 1
            decision, demand_match = self._compare(now, inputs.miss_line & PLINE_MASK, True, 0, step)
        elif missing is not None:
            decision, _ = self._compare(now, missing[0], False, missing[1], step)

        # Stage W
        merge_target = write.entry if write is not None and write.merge else None
        if merge_target is not None:
            target = entries[merge_target]
            step.merge_state = target.state
            if target.state in (State.ISSUED, State.FILL1, State.FILLED) and not target.demand:
                events["DEMAND_LATE"] += 1
        protected = {merge_target, demand_match}

        # Redirect release
        freed = set()
        if inputs.release is not None:
            first, count = inputs.release
            for number, entry in enumerate(entries):
                flushed = ((entry.idx - first) & FTQ_IDX_MASK) < count
                if entry.state == State.WAIT and not entry.demand and flushed and number not in protected:
                    freed.add(number)
            step.freed_by_release = tuple(sorted(freed))
            events["PF_FLUSHED"] += len(freed)

        # Invalidation
        staled = set()
        retiring_freed = set()
        step.inval_taken = inputs.inval_valid and out.inval_ready
        if step.inval_taken:
            inval_freed = set()
            for number, entry in enumerate(entries):
                if entry.state == State.WAIT and not entry.demand and number not in protected:
                    inval_freed.add(number)
                elif entry.state in (State.ISSUED, State.FILL1, State.FILLED):
                    staled.add(number)
                elif entry.state == State.RETIRING:
                    retiring_freed.add(number)
            step.freed_by_inval = tuple(sorted(inval_freed | retiring_freed))
            step.staled = tuple(sorted(staled))
            freed |= inval_freed

        # L2 request register
        loaded = None
        request_taken = out.request is not None and inputs.req_ready
        if request_taken:
            step.request_taken = out.request
            if out.request.prefetch:
                events["PF_ISSUED"] += 1
        if out.request is None or request_taken:
            waiting = [
                number
                for number, entry in enumerate(entries)
                if entry.state == State.WAIT and number not in freed
            ]
            if waiting:
                loaded = min(waiting, key=lambda number: (not entries[number].demand, entries[number].age))
                chosen = entries[loaded]
                self.request = L2Request(chosen.line, loaded, not chosen.demand)
            else:
                self.request = None
        step.loaded = loaded

        # Fill beat from the L2
        accepted = None
        step.fill_taken = inputs.fill_valid and out.fill_ready
        if step.fill_taken:
            beat = inputs.fill
            entry = entries[beat.id]
            if entry.state == State.ISSUED and entry.requested and not beat.last:
                accepted = SkidBeat(beat.id, 0, beat.data, False, beat.error)
            elif entry.state == State.FILL1 and beat.last:
                accepted = SkidBeat(beat.id, 1, beat.data, True, beat.error)
                if entry.error or beat.error:
                    events["FILL_ERRORS"] += 1
            else:
                step.fill_error = entry.state.name
                events["FILL_PROTOCOL_ERRORS"] += 1
                if self.error_id is None:
                    self.error_id = beat.id

        # Skid buffer head
        refill, drop = self.head_refill()
        leaving = None
        if drop:
            leaving = self.skid[0]
            step.dropped = leaving
        elif refill is not None and inputs.refill_ready:
            leaving = self.skid[0]
            step.refill_taken = refill
        departure = None
        if leaving is not None:
            self.skid.popleft()
            if step.refill_taken is not None:
                if leaving.beat == 0:
                    self.midway = True
                if leaving.last:
                    self.midway = False
            if leaving.last:
                departure = leaving.id
                if drop:
                    events["STALE_DROPS"] += 1

        # Next state of every entry
        for number, entry in enumerate(entries):
            if number == departure:
                if drop and entry.demand:
                    entry.state = State.WAIT
                    entry.stale = False
                    entry.error = False
                    entry.requested = False
                    step.reissued = number
                elif drop or entry.error:
                    entry.state = State.FREE
                else:
                    entry.state = State.RETIRING
                    entry.retire_until = now + MQ_RETIRE_CYCLES
                    step.retired = number
                continue
            if number in freed or number in retiring_freed:
                entry.state = State.FREE
                continue
            if entry.state == State.RETIRING and entry.retire_until == now:
                entry.state = State.FREE
                continue
            if number in staled:
                entry.stale = True
            if number == loaded:
                entry.state = State.ISSUED
                entry.requested = False
            if request_taken and number == out.request.id:
                entry.requested = True
            if accepted is not None and number == accepted.id:
                entry.state = State.FILL1 if accepted.beat == 0 else State.FILLED
                entry.error = entry.error or accepted.error
            if number == merge_target:
                entry.demand = True
        if write is not None and not write.merge:
            opened = entries[write.entry]
            opened.state = State.WAIT
            opened.line = write.line
            opened.idx = write.idx
            opened.demand = write.demand
            opened.prefetch = not write.demand
            opened.stale = False
            opened.error = False
            opened.requested = False
            opened.age = self.next_age
            self.next_age += 1
        if accepted is not None:
            self.skid.append(accepted)

        # Registers of the next cycle
        self.write = decision
        self.inval_last = inputs.inval_valid
        self.demand_wait = inputs.miss_valid and not out.miss_ready
        probe = (inputs.probe_idx & FTQ_IDX_MASK) if inputs.probe_taken else None
        self.probes.append(probe)
        self.cycle = now + 1
        self.totals.update(events)
        self._check_lines()
        return step

    def _compare(self, now, line, demand, idx, step):
        """Stage C against the live entries and the W line. Returns (write, matched entry)."""
        write = self.write
        step.c_kind = "demand" if demand else "prefetch"
        if demand:
            if write is not None and write.line == line:
                step.c_result = "merge_w"
                step.c_entry = write.entry
                return Write(write.entry, line, True, True), write.entry
            for number, entry in enumerate(self.entries):
                if entry.live and entry.line == line and not entry.stale and entry.state != State.RETIRING:
                    step.c_result = "merge_" + entry.state.name.lower()
                    step.c_entry = number
                    return Write(number, line, True, True), number
        else:
            if write is not None and write.line == line:
                step.c_result = "drop_w"
                return None, None
            for number, entry in enumerate(self.entries):
                if entry.live and entry.line == line and (entry.demand or not entry.stale):
                    step.c_result = "drop_" + entry.state.name.lower() + ("_stale" if entry.stale else "")
                    step.c_entry = number
                    return None, None

        # Open the lowest free entry that W is not opening now
        opening = write.entry if write is not None and not write.merge else None
        for number, entry in enumerate(self.entries):
            if entry.state == State.FREE and number != opening:
                step.c_result = "open"
                step.c_entry = number
                return Write(number, line, False, demand, idx), None
        raise PrefetchError(f"cycle {now}: no free entry for the {step.c_kind} line {line:#x}")

    def _check_lines(self):
        """No line may be live twice unless all but one of them are stale or retiring."""
        seen = {}
        for number, entry in enumerate(self.entries):
            if entry.state in (State.WAIT, State.ISSUED, State.FILL1, State.FILLED) and not entry.stale:
                if entry.line in seen:
                    raise PrefetchError(
                        f"cycle {self.cycle}: line {entry.line:#x} live in entries {seen[entry.line]} and {number}"
                    )
                seen[entry.line] = number

    def clear_error(self):
        self.error_id = None

    def describe(self):
        """One line per live entry, for failure reports."""
        lines = []
        for number, entry in enumerate(self.entries):
            if entry.live:
                flags = "".join(
                    letter for letter, on in (("d", entry.demand), ("p", entry.prefetch), ("s", entry.stale), ("e", entry.error)) if on
                )
                lines.append(f"entry {number} {entry.state.name} line {entry.line:#x} idx {entry.idx} {flags or '-'}")
        if self.write is not None:
            lines.append(f"W {'merge' if self.write.merge else 'open'} entry {self.write.entry} line {self.write.line:#x}")
        if self.request is not None:
            lines.append(f"request register entry {self.request.id} line {self.request.line:#x}")
        for beat in self.skid:
            lines.append(f"skid id {beat.id} beat {beat.beat} last {int(beat.last)} error {int(beat.error)}")
        return lines


# Prefetch scan rules

@dataclass(frozen=True)
class Probe:
    cycle: int
    idx: int
    line: int
    ptr: int = 0


class ScanChecker:
    """Judges each probe presented against the scan rules, without predicting its cycle."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.filter = deque(maxlen=PF_FILTER_DEPTH)
        self.last = None
        self.last_final = None
        self.fetch_ptr = 0

    def invalidated(self):
        self.filter.clear()

    def pointers(self, fetch_ptr, final_ptr, release_valid):
        """Forget the scan order when a redirect moved the final pointer back."""
        moved_back = False
        if self.last_final is not None:
            moved_back = ((final_ptr - self.last_final) & FTQ_PTR_MASK) >= 64
        self.last_final = final_ptr
        self.fetch_ptr = fetch_ptr
        if release_valid or moved_back:
            self.last = None

        # Forget the last probe once fetch passes it, because its FTQ slot comes back into the window on the next lap
        if self.last is not None and ((self.last.ptr - fetch_ptr) & FTQ_PTR_MASK) >= 64:
            self.last = None
        return moved_back

    def check(self, cycle, idx, line, fetch_ptr, final_ptr, pf_en, room, lines):
        """Faults of a probe presented in this cycle. lines is the block's line tuple, or None if unknown."""
        faults = []
        if not pf_en:
            faults.append("PF_EN clear")
        if not room:
            faults.append("the miss queue grants no room")
        if not in_window(idx, fetch_ptr, final_ptr):
            faults.append(f"entry {idx} outside [{fetch_ptr}, {final_ptr})")
        if lines is not None and line not in lines:
            shown = ", ".join(f"{value:#x}" for value in lines)
            faults.append(f"line {line:#x} is not a line of entry {idx} ({shown})")
        if line in self.filter:
            faults.append(f"line {line:#x} is among the last {PF_FILTER_DEPTH} probed")
        return faults

    def order(self, idx, line, fetch_ptr, final_ptr, lines):
        """Fault of an accepted probe that breaks the scan order, or None."""
        last = self.last
        if last is None or not in_window(last.idx, fetch_ptr, final_ptr):
            return None
        behind = (idx - fetch_ptr) & FTQ_IDX_MASK
        before = (last.idx - fetch_ptr) & FTQ_IDX_MASK
        if behind > before:
            return None
        if behind == before and lines is not None and len(lines) == 2 and last.line == lines[0] and line == lines[1]:
            return None
        return f"probe of entry {idx} line {line:#x} after entry {last.idx} line {last.line:#x}"

    def accepted(self, cycle, idx, line):
        self.filter.append(line)
        ptr = (self.fetch_ptr + ((idx - self.fetch_ptr) & FTQ_IDX_MASK)) & FTQ_PTR_MASK
        self.last = Probe(cycle, idx, line, ptr)
