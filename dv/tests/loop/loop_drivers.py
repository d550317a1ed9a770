"""Stimulus for the loop predictor: a random driver that keeps the stage rules, and a
pipeline that predicts a generated program down true and wrong paths."""

from dataclasses import dataclass, field, replace

from loop_harness import CycleInputs, Final, Lookup, Restore
from loop_ports import CFI_COND, CFI_JUMP, CFI_NONE, EN_ALL, EN_LOOP, EN_TAGE, BtbSlot, Update

FTQ_DEPTH = 64
FTQ_ROOM = FTQ_DEPTH - 2
LAST_OFFSET = 15


def fallthrough(pc):
    """Start of the instruction after a 4-byte instruction at pc."""
    return pc + 2


def random_bim_ctrs(rng):
    return tuple(rng.randrange(4) for _ in range(LAST_OFFSET + 1))


def enables_of(rng, loop_en, tage_en):
    """CTRL enables of a block. The micro-BTB and return stack bits are random, because the
    loop predictor must ignore them."""
    value = rng.getrandbits(4) & ~(EN_LOOP | EN_TAGE)
    if loop_en:
        value |= EN_LOOP
    if tage_en:
        value |= EN_TAGE
    return value


# Random driver


class BranchPattern:
    """Outcome pattern of one branch: a fixed trip count with rare noise."""

    def __init__(self, rng):
        self.trip = rng.choice([0, 1, 2, 3, 4, 6, 9, 17])
        self.loop_dir = rng.random() < 0.8
        self.noise = rng.choice([0.0, 0.0, 0.02, 0.1])
        self.position = 0

    def next(self, rng):
        outcome = self.loop_dir if self.position < self.trip else not self.loop_dir
        self.position = 0 if self.position >= self.trip else self.position + 1
        if rng.random() < self.noise:
            outcome = not outcome
        return outcome


