# TAGE direction predictor

from collections import Counter
from dataclasses import dataclass

from .defs import NUM_SLOTS, CfiKind
from .history import TAGE_IDX_WIDTH, TAGE_TABLES, TAGE_TAG_MAX, TAGE_TAG_WIDTHS

TAGE_ROWS = 1 << TAGE_IDX_WIDTH
IDX_MASK = TAGE_ROWS - 1
TAG_MASKS = tuple((1 << width) - 1 for width in TAGE_TAG_WIDTHS)

CTR_BITS = 3
CTR_MIN = -4
CTR_MAX = 3
CTR_INIT = -1
TAG_INIT = 0
USEFUL_MAX = 3
ALT_CTR_MAX = 15
ALT_CTR_INIT = 8
ALT_CTR_USE = 8
FAIL_CTR_LIMIT = 255
LFSR_BITS = 16
LFSR_SEED = 0xACE1

# Provider and alternate codes: 0 is the bimodal base, i is table Ti
BASE = 0
LONGEST = TAGE_TABLES

PROV_BITS = 3
ROW_META_BITS = TAGE_IDX_WIDTH + TAGE_TAG_MAX
SLOT_META_BITS = 2 * PROV_BITS + CTR_BITS + 3
META_BITS = TAGE_TABLES * ROW_META_BITS + NUM_SLOTS * SLOT_META_BITS
S2_BITS = NUM_SLOTS + META_BITS


def tage_index(table, pc, folds):
    """Row of table (0 for T1) for start PC pc."""
    return (pc ^ (pc >> TAGE_IDX_WIDTH) ^ folds.tables[table].idx) & IDX_MASK


def tage_tag(table, pc, folds):
    width = TAGE_TAG_WIDTHS[table]
    entry = folds.tables[table]
    return ((pc >> 18) ^ entry.tag ^ (entry.tag_short << 1)) & ((1 << width) - 1)


def lfsr_step(value):
    feedback = ((value >> 15) ^ (value >> 13) ^ (value >> 12) ^ (value >> 10)) & 1
    return ((value << 1) | feedback) & ((1 << LFSR_BITS) - 1)


def ctr_taken(ctr):
    return ctr >= 0


def ctr_weak(ctr):
    return ctr in (0, -1)


def ctr_encode(ctr):
    return ctr & ((1 << CTR_BITS) - 1)


def ctr_decode(bits):
    bits &= (1 << CTR_BITS) - 1
    return bits - (1 << CTR_BITS) if bits >> (CTR_BITS - 1) else bits


# Training meta and the s2 result

@dataclass(frozen=True)
class TageSlotMeta:
    provider: int = BASE
    alt: int = BASE
    provider_ctr: int = 0
    provider_taken: bool = False
    alt_taken: bool = False
    tage_taken: bool = False

    def pack(self):
        return (
            (self.provider << (PROV_BITS + CTR_BITS + 3))
            | (self.alt << (CTR_BITS + 3))
            | (ctr_encode(self.provider_ctr) << 3)
            | (int(self.provider_taken) << 2)
            | (int(self.alt_taken) << 1)
            | int(self.tage_taken)
        )

    @classmethod
    def unpack(cls, value):
        return cls(
            provider=(value >> (PROV_BITS + CTR_BITS + 3)) & ((1 << PROV_BITS) - 1),
            alt=(value >> (CTR_BITS + 3)) & ((1 << PROV_BITS) - 1),
            provider_ctr=ctr_decode(value >> 3),
            provider_taken=bool((value >> 2) & 1),
            alt_taken=bool((value >> 1) & 1),
            tage_taken=bool(value & 1),
        )


@dataclass(frozen=True)
class TageMeta:
    """Per table (index, tag) at prediction, T1 first, and per slot the lookup result."""

    rows: tuple
    slots: tuple

    def pack(self):
        """tage_meta_t: rows (T6 highest) above slots (slot 1 highest)."""
        value = 0
        for table, (idx, tag) in enumerate(self.rows):
            value |= ((idx << TAGE_TAG_MAX) | tag) << (ROW_META_BITS * table)
        value <<= NUM_SLOTS * SLOT_META_BITS
        for slot, meta in enumerate(self.slots):
            value |= meta.pack() << (SLOT_META_BITS * slot)
        return value

    @classmethod
    def unpack(cls, value):
        slots = tuple(
            TageSlotMeta.unpack((value >> (SLOT_META_BITS * slot)) & ((1 << SLOT_META_BITS) - 1))
            for slot in range(NUM_SLOTS)
        )
        rows_value = value >> (NUM_SLOTS * SLOT_META_BITS)
        rows = []
        for table in range(TAGE_TABLES):
            word = (rows_value >> (ROW_META_BITS * table)) & ((1 << ROW_META_BITS) - 1)
            rows.append((word >> TAGE_TAG_MAX, word & ((1 << TAGE_TAG_MAX) - 1)))
        return cls(tuple(rows), slots)


