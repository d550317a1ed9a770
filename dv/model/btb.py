# Main BTB

from collections import Counter
from dataclasses import dataclass, replace

from .defs import (
    BTB_ALLOC_BUF_DEPTH,
    BTB_SETS,
    BTB_WAYS,
    EMPTY_SLOT,
    BtbEntry,
    CfiKind,
    Slot,
    btb_set,
    btb_tag,
    offset_of,
)


@dataclass(frozen=True)
class AllocRecord:
    set: int
    tag: int
    offset: int
    way: int


@dataclass(frozen=True)
class BtbWrite:
    """One way of one set, written in update stage u3 (entry None clears valid only)."""

    set: int
    way: int
    entry: BtbEntry | None


@dataclass(frozen=True)
class BtbLookup:
    slots: tuple
    third: bool


def plru_victim(bits):
    b0 = bits & 1
    b1 = (bits >> 1) & 1
    b2 = (bits >> 2) & 1
    return 2 + b2 if b0 else b1


def plru_touch(bits, way):
    b0 = bits & 1
    b1 = (bits >> 1) & 1
    b2 = (bits >> 2) & 1
    if way < 2:
        b0 = 1
        b1 = 1 - way
    else:
        b0 = 0
        b2 = 3 - way
    return b0 | (b1 << 1) | (b2 << 2)


class Btb:
    def __init__(self):
        self.reset()

    def reset(self):
        self.sweep()
        self.events = Counter()

    def sweep(self):
        """Initialization sweep or table flush: ways, valid bits, pseudo-LRU and buffer."""
        self.memory = [[BtbEntry() for _ in range(BTB_WAYS)] for _ in range(BTB_SETS)]
        self.valid = [[False] * BTB_WAYS for _ in range(BTB_SETS)]
        self.plru = [0] * BTB_SETS
        self.alloc_buffer = [None] * BTB_ALLOC_BUF_DEPTH
        self.packed_buffer = []
        self.allocated = False

    # Prediction

    def lookup(self, start_pc):
        set_idx = btb_set(start_pc)
        tag = btb_tag(start_pc)
        start_offset = offset_of(start_pc)
        hits = sorted(
            (entry.offset, way)
            for way, entry in enumerate(self.memory[set_idx])
            if entry.valid and entry.tag == tag and entry.offset >= start_offset
        )
        slots = [EMPTY_SLOT, EMPTY_SLOT]
        third = False
        if hits:
            slots[0] = self._slot(set_idx, hits[0][1])
            above = [hit for hit in hits if hit[0] > slots[0].offset]
            if above:
                slots[1] = self._slot(set_idx, above[0][1])
                third = any(hit[0] > slots[1].offset for hit in above)
        return BtbLookup(tuple(slots), third)

    def _slot(self, set_idx, way):
        entry = self.memory[set_idx][way]
        return Slot(True, entry.offset, entry.kind, entry.rvc, entry.target, way)

    # Training, flop-held state updated at once, memory writes returned

    def train(self, meta, end_offset, commit):
        set_idx = btb_set(meta.start_pc)
        tag = btb_tag(meta.start_pc)
        taken_cfi = commit.taken_cfi
        writes = []
        self.allocated = False

        # Invalidate unconfirmed slots
        for slot in meta.slots:
            if not slot.valid or slot.offset > end_offset:
                continue
            cond_seen = slot.kind == CfiKind.COND and (commit.cond_mask >> slot.offset) & 1
            taken_seen = taken_cfi.valid and taken_cfi.offset == slot.offset
            if cond_seen or taken_seen:
                continue
            self.valid[set_idx][slot.way] = False
            self._drop_records(set_idx, slot.way)
            writes.append(BtbWrite(set_idx, slot.way, None))
            self.events["invalidate"] += 1

        if not taken_cfi.valid:
            return writes

        new_entry = BtbEntry(
            True, tag, taken_cfi.offset, CfiKind(taken_cfi.kind), bool(taken_cfi.rvc), taken_cfi.target
        )
        hit = next(
            (slot for slot in meta.slots if slot.valid and slot.offset == taken_cfi.offset), None
        )
        matches = [
            rec
            for rec in self.alloc_buffer
            if rec is not None and rec.set == set_idx and rec.tag == tag and rec.offset == taken_cfi.offset
        ]
        if len(matches) > 1:
            raise AssertionError(f"{len(matches)} allocation records match set {set_idx}")
        record = matches[0] if matches else None

        # Count where a buffer that closed its gaps would have decided otherwise
        packed = any(
            rec.set == set_idx and rec.tag == tag and rec.offset == taken_cfi.offset for rec in self.packed_buffer
        )
        if hit is None and packed != (record is not None):
            self.events["buffer_gap_decides"] += 1

        # Update a hit
        if hit is not None:
            way = hit.way
            if (hit.kind, hit.rvc, hit.target) != (new_entry.kind, new_entry.rvc, new_entry.target):
                self.valid[set_idx][way] = True
                writes.append(BtbWrite(set_idx, way, new_entry))
                self.events["hit_rewrite"] += 1
            else:
                self.events["hit_keep"] += 1

        # Update a recent allocation
        elif record is not None:
            way = record.way
            self.valid[set_idx][way] = True
            writes.append(BtbWrite(set_idx, way, new_entry))
            self.events["buffer_rewrite"] += 1

        # Allocate
        else:
            invalid = [way for way in range(BTB_WAYS) if not self.valid[set_idx][way]]
            if invalid:
                way = invalid[0]
                self.events["alloc_invalid"] += 1
            else:
                way = plru_victim(self.plru[set_idx])
                self.events["alloc_victim"] += 1
            self._drop_records(set_idx, way)
            self._push(AllocRecord(set_idx, tag, taken_cfi.offset, way))
            self.allocated = True
            self.valid[set_idx][way] = True
            writes.append(BtbWrite(set_idx, way, new_entry))

        self.plru[set_idx] = plru_touch(self.plru[set_idx], way)
        return writes

    def _push(self, record):
        """Shift every position, dropping the last one even past an empty position."""
        self.alloc_buffer = [record] + self.alloc_buffer[:-1]
        self.packed_buffer = ([record] + self.packed_buffer)[:BTB_ALLOC_BUF_DEPTH]

    def _drop_records(self, set_idx, way):
        """Empty the positions that name the way, leaving the others in place."""
        self.alloc_buffer = [
            None if rec is not None and rec.set == set_idx and rec.way == way else rec
            for rec in self.alloc_buffer
        ]
        self.packed_buffer = [rec for rec in self.packed_buffer if not (rec.set == set_idx and rec.way == way)]

    def apply(self, write):
        if write.entry is None:
            old = self.memory[write.set][write.way]
            self.memory[write.set][write.way] = replace(old, valid=False)
        else:
            self.memory[write.set][write.way] = write.entry
