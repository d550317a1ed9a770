"""TAGE unit bench: plays the predictor and the queue around dbp_tage."""

import random
from collections import Counter, deque
from dataclasses import dataclass

from model.bim import Bimodal
from model.defs import LAST_OFFSET, NUM_SLOTS, CfiKind, Commit, Meta, TakenCfi
from model.history import Folds, GlobalHistory, block_bits
from model.tage import ALT_CTR_USE, BASE, S2_BITS, Tage, TagePred, ctr_weak, slot_outcomes

from tage_streams import Adversary
from tage_types import EN_BITS, EN_TAGE, LOOP_META_BITS, UPDATE_BITS, pack_update

CLOCK_NS = 2
SWEEP_ROWS = 512
MIN_COMMIT_LATENCY = 6


class Mismatch(AssertionError):
    pass


class SlotTage(Tage):
    """The model, also counting which slot raised each useful-counter reset."""

    def _train_slot(self, meta, slot, outcome, writes, events):
        resets = events["useful_reset"]
        super()._train_slot(meta, slot, outcome, writes, events)
        if events["useful_reset"] != resets:
            self.events[f"useful_reset_slot{slot}"] += 1


class HistoryView:
    def __init__(self, bits):
        self.bits = bits

    def bit(self, position):
        return (self.bits >> position) & 1


@dataclass
class Block:
    serial: int
    spec: object
    wrong: bool
    s0_cycle: int
    history: int
    folds: Folds
    read: object
    bim_ctrs: tuple
    bim_taken: tuple = (False, False)
    pred: TagePred | None = None
    seen: int | None = None
    directions: tuple = (None, None)
    cond_mask: int = 0
    taken_cfi: TakenCfi = TakenCfi()
    end_offset: int = LAST_OFFSET
    commit_after: int = 0
    tage_en: bool = True
    train: bool = True


@dataclass
class Drive:
    s0_read: int
    s0_pc: int
    s0_folds: int
    s1_bim: int
    u1: int


