# Fetch unit and backend models

import random
from collections import Counter
from dataclasses import dataclass, field

from model import (
    FTQ_IDX_MASK,
    LAST_OFFSET,
    NO_TAKEN_CFI,
    PC_MASK,
    CfiKind,
    Commit,
    Redirect,
    TakenCfi,
    chunk_of,
    next_chunk_pc,
    offset_of,
)


class BenchError(AssertionError):
    pass


# Return stack of the true path

STACK_DEPTH = 16
PUSH_KINDS = (CfiKind.CALL, CfiKind.ICALL, CfiKind.POP_PUSH)
POP_KINDS = (CfiKind.RET, CfiKind.POP_PUSH)


class ReturnStack:
    """Sixteen return addresses, the oldest dropped on overflow."""

    def __init__(self, addresses=()):
        self.addresses = list(addresses)

    def copy(self):
        return ReturnStack(self.addresses)

    def apply(self, inst):
        if inst.kind in POP_KINDS and self.addresses:
            self.addresses.pop()
        if inst.kind in PUSH_KINDS:
            self.addresses.append((inst.pc + inst.size // 2) & PC_MASK)
            del self.addresses[:-STACK_DEPTH]

    @property
    def count(self):
        return len(self.addresses)

    @property
    def top(self):
        return self.addresses[-1] if self.addresses else None


@dataclass
class Knobs:
    """Randomization of the fetch unit and the backend."""

    ready_rate: float = 0.85
    ready_stall_rate: float = 0.01
    ready_stall_cycles: tuple = (5, 60)
    redirect_delay: tuple = (0, 12)
    redirect_tight_rate: float = 0.25
    commit_delay: tuple = (0, 10)
    commit_stall_rate: float = 0.005
    commit_stall_cycles: tuple = (20, 150)
    replay_rate: float = 0.01
    confirm_rate: float = 0.005
    replay_delay: tuple = (0, 8)
    empty_extra_rate: float = 0.1
    back_to_back_rate: float = 0.1
    chase_full_rate: float = 0.0
    defer_while_waiting: bool = False
    illegal_redirect_rate: float = 0.0
    illegal_commit_rate: float = 0.0
    same_entry_rate: float = 0.0


class Fetch:
    """Ready of the fetch unit, with random backpressure and long stalls."""

    def __init__(self, rng, knobs):
        self.rng = rng
        self.knobs = knobs
        self.stall_until = -1

    def ready(self, cycle):
        if cycle < self.stall_until:
            return False
        if self.rng.random() < self.knobs.ready_stall_rate:
            low, high = self.knobs.ready_stall_cycles
            self.stall_until = cycle + self.rng.randint(low, high)
            return False
        return self.rng.random() < self.knobs.ready_rate


# Entry states seen by the backend
NEW = "new"
GOOD = "good"
WRONG = "wrong"
FIXED = "fixed"


@dataclass
class Plan:
    due: int
    position: int
    redirect: Redirect
    reason: str
    voids: bool = False
    end_position: int = 0


@dataclass
class BackendEntry:
    seq: int
    request: object
    first_cycle: int
    state: str = NEW
    start_position: int = 0
    end_position: int = 0
    plans: list = field(default_factory=list)
    last_redirect: int = -(10**9)
    commit_at: int = 10**18
    straddle_start: bool = False
    ras: bool = True

    @property
    def idx(self):
        return self.seq & FTQ_IDX_MASK


class Backend:
    """Executes the true path against the fetched blocks, redirects and commits."""

    def __init__(self, rng, knobs, path):
        self.rng = rng
        self.knobs = knobs
        self.path = path
        self.entries = []
        self.tail_position = 0
        self.commit_position = 0
        self.commit_hold_until = -1
        self.redirect_hold_until = -1
        self.cover = Counter()
        self.committed_blocks = 0
        self.committed_insts = 0
        self.last_redirect_cycle = None
        self.committed_stack = ReturnStack()

    # State after reset or start

    def restart(self):
        self.entries = []
        self.tail_position = self.commit_position
        self.last_redirect_cycle = None
        self.committed_stack = ReturnStack()

    def start_pc(self):
        return self.path[self.commit_position].pc

    # Fetch side

    def receive(self, cycle, seq, request, ras=True):
        if self.entries and self.entries[-1].seq + 1 != seq:
            raise BenchError(f"cycle {cycle}: request seq {seq} does not follow {self.entries[-1].seq}")
        self.entries.append(BackendEntry(seq, request, cycle, ras=ras))

    def flush(self, seq):
        kept = [entry for entry in self.entries if entry.seq < seq]
        removed = [entry for entry in self.entries if entry.seq >= seq]
        examined = [entry for entry in removed if entry.state != NEW]
        if examined:
            self.tail_position = examined[0].start_position
        self.entries = kept

    # Walk one block against the true path

    def examine(self, cycle):
        for position, entry in enumerate(self.entries):
            if entry.state == WRONG:
                return
            if entry.state != NEW:
                continue
            if position > 0 and self.entries[position - 1].state not in (GOOD, FIXED):
                return
            self._walk(cycle, entry)
            if entry.state == WRONG:
                return

    def _walk(self, cycle, entry):
        path = self.path
        request = entry.request
        first = self.tail_position
        inst = path[first]
        entry.start_position = first
        if inst.pc != request.start_pc:
            if not self._straddle_start(first, request.start_pc):
                raise BenchError(
                    f"cycle {cycle}: entry {entry.idx} starts at {request.start_pc << 1:#x} "
                    f"but the true path is at {inst.pc << 1:#x}"
                )
            entry.straddle_start = True
            self.cover["straddle_start"] += 1
        chunk = chunk_of(request.start_pc)
        end = request.end_offset
        position = first
        while True:
            inst = path[position]
            offset = offset_of(inst.pc)
            if chunk_of(inst.pc) != chunk or offset > end:
                raise BenchError(f"cycle {cycle}: walk of entry {entry.idx} left its block")
            if inst.taken:
                if offset == end and request.taken and request.next_pc == inst.target:
                    if request.kind == inst.kind and request.rvc == inst.rvc:
                        self._good(cycle, entry, position + 1)
                        return
                    reason = "kind_mismatch"
                else:
                    reason = "taken" if offset < end or not request.taken else "target"
                self._wrong(cycle, entry, position, self._taken_redirect(entry, inst), reason)
                return
            if offset == end:
                if not request.taken and (
                    request.next_pc == inst.next_pc or self._straddle_end(inst, request.next_pc)
                ):
                    self._good(cycle, entry, position + 1)
                    return
                reason = "not_taken" if request.taken else "fall_through"
                self._wrong(cycle, entry, position, self._fall_redirect(entry, inst), reason)
                return
            if offset + inst.size // 2 > end:
                self._wrong(cycle, entry, position, self._fall_redirect(entry, inst), "split_end")
                return
            position += 1

    def _straddle_start(self, position, start_pc):
        if position == 0 or position - 1 < self.path.base:
            return False
        previous = self.path[position - 1]
        inst = self.path[position]
        return (
            offset_of(previous.pc) == LAST_OFFSET
            and previous.size == 4
            and not previous.taken
            and offset_of(inst.pc) == 1
            and start_pc == next_chunk_pc(previous.pc)
        )

    @staticmethod
    def _straddle_end(inst, next_pc):
        return (
            offset_of(inst.pc) == LAST_OFFSET
            and inst.size == 4
            and next_pc == next_chunk_pc(inst.pc)
        )

    def _taken_redirect(self, entry, inst):
        return Redirect(
            idx=entry.idx,
            offset=offset_of(inst.pc),
            kind=inst.kind,
            taken=True,
            rvc=inst.rvc,
            target=inst.target,
        )

    def _fall_redirect(self, entry, inst):
        kind = CfiKind.COND if inst.kind == CfiKind.COND else CfiKind.NONE
        return Redirect(
            idx=entry.idx,
            offset=offset_of(inst.pc),
            kind=kind,
            taken=False,
            rvc=inst.rvc,
            target=inst.next_pc,
        )

    def _good(self, cycle, entry, end_position):
        entry.state = GOOD
        entry.end_position = end_position
        self.tail_position = end_position
        self._schedule_commit(cycle, entry)

    def _wrong(self, cycle, entry, position, redirect, reason):
        entry.state = WRONG
        low, high = self.knobs.redirect_delay
        earliest = entry.first_cycle + 4
        if self.rng.random() < self.knobs.redirect_tight_rate:
            due = max(earliest, cycle + 1)
        else:
            due = max(earliest, cycle + 1 + self.rng.randint(low, high))
        entry.plans.append(Plan(due, position, redirect, reason, False, position + 1))

    def _schedule_commit(self, cycle, entry):
        low, high = self.knobs.commit_delay
        stall = max(self.path[position].stall for position in range(entry.start_position, entry.end_position))
        entry.commit_at = max(
            entry.first_cycle + 4,
            entry.first_cycle + stall,
            entry.last_redirect + 1,
            cycle + 1 + self.rng.randint(low, high),
        )
        if stall:
            self.cover["long_stall"] += 1

    # Replays and traps on instructions already walked

    def maybe_replay(self, cycle):
        if self.rng.random() < self.knobs.confirm_rate:
            settled = [entry for entry in self.entries if entry.state in (GOOD, FIXED) and not entry.plans]
            if settled:
                entry = self.rng.choice(settled)
                low, high = self.knobs.replay_delay
                due = max(entry.first_cycle + 4, entry.last_redirect + 1, cycle + 1 + self.rng.randint(low, high))
                self._plan_confirm(entry, due)
        if self.rng.random() >= self.knobs.replay_rate:
            return
        candidates = [entry for entry in self.entries if entry.state in (GOOD, FIXED, WRONG)]
        if not candidates:
            return
        entry = self.rng.choice(candidates)
        if entry.state == WRONG:
            last = min(plan.position for plan in entry.plans)
        else:
            last = entry.end_position - 1
        if last < entry.start_position:
            return
        position = self.rng.randint(entry.start_position, last)
        low, high = self.knobs.replay_delay
        due = max(entry.first_cycle + 4, entry.last_redirect + 1, cycle + 1 + self.rng.randint(low, high))
        self._plan_replay(entry, position, due)

    def redirect_youngest(self, cycle, seq):
        """Redirect the entry that took the last free slot without voiding it."""
        entry = self.entry_by_seq(seq)
        if entry is None or entry.state not in (GOOD, FIXED) or entry.plans:
            return
        due = max(entry.first_cycle + 4, entry.last_redirect + 1, cycle + 1)
        if entry.end_position - entry.start_position >= 2 and self.rng.random() < 0.5:
            position = self.rng.randint(entry.start_position + 1, entry.end_position - 1)
            self._plan_replay(entry, position, due, allow_empty=False)
            self.cover["replay_last_entry"] += 1
            return
        self._plan_confirm(entry, due)
        self.cover["confirm_last_entry"] += 1

    def _plan_confirm(self, entry, due):
        """Resolve the entry's last instruction as it really went, which changes nothing."""
        position = entry.end_position - 1
        inst = self.path[position]
        if inst.taken:
            redirect = self._taken_redirect(entry, inst)
        else:
            redirect = self._fall_redirect(entry, inst)
        entry.plans.append(Plan(due, position, redirect, "confirm", False, position + 1))

    def _plan_replay(self, entry, position, due, allow_empty=True):
        inst = self.path[position]
        empty = position == entry.start_position
        if allow_empty and not empty and self.rng.random() < self.knobs.empty_extra_rate:
            empty = True
        start_offset = offset_of(entry.request.start_pc)
        offset = offset_of(inst.pc)
        voids = empty or offset == start_offset
        redirect = Redirect(
            idx=entry.idx,
            offset=offset,
            kind=CfiKind.NONE,
            taken=False,
            rvc=inst.rvc,
            target=inst.pc,
            replay=True,
            empty=empty,
        )
        entry.plans.append(Plan(due, position, redirect, "replay", voids, position))

    # Choose the redirect and commit for the next cycle

    def choose_redirect(self, cycle):
        if cycle < self.redirect_hold_until:
            return None
        best = None
        for entry in self.entries:
            for plan in entry.plans:
                if plan.due <= cycle and (best is None or plan.position < best[1].position):
                    best = (entry, plan)
        return best

    def choose_commit(self, cycle, redirect_entry):
        if cycle < self.commit_hold_until or not self.entries:
            return None
        if self.rng.random() < self.knobs.commit_stall_rate:
            low, high = self.knobs.commit_stall_cycles
            self.commit_hold_until = cycle + self.rng.randint(low, high)
            return None
        entry = self.entries[0]
        if entry.state not in (GOOD, FIXED) or cycle < entry.commit_at or entry is redirect_entry:
            return None
        return entry

    def commit_payload(self, entry):
        mask = 0
        for position in range(entry.start_position, entry.end_position):
            inst = self.path[position]
            if inst.kind == CfiKind.COND:
                mask |= 1 << offset_of(inst.pc)
        last = self.path[entry.end_position - 1]
        cfi = NO_TAKEN_CFI
        if last.taken:
            cfi = TakenCfi(True, offset_of(last.pc), last.kind, last.rvc, last.target)
        return Commit(entry.idx, mask, cfi)

    # Transfers the design took

    def redirect_taken(self, cycle, entry, plan):
        self.cover[f"redirect_{plan.reason}"] += 1
        if plan.redirect.replay and plan.redirect.empty:
            self.cover["replay_empty"] += 1
        if plan.voids:
            self.cover["replay_void"] += 1
        if plan.reason != "replay":
            self.cover[f"redirect_kind_{CfiKind(plan.redirect.kind).name.lower()}"] += 1
        if self.last_redirect_cycle == cycle - 1:
            self.cover["back_to_back"] += 1
        self.last_redirect_cycle = cycle

        position = self.entries.index(entry)
        self.entries = self.entries[: position + 1]
        if plan.voids:
            self.entries.pop()
            self.tail_position = plan.position
            return
        entry.plans = [other for other in entry.plans if other.position < plan.position]
        entry.state = FIXED
        entry.end_position = plan.end_position
        entry.last_redirect = cycle
        self.tail_position = plan.end_position
        self._schedule_commit(cycle, entry)

        # Follow with an older replay in the next cycle
        if self.rng.random() < self.knobs.back_to_back_rate:
            older = [other for other in self.entries if other.state in (GOOD, FIXED)]
            if older:
                target = self.rng.choice(older)
                limit = target.end_position - 1
                if target is entry:
                    limit = plan.end_position - 2
                if limit >= target.start_position and target.first_cycle + 4 <= cycle + 1:
                    position = self.rng.randint(target.start_position, limit)
                    self._plan_replay(target, position, cycle + 1)

    def commit_taken(self, cycle, entry):
        if not self.entries or self.entries[0] is not entry:
            raise BenchError(f"cycle {cycle}: commit of entry {entry.idx} out of order")
        self.entries.pop(0)
        self._apply_stack(self.committed_stack, self.commit_position, entry, entry.end_position)
        self.commit_position = entry.end_position
        self.committed_blocks += 1
        self.committed_insts += entry.end_position - entry.start_position
        oldest = self.entries[0].start_position if self.entries else self.tail_position
        self.path.trim(min(oldest, self.tail_position, self.commit_position) - 1)

    # Return stack of the true path

    def _apply_stack(self, stack, position, entry, end):
        """Apply the instructions from position to end, where an entry with the
        return stack disabled applies none of its own."""
        path = self.path
        for gap in range(position, entry.start_position):
            stack.apply(path[gap])
        if entry.ras:
            for own in range(entry.start_position, end):
                stack.apply(path[own])

    def stack_after(self, entry, plan):
        """The true path's return stack after a planned redirect of a live entry.

        Every instruction up to the redirecting one applies its operation,
        a replayed instruction none.
        """
        stack = self.committed_stack.copy()
        position = self.commit_position
        for live in self.entries:
            end = plan.end_position if live is entry else live.end_position
            self._apply_stack(stack, position, live, end)
            if live is entry:
                return stack
            position = end
        raise BenchError(f"redirect of entry {entry.idx}, which is not live")

    def entry_by_seq(self, seq):
        for entry in self.entries:
            if entry.seq == seq:
                return entry
        return None


def make_rng(seed, stream):
    return random.Random(f"{seed}:{stream}")
