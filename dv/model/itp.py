# Indirect target predictor

from collections import Counter
from dataclasses import dataclass

from .defs import PC_MASK, PC_WIDTH, CfiKind
from .history import ITP_HIST_LENGTHS, ITP_IDX_WIDTH, ITP_TABLES, ITP_TAG_MAX, ITP_TAG_WIDTHS, PATH_WIDTH
from .tage import lfsr_step

ITP_ROWS = 1 << ITP_IDX_WIDTH
IDX_MASK = ITP_ROWS - 1
TAG_MASKS = tuple((1 << width) - 1 for width in ITP_TAG_WIDTHS)

CONF_BITS = 2
CONF_MAX = 3
FAIL_CTR_LIMIT = 255
LFSR_SEED = 0x9E37

# Provider and alternate codes: 0 is no table, i is table Ti
NO_TABLE = 0
LONGEST = ITP_TABLES

PROV_BITS = 3
ENTRY_BITS = ITP_TAG_MAX + PC_WIDTH + CONF_BITS + 1
META_BITS = ITP_TABLES * (ITP_IDX_WIDTH + ITP_TAG_MAX) + 2 * PROV_BITS + CONF_BITS + 2 * PC_WIDTH
S2_BITS = 1 + PC_WIDTH + META_BITS

INDIRECT_KINDS = (CfiKind.IJUMP, CfiKind.ICALL)


def indirect_slot(slots):
    """Position of the first valid slot of an indirect kind, or None."""
    for position, slot in enumerate(slots):
        if slot.valid and slot.kind in INDIRECT_KINDS:
            return position
    return None


# Index and tag

def path_mask(table, path):
    """Path bits that table (0 for T1) hashes: those its history length covers."""
    return path & ((1 << min(ITP_HIST_LENGTHS[table], PATH_WIDTH)) - 1)


def path_swap(value):
    return ((value & 0xFF) << 8) | ((value >> 8) & 0xFF)


def itp_index(table, pc, folds, path):
    """Row of table (0 for T1) for start PC pc, ITP folds and path history."""
    masked = path_mask(table, path)
    return (pc ^ (pc >> 8) ^ folds.tables[table].idx ^ masked ^ (masked >> 8)) & IDX_MASK


def itp_tag(table, pc, folds, path):
    entry = folds.tables[table]
    swapped = path_swap(path_mask(table, path))
    return ((pc >> 18) ^ entry.tag ^ (entry.tag_short << 1) ^ swapped) & TAG_MASKS[table]


# Entries, meta and the s2 result

@dataclass(frozen=True)
class ItpEntry:
    """One table entry. Training writes valid entries, and the sweep leaves invalid ones that never hit."""

    tag: int = 0
    target: int = 0
    conf: int = 0
    valid: bool = True

    def hits(self, tag):
        return self.valid and self.tag == tag

    def pack(self):
        """itp_entry_t: tag above target above confidence above the valid bit."""
        value = (self.tag << (PC_WIDTH + CONF_BITS)) | ((self.target & PC_MASK) << CONF_BITS) | self.conf
        return (value << 1) | int(self.valid)

    @classmethod
    def unpack(cls, value):
        valid = bool(value & 1)
        value >>= 1
        return cls(
            value >> (PC_WIDTH + CONF_BITS),
            (value >> CONF_BITS) & PC_MASK,
            value & ((1 << CONF_BITS) - 1),
            valid,
        )


EMPTY_ENTRY = ItpEntry(valid=False)