class RandomDriver:
    """Every port at random, within the stage rules of the prediction pipeline."""

    def __init__(self, harness, rng, chunks=8, aliases=4, commit_rate=0.8, redirect_rate=0.04,
                 sweep_rate=0.002, s1_rate=0.85, s2_rate=0.85, repeat_rate=0.2, loop_off_rate=0.0,
                 tage_off_rate=0.0, untrain_rate=0.0):
        self.harness = harness
        self.loop_off_rate = loop_off_rate
        self.tage_off_rate = tage_off_rate
        self.untrain_rate = untrain_rate
        # The enables and the bimodal row are drawn only when a knob asks for them, so that the
        # other tests keep their stimulus
        self.vary_enables = bool(loop_off_rate or tage_off_rate or untrain_rate)
        self.repeat_rate = repeat_rate
        self.last_block = None
        self.rng = rng
        self.commit_rate = commit_rate
        self.redirect_rate = redirect_rate
        self.sweep_rate = sweep_rate
        self.s1_rate = s1_rate
        self.s2_rate = s2_rate
        base = [rng.randrange(1 << 20, 1 << 33) for _ in range(chunks)]
        # Chunks whose branches share tags with another chunk's
        for _ in range(aliases):
            chunk = rng.choice(base)
            mix = rng.randrange(1, 1 << 12) << 4
            base.append(chunk ^ (((mix << 16) ^ mix) >> 4))
        self.chunks = base
        self.patterns = {}
        self.prev_s1 = None
        self.prev_s2 = False
        self.redirect_last = False
        self.sweep_left = 0

    def random_slots(self):
        offsets = sorted(self.rng.sample(range(LAST_OFFSET + 1), self.rng.choice([0, 1, 2, 2, 2, 3])))
        start = self.rng.randint(0, offsets[0]) if offsets else self.rng.randint(0, LAST_OFFSET)
        slots = []
        for offset in offsets[:2]:
            kind = CFI_COND if self.rng.random() < 0.85 else CFI_JUMP
            slots.append(BtbSlot(True, offset, kind, self.rng.randrange(1 << 38), self.rng.randrange(4)))
        while len(slots) < 2:
            slots.append(BtbSlot())
        return start, tuple(slots), len(offsets) > 2

    def random_block(self):
        chunk = self.rng.choice(self.chunks)
        start, slots, third = self.random_slots()
        enabled = not (self.loop_off_rate and self.rng.random() < self.loop_off_rate)
        return Lookup((chunk << 4) | start, slots, third, enabled)

    def final_directions(self, lookup, preds):
        taken = [False, False]
        update = [False, False]
        reached = True
        for slot, btb in enumerate(lookup.slots):
            if not btb.valid:
                break
            if btb.kind != CFI_COND:
                taken[slot] = True
            elif preds[slot].confident and self.rng.random() < 0.9:
                taken[slot] = preds[slot].taken
            else:
                taken[slot] = self.rng.random() < 0.5
            update[slot] = reached and btb.kind == CFI_COND
            if taken[slot]:
                reached = False
        for slot in range(2):
            if not update[slot] and self.rng.random() < 0.5:
                taken[slot] = self.rng.random() < 0.5
        if update[0] and taken[0]:
            update[1] = False
        return Final(tuple(update), tuple(taken))

    def random_commit(self):
        # A loop body commits the same block again and again
        if self.last_block is not None and self.rng.random() < self.repeat_rate:
            chunk, start, slots, third = self.last_block
        else:
            chunk = self.rng.choice(self.chunks)
            start, slots, third = self.random_slots()
        self.last_block = (chunk, start, slots, third)
        start_pc = (chunk << 4) | start
        cond_mask = 0
        cfi = None
        end = LAST_OFFSET
        outcomes = []
        for btb in slots:
            if not btb.valid:
                break
            if btb.kind == CFI_COND:
                pattern = self.patterns.setdefault((chunk, btb.offset), BranchPattern(self.rng))
                outcome = pattern.next(self.rng)
                if self.rng.random() < 0.95:
                    cond_mask |= 1 << btb.offset
            else:
                outcome = True
            outcomes.append(outcome)
            if outcome:
                cfi = btb
                end = btb.offset
                break
        if cfi is None and third:
            end = slots[1].offset
        # A redirect can cut the block short of a slot
        if self.rng.random() < 0.05:
            end = self.rng.randint(start, end)
            if cfi is not None and cfi.offset > end:
                cfi = None
        # Conditional branches outside the slots
        if self.rng.random() < 0.1:
            cond_mask |= 1 << self.rng.randint(start, end)
        tage = []
        used = []
        loop_taken = []
        for slot in range(2):
            outcome = outcomes[slot] if slot < len(outcomes) else self.rng.random() < 0.5
            tage.append(outcome if self.rng.random() < 0.7 else not outcome)
            override = self.rng.random() < 0.3
            used.append(override)
            loop_taken.append(outcome if self.rng.random() < 0.8 else not outcome)
        extra = {}
        if self.vary_enables:
            loop_en = not (self.loop_off_rate and self.rng.random() < self.loop_off_rate)
            tage_en = not (self.tage_off_rate and self.rng.random() < self.tage_off_rate)
            extra = {
                "train": not (self.untrain_rate and self.rng.random() < self.untrain_rate),
                "enables": enables_of(self.rng, loop_en, tage_en),
                "bim_ctrs": random_bim_ctrs(self.rng),
            }
            if not loop_en:
                used = [False, False]
        return Update(
            idx=self.rng.randrange(64),
            cond_mask=cond_mask,
            cfi_valid=cfi is not None,
            cfi_offset=cfi.offset if cfi else 0,
            cfi_kind=cfi.kind if cfi else 0,
            cfi_target=cfi.target if cfi else 0,
            end_offset=end,
            start_pc=start_pc,
            btb_slots=slots,
            tage_taken=tuple(tage),
            used=tuple(used),
            loop_taken=tuple(loop_taken),
            **extra,
        )

    async def step(self):
        rng = self.rng
        inputs = CycleInputs()
        if self.sweep_left > 0:
            self.sweep_left -= 1
            inputs.sweep = True
        elif rng.random() < self.sweep_rate:
            self.sweep_left = rng.randint(1, 6)
            inputs.sweep = True

        restore_cycle = self.redirect_last
        redirect = None
        if not inputs.sweep and self.harness.checkpoints and rng.random() < self.redirect_rate:
            redirect = Restore(
                idx=rng.choice(sorted(self.harness.checkpoints)),
                offset=rng.randint(0, LAST_OFFSET),
                kind=rng.choice([CFI_COND, CFI_COND, CFI_COND, CFI_NONE, CFI_JUMP]),
                taken=rng.random() < 0.5,
                voided=rng.random() < 0.15,
            )
            inputs.restore = redirect

        s2_block = None
        if self.prev_s1 is not None and redirect is None and not restore_cycle and rng.random() < self.s2_rate:
            lookup, preds = self.prev_s1
            inputs.s2 = self.final_directions(lookup, preds)
            s2_block = lookup
        if self.prev_s2 and redirect is None:
            inputs.s3_idx = rng.randrange(64)
        if not restore_cycle and redirect is None and rng.random() < self.s1_rate:
            inputs.s1 = self.random_block()
        if not inputs.sweep and rng.random() < self.commit_rate:
            inputs.commit = self.random_commit()

        preds = await self.harness.cycle(inputs)
        self.prev_s1 = (inputs.s1, preds) if inputs.s1 is not None else None
        self.prev_s2 = s2_block is not None
        self.redirect_last = redirect is not None


