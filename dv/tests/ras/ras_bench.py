"""Return address stack bench: plays the queue, the prediction pipeline and
the backend around dbp_ras, and checks it against the list-stack model."""

import random
from collections import Counter
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

from ras_model import OP_NONE, OP_POP, OP_POP_PUSH, OP_PUSH, RAS_DEPTH, StackModel, pushes

CLOCK_PERIOD_NS = 2
PC_BITS = 38
PC_MASK = (1 << PC_BITS) - 1
FTQ_DEPTH = 64

# cfi_kind_e
CFI_NONE = 0
CFI_COND = 1
CFI_JUMP = 2
CFI_IJUMP = 3
CFI_CALL = 4
CFI_RET = 5
CFI_POP_PUSH = 6
CFI_ICALL = 7

# Stack operation of each kind: a direct or an indirect call pushes
KIND_OP = {CFI_CALL: OP_PUSH, CFI_ICALL: OP_PUSH, CFI_RET: OP_POP, CFI_POP_PUSH: OP_POP_PUSH}
CALL_KINDS = [CFI_CALL, CFI_ICALL]
PLAIN_KINDS = [CFI_NONE, CFI_COND, CFI_JUMP, CFI_IJUMP]
ALL_OPS = [OP_NONE, OP_PUSH, OP_POP, OP_POP_PUSH]

# Commit fields ahead of the training meta in update_t, most significant first
UPDATE_HEAD_BITS = 1 + 1 + 6 + 16 + (1 + 4 + 3 + 1 + 38) + 4

# ctrl_en_t, which follows the start PC in the meta
EN_BITS = 5
EN_RAS = 1 << 3
EN_OTHERS = ((1 << EN_BITS) - 1) & ~EN_RAS


class Mismatch(AssertionError):
    pass


def call_pc(start_pc, offset):
    return ((start_pc >> 4) << 4) | offset


def after_call(pc, rvc):
    return (pc + (1 if rvc else 2)) & PC_MASK


@dataclass
class TrueBlock:
    """A block of the correct path and the control-flow instruction ending it."""

    start_pc: int
    op: int
    offset: int
    rvc: int
    plain_kind: int
    call_kind: int

    @property
    def kind(self):
        if self.op == OP_PUSH:
            return self.call_kind
        if self.op == OP_POP:
            return CFI_RET
        if self.op == OP_POP_PUSH:
            return CFI_POP_PUSH
        return self.plain_kind

    @property
    def cfi_pc(self):
        return call_pc(self.start_pc, self.offset)

    @property
    def push_addr(self):
        return after_call(self.cfi_pc, self.rvc)


def make_block(rng, op):
    start_pc = rng.getrandbits(PC_BITS)
    offset = rng.randint(start_pc & 0xF, 0xF)
    return TrueBlock(start_pc, op, offset, rng.getrandbits(1), rng.choice(PLAIN_KINDS), rng.choice(CALL_KINDS))


@dataclass
class Entry:
    ptr: int
    true: TrueBlock | None
    true_pos: int | None
    op: int
    push_pc: int
    diverged: bool = False
    s2_cycle: int | None = None
    resolve_at: int | None = None
    redirected_at: int = -1
    s1_read: tuple | None = None
    ras_en: bool = True

    @property
    def idx(self):
        return self.ptr % FTQ_DEPTH


@dataclass
class Knobs:
    fire_rate: float = 0.9
    commit_rate: float = 0.7
    diverge_rate: float = 0.08
    resolve_delay: tuple = (2, 14)
    commit_latency: int = 4
    wrong_redirect_rate: float = 0.03
    replay_rate: float = 0.01
    same_op_redirect_rate: float = 0.01
    void_rate: float = 0.2
    squashed_s2_rate: float = 0.5
    commit_pause: tuple = (0.0, 0)
    ras_off_rate: float = 0.0
    untrain_rate: float = 0.0