@dataclass(frozen=True)
class ItpMeta:
    """Per table (index, tag) at prediction, T1 first, and the lookup result.

    alt_target is the alternate's target, or with no alternate the BTB target
    of the block's indirect slot (zero when the block has none).
    """

    rows: tuple = ((0, 0),) * ITP_TABLES
    provider: int = NO_TABLE
    alt: int = NO_TABLE
    provider_conf: int = 0
    provider_target: int = 0
    alt_target: int = 0

    @property
    def predicted_target(self):
        """The target the indirect slot took."""
        if self.provider != NO_TABLE and self.provider_conf > 0:
            return self.provider_target
        return self.alt_target

    def pack(self):
        """itp_meta_t: indexes (T5 highest), tags, provider, alternate, confidence, targets."""
        value = 0
        for idx, _ in reversed(self.rows):
            value = (value << ITP_IDX_WIDTH) | idx
        for _, tag in reversed(self.rows):
            value = (value << ITP_TAG_MAX) | tag
        value = (value << PROV_BITS) | self.provider
        value = (value << PROV_BITS) | self.alt
        value = (value << CONF_BITS) | self.provider_conf
        value = (value << PC_WIDTH) | (self.provider_target & PC_MASK)
        value = (value << PC_WIDTH) | (self.alt_target & PC_MASK)
        return value

    @classmethod
    def unpack(cls, value):
        alt_target = value & PC_MASK
        value >>= PC_WIDTH
        provider_target = value & PC_MASK
        value >>= PC_WIDTH
        provider_conf = value & ((1 << CONF_BITS) - 1)
        value >>= CONF_BITS
        alt = value & ((1 << PROV_BITS) - 1)
        value >>= PROV_BITS
        provider = value & ((1 << PROV_BITS) - 1)
        value >>= PROV_BITS
        tags = []
        for _ in range(ITP_TABLES):
            tags.append(value & ((1 << ITP_TAG_MAX) - 1))
            value >>= ITP_TAG_MAX
        indexes = []
        for _ in range(ITP_TABLES):
            indexes.append(value & IDX_MASK)
            value >>= ITP_IDX_WIDTH
        rows = tuple(zip(indexes, tags))
        return cls(rows, provider, alt, provider_conf, provider_target, alt_target)


ZERO_META = ItpMeta()


@dataclass(frozen=True)
class ItpPred:
    """itp_s2_t: hit when the ITP gives the indirect slot a target from a tagged table."""

    hit: bool
    target: int
    meta: ItpMeta

    def pack(self):
        return (int(self.hit) << (PC_WIDTH + META_BITS)) | ((self.target & PC_MASK) << META_BITS) | self.meta.pack()

    @classmethod
    def unpack(cls, value):
        return cls(
            bool((value >> (PC_WIDTH + META_BITS)) & 1),
            (value >> META_BITS) & PC_MASK,
            ItpMeta.unpack(value & ((1 << META_BITS) - 1)),
        )


NO_PRED = ItpPred(False, 0, ZERO_META)


@dataclass(frozen=True)
class ItpRead:
    """Entries read in s0: per table the computed (index, tag) and the entry at that index."""

    rows: tuple
    entries: tuple


@dataclass(frozen=True)
class ItpWrite:
    """One entry of one table, written in update stage u3."""

    table: int
    row: int
    entry: ItpEntry


def trains(enabled, slots, taken_cfi):
    """A commit trains the ITP: enabled at s0, an indirect taken CFI at the indirect slot's offset."""
    if not enabled or not taken_cfi.valid or taken_cfi.kind not in INDIRECT_KINDS:
        return False
    position = indirect_slot(slots)
    return position is not None and slots[position].offset == taken_cfi.offset


