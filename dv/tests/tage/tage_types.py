"""Packed structs of dbp_pkg as seen at the dbp_tage ports."""

from model.defs import CHUNK_HALFWORDS, NUM_SLOTS
from model.itp import META_BITS as ITP_META_BITS
from model.tage import META_BITS

PC_WIDTH = 38
OFFSET_WIDTH = 4
KIND_WIDTH = 3
IDX_WIDTH = 6
WAY_WIDTH = 2
BIM_CTR_WIDTH = 2
LOOP_META_BITS = 2 * NUM_SLOTS
EN_BITS = 5

# ctrl_en_t bits
EN_UBTB = 1 << 0
EN_TAGE = 1 << 1
EN_LOOP = 1 << 2
EN_RAS = 1 << 3
EN_ITP = 1 << 4
EN_ALL = EN_UBTB | EN_TAGE | EN_LOOP | EN_RAS | EN_ITP


def pack_fields(fields):
    """(value, width) pairs, first in the most significant bits."""
    word = 0
    for value, width in fields:
        value = int(value)
        if value < 0 or value >> width:
            raise ValueError(f"{value} does not fit {width} bits")
        word = (word << width) | value
    return word


def pack_cfi(cfi):
    return pack_fields(
        [
            (cfi.valid, 1),
            (cfi.offset, OFFSET_WIDTH),
            (int(cfi.kind), KIND_WIDTH),
            (cfi.rvc, 1),
            (cfi.target, PC_WIDTH),
        ]
    )


CFI_BITS = 1 + OFFSET_WIDTH + KIND_WIDTH + 1 + PC_WIDTH


def pack_btb_slot(slot):
    return pack_fields(
        [
            (slot.valid, 1),
            (slot.offset, OFFSET_WIDTH),
            (int(slot.kind), KIND_WIDTH),
            (slot.rvc, 1),
            (slot.target, PC_WIDTH),
            (slot.way, WAY_WIDTH),
        ]
    )


BTB_SLOT_BITS = 1 + OFFSET_WIDTH + KIND_WIDTH + 1 + PC_WIDTH + WAY_WIDTH


def pack_array(values, width):
    """A packed array [N-1:0]: element 0 in the lowest bits."""
    word = 0
    for position, value in enumerate(values):
        if value < 0 or value >> width:
            raise ValueError(f"{value} does not fit {width} bits")
        word |= value << (width * position)
    return word


def pack_update(valid, idx, cond_mask, taken_cfi, end_offset, start_pc, btb_slots, bim_ctrs, tage_meta, loop_meta,
                train=1, enables=EN_ALL):
    """update_t with an ftq_meta_t of start PC, enables, BTB slots, bimodal row, TAGE and loop meta, and a zero ITP meta."""
    btb = pack_array([pack_btb_slot(slot) for slot in btb_slots], BTB_SLOT_BITS)
    bim = pack_array(list(bim_ctrs), BIM_CTR_WIDTH)
    return pack_fields(
        [
            (valid, 1),
            (train, 1),
            (idx, IDX_WIDTH),
            (cond_mask, CHUNK_HALFWORDS),
            (pack_cfi(taken_cfi), CFI_BITS),
            (end_offset, OFFSET_WIDTH),
            (start_pc, PC_WIDTH),
            (enables, EN_BITS),
            (btb, NUM_SLOTS * BTB_SLOT_BITS),
            (bim, CHUNK_HALFWORDS * BIM_CTR_WIDTH),
            (tage_meta, META_BITS),
            (loop_meta, LOOP_META_BITS),
            (0, ITP_META_BITS),
        ]
    )


UPDATE_BITS = (
    2 + IDX_WIDTH + CHUNK_HALFWORDS + CFI_BITS + OFFSET_WIDTH + PC_WIDTH + EN_BITS
    + NUM_SLOTS * BTB_SLOT_BITS + CHUNK_HALFWORDS * BIM_CTR_WIDTH + META_BITS + LOOP_META_BITS + ITP_META_BITS
)
