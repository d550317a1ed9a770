# Global history and folded histories

from dataclasses import dataclass

from .defs import CfiKind

GHR_LEN = 1024
GHR_MASK = (1 << GHR_LEN) - 1

TAGE_TABLES = 6
TAGE_HIST_LENGTHS = (4, 11, 30, 84, 232, 640)
TAGE_TAG_WIDTHS = (8, 9, 10, 11, 12, 13)
TAGE_IDX_WIDTH = 9
TAGE_TAG_MAX = 13

# Field widths of fold_t, most significant first
FOLD_IDX_BITS = TAGE_IDX_WIDTH
FOLD_TAG_BITS = TAGE_TAG_MAX
FOLD_TAG_SHORT_BITS = TAGE_TAG_MAX - 1
FOLD_BITS = FOLD_IDX_BITS + FOLD_TAG_BITS + FOLD_TAG_SHORT_BITS

ITP_TABLES = 5
ITP_HIST_LENGTHS = (4, 14, 51, 180, 640)
ITP_TAG_WIDTHS = (9, 10, 11, 12, 13)
ITP_IDX_WIDTH = 8
ITP_TAG_MAX = 13

# Field widths of itp_fold_t, most significant first
ITP_FOLD_IDX_BITS = ITP_IDX_WIDTH
ITP_FOLD_TAG_BITS = ITP_TAG_MAX
ITP_FOLD_TAG_SHORT_BITS = ITP_TAG_MAX - 1
ITP_FOLD_BITS = ITP_FOLD_IDX_BITS + ITP_FOLD_TAG_BITS + ITP_FOLD_TAG_SHORT_BITS

PATH_WIDTH = 16
PATH_MASK = (1 << PATH_WIDTH) - 1
PATH_STEP_BITS = 2


