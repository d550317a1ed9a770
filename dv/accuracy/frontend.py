"""Block-based decoupled front end at model level, with a choice of direction predictor and the ITP."""

import heapq
import random
from collections import Counter

from model.bim import Bimodal, base_train_mask
from model.btb import Btb
from model.defs import LAST_OFFSET, PC_MASK, CfiKind, Commit, Meta, TakenCfi, make_pc, next_chunk_pc
from model.history import Folds, GlobalHistory, ItpFolds, block_bits, redirect_bits
from model.itp import INDIRECT_KINDS, Itp, indirect_slot, trains
from model.loop import LoopPredictor
from model.tage import Tage, slot_outcomes

COND = int(CfiKind.COND)
INDIRECT = tuple(int(kind) for kind in INDIRECT_KINDS)
FOLD_KEY_MASK = (1 << 640) - 1
CHECKPOINT_KEYS = 256


class FoldCache:
    """Folded histories by the newest 640 history bits, which are all that the folds read."""

    def __init__(self, make=Folds.of, limit=200000):
        self.make = make
        self.limit = limit
        self.table = {}
        self.hits = 0

    def get(self, bits):
        key = bits & FOLD_KEY_MASK
        folds = self.table.get(key)
        if folds is None:
            if len(self.table) >= self.limit:
                self.table.clear()
            folds = self.make(key)
            self.table[key] = folds
        else:
            self.hits += 1
        return folds


# Direction predictors

class Direction:
    """Speculative state beyond the global history; none unless a predictor adds it."""

    def speculate(self, key, meta, slot_taken):
        pass

    def recover(self, key, offset, kind, taken):
        pass


class TagePath(Direction):
    """Bimodal base T0 with the six tagged tables, without the loop predictor.

    Organized as in the reference document on TAGE ("TAGE branch predictor", section on
    structure and prediction), with the rules of the prediction specification.
    """

    name = "TAGE"

    def __init__(self):
        self.bim = Bimodal()
        self.tage = Tage()
        self.folds = FoldCache()

    def predict(self, start_pc, slots, history):
        counters = self.bim.read(start_pc)
        bim_taken = tuple(slot.valid and counters[slot.offset] >= 2 for slot in slots)
        pred = self.tage.predict(start_pc, self.folds.get(history.bits), bim_taken)
        return pred.taken, (counters, pred.meta)

    def train(self, start_pc, slots, meta, commit, end_offset):
        counters, tage_meta = meta
        outcomes = slot_outcomes(slots, end_offset, commit.cond_mask, commit.taken_cfi)
        providers = [slot.provider for slot in tage_meta.slots]
        mask = base_train_mask(commit.cond_mask, slots, outcomes, providers)
        for write in self.bim.train(Meta(start_pc, slots, counters), commit, mask):
            self.bim.apply(write)
        writes, _ = self.tage.train(tage_meta, outcomes)
        for write in writes:
            self.tage.apply(write)

    def storage_bits(self):
        tagged = sum(512 * 2 * (tag + 3 + 2) for tag in (8, 9, 10, 11, 12, 13))
        return 8192 * 2 + tagged


class LoopTagePath(TagePath):
    """The TAGE path with the loop predictor, whose confident prediction replaces TAGE.

    Trained and recovered as in the block model (dv/model/predictor.py). A block takes its
    loop checkpoint under key, and a redirect restores the counts from that checkpoint.
    """

    name = "TAGE+loop"

    def __init__(self):
        super().__init__()
        self.loop = LoopPredictor()

    def predict(self, start_pc, slots, history):
        tage_taken, (counters, tage_meta) = super().predict(start_pc, slots, history)
        loop = self.loop.lookup(start_pc, slots)
        return loop.directions(tage_taken), (counters, tage_meta, loop)

    def speculate(self, key, meta, slot_taken):
        self.loop.update(key, meta[2], slot_taken)

    def recover(self, key, offset, kind, taken):
        self.loop.restore(key, self.loop.actual_outcomes(key, offset, kind, taken))

    def train(self, start_pc, slots, meta, commit, end_offset):
        counters, tage_meta, loop = meta
        super().train(start_pc, slots, (counters, tage_meta), commit, end_offset)
        outcomes = slot_outcomes(slots, end_offset, commit.cond_mask, commit.taken_cfi)
        tage_taken = tuple(slot.tage_taken for slot in tage_meta.slots)
        self.loop.train(start_pc, slots, outcomes, loop.meta(), tage_taken)


