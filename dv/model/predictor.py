# Block prediction and training at commit

from dataclasses import dataclass

from .bim import Bimodal, BimWrite
from .btb import Btb, BtbWrite
from .defs import (
    FTQ_IDX_MASK,
    LAST_OFFSET,
    NUM_SLOTS,
    PC_MASK,
    BlockPred,
    CfiKind,
    FinalPred,
    Meta,
    chunk_of,
    make_pc,
    next_chunk_pc,
    offset_of,
    redirect_effect,
)


@dataclass
class Entry:
    idx: int
    final: FinalPred
    meta: Meta
    end_offset: int


class ModelError(Exception):
    """The stimulus broke a rule that the model relies on."""


class Predictor:
    def __init__(self):
        self.btb = Btb()
        self.bim = Bimodal()
        self.queue = []

    def reset(self):
        self.btb.reset()
        self.bim.reset()
        self.queue = []

    # Final prediction from the current table contents

    def predict(self, start_pc):
        lookup = self.btb.lookup(start_pc)
        counters = self.bim.read(start_pc)
        slots = lookup.slots

        taken = []
        for slot in slots:
            if not slot.valid:
                taken.append(False)
            elif slot.kind == CfiKind.COND:
                taken.append(counters[slot.offset] >= 2)
            else:
                taken.append(True)

        # Block end and next PC
        chunk = chunk_of(start_pc)
        if slots[0].valid and taken[0]:
            end_offset, block_taken, next_pc = slots[0].offset, True, slots[0].target
        elif slots[1].valid and taken[1]:
            end_offset, block_taken, next_pc = slots[1].offset, True, slots[1].target
        elif lookup.third:
            step = 1 if slots[1].rvc else 2
            end_offset, block_taken = slots[1].offset, False
            next_pc = (make_pc(chunk, slots[1].offset) + step) & PC_MASK
        else:
            end_offset, block_taken, next_pc = LAST_OFFSET, False, next_chunk_pc(start_pc)

        # History bits of the conditional slots reached
        hist_count = 0
        hist_bits = 0
        for slot, slot_taken in zip(slots, taken):
            if not slot.valid:
                break
            if slot.kind == CfiKind.COND:
                hist_bits |= int(slot_taken) << hist_count
                hist_count += 1
            if slot_taken:
                break

        final = FinalPred(
            start_pc=start_pc,
            pred=BlockPred(next_pc, end_offset, block_taken, hist_count, hist_bits),
            slot_valid=tuple(slot.valid for slot in slots),
            slot_offset=tuple(slot.offset if slot.valid else 0 for slot in slots),
            slot_kind=tuple(slot.kind if slot.valid else CfiKind.NONE for slot in slots),
            slot_taken=tuple(taken[i] and slots[i].valid for i in range(NUM_SLOTS)),
        )
        meta = Meta(start_pc=start_pc, slots=slots, bim_ctrs=counters)
        return final, meta

    # Queue of predicted entries, oldest first

    def entry(self, idx):
        for entry in self.queue:
            if entry.idx == idx:
                return entry
        return None

    def write_final(self, idx, final, meta):
        if self.entry(idx) is not None:
            raise ModelError(f"entry {idx} written while still live")
        self.queue.append(Entry(idx, final, meta, final.pred.end_offset))

    def start(self):
        self.queue = []

    def redirect(self, redirect):
        position = next(
            (pos for pos, entry in enumerate(self.queue) if entry.idx == redirect.idx), None
        )
        if position is None:
            raise ModelError(f"redirect of entry {redirect.idx}, which is not live")
        entry = self.queue[position]
        effect = redirect_effect(redirect, offset_of(entry.final.start_pc))
        if effect.voids:
            del self.queue[position:]
        else:
            entry.end_offset = effect.end_offset
            del self.queue[position + 1:]
        return effect

    def commit(self, commit):
        if not self.queue or self.queue[0].idx != (commit.idx & FTQ_IDX_MASK):
            raise ModelError(f"commit of entry {commit.idx}, which is not the oldest")
        entry = self.queue.pop(0)
        writes = self.btb.train(entry.meta, entry.end_offset, commit)
        writes += self.bim.train(entry.meta, commit)
        return writes

    def apply(self, write):
        if isinstance(write, BtbWrite):
            self.btb.apply(write)
        elif isinstance(write, BimWrite):
            self.bim.apply(write)
        else:
            raise TypeError(write)