# Program-driven pipeline


@dataclass(frozen=True)
class Branch:
    ident: int
    offset: int
    kind: int
    target: int
    behavior: tuple


class Program:
    """Chunks laid out in a row with self loops, bottom-tested and top-tested loops and
    forward branches. The last chunk jumps back to the first."""

    def __init__(self, rng, chunks=24, trips=(0, 1, 2, 3, 4, 5, 7, 10, 14, 25)):
        self.rng = rng
        self.base = rng.randrange(1 << 20, 1 << 32)
        self.count = chunks
        self.trips = trips
        self.layout = [dict() for _ in range(chunks)]
        self.next_ident = 0
        self._generate()
        self.branches = {self.base + index: sorted(self.layout[index].values(), key=lambda b: b.offset)
                         for index in range(chunks)}

    def pc(self, index, offset=0):
        return ((self.base + index) << 4) | offset

    def _add(self, index, offset, kind, target, behavior):
        if offset in self.layout[index]:
            return
        self.layout[index][offset] = Branch(self.next_ident, offset, kind, target, behavior)
        self.next_ident += 1

    def _free_offset(self, index, low=0, high=14):
        choices = [offset for offset in range(low, high + 1, 2) if offset not in self.layout[index]]
        return self.rng.choice(choices) if choices else None

    def _forward_branches(self, index, last, count):
        """Random branches of chunk index that jump forward, at most to chunk last."""
        for _ in range(count):
            offset = self._free_offset(index, 0, 12)
            if offset is None:
                return
            if index < last and self.rng.random() < 0.7:
                target = self.pc(self.rng.randint(index + 1, last), 2 * self.rng.randint(0, 6))
            else:
                target = self.pc(index, self.rng.randrange(offset + 2, 16, 2))
            self._add(index, offset, CFI_COND, target, ("random", self.rng.choice([0.03, 0.5, 0.97])))

    def _generate(self):
        rng = self.rng
        index = 0
        last = self.count - 1
        while index < last:
            room = last - index
            choice = rng.random()
            if choice < 0.3:
                # Self loop, with a forward branch before it at times
                offset = self._free_offset(index, 4, 14)
                start = 2 * rng.randint(0, offset // 2)
                self._add(index, offset, CFI_COND, self.pc(index, start), ("loop", rng.choice(self.trips), True))
                self._forward_branches(index, index, rng.choice([0, 0, 1]))
                index += 1
            elif choice < 0.55 and room >= 2:
                # Bottom-tested loop over two or three chunks, an inner self loop inside
                length = rng.randint(2, min(3, room))
                end = index + length - 1
                for body in range(index, end):
                    if rng.random() < 0.3:
                        offset = self._free_offset(body, 6, 12)
                        self._add(body, offset, CFI_COND, self.pc(body, 0), ("loop", rng.choice(self.trips), True))
                    self._forward_branches(body, end, rng.choice([0, 1, 1, 2]))
                offset = self._free_offset(end, 6, 14)
                self._add(end, offset, CFI_COND, self.pc(index), ("loop", rng.choice(self.trips), True))
                index += length
            elif choice < 0.75 and room >= 3:
                # Top-tested loop: the header leaves when taken, the latch jumps back
                length = rng.randint(1, min(2, room - 2))
                latch = index + length
                offset = self._free_offset(index, 0, 8)
                self._add(index, offset, CFI_COND, self.pc(latch + 1), ("loop", rng.choice(self.trips), False))
                for body in range(index + 1, latch + 1):
                    self._forward_branches(body, latch, rng.choice([0, 1]))
                self._add(latch, 14, CFI_JUMP, self.pc(index), ("taken",))
                index = latch + 1
            else:
                self._forward_branches(index, min(index + 3, last), rng.choice([0, 1, 2, 3]))
                index += 1
        self._add(last, 14, CFI_JUMP, self.pc(0), ("taken",))

    def block(self, start_pc):
        """BTB view of a block: its first two branches at or after the start, and whether a
        third follows."""
        chunk = start_pc >> 4
        start = start_pc & 0xF
        found = [branch for branch in self.branches.get(chunk, []) if branch.offset >= start]
        return found[:2], len(found) > 2

    def random_start(self):
        index = self.rng.randrange(self.count)
        return self.pc(index, 2 * self.rng.randint(0, 7))


class Oracle:
    """True outcomes, from each branch's execution count so that a replay can give one back."""

    def __init__(self, seed):
        self.seed = seed
        self.counts = {}

    def value(self, branch, count):
        behavior = branch.behavior
        if behavior[0] == "loop":
            trip, loop_dir = behavior[1], behavior[2]
            return loop_dir if count % (trip + 1) < trip else not loop_dir
        if behavior[0] == "random":
            mix = (self.seed * 1_000_003 + branch.ident * 7919 + count * 104_729) & 0xFFFFFFFF
            mix = (mix * 2_654_435_761) & 0xFFFFFFFF
            return (mix >> 8) / float(1 << 24) < behavior[1]
        return True

    def outcome(self, branch):
        count = self.counts.get(branch.ident, 0)
        self.counts[branch.ident] = count + 1
        return self.value(branch, count)

    def undo(self, branch):
        self.counts[branch.ident] -= 1


@dataclass
class Block:
    start_pc: int
    branches: list
    third: bool
    true_path: bool
    idx: int | None = None
    lookup: object = None
    s3_cycle: int | None = None
    commit: Update | None = None
    redirect_cycle: int | None = None
    executed: list = field(default_factory=list)
    used: tuple = (False, False)
    loop_taken: tuple = (False, False)
    tage: tuple = (False, False)
    loop_en: bool = True
    tage_en: bool = True
    train: bool = True
    bim_ctrs: tuple = (0,) * (LAST_OFFSET + 1)

    def slots(self):
        slots = [BtbSlot(True, b.offset, b.kind, b.target, b.ident % 4) for b in self.branches]
        while len(slots) < 2:
            slots.append(BtbSlot())
        return tuple(slots)


@dataclass
class PendingRedirect:
    block: Block
    due: int
    restore: Restore
    resume_pc: int
    commit: Update | None


class PipelineDriver:
    """Predicts the program one block a cycle through s1, s2 and s3, follows wrong paths after
    a misprediction until the redirect, and commits the true path in order."""

    def __init__(self, harness, rng, program, oracle, junk_rate=0.06, issue_rate=0.9, commit_rate=0.6,
                 replay_rate=0.02, redirect_delay=(0, 12), commit_latency=2, tage_right=0.8,
                 tage_loop_dir=0.85, loop_off_rate=0.0, tage_off_rate=0.0, untrain_rate=0.0):
        self.harness = harness
        self.loop_off_rate = loop_off_rate
        self.tage_off_rate = tage_off_rate
        self.untrain_rate = untrain_rate
        self.vary_enables = bool(loop_off_rate or tage_off_rate or untrain_rate)
        self.rng = rng
        self.program = program
        self.oracle = oracle
        self.junk_rate = junk_rate
        self.issue_rate = issue_rate
        self.commit_rate = commit_rate
        self.replay_rate = replay_rate
        self.redirect_delay = redirect_delay
        self.commit_latency = commit_latency
        self.tage_right = tage_right
        self.tage_loop_dir = tage_loop_dir
        self.sweep_left = 0
        self.restart()

    def restart(self):
        """Start over on the true path at the program's first chunk, as after a reset."""
        self.cycle = 0
        self.next_pc = self.program.pc(0)
        self.next_true = True
        self.resume_cycle = 0
        self.s2_block = None
        self.s3_block = None
        self.ftq = []
        self.next_idx = 0
        self.redirect = None

    def flush(self, cycles):
        """A table flush: the sweep runs for some cycles, and no block predicted before it
        ever trains."""
        self.sweep_left = cycles
        for block in self.ftq:
            block.train = False

    # Directions of one block in s2

    def tage_guess(self, branch, actual):
        rng = self.rng
        if branch.behavior[0] == "loop":
            if rng.random() < self.tage_loop_dir:
                return branch.behavior[2]
            return rng.random() < 0.5
        if actual is not None and rng.random() < self.tage_right:
            return actual
        if actual is not None:
            return not actual
        return rng.random() < 0.5

    def predict(self, block, cycle):
        """Final directions, the successor, and for a true-path block its outcomes and any
        redirect it needs."""
        rng = self.rng
        preds = block.lookup
        taken = [False, False]
        update = [False, False]
        used = [False, False]
        loop_taken = [False, False]
        tage = [rng.random() < 0.5, rng.random() < 0.5]
        if self.vary_enables:
            block.bim_ctrs = random_bim_ctrs(rng)
        actual_path = block.true_path
        mispredict = None
        executed = []
        next_pc = None
        end = LAST_OFFSET
        actual_end = None

        for slot, branch in enumerate(block.branches):
            used[slot] = preds[slot].hit and preds[slot].confident
            loop_taken[slot] = preds[slot].taken
            if branch.kind != CFI_COND:
                taken[slot] = True
                end = branch.offset
                next_pc = branch.target
                if actual_path and mispredict is None:
                    actual_end = (branch.offset, True, branch)
                break
            update[slot] = True
            actual = None
            if actual_path and mispredict is None:
                actual = self.oracle.outcome(branch)
                executed.append((branch, actual))
            if block.tage_en:
                tage[slot] = self.tage_guess(branch, actual)
            else:
                tage[slot] = block.bim_ctrs[branch.offset] >= 2
            taken[slot] = preds[slot].taken if used[slot] else tage[slot]
            if actual is not None and taken[slot] != actual:
                mispredict = (slot, branch, actual)
                actual_end = (branch.offset, actual, branch)
            if taken[slot]:
                end = branch.offset
                next_pc = branch.target
                if actual is not None and mispredict is None:
                    actual_end = (branch.offset, True, branch)
                break
        # Unreached slots keep a guess and their lookup
        for slot in range(len(block.branches)):
            if not update[slot] and block.branches[slot].kind == CFI_COND:
                used[slot] = block.lookup[slot].hit and block.lookup[slot].confident
                loop_taken[slot] = block.lookup[slot].taken
                taken[slot] = block.lookup[slot].taken if used[slot] else tage[slot]

        if next_pc is None:
            if block.third:
                end = block.branches[1].offset
                next_pc = fallthrough((block.start_pc & ~0xF) | end)
            else:
                end = LAST_OFFSET
                next_pc = ((block.start_pc >> 4) + 1) << 4
        if actual_path and actual_end is None:
            actual_end = (end, False, None)

        final = Final(tuple(update), tuple(taken))
        block.executed = executed
        block.used = tuple(used)
        block.loop_taken = tuple(loop_taken)
        block.tage = tuple(tage)

        if not actual_path:
            return final, next_pc, False

        chunk_pc = block.start_pc & ~0xF
        if mispredict is not None:
            slot, branch, actual = mispredict
            resume = branch.target if actual else fallthrough(chunk_pc | branch.offset)
            commit = self.commit_of(block, executed, branch.offset, branch if actual else None)
            restore = Restore(block.idx, branch.offset, CFI_COND, actual, False)
            self.schedule(block, cycle, restore, resume, commit)
            self.harness.cover["mispredicts"] += 1
            return final, next_pc, False

        offset, ended_taken, branch = actual_end
        block.commit = self.commit_of(block, executed, offset, branch if ended_taken else None)
        if self.rng.random() < self.replay_rate:
            self.replay(block, cycle, offset)
            return final, next_pc, False
        for slot in range(len(executed)):
            if used[slot]:
                self.harness.cover["override_right"] += 1
                if tage[slot] != executed[slot][1]:
                    self.harness.cover["override_beat_tage"] += 1
        return final, next_pc, True

    def commit_of(self, block, executed, end, taken_branch):
        cond_mask = 0
        for branch, _ in executed:
            if branch.offset <= end:
                cond_mask |= 1 << branch.offset
        return Update(
            idx=block.idx,
            cond_mask=cond_mask,
            cfi_valid=taken_branch is not None,
            cfi_offset=taken_branch.offset if taken_branch else 0,
            cfi_kind=taken_branch.kind if taken_branch else 0,
            cfi_target=taken_branch.target if taken_branch else 0,
            end_offset=end,
            start_pc=block.start_pc,
            btb_slots=block.slots(),
            tage_taken=block.tage,
            used=block.used,
            loop_taken=block.loop_taken,
            enables=enables_of(self.rng, block.loop_en, block.tage_en) if self.vary_enables else EN_ALL,
            bim_ctrs=block.bim_ctrs,
        )

    def replay(self, block, cycle, end):
        """A replay or a completing non-branch trap at an offset of a correctly predicted block."""
        rng = self.rng
        start = block.start_pc & 0xF
        chunk_pc = block.start_pc & ~0xF
        offset = 2 * rng.randint((start + 1) // 2, min(end, 14) // 2)
        slot_offsets = {branch.offset for branch in block.branches}
        complete = offset not in slot_offsets and rng.random() < 0.3
        keep = [(branch, actual) for branch, actual in block.executed
                if branch.offset < offset or (complete and branch.offset <= offset)]
        for branch, _ in reversed(block.executed[len(keep):]):
            self.oracle.undo(branch)
        if complete:
            commit = self.commit_of(block, keep, offset, None)
            restore = Restore(block.idx, offset, CFI_NONE, False, False)
            self.schedule(block, cycle, restore, fallthrough(chunk_pc | offset), commit)
            self.harness.cover["non_branch_redirects"] += 1
            return
        voided = offset == start
        commit = None if voided else self.commit_of(block, keep, offset - 1, None)
        restore = Restore(block.idx, offset, CFI_NONE, False, voided)
        self.schedule(block, cycle, restore, chunk_pc | offset, commit)
        self.harness.cover["replays"] += 1
        if voided:
            self.harness.cover["voided"] += 1

    def schedule(self, block, cycle, restore, resume_pc, commit):
        due = cycle + 2 + self.rng.randint(*self.redirect_delay)
        self.redirect = PendingRedirect(block, due, restore, resume_pc, commit)
        block.commit = None

    # One cycle

    async def step(self):
        rng = self.rng
        cycle = self.cycle
        inputs = CycleInputs()
        if self.sweep_left > 0:
            self.sweep_left -= 1
            inputs.sweep = True

        redirect_now = False
        pending = self.redirect
        if pending is not None and cycle >= pending.due and not inputs.sweep:
            redirect_now = True
            inputs.restore = pending.restore
            block = pending.block
            position = self.ftq.index(block)
            if pending.restore.voided:
                del self.ftq[position:]
                self.next_idx = block.idx
            else:
                del self.ftq[position + 1:]
                self.next_idx = (block.idx + 1) % FTQ_DEPTH
                block.commit = pending.commit
                block.redirect_cycle = cycle
            self.next_pc = pending.resume_pc
            self.next_true = True
            self.resume_cycle = cycle + 2
            self.redirect = None
            self.s2_block = None
            self.s3_block = None

        s2_block = None
        if not redirect_now:
            if self.s3_block is not None:
                inputs.s3_idx = self.s3_block.idx
                self.s3_block.s3_cycle = cycle
            if self.s2_block is not None:
                s2_block = self.s2_block
                final, next_pc, still_true = self.predict(s2_block, cycle)
                inputs.s2 = final
                self.next_pc = next_pc
                self.next_true = s2_block.true_path and still_true

        issued = None
        can_issue = not redirect_now and cycle >= self.resume_cycle and len(self.ftq) < FTQ_ROOM
        if can_issue and rng.random() < self.issue_rate:
            if s2_block is not None and rng.random() < self.junk_rate:
                # A wrong micro-BTB guess, looked up in s1 and squashed by the s2 override
                junk = Block(self.program.random_start(), [], False, False)
                junk.branches, junk.third = self.program.block(junk.start_pc)
                inputs.s1 = Lookup(junk.start_pc, junk.slots(), junk.third)
                self.resume_cycle = cycle + 2
                self.harness.cover["s2_overrides"] += 1
            else:
                branches, third = self.program.block(self.next_pc)
                issued = Block(self.next_pc, branches, third, self.next_true, idx=self.next_idx)
                issued.loop_en = not (self.loop_off_rate and rng.random() < self.loop_off_rate)
                issued.tage_en = not (self.tage_off_rate and rng.random() < self.tage_off_rate)
                self.next_idx = (self.next_idx + 1) % FTQ_DEPTH
                self.ftq.append(issued)
                inputs.s1 = Lookup(issued.start_pc, issued.slots(), third, issued.loop_en)

        if not inputs.sweep and self.ftq:
            head = self.ftq[0]
            ready = (
                head.commit is not None
                and head.s3_cycle is not None
                and cycle >= head.s3_cycle + self.commit_latency
                and (head.redirect_cycle is None or cycle > head.redirect_cycle)
                and (self.redirect is None or self.redirect.block is not head)
            )
            if ready and rng.random() < self.commit_rate:
                if not head.true_path:
                    raise AssertionError("bench would commit a wrong-path block")
                train = head.train and not (self.untrain_rate and rng.random() < self.untrain_rate)
                inputs.commit = head.commit if train else replace(head.commit, train=False)
                self.ftq.pop(0)
                self.harness.cover["commits"] += 1

        lookup = await self.harness.cycle(inputs)
        if issued is not None:
            issued.lookup = lookup
        self.s3_block = s2_block
        self.s2_block = issued
        self.cycle += 1
