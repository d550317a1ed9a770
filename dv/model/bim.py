# Bimodal base predictor

from collections import Counter
from dataclasses import dataclass

from .defs import BIM_CTR_INIT, BIM_CTR_MAX, BIM_ROWS, CHUNK_HALFWORDS, bim_row


@dataclass(frozen=True)
class BimWrite:
    """Counters of one row written in update stage u3, by offset."""

    row: int
    counters: tuple


def base_train_mask(cond_mask, slots, outcomes, providers):
    """Offsets whose bimodal counter trains: a slot that trains TAGE with a tagged provider is left out.

    outcomes holds per slot None when the slot does not train TAGE, and providers the
    slot's TAGE provider (0 for the bimodal base).
    """
    for slot, outcome, provider in zip(slots, outcomes, providers):
        if outcome is not None and provider != 0:
            cond_mask &= ~(1 << slot.offset)
    return cond_mask


class Bimodal:
    def __init__(self):
        self.reset()

    def reset(self):
        self.sweep()
        self.events = Counter()

    def sweep(self):
        self.rows = [[BIM_CTR_INIT] * CHUNK_HALFWORDS for _ in range(BIM_ROWS)]

    def read(self, start_pc):
        return tuple(self.rows[bim_row(start_pc)])

    def train(self, meta, commit, cond_mask=None):
        """cond_mask, when given, replaces the commit's (see base_train_mask)."""
        taken_cfi = commit.taken_cfi
        if cond_mask is None:
            cond_mask = commit.cond_mask
        counters = []
        for offset in range(CHUNK_HALFWORDS):
            if not (cond_mask >> offset) & 1:
                continue
            taken = taken_cfi.valid and taken_cfi.offset == offset
            value = meta.bim_ctrs[offset]
            value = min(value + 1, BIM_CTR_MAX) if taken else max(value - 1, 0)
            counters.append((offset, value))
            self.events["train_taken" if taken else "train_not_taken"] += 1
        if not counters:
            return []
        return [BimWrite(bim_row(meta.start_pc), tuple(counters))]

    def apply(self, write):
        row = self.rows[write.row]
        for offset, value in write.counters:
            row[offset] = value