class Itp:
    def __init__(self):
        self.reset()

    def reset(self):
        """State after reset and the initialization sweep."""
        self.sweep()
        self.lfsr = LFSR_SEED
        self.events = Counter()

    def sweep(self):
        """Initialization sweep or table flush, which leaves the LFSR alone."""
        self.tables = [[EMPTY_ENTRY] * ITP_ROWS for _ in range(ITP_TABLES)]
        self.useful = [[0] * ITP_ROWS for _ in range(ITP_TABLES)]
        self.fail_ctr = 0

    # Prediction

    def read(self, pc, folds, path):
        rows = []
        entries = []
        for table in range(ITP_TABLES):
            idx = itp_index(table, pc, folds, path)
            tag = itp_tag(table, pc, folds, path)
            rows.append((idx, tag))
            entries.append(self.tables[table][idx])
        return ItpRead(tuple(rows), tuple(entries))

    @staticmethod
    def resolve(read, btb_target=0):
        """Provider, alternate and target, with btb_target the indirect slot's BTB target."""
        provider = NO_TABLE
        alt = NO_TABLE
        for table in range(ITP_TABLES - 1, -1, -1):
            if read.entries[table].hits(read.rows[table][1]):
                if provider == NO_TABLE:
                    provider = table + 1
                else:
                    alt = table + 1
                    break

        provider_conf = read.entries[provider - 1].conf if provider != NO_TABLE else 0
        provider_target = read.entries[provider - 1].target if provider != NO_TABLE else 0
        alt_target = read.entries[alt - 1].target if alt != NO_TABLE else btb_target & PC_MASK
        meta = ItpMeta(read.rows, provider, alt, provider_conf, provider_target, alt_target)

        hit = provider != NO_TABLE and (provider_conf > 0 or alt != NO_TABLE)
        return ItpPred(hit, meta.predicted_target if hit else 0, meta)

    def predict(self, pc, folds, path, btb_target=0):
        return self.resolve(self.read(pc, folds, path), btb_target)

    # Training, flop-held state updated at once, memory writes returned

    def train(self, meta, target):
        """u2 of a commit that trains (see trains), with target the committed taken target."""
        writes = []
        events = {"alloc": 0, "alloc_fail": 0, "useful_reset": 0}
        provider = meta.provider
        target &= PC_MASK
        self.events["train"] += 1

        # Provider entry
        if provider != NO_TABLE:
            table = provider - 1
            row, tag = meta.rows[table]
            if meta.provider_target == target:
                entry = ItpEntry(tag, meta.provider_target, min(meta.provider_conf + 1, CONF_MAX))
            elif meta.provider_conf == 0:
                entry = ItpEntry(tag, target, 0)
                self.events["replace"] += 1
            else:
                entry = ItpEntry(tag, meta.provider_target, meta.provider_conf - 1)
            writes.append(ItpWrite(table, row, entry))

        # Useful bit
        if provider != NO_TABLE and meta.provider_target == target and meta.alt_target != target:
            table = provider - 1
            self.useful[table][meta.rows[table][0]] = 1
            self.events["useful_set"] += 1

        # Allocation
        if meta.predicted_target == target:
            return writes, events
        if provider == LONGEST:
            self.events["miss_from_longest"] += 1
            return writes, events
        longer = list(range(provider, ITP_TABLES))
        candidates = [table for table in longer if not self.useful[table][meta.rows[table][0]]]
        if candidates:
            chosen = candidates[1] if len(candidates) >= 2 and self.lfsr & 1 else candidates[0]
            writes.append(ItpWrite(chosen, meta.rows[chosen][0], ItpEntry(meta.rows[chosen][1], target, 0)))
            self.events["alloc"] += 1
            self.events[f"alloc_t{chosen + 1}"] += 1
            if chosen != candidates[0]:
                self.events["alloc_second"] += 1
            events["alloc"] += 1
        else:
            for table in longer:
                self.useful[table][meta.rows[table][0]] = 0
            self.fail_ctr += 1
            self.events["alloc_fail"] += 1
            events["alloc_fail"] += 1
            if self.fail_ctr >= FAIL_CTR_LIMIT:
                self.useful = [[0] * ITP_ROWS for _ in range(ITP_TABLES)]
                self.fail_ctr = 0
                self.events["useful_reset"] += 1
                events["useful_reset"] += 1
        self.lfsr = lfsr_step(self.lfsr)
        return writes, events

    def apply(self, write):
        self.tables[write.table][write.row] = write.entry