@dataclass(frozen=True)
class TagePred:
    taken: tuple
    meta: TageMeta

    def pack(self):
        """tage_s2_t: taken (slot 1 highest) above the meta."""
        taken = sum(int(bool(value)) << slot for slot, value in enumerate(self.taken))
        return (taken << META_BITS) | self.meta.pack()

    @classmethod
    def unpack(cls, value):
        taken = tuple(bool((value >> (META_BITS + slot)) & 1) for slot in range(NUM_SLOTS))
        return cls(taken, TageMeta.unpack(value & ((1 << META_BITS) - 1)))


@dataclass(frozen=True)
class TageRead:
    """Rows read in s0: per table the computed index and tag and the (tag, ctr) of each slot."""

    rows: tuple
    entries: tuple


@dataclass(frozen=True)
class TageWrite:
    """One merged row write of one table in u3, per slot (tag, ctr) or None."""

    table: int
    row: int
    entries: tuple


# Slots that train and their outcomes

def slot_outcomes(btb_slots, end_offset, cond_mask, taken_cfi):
    """Per slot None when it does not train, else its direction."""
    outcomes = []
    for slot in btb_slots:
        confirmed = (
            slot.valid
            and slot.kind == CfiKind.COND
            and slot.offset <= end_offset
            and (cond_mask >> slot.offset) & 1
        )
        if confirmed:
            outcomes.append(bool(taken_cfi.valid and taken_cfi.offset == slot.offset))
        else:
            outcomes.append(None)
    return tuple(outcomes)


