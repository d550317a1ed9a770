# Cycle checks, stimulus and measurements of the top level

import os
from collections import Counter, deque
from dataclasses import dataclass, field

from model import (
    ALL_ENABLED,
    CMD_ADDR,
    CMD_CLEAR,
    CMD_FLUSH,
    COUNTER_NAMES,
    CTRL_ADDR,
    CTRL_ENABLES,
    CTRL_FREEZE,
    CTRL_RESET,
    EVENT_NAMES,
    PARTS,
    FTQ_DEPTH,
    FTQ_IDX_MASK,
    LAST_OFFSET,
    SWEEP_ROWS,
    BlockPred,
    CfiKind,
    Commit,
    Enables,
    ErrKind,
    Redirect,
    TakenCfi,
    next_chunk_pc,
    offset_of,
)
from model.control import COUNTER_MASK, ERROR_COUNTERS, EVENT_COUNTERS
from model.itp import INDIRECT_KINDS, indirect_slot

from top_apb import ApbAgent
from top_backend import POP_KINDS, Backend, BenchError, Fetch, Knobs, make_rng
from top_memory import Memory, MemoryFailure, MemoryKnobs
from top_program import TruePath
from top_scoreboard import DEEP_STACK, Mismatch, Scoreboard
from top_signals import Drive

RESET = "reset"
SWEEP = "sweep"
IDLE = "idle"
RUN = "run"

# Cycles of counter values kept for reads of earlier cycles
COUNTER_HISTORY = 32


class CheckFailure(AssertionError):
    pass


@dataclass
class Block:
    """A block that fired s0 and has not yet written s3."""

    s0_cycle: int
    seq: int
    first: bool = False
    override: bool = False
    guess: object = None
    lookup: object = None
    enables: Enables = field(default=ALL_ENABLED)


