# Block prediction, speculative state and training at commit

from dataclasses import dataclass, field

from .bim import Bimodal, BimWrite, base_train_mask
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
from .history import GlobalHistory, block_bits, redirect_bits
from .loop import LoopPredictor
from .ras import Ras, RasOp, actual_op
from .tage import Tage, TageWrite, slot_outcomes

EVENT_NAMES = ("tage_alloc", "tage_alloc_fail", "tage_useful_reset", "loop_alloc", "ras_underflow")


@dataclass(frozen=True)
class Observed:
    """What a block saw of the speculative state, as block_obs_t reports it."""

    folds: int
    ras_valid: bool
    ras_top: int
    loop_used: tuple

    def fields(self):
        return {
            "folds": self.folds,
            "ras_valid": int(self.ras_valid),
            "ras_top": self.ras_top if self.ras_valid else 0,
            "loop_used": sum(int(bool(used)) << slot for slot, used in enumerate(self.loop_used)),
        }


@dataclass
class Lookup:
    """One block from its s0 and s1 reads, with its final prediction."""

    final: FinalPred
    meta: Meta
    observed: Observed
    loop: object
    tage_rows: tuple
    speculated: bool = False
    ras_op: RasOp = RasOp.NONE


@dataclass
class Entry:
    idx: int
    final: FinalPred
    meta: Meta
    end_offset: int


@dataclass(frozen=True)
class Restore:
    """Loop and return-stack recovery of a redirect, applied in the next cycle."""

    idx: int
    loop_outcomes: tuple
    ras_op: RasOp
    ras_address: int
    voids: bool


@dataclass
class CommitResult:
    writes: list
    events: dict = field(default_factory=dict)
    outcomes: tuple = (None, None)
    meta: Meta | None = None


class ModelError(Exception):
    """The stimulus broke a rule that the model relies on."""


