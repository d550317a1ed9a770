"""Packed structs of dbp_pkg at the dbp_loop ports, and its table as held in flops."""

from dataclasses import dataclass

from loop_ref import ENTRIES, SlotPrediction

PC_WIDTH = 38
OFFSET_WIDTH = 4
KIND_WIDTH = 3
FTQ_IDX_WIDTH = 6
WAY_WIDTH = 2
HALFWORDS = 16
SLOTS = 2

CFI_NONE = 0
CFI_COND = 1
CFI_JUMP = 2

BTB_SLOT_BITS = 1 + OFFSET_WIDTH + KIND_WIDTH + 1 + PC_WIDTH + WAY_WIDTH
BTB_LOOKUP_BITS = SLOTS * BTB_SLOT_BITS + 1
CFI_BITS = 1 + OFFSET_WIDTH + KIND_WIDTH + 1 + PC_WIDTH
TAGE_ROW_BITS = 9 + 13
TAGE_SLOT_BITS = 3 + 3 + 3 + 1 + 1 + 1
TAGE_META_BITS = 6 * TAGE_ROW_BITS + SLOTS * TAGE_SLOT_BITS
LOOP_META_BITS = 2 * SLOTS
ITP_TABLES = 5
ITP_META_BITS = ITP_TABLES * (8 + 13) + 3 + 3 + 2 + 2 * PC_WIDTH
EN_BITS = 5
BIM_CTR_BITS = 2
META_BITS = (PC_WIDTH + EN_BITS + SLOTS * BTB_SLOT_BITS + HALFWORDS * BIM_CTR_BITS + TAGE_META_BITS
             + LOOP_META_BITS + ITP_META_BITS)
UPDATE_BITS = 2 + FTQ_IDX_WIDTH + HALFWORDS + CFI_BITS + OFFSET_WIDTH + META_BITS
RESTORE_BITS = 1 + FTQ_IDX_WIDTH + OFFSET_WIDTH + KIND_WIDTH + 1 + 1 + 1 + 2 * PC_WIDTH
LOOP_SLOT_BITS = 1 + 5 + 1 + 1

# ctrl_en_t bits
EN_UBTB = 1 << 0
EN_TAGE = 1 << 1
EN_LOOP = 1 << 2
EN_RAS = 1 << 3
EN_ALL = EN_UBTB | EN_TAGE | EN_LOOP | EN_RAS

COUNT_BITS = 10
ENTRY_FIELDS = [("valid", 1), ("tag", 16), ("direction", 1), ("trip", 10), ("committed", 10),
                ("conf", 2), ("age", 3)]
ENTRY_BITS = sum(width for _, width in ENTRY_FIELDS)


def pack_fields(fields):
    """(value, width) pairs, the first in the most significant bits."""
    word = 0
    for value, width in fields:
        value = int(value)
        if value < 0 or value >> width:
            raise ValueError(f"{value} does not fit {width} bits")
        word = (word << width) | value
    return word


def pack_array(values, width):
    """Packed array [N-1:0], element 0 in the lowest bits."""
    word = 0
    for position, value in enumerate(values):
        word |= int(value) << (width * position)
    return word


@dataclass(frozen=True)
class BtbSlot:
    valid: bool = False
    offset: int = 0
    kind: int = CFI_NONE
    target: int = 0
    way: int = 0


def pack_btb_slot(slot):
    return pack_fields([(slot.valid, 1), (slot.offset, OFFSET_WIDTH), (slot.kind, KIND_WIDTH),
                        (0, 1), (slot.target, PC_WIDTH), (slot.way, WAY_WIDTH)])


def pack_btb_lookup(slots, third):
    return (pack_array([pack_btb_slot(slot) for slot in slots], BTB_SLOT_BITS) << 1) | int(third)


def pack_restore(valid, idx, offset, kind, taken, voided, pc=0, target=0):
    """restore_t: the instruction address and the correct next PC follow the flags."""
    return pack_fields([(valid, 1), (idx, FTQ_IDX_WIDTH), (offset, OFFSET_WIDTH), (kind, KIND_WIDTH),
                        (taken, 1), (0, 1), (voided, 1), (pc, PC_WIDTH), (target, PC_WIDTH)])


@dataclass(frozen=True)
class Update:
    idx: int
    cond_mask: int
    cfi_valid: bool
    cfi_offset: int
    cfi_kind: int
    cfi_target: int
    end_offset: int
    start_pc: int
    btb_slots: tuple
    tage_taken: tuple
    used: tuple
    loop_taken: tuple
    train: bool = True
    enables: int = EN_ALL
    bim_ctrs: tuple = (0,) * HALFWORDS

    @property
    def loop_enabled(self):
        return bool(self.enables & EN_LOOP)

    @property
    def tage_enabled(self):
        return bool(self.enables & EN_TAGE)


def pack_update(update):
    cfi = pack_fields([(update.cfi_valid, 1), (update.cfi_offset, OFFSET_WIDTH),
                       (update.cfi_kind, KIND_WIDTH), (0, 1), (update.cfi_target, PC_WIDTH)])
    btb = pack_array([pack_btb_slot(slot) for slot in update.btb_slots], BTB_SLOT_BITS)
    # Only the TAGE prediction (bit 0 of each slot's meta) reaches the loop predictor. A block
    # with TAGE disabled carries a zero TAGE meta.
    tage = 0
    if update.tage_enabled:
        tage = pack_array([int(taken) for taken in update.tage_taken], TAGE_SLOT_BITS)
    bim = pack_array(update.bim_ctrs, BIM_CTR_BITS)
    loop = pack_fields([(pack_array(update.used, 1), SLOTS), (pack_array(update.loop_taken, 1), SLOTS)])
    # The ITP meta does not concern the loop predictor and stays zero
    meta = pack_fields([(update.start_pc, PC_WIDTH), (update.enables, EN_BITS), (btb, SLOTS * BTB_SLOT_BITS),
                        (bim, HALFWORDS * BIM_CTR_BITS), (tage, TAGE_META_BITS), (loop, LOOP_META_BITS),
                        (0, ITP_META_BITS)])
    return pack_fields([(1, 1), (int(update.train), 1), (update.idx, FTQ_IDX_WIDTH), (update.cond_mask, HALFWORDS),
                        (cfi, CFI_BITS), (update.end_offset, OFFSET_WIDTH), (meta, META_BITS)])


def unpack_loop_s2(word):
    result = []
    for slot in range(SLOTS):
        bits = (word >> (LOOP_SLOT_BITS * slot)) & ((1 << LOOP_SLOT_BITS) - 1)
        result.append(SlotPrediction(bool(bits >> 7), (bits >> 2) & 0x1F, bool((bits >> 1) & 1),
                                     bool(bits & 1)))
    return result


def unpack_entries(word):
    """Training flops, entry 0 in the lowest bits, as dicts of the model's field names."""
    entries = []
    for idx in range(ENTRIES):
        bits = (word >> (ENTRY_BITS * idx)) & ((1 << ENTRY_BITS) - 1)
        fields = {}
        shift = ENTRY_BITS
        for name, width in ENTRY_FIELDS:
            shift -= width
            fields[name] = (bits >> shift) & ((1 << width) - 1)
        entries.append(fields)
    return entries


def unpack_counts(word):
    return [(word >> (COUNT_BITS * idx)) & ((1 << COUNT_BITS) - 1) for idx in range(ENTRIES)]