class Gshare(Direction):
    """2^16 two-bit counters indexed by the branch PC XOR 16 global history bits.

    Indexed as in the reference document on gshare and speculative global history
    (section on the shift register and the XOR index), from the same speculative history
    as the TAGE path.
    """

    name = "gshare"
    INDEX_BITS = 16
    INIT = 1

    def __init__(self):
        self.mask = (1 << self.INDEX_BITS) - 1
        self.counters = bytearray([self.INIT]) * (1 << self.INDEX_BITS)

    def _index(self, chunk, offset, history_bits):
        return (make_pc(chunk, offset) ^ history_bits) & self.mask

    def predict(self, start_pc, slots, history):
        history_bits = history.bits & self.mask
        chunk = start_pc >> 4
        taken = []
        reads = []
        for slot in slots:
            if slot.valid:
                index = self._index(chunk, slot.offset, history_bits)
                value = self.counters[index]
                taken.append(value >= 2)
                reads.append((slot.offset, index, value))
            else:
                taken.append(False)
        return tuple(taken), (history_bits, reads)

    def train(self, start_pc, slots, meta, commit, end_offset):
        # Every retired conditional branch trains, slotted ones from their prediction-time counter
        history_bits, reads = meta
        chunk = start_pc >> 4
        outcomes = slot_outcomes(slots, end_offset, commit.cond_mask, commit.taken_cfi)
        read_at = {}
        for slot, outcome in zip(slots, outcomes):
            if outcome is not None:
                for offset, index, value in reads:
                    if offset == slot.offset:
                        read_at[offset] = (index, value)
        mask = commit.cond_mask
        taken_cfi = commit.taken_cfi
        while mask:
            offset = (mask & -mask).bit_length() - 1
            mask &= mask - 1
            taken = taken_cfi.valid and taken_cfi.offset == offset
            if offset in read_at:
                index, value = read_at[offset]
            else:
                index = self._index(chunk, offset, history_bits)
                value = self.counters[index]
            self.counters[index] = min(value + 1, 3) if taken else max(value - 1, 0)

    def storage_bits(self):
        return 2 << self.INDEX_BITS


# Final block prediction, as in the prediction specification

def final_block(start_pc, lookup, directions, targets):
    slots = lookup.slots
    taken = [False, False]
    for position, slot in enumerate(slots):
        if slot.valid:
            taken[position] = bool(directions[position]) if slot.kind == CfiKind.COND else True
    chunk = start_pc >> 4
    if slots[0].valid and taken[0]:
        end, block_taken, next_pc = slots[0].offset, True, targets[0]
    elif slots[1].valid and taken[1]:
        end, block_taken, next_pc = slots[1].offset, True, targets[1]
    elif lookup.third:
        step = 1 if slots[1].rvc else 2
        end, block_taken = slots[1].offset, False
        next_pc = (make_pc(chunk, slots[1].offset) + step) & PC_MASK
    else:
        end, block_taken, next_pc = LAST_OFFSET, False, next_chunk_pc(start_pc)
    bits = block_bits([(slot.valid, slot.kind, taken[position]) for position, slot in enumerate(slots)])
    return end, block_taken, next_pc, bits, taken


