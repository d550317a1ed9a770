# Desert-BPU reference model

from .bim import Bimodal, BimWrite
from .btb import Btb, BtbLookup, BtbWrite, plru_touch, plru_victim
from .control import (
    ALL_ENABLED,
    CMD_ADDR,
    CMD_CLEAR,
    CMD_FLUSH,
    COUNTER_NAMES,
    CTRL_ADDR,
    CTRL_ENABLES,
    CTRL_FREEZE,
    CTRL_ITP_EN,
    CTRL_RESET,
    EVENT_NAMES,
    PARTS,
    Enables,
)
from .defs import (
    CHUNK_HALFWORDS,
    FTQ_DEPTH,
    FTQ_IDX_MASK,
    LAST_OFFSET,
    NUM_SLOTS,
    PC_MASK,
    SWEEP_ROWS,
    BlockPred,
    BtbEntry,
    CfiKind,
    Commit,
    ErrKind,
    FinalPred,
    Meta,
    NO_TAKEN_CFI,
    Redirect,
    RedirectEffect,
    Slot,
    TakenCfi,
    bim_row,
    btb_set,
    btb_tag,
    chunk_of,
    make_pc,
    next_chunk_pc,
    offset_of,
    redirect_effect,
)
from .itp import Itp, ItpWrite
from .predictor import Entry, ModelError, Observed, Predictor
