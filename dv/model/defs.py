# Widths, kinds and records

from dataclasses import dataclass
from enum import IntEnum

from .control import ALL_ENABLED, Enables

PC_WIDTH = 38
PC_MASK = (1 << PC_WIDTH) - 1
OFFSET_WIDTH = 4
OFFSET_MASK = (1 << OFFSET_WIDTH) - 1
CHUNK_WIDTH = PC_WIDTH - OFFSET_WIDTH
CHUNK_MASK = (1 << CHUNK_WIDTH) - 1
CHUNK_HALFWORDS = 16
LAST_OFFSET = CHUNK_HALFWORDS - 1

FTQ_DEPTH = 64
FTQ_IDX_MASK = FTQ_DEPTH - 1
NUM_SLOTS = 2

BTB_SETS = 512
BTB_SET_WIDTH = 9
BTB_WAYS = 4
BTB_TAG_WIDTH = 16
BTB_ALLOC_BUF_DEPTH = 4

BIM_ROWS = 512
BIM_ROW_WIDTH = 9
BIM_CTR_INIT = 1
BIM_CTR_MAX = 3

SWEEP_ROWS = 512


class CfiKind(IntEnum):
    NONE = 0
    COND = 1
    JUMP = 2
    IJUMP = 3
    CALL = 4
    RET = 5
    POP_PUSH = 6
    ICALL = 7


class ErrKind(IntEnum):
    NONE = 0
    REDIRECT_IDX = 1
    COMMIT_IDX = 2


# Address fields

def chunk_of(pc):
    return (pc >> OFFSET_WIDTH) & CHUNK_MASK


def offset_of(pc):
    return pc & OFFSET_MASK


def make_pc(chunk, offset):
    return ((chunk & CHUNK_MASK) << OFFSET_WIDTH) | (offset & OFFSET_MASK)


def next_chunk_pc(pc):
    return make_pc(chunk_of(pc) + 1, 0)


def btb_set(pc):
    return chunk_of(pc) & ((1 << BTB_SET_WIDTH) - 1)


def btb_tag(pc):
    chunk = chunk_of(pc)
    low = (chunk >> BTB_SET_WIDTH) & ((1 << BTB_TAG_WIDTH) - 1)
    high = chunk >> (BTB_SET_WIDTH + BTB_TAG_WIDTH)
    return low ^ high


def bim_row(pc):
    chunk = chunk_of(pc)
    mask = (1 << BIM_ROW_WIDTH) - 1
    return (chunk & mask) ^ ((chunk >> BIM_ROW_WIDTH) & mask)


# Table contents

@dataclass(frozen=True)
class BtbEntry:
    valid: bool = False
    tag: int = 0
    offset: int = 0
    kind: CfiKind = CfiKind.NONE
    rvc: bool = False
    target: int = 0


@dataclass(frozen=True)
class Slot:
    valid: bool = False
    offset: int = 0
    kind: CfiKind = CfiKind.NONE
    rvc: bool = False
    target: int = 0
    way: int = 0


EMPTY_SLOT = Slot()


# Block prediction as fetch and the micro-BTB see it

@dataclass(frozen=True)
class BlockPred:
    next_pc: int
    end_offset: int
    taken: bool
    hist_count: int = 0
    hist_bits: int = 0
    kind: CfiKind = CfiKind.NONE
    rvc: bool = False


@dataclass(frozen=True)
class FinalPred:
    start_pc: int
    pred: BlockPred
    slot_valid: tuple = (False, False)
    slot_offset: tuple = (0, 0)
    slot_kind: tuple = (CfiKind.NONE, CfiKind.NONE)
    slot_taken: tuple = (False, False)

    def fields(self):
        """Flat view, named as in final_pred_t, for comparison and printing."""
        flat = {
            "start_pc": self.start_pc,
            "next_pc": self.pred.next_pc,
            "end_offset": self.pred.end_offset,
            "taken": int(self.pred.taken),
            "kind": int(self.pred.kind),
            "rvc": int(self.pred.rvc),
            "hist_count": self.pred.hist_count,
            "hist_bits": self.pred.hist_bits,
        }
        for slot in range(NUM_SLOTS):
            flat[f"slot{slot}_valid"] = int(self.slot_valid[slot])
            flat[f"slot{slot}_offset"] = self.slot_offset[slot]
            flat[f"slot{slot}_kind"] = int(self.slot_kind[slot])
            flat[f"slot{slot}_taken"] = int(self.slot_taken[slot])
        return flat


# Training meta written with the final prediction

@dataclass(frozen=True)
class Meta:
    """Training meta, plus the history and path history before the block's bits for a redirect."""

    start_pc: int
    slots: tuple = (EMPTY_SLOT, EMPTY_SLOT)
    bim_ctrs: tuple = (BIM_CTR_INIT,) * CHUNK_HALFWORDS
    tage: object = None
    loop: object = None
    history: int = 0
    enables: Enables = ALL_ENABLED
    itp: object = None
    path: int = 0


# Port payloads

@dataclass(frozen=True)
class TakenCfi:
    valid: bool = False
    offset: int = 0
    kind: CfiKind = CfiKind.NONE
    rvc: bool = False
    target: int = 0


NO_TAKEN_CFI = TakenCfi()


@dataclass(frozen=True)
class Commit:
    idx: int
    cond_mask: int = 0
    taken_cfi: TakenCfi = NO_TAKEN_CFI


@dataclass(frozen=True)
class Redirect:
    idx: int
    offset: int
    kind: CfiKind
    taken: bool
    rvc: bool
    target: int
    replay: bool = False
    empty: bool = False


@dataclass(frozen=True)
class RedirectEffect:
    """What an accepted redirect does to its entry."""

    voids: bool
    end_offset: int
    taken: bool
    next_pc: int


def redirect_effect(redirect, start_offset):
    """Apply the redirect-kind rules of the interface specification."""
    if redirect.kind != CfiKind.NONE:
        return RedirectEffect(False, redirect.offset, bool(redirect.taken), redirect.target)
    if not redirect.replay:
        return RedirectEffect(False, redirect.offset, False, redirect.target)
    if redirect.empty or redirect.offset == start_offset:
        return RedirectEffect(True, 0, False, redirect.target)
    return RedirectEffect(False, redirect.offset - 1, False, redirect.target)