class FrontEnd:
    """Predicts blocks a fixed number of blocks ahead of their resolution.

    Time counts predicted blocks. A block predicted at time t resolves and commits just
    before the prediction at t + depth. After a misprediction the front end runs on for
    depth - 1 blocks, then the redirect restores the block's history snapshot and shifts
    its actual bits, as in the reference document on gshare and speculative global
    history (section on updating and repairing the history).

    With wrong_path_time off, a redirect takes no time, so a block trains just before the
    correct-path block depth places after it, as the top-level testbench measures the
    design's training delay. Delays, a map from delay to weight, then draws each block's
    delay in place of depth.

    With itp set, the model's ITP gives the target of each block's indirect slot, from the
    folded global history and the path history before the block, and trains at commit.
    Without it the indirect slot takes its BTB target. The path history is kept and
    repaired either way, as the prediction specification states. There is no return stack,
    so returns take their BTB target. With sample_every set, the useful counters of TAGE
    and the useful bits of the ITP are sampled after every sample_every commits.
    """

    def __init__(
        self,
        direction,
        depth=20,
        wrong_path=True,
        wrong_path_time=True,
        delays=None,
        seed=1,
        itp=False,
        sample_every=None,
    ):
        longest = max(delays) if delays else depth
        if 2 * max(depth, longest) >= CHECKPOINT_KEYS:
            raise ValueError(f"depth {max(depth, longest)} needs more than {CHECKPOINT_KEYS} checkpoint keys")
        if delays and wrong_path_time:
            raise ValueError("drawn delays need wrong_path_time off")
        self.direction = direction
        self.depth = depth
        self.wrong_path = wrong_path
        self.wrong_path_time = wrong_path_time
        self.delay_values = list(delays) if delays else None
        self.delay_weights = list(delays.values()) if delays else None
        self.rng = random.Random(seed)
        self.btb = Btb()
        self.itp = Itp() if itp else None
        self.itp_folds = FoldCache(ItpFolds.of)
        self.history = GlobalHistory()
        self.correct_history = GlobalHistory()
        self.time = 0
        self.serial = 0
        self.inflight = []
        self.stats = Counter()
        self.sample_every = sample_every
        self.samples = []

    def _delay(self):
        if self.delay_values is None:
            return self.depth
        return self.rng.choices(self.delay_values, self.delay_weights)[0]

    def _retire_due(self):
        inflight = self.inflight
        while inflight and inflight[0][0] <= self.time:
            _, _, start_pc, slots, (meta, itp_meta), commit, end_offset = heapq.heappop(inflight)
            for write in self.btb.train(Meta(start_pc, slots), end_offset, commit):
                self.btb.apply(write)
            self.direction.train(start_pc, slots, meta, commit, end_offset)
            if self.itp is not None and trains(True, slots, commit.taken_cfi):
                writes, _ = self.itp.train(itp_meta, commit.taken_cfi.target)
                for write in writes:
                    self.itp.apply(write)
            self.stats["commits"] += 1
            if self.sample_every and self.stats["commits"] % self.sample_every == 0:
                self.samples.append((self.stats["commits"], useful_shares(self.direction, self.itp)))

    def _predict(self, start_pc):
        lookup = self.btb.lookup(start_pc)
        slots = lookup.slots
        directions, meta = self.direction.predict(start_pc, slots, self.history)

        # Indirect slot target from the ITP, read only for a block that has one because no other block trains it
        targets = [slot.target for slot in slots]
        itp_meta = None
        indirect = indirect_slot(slots) if self.itp is not None else None
        if indirect is not None:
            folds = self.itp_folds.get(self.history.bits)
            pred = self.itp.predict(start_pc, folds, self.history.path, slots[indirect].target)
            if pred.hit:
                targets[indirect] = pred.target
            itp_meta = pred.meta

        final = final_block(start_pc, lookup, directions, targets)
        self.direction.speculate(self.time % CHECKPOINT_KEYS, meta, final[4])
        return lookup, (meta, itp_meta), final

    def _speculate(self, block_taken, next_pc, bits):
        self.history.shift(bits.count, bits.bits)
        self.history.shift_path(block_taken, next_pc)

    def _wrong_path(self, block_taken, next_pc, bits):
        """Blocks predicted past a misprediction until it resolves; they never train."""
        self._speculate(block_taken, next_pc, bits)
        if not self.wrong_path_time:
            return
        for _ in range(self.depth - 1):
            self._retire_due()
            self.time += 1
            if self.wrong_path:
                _, _, (_, wrong_taken, next_pc, wrong_bits, _) = self._predict(next_pc)
                self._speculate(wrong_taken, next_pc, wrong_bits)
                self.stats["wrong_path_blocks"] += 1

    def run(self, stream, limit=None):
        pcs, sizes, kinds, takens, nexts = stream.pc, stream.size, stream.kind, stream.taken, stream.next_pc
        count = len(pcs) if limit is None else min(limit, len(pcs))
        stats = self.stats
        position = 0
        straddle_start = None
        while position < count:
            self._retire_due()
            start_pc = pcs[position] if straddle_start is None else straddle_start
            straddle_start = None
            lookup, meta, (end, block_taken, next_pc, bits, slot_taken) = self._predict(start_pc)
            snapshot = self.history.snapshot()
            path_snapshot = self.history.path
            predicted_at = self.time
            self.time += 1
            stats["blocks"] += 1

            # Slots reached by the prediction, by offset
            reached = {}
            for number, slot in enumerate(lookup.slots):
                if slot.valid and slot.offset <= end:
                    reached[slot.offset] = (slot, slot_taken[number])

            # Walk the true path until it leaves the predicted block
            chunk = start_pc >> 4
            cond_mask = 0
            index = position
            redirect = False
            while True:
                pc = pcs[index]
                offset = pc & 0xF
                kind = kinds[index]
                taken = takens[index]
                entry = reached.get(offset)
                if kind == COND:
                    cond_mask |= 1 << offset
                    stats["cond_branches"] += 1
                    if entry is None:
                        guess, source = False, "cond_miss_btb"
                    elif entry[0].kind == CfiKind.COND:
                        guess, source = entry[1], "cond_miss_direction"
                    else:
                        guess, source = True, "cond_miss_btb"
                    if guess != bool(taken):
                        stats[source] += 1
                elif kind in INDIRECT:
                    # A reached indirect slot is always the block's taken end, so its target is the next PC
                    stats["indirect_branches"] += 1
                    if entry is None or entry[0].kind not in INDIRECT_KINDS:
                        stats["indirect_miss_btb"] += 1
                    elif next_pc != nexts[index]:
                        stats["indirect_miss_target"] += 1
                if block_taken and offset == end:
                    redirect = not (taken and nexts[index] == next_pc)

                    # A slot of an aliasing chunk can end the block in place with another kind or length
                    slot = entry[0]
                    if not redirect and (slot.kind != kind or slot.rvc != (sizes[index] == 1)):
                        redirect = True
                        stats["kind_mismatch"] += 1
                    break
                if taken:
                    redirect = True
                    break
                fall = pc + sizes[index]
                if index + 1 >= count or (fall >> 4) != chunk or (fall & 0xF) > end:
                    # A 4-byte instruction at offset 15 ends its chunk, and the next block starts at offset 0
                    straddle = offset == LAST_OFFSET and sizes[index] == 2 and next_pc == next_chunk_pc(pc)
                    redirect = block_taken or (next_pc != fall and not straddle)
                    if straddle and not redirect:
                        straddle_start = next_pc
                    break
                index += 1

            # Commit record of the block as it retires
            last_offset = pcs[index] & 0xF
            if takens[index]:
                taken_cfi = TakenCfi(True, last_offset, CfiKind(kinds[index]), sizes[index] == 1, nexts[index])
            else:
                taken_cfi = TakenCfi()
            commit = Commit(0, cond_mask, taken_cfi)
            stats["instructions"] += index - position + 1

            if redirect:
                stats["redirects"] += 1
                layout = [(slot.valid, slot.offset, slot.kind == CfiKind.COND) for slot in lookup.slots]
                actual = redirect_bits(layout, last_offset, CfiKind(kinds[index]), bool(takens[index]))
                self._wrong_path(block_taken, next_pc, bits)
                self.direction.recover(
                    predicted_at % CHECKPOINT_KEYS, last_offset, CfiKind(kinds[index]), bool(takens[index])
                )
                self.history.restore(snapshot, path_snapshot)
                self.history.shift(actual.count, actual.bits)
                self.history.shift_path(kinds[index] != CfiKind.NONE and bool(takens[index]), nexts[index])
                end_offset = last_offset
            else:
                actual = bits
                self._speculate(block_taken, next_pc, bits)
                end_offset = end

            # The history and path history after a redirect must equal the correct path's
            self.correct_history.shift(actual.count, actual.bits)
            self.correct_history.shift_path(bool(takens[index]), nexts[index])
            if (self.history.bits, self.history.path) != (self.correct_history.bits, self.correct_history.path):
                raise AssertionError(f"history differs from the correct path after block at {start_pc << 1:#x}")

            # Train blocks in the order they fall due, which is program order for a fixed depth
            due = predicted_at + self._delay()
            heapq.heappush(self.inflight, (due, self.serial, start_pc, lookup.slots, meta, commit, end_offset))
            self.serial += 1
            position = index + 1
        return stats


def useful_shares(direction, itp):
    """Share of nonzero TAGE useful counters per table, T1 first, then of set ITP useful bits."""
    shares = []
    tage = getattr(direction, "tage", None)
    if tage is not None:
        for table in tage.useful:
            shares.append(sum(1 for row in table for value in row if value) / (len(table) * len(table[0])))
    if itp is not None:
        for table in itp.useful:
            shares.append(sum(1 for value in table if value) / len(table))
    return tuple(shares)