class Bench:
    def __init__(self, program, seed, knobs, log, memory_knobs=None):
        self.program = program
        self.seed = seed
        self.knobs = knobs
        self.log = log
        self.path = TruePath(program, seed)
        self.fetch = Fetch(make_rng(seed, "fetch"), knobs)
        self.backend = Backend(make_rng(seed, "backend"), knobs, self.path)
        self.memory = Memory(make_rng(seed, "icache"), make_rng(seed, "l2"), memory_knobs or MemoryKnobs(), log)
        self.memory.cache.width_at = self.width_at
        self.rng = make_rng(seed, "bench")
        self.scoreboard = Scoreboard(log)
        self.apb = ApbAgent(log)
        self.apb_seen = 0
        self.cover = Counter()
        self.stats = Counter()
        self.redirect_latency = []
        self.exception_latency = []
        self.sweep_latency = []
        self.gaps = {"taken_hit": [], "fall_through": [], "override": [], "itp_override": []}
        self.start_with_commit = False
        self.phase = RESET
        self.release_cycle = None
        self.quiet = False
        self.debug = False
        self.start_payload = None
        self.start_commit = None

        # Returns that must all take their right target once the label's block has committed
        label = os.environ.get("TOP_EXACT_RETURNS")
        self.exact_returns_pc = program.labels[label] if label else None
        self._clear()

    def _clear(self):
        self.started = False
        self.bpu_seq = 0
        self.commit_seq = 0
        self.fetch_seq = 0
        self.first_after_redirect = False
        self.pipeline = []
        self.expected_flush = {}
        self.expected_u2 = {}
        self.expected_u3 = {}
        self.expected_errors = []
        self.await_request = None
        self.await_commit = None
        self.last_no_room = -1
        self.last_redirect = -1
        self.last_redirect_indirect = False
        self.s0_by_seq = {}
        self.micro_btb = {}
        self.planned_redirect = None
        self.planned_commit = None
        self.path_stack_due = None
        self.exact_returns = False

        # Register state as the bench applies it
        self.ctrl_log = [(-1, CTRL_RESET)]
        self.last_enables = ALL_ENABLED
        self.s0_of_seq = {}
        self.flush_due = {}
        self.sweeping = False
        self.sweep_start = None
        self.sweep_end = None
        self.sweep_starts = []
        self.flush_now = False
        self.clear_cycle = None
        self.cycle_events = Counter()
        self.counter_totals = Counter()
        self.event_totals = Counter()
        self.memory_totals = Counter()
        self.seen_totals = Counter()
        self.counter_history = deque(maxlen=COUNTER_HISTORY)

    # Reset

    def reset_asserted(self, cycle):
        self.phase = RESET
        self.apb.reset()
        self.apb_seen = len(self.apb.completed)
        self._clear()
        self.scoreboard.reset()
        self.backend.restart()
        self.memory.reset(cycle)
        self.log.info("cycle %d: reset asserted, %d blocks committed so far", cycle, self.backend.committed_blocks)

    def reset_released(self, cycle):
        self.phase = SWEEP
        self.release_cycle = cycle
        self.memory.released(cycle)
        self.ready_cycle = cycle + 2 + SWEEP_ROWS
        self.start_payload = self._start_redirect()
        self.start_commit = self._illegal_commit()

    def fail(self, cycle, text):
        raise CheckFailure(f"cycle {cycle}: {text}")

    # One cycle: checks on what the design did, then the inputs for the next cycle

    def step(self, cycle, sample, drive):
        self.apb.sample(cycle, sample.apb_pready, sample.apb_prdata, sample.apb_pslverr)
        try:
            self.memory.check(cycle, sample.memory, drive.memory, sample.events)
            self._check(cycle, sample, drive)
            following = self._plan(cycle)
            following.memory = self.memory.plan(cycle)
            return following
        except (Mismatch, BenchError, MemoryFailure) as error:
            raise CheckFailure(str(error)) from None

    @property
    def icache(self):
        return self.memory.cache

    @property
    def l2(self):
        return self.memory.l2

    def width_at(self, pc):
        """Bytes of the instruction at a halfword address, or None where no instruction is known."""
        inst = self.program.insts.get(pc)
        if inst is not None:
            return inst.size
        width = getattr(self.path, "width_at", None)
        return width(pc) if width is not None else None

    # Control register and commands, applied from the access cycle of each write

    def ctrl_at(self, cycle):
        """CTRL as it was in a cycle."""
        for first, value in reversed(self.ctrl_log):
            if first <= cycle:
                return value
        return CTRL_RESET

    def enables_at(self, cycle):
        return Enables.from_ctrl(self.ctrl_at(cycle))

    def _take_registers(self, cycle, s):
        for transfer in self.apb.completed[self.apb_seen :]:
            self.apb_seen += 1
            if not transfer.write or transfer.addr not in (CTRL_ADDR, CMD_ADDR):
                continue

            # The register tests judge the response, and a refused write changes nothing
            if transfer.slverr:
                self.log.info("cycle %d: %s refused", cycle, transfer)
                continue
            if transfer.addr == CTRL_ADDR:
                value = transfer.wdata & (CTRL_ENABLES | CTRL_FREEZE)
                self.ctrl_log.append((transfer.access_cycle + 1, value))
                off = Enables.from_ctrl(value).off()
                self.log.info(
                    "cycle %d: CTRL %#05x, off: %s", cycle, value, ", ".join(off) if off else "none"
                )
                continue
            if transfer.wdata & CMD_FLUSH:
                if s.sweep_busy:
                    self.cover["flush_ignored_busy"] += 1
                    self.log.info("cycle %d: table flush written while a sweep runs, ignored", cycle)
                else:
                    self.flush_due[cycle + 2] = cycle
                    self.log.info("cycle %d: table flush written, sweep due in cycle %d", cycle, cycle + 2)
            if transfer.wdata & CMD_CLEAR:
                self.clear_cycle = cycle

    # Table flush sweep, seen on trace

    def _check_sweep(self, cycle, s):
        if self.sweeping and cycle == self.sweep_end:
            if s.sweep_busy:
                self.fail(cycle, f"sweep that started in cycle {self.sweep_start} still busy after {SWEEP_ROWS} cycles")
            self.sweeping = False
            self.log.info("cycle %d: table flush sweep done", cycle)
        elif self.sweeping and not s.sweep_busy:
            self.fail(cycle, f"sweep that started in cycle {self.sweep_start} ended after {cycle - self.sweep_start} cycles")
        written = self.flush_due.pop(cycle, None)
        if not s.sweep_busy or self.sweeping:
            if written is not None:
                self.fail(cycle, f"no sweep started two cycles after the table flush written in cycle {written}")
            return
        if written is None:
            self.fail(cycle, "sweep started with no table flush written two cycles earlier")
        self.sweeping = True
        self.sweep_start = cycle
        self.sweep_end = cycle + SWEEP_ROWS
        self.sweep_starts.append(cycle)
        self.flush_now = True
        self.cover["flush"] += 1
        if self.bpu_seq - self.commit_seq >= FTQ_DEPTH - 1:
            self.cover["flush_queue_full"] += 1
        if self.pipeline:
            self.cover["flush_blocks_in_flight"] += 1
        if any(block.lookup is not None and indirect_slot(block.lookup.meta.slots) is not None for block in self.pipeline):
            self.cover["flush_indirect_in_flight"] += 1
        if any(indirect_slot(entry.meta.slots) is not None for entry in self.scoreboard.model.queue):
            self.cover["flush_indirect_live"] += 1
        self.log.info(
            "cycle %d: table flush sweep starts with %d entries live", cycle, self.bpu_seq - self.commit_seq
        )

    def pre_flush(self, s0_cycle, cycle):
        """A block of s0_cycle meets a sweep that started by cycle."""
        return any(s0_cycle < start <= cycle for start in self.sweep_starts)

    # Event counts against the model, and the counters they feed

    def _check_events(self, cycle, s):
        expected = self.scoreboard.take_events(cycle)
        expected.update(self.cycle_events)
        memory_events = self.memory.expected_events(cycle)
        expected.update(memory_events)
        for name, count in memory_events.items():
            self.memory_totals[EVENT_COUNTERS[name]] += count
        seen = s.events
        for name, count in seen.items():
            self.seen_totals[name] += count
        wrong = [name for name in EVENT_NAMES if expected[name] != seen.get(name, 0)]
        if wrong:
            details = ", ".join(f"{name} model {expected[name]} seen {seen.get(name, 0)}" for name in wrong)
            self.fail(cycle, f"events differ from the model: {details}")

        for kind, _ in s.errors:
            name = "redirect_error" if kind == ErrKind.REDIRECT_IDX else "commit_error"
            expected[name] += 1
        self._count(cycle, expected)

    def _count(self, cycle, events):
        names = {**EVENT_COUNTERS, **ERROR_COUNTERS}
        frozen = self.ctrl_at(cycle) & CTRL_FREEZE
        for name, count in events.items():
            if not count:
                continue
            counter = names[name]
            self.event_totals[counter] += count
            if not frozen:
                self.counter_totals[counter] = (self.counter_totals[counter] + count) & COUNTER_MASK
        if frozen and any(events.values()):
            self.cover["event_while_frozen"] += 1
        if self.clear_cycle == cycle:
            self.counter_totals.clear()
            self.clear_cycle = None
        self.counter_history.append((cycle + 1, dict(self.counter_totals)))

    def counter_value(self, name, cycle):
        """Value of a counter as the register holds it in a cycle that has been checked,
        or in the cycle after the last one."""
        for visible, totals in reversed(self.counter_history):
            if visible <= cycle:
                return totals.get(name, 0)
        if self.counter_history and cycle < self.counter_history[0][0]:
            raise ValueError(f"counter values of cycle {cycle} are no longer kept")
        return 0

    def counters(self):
        """Every counter as the register holds it after the last checked cycle."""
        return {name: self.counter_totals.get(name, 0) for name in COUNTER_NAMES}

    def check_counts(self, cycle):
        """The event totals equal the model's counts since reset."""
        model = self.scoreboard.model.counters()
        model.update({name: count & COUNTER_MASK for name, count in self.memory_totals.items()})
        wrong = [name for name in COUNTER_NAMES if model[name] != self.event_totals.get(name, 0) & COUNTER_MASK]
        if wrong:
            details = ", ".join(f"{name} model {model[name]} bench {self.event_totals.get(name, 0)}" for name in wrong)
            self.fail(cycle, f"event totals differ from the model's counters: {details}")

    def _log_cycle(self, cycle, s, drive):
        events = []
        if s.req_valid:
            request = s.req
            events.append(
                f"req{'*' if drive.req_ready else ''} {request.idx} {request.start_pc << 1:#x}"
                f"..{request.end_offset} t{int(request.taken)} {CfiKind(request.kind).name.lower()}"
                f"{' rvc' if request.rvc else ''} -> {request.next_pc << 1:#x}"
            )
        if s.flush_valid:
            events.append(f"flush {s.flush_idx}")
        if drive.redirect is not None:
            events.append(f"redirect {drive.redirect}")
        if drive.commit is not None:
            events.append(f"commit {drive.commit}")
        if s.s0_fire:
            events.append(f"s0 {s.s0_idx}")
        if s.s2_override:
            events.append("override")
        if s.s3_valid:
            events.append(f"s3 {s.s3_idx} {s.s3_final.start_pc << 1:#x}")
        for name in s.events:
            events.append(f"event {name}")
        if s.u2_valid:
            events.append(f"u2 {s.u2_idx}")
        if s.u3_valid:
            events.append(f"u3 {s.u3_idx}")
        for kind, idx in s.errors:
            events.append(f"err {kind.name.lower()} {idx}")
        if events:
            self.log.info("cycle %d: %s", cycle, "; ".join(events))

    def _check(self, cycle, s, drive):
        if self.debug:
            self._log_cycle(cycle, s, drive)
        self.cycle_events = Counter()
        if self.phase == RESET:
            self._check_quiet(cycle, s, "reset")
            if s.apb_pready:
                self.fail(cycle, "APB ready high during reset")
            return
        self._take_registers(cycle, s)
        if self.phase == SWEEP:
            # The start and a dropped commit can come in the first ready cycle
            self._check_quiet(cycle, s, "sweep", cycle < self.ready_cycle)
            if cycle < self.ready_cycle:
                if s.redirect_ready or s.commit_ready:
                    self.fail(cycle, f"ready high before the sweep ended (expected from cycle {self.ready_cycle})")
                self._count(cycle, Counter())
                return
            if not (s.redirect_ready and s.commit_ready):
                self.fail(cycle, "ready low in the first cycle after the sweep")
            if s.sweep_busy:
                self.fail(cycle, "sweep still busy when ready rose")
            self.phase = IDLE
            self.log.info("cycle %d: sweep done, ready high", cycle)
        if not (s.redirect_ready and s.commit_ready):
            self.fail(cycle, "ready low outside reset and the initialization sweep")
        self._check_sweep(cycle, s)
        self._check_path_stack(cycle, s)

        redirect = drive.redirect if s.redirect_ready else None
        commit = drive.commit if s.commit_ready else None
        request_taken = s.req_valid and drive.req_ready
        start_bpu = self.bpu_seq
        start_commit = self.commit_seq

        self._check_flush(cycle, s)
        if s.req_valid:
            self._check_request(cycle, s.req, request_taken, start_bpu)
        # Transfers that the design applies count as events, dropped ones only as errors
        if commit is not None:
            if self._take_commit(cycle, commit, start_bpu):
                self.cycle_events["commit"] += 1
        legal_redirect = False
        start_now = False
        if redirect is not None:
            name = f"redirect_{int(redirect.kind)}"
            if not self.started:
                self._take_start(cycle, redirect)
                start_now = True
            else:
                legal_redirect = self._take_redirect(cycle, redirect, start_bpu)
            if start_now or legal_redirect:
                self.cycle_events[name] += 1
        squash = legal_redirect or start_now
        if s.s2_override:
            self.cycle_events["guess_override"] += 1
            self.scoreboard.model.note_override()
        if s.s2_override and not squash:
            self._take_override(cycle)
            squash = True
        self._check_s0(cycle, s, squash, start_bpu, start_commit)
        self.scoreboard.begin_cycle(cycle)
        self._check_stages(cycle, s)
        self._check_s3(cycle, s, legal_redirect)
        self._check_update(cycle, s)
        if self.flush_now:
            self.scoreboard.flush(cycle)
            self.flush_now = False
        self._check_errors(cycle, s)
        self._check_waits(cycle, s)
        self._check_events(cycle, s)
        self._check_stack_state(cycle, s, legal_redirect or start_now)
        if self.started:
            self.stats["cycles"] += 1

    def _check_quiet(self, cycle, s, phase, events=True):
        if s.req_valid or s.flush_valid or s.s0_fire or s.s3_valid or s.u2_valid or s.u3_valid:
            self.fail(cycle, f"activity during {phase}")
        # The prefetch ports work through the sweep, so their events are allowed there
        shown = [name for name in s.events if phase == "reset" or not name.startswith(("pf_", "mq_"))]
        if events and shown:
            self.fail(cycle, f"events {', '.join(shown)} during {phase}")
        if phase == "reset" and (s.redirect_ready or s.commit_ready):
            self.fail(cycle, "ready high during reset")

    # Flush and fetch order

    def _check_flush(self, cycle, s):
        expected = self.expected_flush.pop(cycle, None)
        if s.flush_valid:
            if expected is None:
                self.fail(cycle, f"unexpected flush of entry {s.flush_idx}")
            if s.flush_idx != expected[1] & FTQ_IDX_MASK:
                self.fail(cycle, f"flush names entry {s.flush_idx}, expected {expected[1] & FTQ_IDX_MASK} ({expected[0]})")
            self.backend.flush(expected[1])
        elif expected is not None:
            self.fail(cycle, f"missing flush of entry {expected[1] & FTQ_IDX_MASK} ({expected[0]})")

    def _check_request(self, cycle, request, taken, start_bpu):
        if not self.started:
            self.fail(cycle, "fetch request before the start")

        # Whatever is presented must be the next entry in order, taken or not
        seq = self.fetch_seq
        if request.idx != seq & FTQ_IDX_MASK:
            self.fail(cycle, f"fetch request for entry {request.idx}, expected entry {seq & FTQ_IDX_MASK} next")
        if seq >= start_bpu:
            self.fail(cycle, f"fetch request for entry {request.idx} before its block reached s1")
        block = self._block_by_seq(seq)
        if block is not None and block.guess is None and cycle - block.s0_cycle <= 2:
            block.guess = request
        if self.await_request is not None and seq == self.await_request[1]:
            since, _, figures, target = self.await_request
            if request.start_pc != target:
                self.fail(cycle, f"corrected request starts at {request.start_pc << 1:#x}, not {target << 1:#x}")
            figures.append(cycle - since)
            self.await_request = None
        if not taken:
            return
        self.fetch_seq += 1
        self.stats["requests"] += 1
        self.memory.cache.fetch(cycle, request)
        ras = self.enables_at(self.s0_of_seq[seq]).ras
        self.backend.receive(cycle, seq, request, ras)

    # Commits and redirects

    def _take_commit(self, cycle, commit, start_bpu):
        legal = self.started and self.commit_seq < start_bpu and commit.idx == self.commit_seq & FTQ_IDX_MASK
        planned = self.planned_commit
        if planned is not None and not legal:
            self.fail(cycle, f"commit of entry {commit.idx} was meant to be legal")
        if not legal:
            self.scoreboard.drop_commit(commit)
            self.expected_errors.append((cycle, ErrKind.COMMIT_IDX, commit.idx))
            self.cover["illegal_commit"] += 1
            if not self.started:
                self.cover["commit_before_start"] += 1
                self.start_with_commit = False
            return False
        if planned is None:
            self.fail(cycle, f"commit of entry {commit.idx} was meant to be dropped")
        final = self.scoreboard.final(commit.idx)
        self._check_final_request(cycle, planned, final)
        s0_cycle = self.s0_of_seq.pop(self.commit_seq)
        if self.sweep_starts and s0_cycle < self.sweep_starts[-1]:
            after = cycle >= self.sweep_starts[-1] + SWEEP_ROWS
            self.cover["flush_commit_after_sweep" if after else "flush_commit_in_sweep"] += 1
        self.commit_seq += 1
        self.expected_u2[cycle + 2] = (commit, s0_cycle)
        self.expected_u3[cycle + 3] = commit.idx
        self._note_exact_returns(planned)
        self.backend.commit_taken(cycle, planned)
        self.stats["commits"] += 1
        if self.await_commit is not None:
            self.await_request = (cycle, self.await_commit[0], self.exception_latency, self.await_commit[1])
            self.await_commit = None
            self.expected_request_by = cycle + 2
        return True

    def _check_final_request(self, cycle, entry, final):
        if final is None:
            self.fail(cycle, f"entry {entry.idx} has no final prediction in the model")
        request = entry.request
        pred = final.pred
        want = (entry.idx, final.start_pc, pred.end_offset, pred.taken, CfiKind(pred.kind), pred.rvc, pred.next_pc)
        got = (
            request.idx,
            request.start_pc,
            request.end_offset,
            request.taken,
            CfiKind(request.kind),
            request.rvc,
            request.next_pc,
        )
        if want != got:
            self.fail(
                cycle,
                f"last fetch request of entry {entry.idx} is not its final prediction\n"
                f"    model (idx, start, end, taken, kind, rvc, next) {self._request_text(want)}\n"
                f"    seen                                            {self._request_text(got)}",
            )

    @staticmethod
    def _request_text(fields):
        idx, start, end, taken, kind, rvc, next_pc = fields
        return f"({idx}, {start << 1:#x}, {end}, {int(taken)}, {kind.name.lower()}, {int(rvc)}, {next_pc << 1:#x})"

    def _take_start(self, cycle, redirect):
        self.started = True
        self.phase = RUN
        self.bpu_seq = 0
        self.commit_seq = 0
        self.fetch_seq = 0
        self.first_after_redirect = True
        self.pipeline = []
        self.scoreboard.start(redirect)
        self.await_request = (cycle, 0, self.redirect_latency, redirect.target)
        self.expected_request_by = cycle + 2
        self.last_redirect = cycle
        self.last_redirect_indirect = False
        self.cover["start"] += 1
        self.log.info("cycle %d: start at %#x", cycle, redirect.target << 1)

    def _live_seq(self, idx, start_bpu):
        for seq in range(self.commit_seq, start_bpu):
            if seq & FTQ_IDX_MASK == idx:
                return seq
        return None

    def _take_redirect(self, cycle, redirect, start_bpu):
        seq = self._live_seq(redirect.idx, start_bpu)
        planned = self.planned_redirect
        if seq is None:
            if planned is not None:
                self.fail(cycle, f"redirect of entry {redirect.idx} was meant to be legal")
            self.scoreboard.drop_redirect(redirect)
            self.expected_errors.append((cycle, ErrKind.REDIRECT_IDX, redirect.idx))
            self.cover["illegal_redirect"] += 1
            return False
        if planned is None:
            self.fail(cycle, f"redirect of entry {redirect.idx} was meant to be dropped")
        entry, plan = planned
        self._check_final_request(cycle, entry, self.scoreboard.final(redirect.idx))
        self._check_return_target(cycle, entry, plan)
        self.path_stack_due = (cycle + 1, entry.idx, self.backend.stack_after(entry, plan))
        self._count_redirect_enables(seq, start_bpu)
        if self.sweeping:
            self.cover["flush_redirect_in_sweep"] += 1
        effect = self.scoreboard.redirect(cycle, redirect)
        if effect.voids != plan.voids:
            self.fail(cycle, "bench and model disagree on whether the redirect voids its entry")
        corrected = seq if effect.voids else seq + 1
        occupancy = start_bpu - self.commit_seq
        indirect = redirect.kind in INDIRECT_KINDS
        if occupancy >= FTQ_DEPTH - 1:
            self.cover["redirect_queue_full"] += 1
            if indirect:
                self.cover["redirect_queue_full_indirect"] += 1
            if self.scoreboard.ras_state()[0] >= DEEP_STACK:
                self.cover["redirect_queue_full_deep_stack"] += 1
        caught_up = self.fetch_seq >= corrected
        self.bpu_seq = corrected
        self.fetch_seq = min(self.fetch_seq, corrected)

        # No request beyond an entry that was the youngest, so nothing to flush
        if effect.voids or start_bpu > seq + 1:
            self.expected_flush[cycle + 1] = ("redirect", corrected)
        else:
            self.cover["redirect_of_youngest"] += 1
        self.pipeline = []
        self.first_after_redirect = True
        if self.last_redirect == cycle - 1:
            self.cover["redirect_back_to_back"] += 1
            if indirect or self.last_redirect_indirect:
                self.cover["redirect_back_to_back_indirect"] += 1
        self.last_redirect = cycle
        self.last_redirect_indirect = indirect
        self.await_request = None
        self.await_commit = None
        if corrected - self.commit_seq >= FTQ_DEPTH:
            self.await_commit = (corrected, redirect.target)
            self.cover["redirect_waits_for_commit"] += 1
            if self.debug:
                self.log.info("cycle %d: corrected entry %d waits for a commit", cycle, corrected & FTQ_IDX_MASK)
        elif caught_up:
            self.await_request = (cycle, corrected, self.redirect_latency, redirect.target)
            self.expected_request_by = cycle + 2
        self.backend.redirect_taken(cycle, entry, plan)
        self.stats["redirects"] += 1
        return True

    def _check_path_stack(self, cycle, s):
        """The return stack in the cycle after a redirect is that of the true path."""
        due = self.path_stack_due
        if due is None or due[0] > cycle:
            return
        self.path_stack_due = None
        when, idx, stack = due
        if when < cycle:
            self.fail(cycle, f"return stack after the redirect of entry {idx} in cycle {when - 1} was never checked")
        seen_top = s.ras_top if s.ras_count else None
        if (s.ras_count, seen_top) != (stack.count, stack.top):
            shown = "-" if stack.top is None else f"{stack.top << 1:#x}"
            seen = "-" if seen_top is None else f"{seen_top << 1:#x}"
            self.fail(
                cycle,
                f"return stack after the redirect of entry {idx} differs from the true path: "
                f"count {s.ras_count} top {seen}, true path count {stack.count} top {shown}",
            )
        self.cover["ras_path_checked"] += 1
        if stack.count:
            self.cover["ras_path_checked_nonempty"] += 1

    def _note_exact_returns(self, entry):
        """Arm the return check at the first commit of the label's block, and count
        the returns committed after it that were predicted taken in place."""
        if self.exact_returns_pc is None:
            return
        positions = range(entry.start_position, entry.end_position)
        if self.exact_returns:
            last = self.path[entry.end_position - 1]
            request = entry.request
            if last.kind in POP_KINDS and request.taken and request.end_offset == offset_of(last.pc):
                self.cover["exact_return_checked"] += 1
        elif any(self.path[position].pc == self.exact_returns_pc for position in positions):
            self.exact_returns = True
            self.log.info("return targets checked from here on")

    def _check_return_target(self, cycle, entry, plan):
        if self.exact_returns and plan.reason == "target" and plan.redirect.kind in POP_KINDS:
            self.fail(
                cycle,
                f"return of entry {entry.idx} at offset {plan.redirect.offset} redirected for a wrong target: "
                f"predicted {entry.request.next_pc << 1:#x}, true {plan.redirect.target << 1:#x}",
            )

    def _count_redirect_enables(self, seq, start_bpu):
        """A redirect whose younger, squashed blocks ran with other enables."""
        own = self.enables_at(self.s0_of_seq[seq])
        for younger in range(seq + 1, start_bpu):
            s0_cycle = self.s0_of_seq.get(younger)
            if s0_cycle is not None and self.enables_at(s0_cycle) != own:
                self.cover["redirect_across_enable_change"] += 1
                return

    def _take_override(self, cycle):
        block = self._block_at(cycle - 2)
        if block is None:
            self.fail(cycle, "override with no block in s2")
        block.override = True
        self.bpu_seq = block.seq + 1
        self.fetch_seq = min(self.fetch_seq, block.seq)
        self.expected_flush[cycle + 1] = ("override", block.seq)
        self.pipeline = [other for other in self.pipeline if other.s0_cycle <= cycle - 2]
        self.stats["overrides"] += 1

    def _block_by_seq(self, seq):
        for block in self.pipeline:
            if block.seq == seq:
                return block
        return None

    def _block_at(self, s0_cycle):
        for block in self.pipeline:
            if block.s0_cycle == s0_cycle:
                return block
        return None

    # Prediction pipeline

    def _check_s0(self, cycle, s, squash, start_bpu, start_commit):
        if not self.started:
            if s.s0_fire:
                self.fail(cycle, "s0 fired before the start")
            return
        if squash:
            return
        free = FTQ_DEPTH - (start_bpu - start_commit)
        room = (free >= 2 or (free >= 1 and self.first_after_redirect)) and not s.sweep_busy
        if room:
            self.stats["room_cycles"] += 1
        else:
            self.last_no_room = cycle
        if not s.s0_fire:
            if room:
                self.fail(cycle, f"s0 idle with {free} free entries (one block per cycle expected)")
            return
        if s.sweep_busy:
            self.fail(cycle, "s0 fired during a table flush sweep")
        if not room:
            self.fail(cycle, f"s0 fired with {free} free entries")
        if s.s0_idx != start_bpu & FTQ_IDX_MASK:
            self.fail(cycle, f"s0 reserved entry {s.s0_idx}, expected {start_bpu & FTQ_IDX_MASK}")
        enables = self.enables_at(cycle)
        self.pipeline.append(Block(cycle, start_bpu, first=self.first_after_redirect, enables=enables))
        self.s0_by_seq[start_bpu] = cycle
        self.s0_of_seq[start_bpu] = cycle
        for part in PARTS:
            if getattr(enables, part) and not getattr(self.last_enables, part):
                self.cover[f"{part}_on_again"] += 1
        self.last_enables = enables
        if self.sweep_starts and cycle == self.sweep_starts[-1] + SWEEP_ROWS:
            self.cover["flush_resumed"] += 1
        self.bpu_seq = start_bpu + 1
        self.first_after_redirect = False
        self.stats["blocks"] += 1

    def _check_s3(self, cycle, s, legal_redirect):
        block = self._block_at(cycle - 3)
        if block is None:
            if s.s3_valid:
                self.fail(cycle, f"s3 write of entry {s.s3_idx} with no block fired three cycles earlier")
            return
        self.pipeline.remove(block)
        if not s.s3_valid:
            self.fail(cycle, f"block of entry {block.seq & FTQ_IDX_MASK} did not reach s3")
        if self.sweeping:
            self.cover["flush_block_finishes_in_sweep"] += 1
        if s.s3_idx != block.seq & FTQ_IDX_MASK:
            self.fail(cycle, f"s3 wrote entry {s.s3_idx}, expected {block.seq & FTQ_IDX_MASK}")
        final = self.scoreboard.s3(cycle, s.s3_idx, s.s3_final, s.s3_obs, block)
        self._check_guess(cycle, block, final)
        self._measure_gap(cycle, block, final)

    def _check_stages(self, cycle, s):
        """The block in s2 updates the speculative state, then the block in s1 reads it."""
        block = self._block_at(cycle - 2)
        if block is not None:
            self.scoreboard.s2(cycle, block)
        block = self._block_at(cycle - 1)
        if block is None:
            return
        if block.first:
            self._check_return_stack(cycle, s, block)
        self.scoreboard.s1(cycle, block)

    def _check_stack_state(self, cycle, s, redirected):
        """The return stack on trace, after the updates of the cycle, is the model's.

        A cycle that takes a redirect is left out, because the squashed
        block in s2 may update the stack before the restore of the next cycle.
        """
        if not self.started or redirected:
            return
        count, top = self.scoreboard.ras_state()
        seen_top = s.ras_top if s.ras_count else None
        if (s.ras_count, seen_top) != (count, top):
            shown = "-" if top is None else f"{top << 1:#x}"
            seen = "-" if seen_top is None else f"{seen_top << 1:#x}"
            self.fail(
                cycle,
                f"return stack after the cycle differs from the model: count {s.ras_count} top {seen}, "
                f"model count {count} top {shown}",
            )

    def _check_return_stack(self, cycle, s, block):
        """The first block after a start or redirect sees the correct path's return stack."""
        count, top = self.scoreboard.ras_state()
        seen_top = s.ras_top if s.ras_count else None
        if (s.ras_count, seen_top) != (count, top):
            shown = "-" if top is None else f"{top << 1:#x}"
            seen = "-" if seen_top is None else f"{seen_top << 1:#x}"
            self.fail(
                cycle,
                f"return stack seen by the first block after a redirect (entry {block.seq & FTQ_IDX_MASK}) "
                f"differs from the model: count {s.ras_count} top {seen}, model count {count} top {shown}",
            )
        self.cover["ras_checked_after_redirect"] += 1
        if count:
            self.cover["ras_checked_nonempty"] += 1

    def _check_guess(self, cycle, block, final):
        """The micro-BTB guesses the last final block of a start, or the fall-through."""
        start = final.start_pc
        guesses = [BlockPred(next_chunk_pc(start), LAST_OFFSET, False, 0, 0)]

        # A sweep clears the micro-BTB for the blocks that enter s0 after it
        floor = max((begin for begin in self.sweep_starts if begin < block.s0_cycle), default=-1)
        learned = [pred for written, pred in self.micro_btb.get(start, []) if floor <= written < block.s0_cycle]
        if block.enables.ubtb:
            if learned:
                guesses.append(learned[-1])
            self.micro_btb.setdefault(start, []).append((cycle, final.pred))
            del self.micro_btb[start][:-4]
        else:
            if block.override:
                self.cover["ubtb_off_override"] += 1
            if learned and learned[-1] == final.pred:
                self.cover["ubtb_off_hit_masked"] += 1

        idx = block.seq & FTQ_IDX_MASK
        if block.override:
            if all(guess == final.pred for guess in guesses):
                self.fail(cycle, f"override of entry {idx} although every possible guess equals the final block")
        elif final.pred not in guesses:
            self.fail(cycle, f"no override of entry {idx} although the micro-BTB cannot hold its final block")
        if block.guess is not None:
            seen = block.guess
            sent = (seen.end_offset, seen.taken, CfiKind(seen.kind), seen.rvc, seen.next_pc)
            shown = [
                (guess.end_offset, guess.taken, CfiKind(guess.kind), guess.rvc, guess.next_pc) for guess in guesses
            ]
            if seen.start_pc != start or sent not in shown:
                self.fail(cycle, f"first request of entry {idx} is neither a learned block nor the fall-through")
            self.cover["guess_seen"] += 1
            if block.override:
                miss = sent == shown[0]
                self.cover["override_after_miss" if miss else "override_after_hit"] += 1
            pred = final.pred
            wanted = (pred.end_offset, pred.taken, CfiKind(pred.kind), pred.rvc, pred.next_pc)
            if not block.override and sent != wanted:
                self.fail(cycle, f"first request of entry {idx} differs from its final block without an override")

    def _measure_gap(self, cycle, block, final):
        follower = self.s0_by_seq.get(block.seq + 1)
        self.s0_by_seq.pop(block.seq, None)
        if follower is None or follower <= block.s0_cycle:
            return
        if self.last_no_room > block.s0_cycle or self.last_redirect > block.s0_cycle:
            return
        bubbles = follower - block.s0_cycle - 1
        if block.override:
            self.gaps["override"].append(bubbles)
            if block.lookup.itp_provided:
                self.gaps["itp_override"].append(bubbles)
                self.cover["itp_override"] += 1
        elif final.pred.taken:
            self.gaps["taken_hit"].append(bubbles)
        else:
            self.gaps["fall_through"].append(bubbles)

    # Update pipeline and errors

    def _check_update(self, cycle, s):
        expected = self.expected_u2.pop(cycle, None)
        commit = expected[0] if expected else None
        if s.u2_valid:
            if commit is None:
                self.fail(cycle, f"u2 write of entry {s.u2_idx} with no commit two cycles earlier")
            if s.u2_idx != commit.idx:
                self.fail(cycle, f"u2 wrote entry {s.u2_idx}, expected {commit.idx}")
            self.scoreboard.commit(cycle, commit, not self.pre_flush(expected[1], cycle))
        elif commit is not None:
            self.fail(cycle, f"commit of entry {commit.idx} has no u2 write")
        idx = self.expected_u3.pop(cycle, None)
        if s.u3_valid:
            if idx is None:
                self.fail(cycle, f"u3 write of entry {s.u3_idx} with no commit three cycles earlier")
            if s.u3_idx != idx:
                self.fail(cycle, f"u3 wrote entry {s.u3_idx}, expected {idx}")
            self.scoreboard.memory_write(cycle)
        elif idx is not None:
            self.fail(cycle, f"commit of entry {idx} has no u3 write")

    def _check_errors(self, cycle, s):
        for kind, idx in s.errors:
            match = next(
                (item for item in self.expected_errors if item[1] == kind and item[2] == idx),
                None,
            )
            if match is None:
                self.fail(cycle, f"unexpected error event {kind.name.lower()} entry {idx}")
            self.expected_errors.remove(match)
            self.stats["errors"] += 1
        for item in self.expected_errors:
            self.fail(cycle, f"no error event for the dropped {ErrKind(item[1]).name.lower()} of entry {item[2]}")

    def _check_waits(self, cycle, s):
        # A corrected block waits in s0 for the end of a sweep, and its figure is kept apart
        if self.await_request is not None and s.sweep_busy:
            since, seq, _, target = self.await_request
            self.await_request = (since, seq, self.sweep_latency, target)
            self.expected_request_by = max(self.expected_request_by, cycle + 2)
        if self.await_request is not None and cycle >= self.expected_request_by:
            self.fail(
                cycle,
                f"no fetch request for corrected entry {self.await_request[1] & FTQ_IDX_MASK} "
                f"two cycles after cycle {self.await_request[0]}",
            )

    # Inputs for the next cycle

    def _plan(self, cycle):
        drive = Drive()
        following = cycle + 1
        self.planned_redirect = None
        self.planned_commit = None
        if self.phase == RESET:
            return drive
        # Fetch keeps its random backpressure and also waits for its own cache misses
        drive.req_ready = self.fetch.ready(following) and not self.memory.cache.fetch_waiting
        if not self.started:
            if self.start_with_commit:
                drive.commit = self.start_commit
            else:
                drive.redirect = self.start_payload
            return drive

        backend = self.backend
        backend.examine(cycle)
        if self.quiet:
            return drive
        backend.maybe_replay(cycle)
        full = self.bpu_seq - self.commit_seq >= FTQ_DEPTH - 1
        if full and not self.first_after_redirect and self.rng.random() < self.knobs.chase_full_rate:
            backend.redirect_youngest(cycle, self.bpu_seq - 1)
            if self.debug:
                youngest = backend.entry_by_seq(self.bpu_seq - 1)
                self.log.info(
                    "cycle %d: queue holds %d, youngest %s",
                    cycle,
                    self.bpu_seq - self.commit_seq,
                    None if youngest is None else (youngest.state, len(youngest.plans)),
                )
        chosen = backend.choose_redirect(following)
        if self.await_commit is not None and self.knobs.defer_while_waiting:
            chosen = None
        entry = backend.choose_commit(following, chosen[0] if chosen else None)

        # Illegal transfers replace a legal one now and then
        if chosen is None and self.rng.random() < self.knobs.illegal_redirect_rate:
            illegal = self._illegal_redirect()
            if illegal is not None:
                drive.redirect = illegal
        if entry is not None:
            drive.commit = backend.commit_payload(entry)
            self.planned_commit = entry
            if drive.redirect is None and chosen is None and self.rng.random() < self.knobs.same_entry_rate:
                drive.redirect = self._junk_redirect(entry.idx)
                self.cover["commit_and_redirect_same_entry"] += 1
        elif drive.redirect is None and self.rng.random() < self.knobs.illegal_commit_rate:
            drive.commit = self._illegal_commit()
        if chosen is not None:
            drive.redirect = chosen[1].redirect
            self.planned_redirect = chosen
            if entry is not None:
                self.cover["commit_and_redirect"] += 1
        return drive

    def _start_redirect(self):
        return Redirect(
            idx=self.rng.randrange(FTQ_DEPTH),
            offset=self.rng.randrange(16),
            kind=CfiKind(self.rng.randrange(len(CfiKind))),
            taken=bool(self.rng.getrandbits(1)),
            rvc=bool(self.rng.getrandbits(1)),
            target=self.backend.start_pc(),
            replay=bool(self.rng.getrandbits(1)),
            empty=bool(self.rng.getrandbits(1)),
        )

    def _junk_redirect(self, idx):
        return Redirect(
            idx=idx,
            offset=self.rng.randrange(16),
            kind=CfiKind(self.rng.randrange(len(CfiKind))),
            taken=bool(self.rng.getrandbits(1)),
            rvc=bool(self.rng.getrandbits(1)),
            target=self.rng.getrandbits(38),
            replay=bool(self.rng.getrandbits(1)),
            empty=bool(self.rng.getrandbits(1)),
        )

    def _illegal_redirect(self):
        occupancy = self.bpu_seq - self.commit_seq
        spare = FTQ_DEPTH - occupancy
        if spare < 4:
            return None
        seq = self.bpu_seq + self.rng.randint(2, spare - 1)
        return self._junk_redirect(seq & FTQ_IDX_MASK)

    def _illegal_commit(self):
        idx = self.rng.randrange(FTQ_DEPTH)
        if self.started and self.commit_seq < self.bpu_seq and idx == self.commit_seq & FTQ_IDX_MASK:
            idx = (idx + 1) & FTQ_IDX_MASK
        cfi = TakenCfi(True, self.rng.randrange(16), CfiKind.JUMP, False, self.rng.getrandbits(38))
        return Commit(idx, self.rng.getrandbits(16), cfi)

    # Figures

    def report(self):
        lines = []
        stats = self.stats
        cycles = stats["cycles"]
        lines.append(
            f"blocks {stats['blocks']}, commits {stats['commits']}, redirects {stats['redirects']}, "
            f"overrides {stats['overrides']}, errors {stats['errors']}, cycles {cycles}"
        )
        for name, values in self.gaps.items():
            if values:
                lines.append(
                    f"bubbles after {name.replace('_', ' ')}: {len(values)} blocks, "
                    f"max {max(values)}, mean {sum(values) / len(values):.3f}"
                )
        for name, values in (
            ("redirect", self.redirect_latency),
            ("commit after a full-queue redirect", self.exception_latency),
            ("redirect that waited for a sweep", self.sweep_latency),
        ):
            if values:
                lines.append(
                    f"first corrected request after {name}: {len(values)} cases, max {max(values)} cycles"
                )
        lines += self.memory.report()
        return lines

    def coverage(self):
        counts = Counter(self.cover)
        counts.update(self.backend.cover)
        counts.update(self.scoreboard.events())
        return counts