class TageBench:
    def __init__(self, dut, seed, stream, latency=(MIN_COMMIT_LATENCY, 16), commit_rate=0.85):
        self.dut = dut
        self.rng = random.Random(seed)
        self.stream = stream
        self.latency = latency
        self.commit_rate = commit_rate
        self.tage = SlotTage()
        self.bim = Bimodal()
        self.history = GlobalHistory()
        self.cycle = 0
        self.serial = 0
        self.cover = Counter()
        self.idle_rate = 0.0
        self.active = True
        self.pause_commits = False
        self.on_resolve = None
        self.disable_rate = 0.0
        self.untrain_rate = 0.0
        self.flushing = False
        self._clear_pipeline()

    def _clear_pipeline(self):
        self.s1 = None
        self.s2 = None
        self.queue = deque()
        self.u1 = None
        self.u3_writes = []
        self.events = {"alloc": 0, "alloc_fail": 0, "useful_reset": False}
        self.wrong_left = 0
        self.correct_history = None
        self.recent_commits = deque(maxlen=8)
        self.last_u3_applied = []
        self.bim_writes = []
        self.pending_bim = []

    # Model side, one cycle

    def step(self):
        """Model work of one cycle in the order the specification fixes, then the inputs to drive."""
        cycle = self.cycle
        s1_block = self.s1

        # s1: alternate-use counter and the bimodal prediction
        if s1_block is not None:
            self._resolve(s1_block)

        # s0: memories read before this cycle's writes
        block = self._next_block()

        # u2: flop-held state of the commit taken at u1 last cycle
        alt_before = self.tage.alt_ctr
        writes = []
        self.events = {"alloc": 0, "alloc_fail": 0, "useful_reset": False}
        if self.u1 is not None:
            writes = self._train(self.u1)
        if self.tage.alt_ctr != alt_before and s1_block is not None:
            self.cover["alt_ctr_write_at_s1"] += 1

        # u3: memory writes of the commit trained last cycle
        self._write_memories()
        self.u3_writes = writes

        # u1: the oldest resolved block, when its latency has passed
        commit = self._pick_commit()
        self.u1 = commit

        drive = Drive(
            s0_read=self._read_enable(block),
            s0_pc=block.spec.pc if block is not None else self.rng.getrandbits(38),
            s0_folds=block.folds.pack() if block is not None else self._random_folds(),
            s1_bim=self._bim_bits(s1_block),
            u1=self._update_word(commit),
        )
        self.s2 = s1_block
        self.s1 = block
        self.cycle = cycle + 1
        return drive

    def _read_enable(self, block):
        """The memories are read for a block with TAGE enabled, and at random in an
        idle cycle outside the sweep, as for a block that is squashed later."""
        if block is not None:
            return int(block.tage_en)
        return int(self.active and self.rng.random() < 0.3)

    def _random_folds(self):
        return Folds.of(self.rng.getrandbits(700)).pack()

    def _bim_bits(self, block):
        if block is None:
            return self.rng.getrandbits(NUM_SLOTS)
        return sum(int(value) << slot for slot, value in enumerate(block.bim_taken))

    def _next_block(self):
        if not self.active or self.idle_rate and self.rng.random() < self.idle_rate:
            return None
        wrong = False
        if self.wrong_left > 0:
            spec = self.stream.wrong_block()
            wrong = True
            self.wrong_left -= 1
        else:
            if self.correct_history is not None:
                self.history.restore(self.correct_history)
                self.correct_history = None
            spec = self.stream.next_block(self.history)
            if spec is None:
                return None
        folds = self.history.folds()
        read = self.tage.read(spec.pc, folds)
        block = Block(
            serial=self.serial,
            spec=spec,
            wrong=wrong,
            s0_cycle=self.cycle,
            history=self.history.snapshot(),
            folds=folds,
            read=read,
            bim_ctrs=self.bim.read(spec.pc),
            tage_en=not (self.disable_rate and self.rng.random() < self.disable_rate),
        )
        self.serial += 1

        # Same-cycle and next-cycle meetings with memory writes
        for write in self.u3_writes:
            if write.row == read.rows[write.table][0]:
                self.cover["read_row_in_write_cycle"] += 1
                changed = any(
                    entry is not None and entry != read.entries[write.table][slot]
                    for slot, entry in enumerate(write.entries)
                )
                if changed:
                    self.cover["read_row_in_write_cycle_changed"] += 1
        for write in self.last_u3_applied:
            if write.row == read.rows[write.table][0]:
                self.cover["read_row_after_write_cycle"] += 1
        return block

    def _resolve(self, block):
        """s1 of a block: its T0 input, the model prediction, and the block's real outcome."""
        spec = block.spec
        view = HistoryView(block.history)
        adversary = any(isinstance(rule, Adversary) and rule.enabled for rule in spec.rules if rule)

        # Directions of the rules that do not look at the prediction
        directions = [None, None]
        if not block.wrong and not adversary:
            directions = self._directions(spec, view, None)

        bim_taken = []
        for slot in range(NUM_SLOTS):
            entry = spec.slots[slot]
            if spec.bim_taken is not None:
                bim_taken.append(bool(spec.bim_taken[slot]))
            elif spec.state.get("bim_wrong") and directions[slot] is not None:
                bim_taken.append(not directions[slot])
            elif entry.valid:
                bim_taken.append(block.bim_ctrs[entry.offset] >= 2)
            else:
                bim_taken.append(self.rng.random() < 0.5)
        block.bim_taken = tuple(bim_taken)
        block.pred = self.tage.resolve(block.read, block.bim_taken, self.tage.alt_ctr)
        self._count_lookup(block)

        if block.wrong:
            bits = block_bits(
                [(s.valid, s.kind, block.pred.taken[k] if s.kind == CfiKind.COND else True) for k, s in enumerate(spec.slots)]
            )
            self.history.shift(bits.count, bits.bits)
            return
        if adversary:
            directions = self._directions(spec, view, block.pred.taken)
        block.directions = tuple(directions)
        self._outcome(block)
        if self.on_resolve:
            self.on_resolve(block)

    def _directions(self, spec, view, pred_taken):
        directions = [None, None]
        for slot in range(NUM_SLOTS):
            entry = spec.slots[slot]
            if not entry.valid:
                break
            if spec.cut_end is not None and entry.offset > spec.cut_end:
                break
            if entry.kind != CfiKind.COND:
                directions[slot] = True
                break
            rule = spec.rules[slot]
            value = rule.direction(view, pred_taken[slot] if pred_taken else None) if rule else False
            directions[slot] = bool(value)
            if value:
                break
        return directions

    def _outcome(self, block):
        """Commit fields and history bits of a block on the correct path."""
        spec = block.spec
        cond_mask = 0
        taken_cfi = TakenCfi()
        end_offset = spec.cut_end if spec.cut_end is not None else LAST_OFFSET
        bits = []
        taken_slot = None
        for slot in range(NUM_SLOTS):
            entry = spec.slots[slot]
            direction = block.directions[slot]
            if direction is None:
                break
            if entry.kind == CfiKind.COND:
                cond_mask |= 1 << entry.offset
                bits.append((True, CfiKind.COND, direction))
            if direction:
                taken_cfi = TakenCfi(True, entry.offset, entry.kind, entry.rvc, entry.target)
                end_offset = entry.offset
                taken_slot = slot
                break
        start = spec.pc & 0xF
        extra = spec.extra_cond & ((1 << (end_offset + 1)) - 1) & ~((1 << start) - 1)
        for entry in spec.slots:
            if entry.valid:
                extra &= ~(1 << entry.offset)
        block.cond_mask = cond_mask | extra
        block.taken_cfi = taken_cfi
        block.end_offset = end_offset
        hist = block_bits(bits)
        self.history.shift(hist.count, hist.bits)
        self.stream.taken_successor(spec, taken_slot)

        # Mispredicted blocks send the front end down a wrong path for a while
        mispredicted = any(
            direction is not None and spec.slots[slot].kind == CfiKind.COND and direction != block.pred.taken[slot]
            for slot, direction in enumerate(block.directions)
        )
        if mispredicted and self.stream.wrong_path and self.rng.random() < self.stream.wrong_path:
            self.correct_history = self.history.snapshot()
            self.wrong_left = self.rng.randint(1, 4)
            wrong_bits = self.rng.getrandbits(2)
            self.history.shift(self.rng.randint(0, 2), wrong_bits)

        low, high = self.latency
        block.commit_after = block.s0_cycle + max(MIN_COMMIT_LATENCY, self.rng.randint(low, high))
        if self.flushing:
            block.train = False
        self.queue.append(block)

    def _count_lookup(self, block):
        self.cover["lookups"] += 1
        for slot, meta in enumerate(block.pred.meta.slots):
            self.cover[f"provider_t{meta.provider}"] += 1
            if meta.provider != BASE and ctr_weak(meta.provider_ctr):
                self.cover["weak_provider"] += 1
                if self.tage.alt_ctr >= ALT_CTR_USE and meta.alt_taken != meta.provider_taken:
                    self.cover["alt_prediction_used"] += 1

    def _pick_commit(self):
        if not self.queue or self.pause_commits or not (self.active or self.flushing):
            return None
        head = self.queue[0]
        if self.cycle < head.commit_after or head.seen is None:
            return None
        if self.rng.random() >= self.commit_rate:
            return None
        block = self.queue.popleft()
        if self.untrain_rate and self.rng.random() < self.untrain_rate:
            block.train = False
        return block

    def _update_word(self, block):
        if block is None:
            # Junk payload with valid low must be ignored
            return self.rng.getrandbits(UPDATE_BITS - 1) if self.rng.random() < 0.5 else 0
        spec = block.spec
        seen_meta = block.seen & ((1 << (S2_BITS - NUM_SLOTS)) - 1)
        # The other enables must not matter here, so they are random
        enables = self.rng.getrandbits(EN_BITS) & ~EN_TAGE
        if block.tage_en:
            enables |= EN_TAGE
        return pack_update(
            valid=1,
            idx=block.serial & 63,
            cond_mask=block.cond_mask,
            taken_cfi=block.taken_cfi,
            end_offset=block.end_offset,
            start_pc=spec.pc,
            btb_slots=spec.slots,
            bim_ctrs=block.bim_ctrs,
            tage_meta=seen_meta,
            loop_meta=self.rng.getrandbits(LOOP_META_BITS),
            train=int(block.train),
            enables=enables,
        )

    def _train(self, block):
        spec = block.spec
        outcomes = slot_outcomes(spec.slots, block.end_offset, block.cond_mask, block.taken_cfi)
        if not block.train:
            # A commit with training off leaves every table alone
            self.cover["untrained_commits"] += 1
            return []
        if not block.tage_en:
            # A block with TAGE disabled trains the base only, which is not in this unit
            self.cover["tage_disabled_commits"] += 1
            commit = Commit(block.serial & 63, block.cond_mask, block.taken_cfi)
            self.bim_writes = self.bim.train(Meta(spec.pc, spec.slots, block.bim_ctrs), commit)
            return []
        model_events = Counter(self.tage.events)
        writes, events = self.tage.train(block.pred.meta, outcomes)
        # The counts are per slot, taken from the model's own running totals
        self.events = {
            "alloc": self.tage.events["alloc"] - model_events["alloc"],
            "alloc_fail": self.tage.events["alloc_fail"] - model_events["alloc_fail"],
            "useful_reset": bool(events["useful_reset"]),
        }
        for name in ("alloc_second", "alloc_past_useful", "useful_reset_slot0", "useful_reset_slot1"):
            self.cover[name] += self.tage.events[name] - model_events[name]
        for name, value in self.events.items():
            if value:
                self.cover[name] += 1
            if value == 2:
                self.cover[f"{name}_both_slots"] += 1
        if any(outcome is not None for outcome in outcomes):
            self.cover["trained_commits"] += 1
        rows = {(table, row) for table, (row, _) in enumerate(block.pred.meta.rows)}
        if self.recent_commits and self.recent_commits[-1][0] == self.cycle - 1 and rows & self.recent_commits[-1][1]:
            self.cover["back_to_back_same_row"] += 1
        self.recent_commits.append((self.cycle, rows))
        commit = Commit(block.serial & 63, block.cond_mask, block.taken_cfi)
        meta = Meta(spec.pc, spec.slots, block.bim_ctrs)
        self.bim_writes = self.bim.train(meta, commit)
        self.cover["commits"] += 1
        return writes

    def _write_memories(self):
        applied = []
        for write in self.u3_writes:
            self.tage.apply(write)
            applied.append(write)
        for write in self.pending_bim:
            self.bim.apply(write)
        self.pending_bim = self.bim_writes
        self.bim_writes = []
        self.last_u3_applied = applied

    # Reset

    def reset_model(self):
        self.tage.reset()
        self.bim.reset()
        self.history.reset()
        self._clear_pipeline()

    def start_flush(self):
        """Start of a table flush: no block enters s0, the commit whose u2 falls
        in the first sweep cycle is dropped, and every block predicted before the
        sweep commits with training off, during the sweep or after it."""
        self.active = False
        self.flushing = True
        self.u1 = None
        for block in self.queue:
            block.train = False

    def flush_model(self):
        """End of a table flush: the tables are back at their initial state and
        the LFSR keeps its value."""
        self.flushing = False
        lfsr = self.tage.lfsr
        self.tage.reset()
        self.tage.lfsr = lfsr
        self.bim.reset()
        self.u3_writes = []
        self.last_u3_applied = []
        self.bim_writes = []
        self.pending_bim = []
        for block in self.queue:
            block.train = False
            if block.seen is None:
                block.seen = 0

    # Comparison

    def compare_s2(self, seen_s2):
        """The block in s2 this cycle against its model prediction, before the cycle's model step."""
        block = self.s2
        if block is None:
            return
        if not block.tage_en:
            # Unread, so s2 holds an older block. The commit carries a zero meta.
            block.seen = 0
            self.cover["tage_disabled_blocks"] += 1
            return
        block.seen = seen_s2
        expected = block.pred.pack()
        self.cover["compared"] += 1
        if seen_s2 != expected:
            raise Mismatch(self._describe(block, expected, seen_s2))

    def compare_events(self, seen_events):
        """Event pulses against the u2 decisions of the cycle's model step."""
        expected_events = (self.events["alloc"], self.events["alloc_fail"], int(self.events["useful_reset"]))
        if tuple(int(value) for value in seen_events) != expected_events:
            raise Mismatch(
                f"cycle {self.cycle - 1}: events alloc/fail/reset seen {tuple(int(v) for v in seen_events)}, "
                f"expected {tuple(int(v) for v in expected_events)} (u2 of the commit taken the cycle before)"
            )

    def _describe(self, block, expected, seen):
        want = TagePred.unpack(expected)
        got = TagePred.unpack(seen)
        lines = [
            f"s2 mismatch at cycle {self.cycle} for block {block.serial} ({block.spec.label}) "
            f"pc {block.spec.pc:#011x}, s0 in cycle {block.s0_cycle}",
            f"  history (newest first) {bin(block.history & 0xFFFF)[2:].zfill(16)[::-1]}..., "
            f"bimodal taken {block.bim_taken}, alternate-use counter at s1 used by the model",
        ]
        if want.taken != got.taken:
            lines.append(f"  taken: expected {want.taken}, seen {got.taken}")
        for table in range(6):
            if want.meta.rows[table] != got.meta.rows[table]:
                lines.append(f"  T{table + 1} (index, tag): expected {want.meta.rows[table]}, seen {got.meta.rows[table]}")
        for slot in range(NUM_SLOTS):
            if want.meta.slots[slot] != got.meta.slots[slot]:
                lines.append(f"  slot {slot}: expected {want.meta.slots[slot]}")
                lines.append(f"          seen     {got.meta.slots[slot]}")
                for table in range(6):
                    tag, ctr = block.read.entries[table][slot]
                    lines.append(f"    T{table + 1} row {block.read.rows[table][0]} holds tag {tag} ctr {ctr} (model)")
        return "\n".join(lines)

    def summary(self):
        keys = sorted(self.cover)
        return ", ".join(f"{key} {self.cover[key]}" for key in keys)