class Tage:
    def __init__(self):
        self.reset()

    def reset(self):
        """State after reset and the initialization sweep."""
        self.sweep()
        self.lfsr = LFSR_SEED
        self.events = Counter()

    def sweep(self):
        """Initialization sweep or table flush, which leaves the LFSR alone."""
        self.tags = [[[TAG_INIT] * NUM_SLOTS for _ in range(TAGE_ROWS)] for _ in range(TAGE_TABLES)]
        self.ctrs = [[[CTR_INIT] * NUM_SLOTS for _ in range(TAGE_ROWS)] for _ in range(TAGE_TABLES)]
        self.useful = [[[0] * NUM_SLOTS for _ in range(TAGE_ROWS)] for _ in range(TAGE_TABLES)]
        self.alt_ctr = ALT_CTR_INIT
        self.fail_ctr = 0

    # Prediction

    def read(self, pc, folds):
        rows = []
        entries = []
        row_bits = (pc ^ (pc >> TAGE_IDX_WIDTH)) & IDX_MASK
        tag_bits = pc >> 18
        for table, entry in enumerate(folds.tables):
            idx = row_bits ^ entry.idx
            tag = (tag_bits ^ entry.tag ^ (entry.tag_short << 1)) & TAG_MASKS[table]
            rows.append((idx, tag))
            tags = self.tags[table][idx]
            ctrs = self.ctrs[table][idx]
            entries.append(((tags[0], ctrs[0]), (tags[1], ctrs[1])))
        return TageRead(tuple(rows), tuple(entries))

    def resolve(self, read, bim_taken, alt_ctr, enabled=True):
        """Tag compare, provider and alternate, and the alternate-use switch.

        With the tagged tables disabled every slot takes the bimodal direction
        and records the base as provider and alternate.
        """
        taken = []
        slots = []
        rows = read.rows
        entries = read.entries
        if not enabled:
            for slot in range(NUM_SLOTS):
                base_taken = bool(bim_taken[slot])
                taken.append(base_taken)
                slots.append(TageSlotMeta(BASE, BASE, 0, base_taken, base_taken, base_taken))
            return TagePred(tuple(taken), TageMeta(rows, tuple(slots)))
        for slot in range(NUM_SLOTS):
            provider = BASE
            alt = BASE
            for table in range(TAGE_TABLES - 1, -1, -1):
                if entries[table][slot][0] == rows[table][1]:
                    if provider == BASE:
                        provider = table + 1
                    else:
                        alt = table + 1
                        break

            base_taken = bool(bim_taken[slot])
            provider_ctr = entries[provider - 1][slot][1] if provider != BASE else 0
            provider_taken = provider_ctr >= 0 if provider != BASE else base_taken
            alt_taken = entries[alt - 1][slot][1] >= 0 if alt != BASE else base_taken

            if provider != BASE and provider_ctr in (0, -1) and alt_ctr >= ALT_CTR_USE:
                tage_taken = alt_taken
            else:
                tage_taken = provider_taken
            taken.append(tage_taken)
            slots.append(TageSlotMeta(provider, alt, provider_ctr, provider_taken, alt_taken, tage_taken))
        return TagePred(tuple(taken), TageMeta(rows, tuple(slots)))

    def predict(self, pc, folds, bim_taken):
        """Lookup against the current tables and alternate-use counter."""
        return self.resolve(self.read(pc, folds), bim_taken, self.alt_ctr)

    # Training, flop-held state updated at once, memory writes returned

    def train(self, meta, outcomes):
        writes = {}
        events = {"alloc": 0, "alloc_fail": 0, "useful_reset": 0}
        for slot in range(NUM_SLOTS):
            outcome = outcomes[slot]
            if outcome is None:
                continue
            self.events["train"] += 1
            self._train_slot(meta, slot, bool(outcome), writes, events)
        merged = []
        for table in sorted(writes):
            entries = [None] * NUM_SLOTS
            for slot, entry in writes[table].items():
                entries[slot] = entry
            merged.append(TageWrite(table, meta.rows[table][0], tuple(entries)))
        return merged, events

    def _train_slot(self, meta, slot, outcome, writes, events):
        info = meta.slots[slot]
        provider = info.provider
        tagged = provider != BASE
        weak = tagged and ctr_weak(info.provider_ctr)
        differ = info.provider_taken != info.alt_taken

        # Alternate-use counter
        if weak and differ:
            if info.alt_taken == outcome:
                self.alt_ctr = min(self.alt_ctr + 1, ALT_CTR_MAX)
            else:
                self.alt_ctr = max(self.alt_ctr - 1, 0)

        # Provider counter
        if tagged:
            table = provider - 1
            step = 1 if outcome else -1
            ctr = min(max(info.provider_ctr + step, CTR_MIN), CTR_MAX)
            writes.setdefault(table, {})[slot] = (meta.rows[table][1], ctr)

        # Useful counter
        if tagged and differ:
            table = provider - 1
            row = meta.rows[table][0]
            value = self.useful[table][row][slot]
            if info.provider_taken == outcome:
                self.useful[table][row][slot] = min(value + 1, USEFUL_MAX)
            else:
                self.useful[table][row][slot] = max(value - 1, 0)

        # Allocation
        if info.tage_taken == outcome or provider == LONGEST:
            return
        longer = list(range(provider, TAGE_TABLES))
        candidates = [table for table in longer if self.useful[table][meta.rows[table][0]][slot] == 0]
        if candidates:
            chosen = candidates[1] if len(candidates) >= 2 and self.lfsr & 1 else candidates[0]
            writes.setdefault(chosen, {})[slot] = (meta.rows[chosen][1], 0 if outcome else -1)
            self.events["alloc"] += 1
            self.events[f"alloc_t{chosen + 1}"] += 1
            if chosen != longer[0] and candidates[0] != longer[0]:
                self.events["alloc_past_useful"] += 1
            if chosen != candidates[0]:
                self.events["alloc_second"] += 1
            events["alloc"] += 1
        else:
            for table in longer:
                row = meta.rows[table][0]
                self.useful[table][row][slot] = max(self.useful[table][row][slot] - 1, 0)
            self.fail_ctr += 1
            self.events["alloc_fail"] += 1
            events["alloc_fail"] += 1
            if self.fail_ctr >= FAIL_CTR_LIMIT:
                self.useful = [[[0] * NUM_SLOTS for _ in range(TAGE_ROWS)] for _ in range(TAGE_TABLES)]
                self.fail_ctr = 0
                self.events["useful_reset"] += 1
                events["useful_reset"] += 1
        self.lfsr = lfsr_step(self.lfsr)

    def apply(self, write):
        for slot, entry in enumerate(write.entries):
            if entry is None:
                continue
            tag, ctr = entry
            self.tags[write.table][write.row][slot] = tag
            self.ctrs[write.table][write.row][slot] = ctr