def fold(history, length, width):
    """XOR of h_j * 2^(j mod width) over the newest length bits (h_0 is bit 0).

    Halves are folded onto each other at a multiple of width, which keeps j mod width.
    """
    value = history & ((1 << length) - 1)
    chunks = (length + width - 1) // width
    while chunks > 1:
        split = width * ((chunks + 1) // 2)
        value = (value & ((1 << split) - 1)) ^ (value >> split)
        chunks = (chunks + 1) // 2
    return value


@dataclass(frozen=True)
class TableFolds:
    idx: int
    tag: int
    tag_short: int


@dataclass(frozen=True)
class Folds:
    """The three folded registers of every tagged table, T1 first."""

    tables: tuple

    @classmethod
    def of(cls, history):
        tables = []
        for length, tag_width in zip(TAGE_HIST_LENGTHS, TAGE_TAG_WIDTHS):
            tables.append(
                TableFolds(
                    fold(history, length, TAGE_IDX_WIDTH),
                    fold(history, length, tag_width),
                    fold(history, length, tag_width - 1),
                )
            )
        return cls(tuple(tables))

    def pack(self):
        """folds_t, T6 in the most significant bits."""
        value = 0
        for table, entry in enumerate(self.tables):
            word = (entry.idx << (FOLD_TAG_BITS + FOLD_TAG_SHORT_BITS)) | (entry.tag << FOLD_TAG_SHORT_BITS) | entry.tag_short
            value |= word << (FOLD_BITS * table)
        return value

    @classmethod
    def unpack(cls, value):
        tables = []
        for table in range(TAGE_TABLES):
            word = (value >> (FOLD_BITS * table)) & ((1 << FOLD_BITS) - 1)
            tables.append(
                TableFolds(
                    word >> (FOLD_TAG_BITS + FOLD_TAG_SHORT_BITS),
                    (word >> FOLD_TAG_SHORT_BITS) & ((1 << FOLD_TAG_BITS) - 1),
                    word & ((1 << FOLD_TAG_SHORT_BITS) - 1),
                )
            )
        return cls(tuple(tables))


@dataclass(frozen=True)
class ItpFolds:
    """The three folded registers of every ITP table, T1 first."""

    tables: tuple

    @classmethod
    def of(cls, history):
        tables = []
        for length, tag_width in zip(ITP_HIST_LENGTHS, ITP_TAG_WIDTHS):
            tables.append(
                TableFolds(
                    fold(history, length, ITP_IDX_WIDTH),
                    fold(history, length, tag_width),
                    fold(history, length, tag_width - 1),
                )
            )
        return cls(tuple(tables))

    def pack(self):
        """itp_folds_t, T5 in the most significant bits."""
        value = 0
        for table, entry in enumerate(self.tables):
            word = (
                (entry.idx << (ITP_FOLD_TAG_BITS + ITP_FOLD_TAG_SHORT_BITS))
                | (entry.tag << ITP_FOLD_TAG_SHORT_BITS)
                | entry.tag_short
            )
            value |= word << (ITP_FOLD_BITS * table)
        return value

    @classmethod
    def unpack(cls, value):
        tables = []
        for table in range(ITP_TABLES):
            word = (value >> (ITP_FOLD_BITS * table)) & ((1 << ITP_FOLD_BITS) - 1)
            tables.append(
                TableFolds(
                    word >> (ITP_FOLD_TAG_BITS + ITP_FOLD_TAG_SHORT_BITS),
                    (word >> ITP_FOLD_TAG_SHORT_BITS) & ((1 << ITP_FOLD_TAG_BITS) - 1),
                    word & ((1 << ITP_FOLD_TAG_SHORT_BITS) - 1),
                )
            )
        return cls(tuple(tables))


# Path history

def path_bits(target):
    """Two bits folded from the low eight bits of a taken target."""
    return (target ^ (target >> 2) ^ (target >> 4) ^ (target >> 6)) & ((1 << PATH_STEP_BITS) - 1)


def path_shift(path, taken, target):
    """Path history after one block, which moves only when taken."""
    if not taken:
        return path & PATH_MASK
    return ((path << PATH_STEP_BITS) | path_bits(target)) & PATH_MASK


class GlobalHistory:
    """Bit history with h_0 the newest, kept as an integer (bit j is h_j),
    and the path history beside it.

    snapshot() and restore() carry the bits only, so existing users keep an
    integer. The path history is saved with path and restored by passing it
    to restore().
    """

    def __init__(self):
        self.reset()

    def reset(self):
        self.bits = 0
        self.path = 0
        self._folds = None
        self._itp_folds = None

    def bit(self, position):
        return (self.bits >> position) & 1

    def shift(self, count, bits):
        """Shift in count bits, bit 0 of bits first."""
        for position in range(count):
            self.bits = ((self.bits << 1) | ((bits >> position) & 1)) & GHR_MASK
        if count:
            self._folds = None
            self._itp_folds = None

    def shift_path(self, taken, target):
        self.path = path_shift(self.path, taken, target)

    def folds(self):
        if self._folds is None:
            self._folds = Folds.of(self.bits)
        return self._folds

    def itp_folds(self):
        if self._itp_folds is None:
            self._itp_folds = ItpFolds.of(self.bits)
        return self._itp_folds

    def snapshot(self):
        return self.bits

    def restore(self, snapshot, path=None):
        """Bits from snapshot, and the path history too when path is given."""
        self.bits = snapshot & GHR_MASK
        if path is not None:
            self.path = path & PATH_MASK
        self._folds = None
        self._itp_folds = None


# History bits of a block and of a redirect

@dataclass(frozen=True)
class HistBits:
    count: int = 0
    bits: int = 0


NO_BITS = HistBits()


def block_bits(slots):
    """One bit per conditional slot reached, up to and including the first taken slot.

    slots holds (valid, kind, taken) in slot order.
    """
    count = 0
    bits = 0
    for valid, kind, taken in slots:
        if not valid:
            break
        if kind == CfiKind.COND:
            bits |= int(bool(taken)) << count
            count += 1
        if taken:
            break
    return HistBits(count, bits)


def redirect_bits(layout, offset, kind, taken, voided=False):
    """Actual bits of a redirected entry.

    layout holds (valid, offset, cond) per slot as looked up at prediction.
    """
    if voided:
        return NO_BITS
    count = 0
    bits = 0
    for valid, slot_offset, cond in layout:
        if valid and cond and slot_offset < offset:
            count += 1
    if kind == CfiKind.COND and any(valid and slot_offset == offset for valid, slot_offset, _ in layout):
        bits |= int(bool(taken)) << count
        count += 1
    return HistBits(count, bits)