class Predictor:
    def __init__(self):
        self.btb = Btb()
        self.bim = Bimodal()
        self.tage = Tage()
        self.history = GlobalHistory()
        self.loop = LoopPredictor()
        self.ras = Ras()
        self.queue = []
        self.unspeculated = {}

    def reset(self):
        self.btb.reset()
        self.bim.reset()
        self.tage.reset()
        self.history.reset()
        self.loop.reset()
        self.ras.reset()
        self.queue = []
        self.unspeculated = {}

    # Stages s0 and s1: every read of one block and its final prediction

    def lookup(self, start_pc):
        lookup = self.btb.lookup(start_pc)
        counters = self.bim.read(start_pc)
        folds = self.history.folds()
        tage_read = self.tage.read(start_pc, folds)
        slots = lookup.slots

        # Directions: loop override, else TAGE over the bimodal base
        bim_taken = tuple(slot.valid and counters[slot.offset] >= 2 for slot in slots)
        tage = self.tage.resolve(tage_read, bim_taken, self.tage.alt_ctr)
        loop = self.loop.lookup(start_pc, slots)
        cond_taken = loop.directions(tage.taken)
        ras = self.ras.read()

        taken = []
        targets = []
        for position, slot in enumerate(slots):
            if not slot.valid:
                taken.append(False)
            elif slot.kind == CfiKind.COND:
                taken.append(bool(cond_taken[position]))
            else:
                taken.append(True)
            if slot.kind in (CfiKind.RET, CfiKind.POP_PUSH) and ras.valid:
                targets.append(ras.address)
            else:
                targets.append(slot.target)

        # Block end and next PC
        chunk = chunk_of(start_pc)
        if slots[0].valid and taken[0]:
            end_offset, block_taken, next_pc = slots[0].offset, True, targets[0]
        elif slots[1].valid and taken[1]:
            end_offset, block_taken, next_pc = slots[1].offset, True, targets[1]
        elif lookup.third:
            step = 1 if slots[1].rvc else 2
            end_offset, block_taken = slots[1].offset, False
            next_pc = (make_pc(chunk, slots[1].offset) + step) & PC_MASK
        else:
            end_offset, block_taken, next_pc = LAST_OFFSET, False, next_chunk_pc(start_pc)

        bits = block_bits([(slot.valid, slot.kind, slot_taken) for slot, slot_taken in zip(slots, taken)])
        final = FinalPred(
            start_pc=start_pc,
            pred=BlockPred(next_pc, end_offset, block_taken, bits.count, bits.bits),
            slot_valid=tuple(slot.valid for slot in slots),
            slot_offset=tuple(slot.offset if slot.valid else 0 for slot in slots),
            slot_kind=tuple(slot.kind if slot.valid else CfiKind.NONE for slot in slots),
            slot_taken=tuple(taken[i] and slots[i].valid for i in range(NUM_SLOTS)),
        )
        meta = Meta(
            start_pc=start_pc,
            slots=slots,
            bim_ctrs=counters,
            tage=tage.meta,
            loop=loop.meta(),
            history=self.history.snapshot(),
        )
        observed = Observed(folds.pack(), ras.valid, ras.address, loop.used)
        return Lookup(final, meta, observed, loop, tage.meta.rows)

    def predict(self, start_pc):
        """Final prediction and training meta from the current state, changing nothing.

        write_final takes the pair later and runs s2 for it, for use without a pipeline.
        """
        lookup = self.lookup(start_pc)
        self.unspeculated[id(lookup.meta)] = lookup
        while len(self.unspeculated) > 64:
            del self.unspeculated[next(iter(self.unspeculated))]
        return lookup.final, lookup.meta

    # Stage s2: speculative state takes the final prediction

    def speculate(self, idx, lookup):
        """Returns True when the block pops an empty return stack (an underflow)."""
        if lookup.speculated:
            raise ModelError(f"block of entry {idx} speculated twice")
        final = lookup.final
        empty = self.ras.count == 0
        self.history.shift(final.pred.hist_count, final.pred.hist_bits)
        self.loop.update(idx, lookup.loop, final.slot_taken)
        lookup.ras_op = self.ras.update(idx, final.start_pc, lookup.meta.slots, final.slot_taken)
        lookup.speculated = True
        return empty and lookup.ras_op in (RasOp.POP, RasOp.POP_PUSH)

    # Stage s3: the entry is written

    def entry(self, idx):
        for entry in self.queue:
            if entry.idx == idx:
                return entry
        return None

    def write_final(self, idx, final, meta, lookup=None):
        """Enter the block as queue entry idx. Without a lookup from speculate, s2 runs here."""
        if self.entry(idx) is not None:
            raise ModelError(f"entry {idx} written while still live")
        if lookup is None:
            lookup = self.unspeculated.pop(id(meta), None)
            if lookup is None or lookup.meta is not meta:
                raise ModelError(f"entry {idx} written with a prediction that predict() did not give")
            self.speculate(idx, lookup)
        self.queue.append(Entry(idx, final, meta, final.pred.end_offset))

    def start(self):
        self.queue = []

    # Redirect: history at once, loop counts and return stack from the next cycle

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

        final = entry.final
        layout = [
            (final.slot_valid[slot], final.slot_offset[slot], final.slot_kind[slot] == CfiKind.COND)
            for slot in range(NUM_SLOTS)
        ]
        bits = redirect_bits(layout, redirect.offset, redirect.kind, redirect.taken, effect.voids)
        self.history.restore(entry.meta.history)
        self.history.shift(bits.count, bits.bits)

        outcomes = self.loop.actual_outcomes(
            redirect.idx, redirect.offset, redirect.kind, redirect.taken, effect.voids
        )
        op, address = actual_op(redirect, final.start_pc)
        return effect, Restore(redirect.idx, outcomes, op, address, effect.voids)

    def restore(self, restore):
        self.loop.restore(restore.idx, restore.loop_outcomes)
        self.ras.restore(restore.idx, restore.ras_op, restore.ras_address, restore.voids)

    # Update stage u2: flop-held state changes at once, memory writes are returned

    def commit(self, commit):
        return self.commit_entry(commit).writes

    def commit_entry(self, commit):
        if not self.queue or self.queue[0].idx != (commit.idx & FTQ_IDX_MASK):
            raise ModelError(f"commit of entry {commit.idx}, which is not the oldest")
        entry = self.queue.pop(0)
        meta = entry.meta
        writes = self.btb.train(meta, entry.end_offset, commit)
        outcomes = slot_outcomes(meta.slots, entry.end_offset, commit.cond_mask, commit.taken_cfi)
        providers = [slot.provider for slot in meta.tage.slots]
        base_mask = base_train_mask(commit.cond_mask, meta.slots, outcomes, providers)
        writes += self.bim.train(meta, commit, base_mask)
        tage_writes, tage_events = self.tage.train(meta.tage, outcomes)
        writes += tage_writes
        tage_taken = tuple(slot.tage_taken for slot in meta.tage.slots)
        loop_events = self.loop.train(meta.start_pc, meta.slots, outcomes, meta.loop, tage_taken)
        self.ras.commit(entry.idx, meta.start_pc, commit.taken_cfi)
        events = {
            "tage_alloc": tage_events["alloc"],
            "tage_alloc_fail": tage_events["alloc_fail"],
            "tage_useful_reset": tage_events["useful_reset"],
            "loop_alloc": loop_events["alloc"],
        }
        return CommitResult(writes, events, outcomes, meta)

    def apply(self, write):
        if isinstance(write, BtbWrite):
            self.btb.apply(write)
        elif isinstance(write, BimWrite):
            self.bim.apply(write)
        elif isinstance(write, TageWrite):
            self.tage.apply(write)
        else:
            raise TypeError(write)