class RasBench:
    def __init__(self, dut, seed, stream, knobs=None, log=print):
        self.dut = dut
        self.rng = random.Random(seed)
        self.stream = stream
        self.knobs = knobs or Knobs()
        self.log = log
        self.cycle = 0
        self.cover = Counter()
        self.update_bits = len(dut.ftq_ras_u1_i)
        self.clear()

    def clear(self):
        self.model = StackModel()
        self.true_pos = 0
        self.wrong_path = False
        self.entries = []
        self.bpu_ptr = 0
        self.commit_ptr = 0
        self.s0 = None
        self.s1 = None
        self.first_after_restart = True
        self.pending_restore = None
        self.u1_pending = None
        self.u2_pending = None
        self.pause_left = 0
        self.s1_reads = {}

    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_PERIOD_NS, unit="ns").start())
        await FallingEdge(self.dut.clk_i)
        await self.reset(cycles=3)

    async def reset(self, cycles=2):
        """Assert reset at this falling edge, hold it, and return at the
        falling edge that releases it, so the next step is the first cycle
        out of reset."""
        self.dut.rst_ni.value = 0
        self.idle()
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1
        self.clear()
        self.cover["reset"] += 1

    def idle(self):
        self.dut.pred_ras_s2_valid_i.value = 0
        self.dut.pred_ras_s2_en_i.value = 0
        self.dut.pred_ras_s2_idx_i.value = 0
        self.dut.pred_ras_s2_op_i.value = 0
        self.dut.pred_ras_s2_push_pc_i.value = 0
        self.dut.ftq_ras_restore_i.value = 0
        self.dut.ftq_ras_u1_i.value = 0

    # Packing

    def drive_s2(self, idx, op, push_pc, ras_en=True):
        self.dut.pred_ras_s2_valid_i.value = 1
        self.dut.pred_ras_s2_en_i.value = int(ras_en)
        self.dut.pred_ras_s2_idx_i.value = idx
        self.dut.pred_ras_s2_op_i.value = op
        self.dut.pred_ras_s2_push_pc_i.value = push_pc

    def drive_restore(self, idx, offset, kind, rvc, voided, pc):
        taken = int(kind not in (CFI_NONE, CFI_COND) or self.rng.random() < 0.5)
        value = 1
        target = self.rng.getrandbits(38)
        fields = ((idx, 6), (offset, 4), (kind, 3), (taken, 1), (rvc, 1), (voided, 1), (pc, 38), (target, 38))
        for field, width in fields:
            value = (value << width) | field
        self.dut.ftq_ras_restore_i.value = value

    def drive_update(self, idx, block, ras_en=True):
        if block.op != OP_NONE or self.rng.random() < 0.6:
            kind = block.kind if block.op != OP_NONE else self.rng.choice([CFI_COND, CFI_JUMP, CFI_IJUMP])
            cfi = (1, block.offset, kind, block.rvc, self.rng.getrandbits(PC_BITS))
        else:
            cfi = (0, 0, 0, 0, 0)
        # The table flush does not gate the committed stack, so the training flag is random
        # where a knob asks for it and set otherwise
        train = int(not (self.knobs.untrain_rate and self.rng.random() < self.knobs.untrain_rate))
        head = 1
        fields = [(train, 1), (idx, 6), (self.rng.getrandbits(16), 16)]
        fields += list(zip(cfi, (1, 4, 3, 1, 38)))
        fields.append((self.rng.getrandbits(4), 4))
        for field, width in fields:
            head = (head << width) | field
        meta_bits = self.update_bits - UPDATE_HEAD_BITS
        rest_bits = meta_bits - PC_BITS - EN_BITS
        enables = EN_RAS if ras_en else 0
        if self.knobs.ras_off_rate:
            enables |= self.rng.getrandbits(EN_BITS) & EN_OTHERS
        else:
            enables |= EN_OTHERS
        meta = (block.start_pc << (meta_bits - PC_BITS)) | (enables << rest_bits) | self.rng.getrandbits(rest_bits)
        self.dut.ftq_ras_u1_i.value = (head << meta_bits) | meta

    # Queue and pipeline

    def free_entries(self):
        return FTQ_DEPTH - (self.bpu_ptr - self.commit_ptr)

    def stream_done(self):
        return self.true_pos >= len(self.stream)

    def busy(self):
        return bool(self.entries) or self.pending_restore or self.u1_pending or self.u2_pending

    def new_entry(self):
        entry = Entry(self.bpu_ptr, None, None, OP_NONE, 0)
        rate = self.knobs.ras_off_rate
        entry.ras_en = not (rate and self.rng.random() < rate)
        if not self.wrong_path:
            block = self.stream[self.true_pos]
            entry.true = block
            entry.true_pos = self.true_pos
            self.true_pos += 1
            entry.op = block.op
            entry.push_pc = block.push_addr
            if self.rng.random() < self.knobs.diverge_rate:
                entry.diverged = True
                self.wrong_path = True
                if self.rng.random() < 0.7:
                    entry.op = self.rng.choice(ALL_OPS)
                    entry.push_pc = self.rng.getrandbits(PC_BITS)
        else:
            entry.op = self.rng.choice([OP_NONE, OP_NONE, OP_PUSH, OP_POP, OP_POP_PUSH])
            entry.push_pc = self.rng.getrandbits(PC_BITS)
        self.bpu_ptr += 1
        self.entries.append(entry)
        return entry

    def pick_redirect(self):
        """The entry redirected this cycle, with its actual operation, or None."""
        ready = [entry for entry in self.entries if entry.s2_cycle is not None and entry.s2_cycle + 2 <= self.cycle]
        due = [entry for entry in ready if entry.diverged and entry.resolve_at <= self.cycle]
        if due:
            entry = due[0]
            block = entry.true
            if self.rng.random() < self.knobs.void_rate:
                self.cover["redirect_void"] += 1
                return entry, (0, CFI_NONE, 0, 1, block.start_pc)
            self.cover["redirect_diverged"] += 1
            return entry, (block.offset, block.kind, block.rvc, 0, block.cfi_pc)
        pending = [entry for entry in ready if entry.diverged]
        wrong = [entry for entry in ready if entry.true is None]
        if wrong and pending and self.rng.random() < self.knobs.wrong_redirect_rate:
            entry = self.rng.choice(wrong)
            kind = self.rng.choice([CFI_CALL, CFI_ICALL, CFI_RET, CFI_POP_PUSH, CFI_COND, CFI_IJUMP, CFI_NONE])
            pc = self.rng.getrandbits(PC_BITS)
            self.cover["redirect_wrong_path"] += 1
            return entry, (pc & 0xF, kind, self.rng.getrandbits(1), int(self.rng.random() < 0.2), pc)
        settled = [entry for entry in ready if entry.true is not None and not entry.diverged]
        if settled and not pending and self.rng.random() < self.knobs.replay_rate:
            entry = self.rng.choice(settled)
            self.cover["redirect_replay"] += 1
            return entry, (0, CFI_NONE, 0, 1, entry.true.start_pc)
        if settled and not pending and self.rng.random() < self.knobs.same_op_redirect_rate:
            entry = self.rng.choice(settled)
            block = entry.true
            self.cover["redirect_same_op"] += 1
            return entry, (block.offset, block.kind, block.rvc, 0, block.cfi_pc)
        return None

    def apply_redirect(self, entry, voided, op, addr):
        self.entries = [other for other in self.entries if other.ptr < entry.ptr or (other is entry and not voided)]
        self.bpu_ptr = entry.ptr + (0 if voided else 1)
        self.s0 = None
        self.s1 = None
        self.first_after_restart = True
        entry.redirected_at = self.cycle
        entry.op = op
        entry.push_pc = addr
        if entry.true is not None:
            entry.diverged = False
            self.wrong_path = False
            self.true_pos = entry.true_pos + (0 if voided else 1)

    def commit_candidate(self):
        if not self.entries:
            return None
        entry = self.entries[0]
        if entry.true is None or entry.diverged or entry.s2_cycle is None:
            return None
        if self.cycle < entry.s2_cycle + self.knobs.commit_latency or entry.redirected_at >= self.cycle:
            return None
        return entry

    def commit_allowed(self):
        rate, length = self.knobs.commit_pause
        if self.pause_left:
            self.pause_left -= 1
            return False
        if rate and self.rng.random() < rate:
            self.pause_left = length
            self.cover["commit_pause"] += 1
            return False
        return self.rng.random() < self.knobs.commit_rate

    # One cycle

    async def step(self, fire=True, first=None):
        """Drive one cycle from its falling edge, check the outputs, and
        return at the next falling edge. first: an entry placed in s2 now."""
        knobs = self.knobs
        self.idle()
        s2 = self.s1 if first is None else first
        s1 = self.s0
        self.s0 = None
        self.s1 = None
        free = self.free_entries()

        # Redirect of the last cycle, then the commit in u2
        restoring = self.pending_restore is not None
        if restoring:
            self.model.restore(*self.pending_restore)
            self.pending_restore = None
        if self.u2_pending is not None:
            self.model.commit(*self.u2_pending)
            self.u2_pending = None
            if restoring:
                self.cover["restore_meets_u2"] += 1
        if self.u1_pending is not None:
            idx, block, ras_en = self.u1_pending
            self.drive_update(idx, block, ras_en)
            self.u2_pending = (block.op if ras_en else OP_NONE, block.push_addr)
            if ras_en and block.kind == CFI_ICALL:
                self.cover["commit_icall"] += 1
            if not ras_en and block.op != OP_NONE:
                self.cover["disabled_commit_op"] += 1
            self.u1_pending = None

        # Redirect, which squashes every block in flight
        redirect = self.pick_redirect()
        underflow = False
        if redirect is not None:
            entry, (offset, kind, rvc, voided, pc) = redirect
            self.drive_restore(entry.idx, offset, kind, rvc, voided, pc)
            op = OP_NONE if voided else KIND_OP.get(kind, OP_NONE)
            addr = after_call(pc, rvc)
            # An entry with the stack disabled restores its snapshot and applies no operation
            applied = op if entry.ras_en else OP_NONE
            self.pending_restore = (entry.idx, applied, addr)
            self.apply_redirect(entry, voided, op, addr)
            self.cover[f"restore_op_{applied}"] += 1
            if kind == CFI_ICALL and applied == OP_PUSH:
                self.cover["restore_icall"] += 1
            if not entry.ras_en and op != OP_NONE:
                self.cover["disabled_restore_op"] += 1
            if s2 is not None and self.rng.random() < knobs.squashed_s2_rate:
                squashed_en = not (knobs.ras_off_rate and self.rng.random() < knobs.ras_off_rate)
                self.drive_s2(s2.idx, self.rng.choice(ALL_OPS), self.rng.getrandbits(PC_BITS), squashed_en)
                self.cover["redirect_meets_s2"] += 1
            if restoring:
                self.cover["back_to_back_redirects"] += 1
            s1 = None
        else:
            if s2 is not None:
                self.drive_s2(s2.idx, s2.op, s2.push_pc, s2.ras_en)
                depth = len(self.model.spec)
                underflow = self.model.predict(s2.idx, s2.op if s2.ras_en else OP_NONE, s2.push_pc)
                if not s2.ras_en and s2.op != OP_NONE:
                    self.cover["disabled_s2_op"] += 1
                s2.s2_cycle = self.cycle
                if s2.diverged:
                    s2.resolve_at = self.cycle + self.rng.randint(*knobs.resolve_delay)
                if pushes(s2.op) and s2.ras_en and depth == RAS_DEPTH:
                    self.cover["push_full"] += 1
                if underflow:
                    self.cover["pop_empty"] += 1
                if self.u2_pending is not None and pushes(self.u2_pending[0]):
                    self.cover["s2_meets_u2_push"] += 1
            if fire and (free >= 2 or (free >= 1 and self.first_after_restart)):
                if self.rng.random() < knobs.fire_rate and (self.wrong_path or not self.stream_done()):
                    self.s0 = self.new_entry()
                    self.first_after_restart = False
            elif fire and free < 2:
                self.cover["queue_full"] += 1

        # Commit of the oldest entry, freeing it for s0 from the next cycle
        candidate = self.commit_candidate()
        if candidate is not None and (redirect is None or redirect[0] is not candidate) and self.commit_allowed():
            self.entries.pop(0)
            self.commit_ptr += 1
            self.u1_pending = (candidate.idx, candidate.true, candidate.ras_en)
            self.cover["commit"] += 1

        self.s1 = s1
        await ReadOnly()
        self.check(s1, underflow)
        self.cycle += 1
        await FallingEdge(self.dut.clk_i)

    def read(self, handle):
        value = handle.value
        if not value.is_resolvable:
            raise Mismatch(f"cycle {self.cycle}: {handle._name} is {value}")
        return value.to_unsigned() if hasattr(value, "to_unsigned") else int(value)

    def check(self, s1, underflow):
        dut = self.dut
        seen_count = self.read(dut.ras_count_o)
        seen_top = self.read(dut.ras_top_o)
        seen_underflow = self.read(dut.ras_pred_s2_underflow_o)
        count, top = self.model.top()
        if seen_count != count or seen_top != top:
            raise Mismatch(
                f"cycle {self.cycle}: stack count {seen_count} top {seen_top:#x}, expected {count} {top:#x}"
            )
        if seen_underflow != int(underflow):
            raise Mismatch(f"cycle {self.cycle}: underflow {seen_underflow}, expected {int(underflow)}")
        if s1 is not None:
            valid = self.read(dut.ras_pred_s1_valid_o)
            if valid != int(count > 0):
                raise Mismatch(f"cycle {self.cycle}: s1 valid {valid}, expected {int(count > 0)}")
            if valid:
                target = self.read(dut.ras_pred_s1_target_o)
                if target != top:
                    raise Mismatch(f"cycle {self.cycle}: s1 target {target:#x}, expected {top:#x}")
            s1.s1_read = (valid, top if valid else None)
            if s1.true is not None:
                self.s1_reads[s1.true_pos] = s1.s1_read
            self.cover["s1_checked"] += 1
        self.cover["checked"] += 1
        self.cover["max_live"] = max(self.cover["max_live"], self.bpu_ptr - self.commit_ptr)
        self.cover["max_depth"] = max(self.cover["max_depth"], count)

    async def run(self, limit):
        """Run until the stream is predicted, committed and drained."""
        start = self.cycle
        while self.cycle - start < limit:
            if self.stream_done() and not self.wrong_path and not self.busy():
                break
            await self.step()
        else:
            raise Mismatch(f"stream not drained after {limit} cycles, {len(self.entries)} entries live")
        # Drain check of the bench itself: with nothing in flight, both stacks agree
        assert self.model.spec == self.model.committed, "model stacks differ after the drain"
        self.log(f"ran {self.cycle - start} cycles: {dict(sorted(self.cover.items()))}")


def op_stream(rng, ops):
    return [make_block(rng, op) for op in ops]


def random_ops(rng, length, weights=(5, 2, 2, 1)):
    return rng.choices(ALL_OPS, weights=weights, k=length)


def recursion_ops(depth, body=2):
    return [OP_PUSH] * depth + [OP_NONE] * body + [OP_POP] * depth


def coroutine_ops(rng, length):
    """Pop-then-push swaps between a caller and coroutines at varying depth."""
    ops = []
    while len(ops) < length:
        depth = rng.randint(1, 6)
        ops += [OP_PUSH] * depth
        ops += [rng.choice([OP_POP_PUSH, OP_NONE, OP_POP_PUSH]) for _ in range(rng.randint(2, 8))]
        ops += [OP_POP] * rng.randint(depth - 1, depth + 1)
    return ops

