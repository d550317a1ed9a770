# Block prediction, speculative state and training at commit

from collections import Counter
from dataclasses import dataclass, field

from .bim import Bimodal, BimWrite, base_train_mask
from .btb import Btb, BtbWrite
from .control import ALL_ENABLED, COUNTER_MASK, COUNTER_NAMES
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
from .history import (
    FOLD_BITS,
    ITP_FOLD_BITS,
    ITP_TABLES,
    PATH_WIDTH,
    TAGE_TABLES,
    GlobalHistory,
    block_bits,
    redirect_bits,
)
from .itp import NO_PRED, ZERO_META, Itp, ItpWrite, indirect_slot, trains
from .loop import LoopPredictor
from .ras import Ras, RasError, RasOp, actual_op
from .tage import BASE, Tage, TageWrite, slot_outcomes


# Field widths of block_obs_t, most significant first
OBS_FIELDS = (
    ("folds", TAGE_TABLES * FOLD_BITS),
    ("itp_folds", ITP_TABLES * ITP_FOLD_BITS),
    ("path", PATH_WIDTH),
    ("ras_valid", 1),
    ("ras_top", PC_MASK.bit_length()),
    ("loop_used", NUM_SLOTS),
)

OBS_BITS = sum(width for _, width in OBS_FIELDS)


@dataclass(frozen=True)
class Observed:
    """What a block saw of the speculative state, as block_obs_t reports it.

    folds and itp_folds are packed as folds_t and itp_folds_t (Folds.pack,
    ItpFolds.pack), path is the 16-bit path history before the block.
    """

    folds: int
    ras_valid: bool
    ras_top: int
    loop_used: tuple
    itp_folds: int = 0
    path: int = 0

    def fields(self):
        return {
            "folds": self.folds,
            "itp_folds": self.itp_folds,
            "path": self.path,
            "ras_valid": int(self.ras_valid),
            "ras_top": self.ras_top if self.ras_valid else 0,
            "loop_used": sum(int(bool(used)) << slot for slot, used in enumerate(self.loop_used)),
        }

    def pack(self):
        """block_obs_t in the package's field order."""
        values = self.fields()
        value = 0
        for name, width in OBS_FIELDS:
            value = (value << width) | (values[name] & ((1 << width) - 1))
        return value

    @classmethod
    def unpack(cls, value):
        values = {}
        shift = OBS_BITS
        for name, width in OBS_FIELDS:
            shift -= width
            values[name] = (value >> shift) & ((1 << width) - 1)
        return cls(
            folds=values["folds"],
            ras_valid=bool(values["ras_valid"]),
            ras_top=values["ras_top"],
            loop_used=tuple(bool((values["loop_used"] >> slot) & 1) for slot in range(NUM_SLOTS)),
            itp_folds=values["itp_folds"],
            path=values["path"],
        )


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
    underflow: bool = False
    masked: frozenset = frozenset()
    itp: object = NO_PRED
    itp_rows: tuple = ()
    itp_provided: bool = False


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
    trained: bool = True


class ModelError(Exception):
    """The stimulus broke a rule that the model relies on."""


class Predictor:
    def __init__(self):
        self.btb = Btb()
        self.bim = Bimodal()
        self.tage = Tage()
        self.itp = Itp()
        self.history = GlobalHistory()
        self.loop = LoopPredictor()
        self.ras = Ras()
        self.queue = []
        self.unspeculated = {}
        self.counts = Counter()

    def reset(self):
        self.btb.reset()
        self.bim.reset()
        self.tage.reset()
        self.itp.reset()
        self.history.reset()
        self.loop.reset()
        self.ras.reset()
        self.queue = []
        self.unspeculated = {}
        self.counts = Counter()

    def flush(self):
        """Table flush: every table swept, both LFSRs, the histories and the return stack kept."""
        self.btb.sweep()
        self.bim.sweep()
        self.tage.sweep()
        self.itp.sweep()
        self.loop.sweep()

    def counters(self):
        """Counts of the events the model has seen, by counter name."""
        return {name: self.counts[name] & COUNTER_MASK for name in COUNTER_NAMES}

    # Stages s0 and s1: every read of one block and its final prediction

    def lookup(self, start_pc, enables=ALL_ENABLED):
        lookup = self.btb.lookup(start_pc)
        counters = self.bim.read(start_pc)
        folds = self.history.folds()
        tage_read = self.tage.read(start_pc, folds)
        slots = lookup.slots

        # Directions: loop override, else TAGE over the bimodal base
        bim_taken = tuple(slot.valid and counters[slot.offset] >= 2 for slot in slots)
        tage = self.tage.resolve(tage_read, bim_taken, self.tage.alt_ctr, enables.tage)
        loop = self.loop.lookup(start_pc, slots, enables.loop)
        cond_taken = loop.directions(tage.taken)
        ras = self.ras.read()
        ras_used = ras.valid and enables.ras

        # Indirect target from the ITP, its memories read only when enabled
        itp_folds = self.history.itp_folds()
        path = self.history.path
        indirect = indirect_slot(slots)
        btb_target = slots[indirect].target if indirect is not None else 0
        if enables.itp:
            itp_read = self.itp.read(start_pc, itp_folds, path)
            itp = self.itp.resolve(itp_read, btb_target)
            itp_rows = itp_read.rows
        else:
            itp, itp_rows = NO_PRED, ()

        taken = []
        targets = []
        for position, slot in enumerate(slots):
            if not slot.valid:
                taken.append(False)
            elif slot.kind == CfiKind.COND:
                taken.append(bool(cond_taken[position]))
            else:
                taken.append(True)
            if slot.kind in (CfiKind.RET, CfiKind.POP_PUSH) and ras_used:
                targets.append(ras.address)
            elif position == indirect and itp.hit:
                targets.append(itp.target)
            else:
                targets.append(slot.target)

        # Block end and next PC
        chunk = chunk_of(start_pc)
        ending = None
        if slots[0].valid and taken[0]:
            ending = 0
        elif slots[1].valid and taken[1]:
            ending = 1
        ending_kind, ending_rvc = CfiKind.NONE, False
        if ending is not None:
            end_offset, block_taken, next_pc = slots[ending].offset, True, targets[ending]
            ending_kind, ending_rvc = slots[ending].kind, slots[ending].rvc
        elif lookup.third:
            step = 1 if slots[1].rvc else 2
            end_offset, block_taken = slots[1].offset, False
            next_pc = (make_pc(chunk, slots[1].offset) + step) & PC_MASK
        else:
            end_offset, block_taken, next_pc = LAST_OFFSET, False, next_chunk_pc(start_pc)

        bits = block_bits([(slot.valid, slot.kind, slot_taken) for slot, slot_taken in zip(slots, taken)])
        final = FinalPred(
            start_pc=start_pc,
            pred=BlockPred(next_pc, end_offset, block_taken, bits.count, bits.bits, ending_kind, ending_rvc),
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
            enables=enables,
            itp=itp.meta,
            path=path,
        )
        observed = Observed(folds.pack(), ras_used, ras.address if ras_used else 0, loop.used, itp_folds.pack(), path)
        masked = self._masked(start_pc, enables, slots, tage_read, bim_taken, ras, btb_target)
        itp_provided = itp.hit and ending is not None and ending == indirect
        return Lookup(
            final,
            meta,
            observed,
            loop,
            tage.meta.rows,
            masked=masked,
            itp=itp,
            itp_rows=itp_rows,
            itp_provided=itp_provided,
        )

    def _masked(self, start_pc, enables, slots, tage_read, bim_taken, ras, btb_target=0):
        """What each disabled part would have given the block, for coverage."""
        masked = set()
        conds = [slot.valid and slot.kind == CfiKind.COND for slot in slots]
        if not enables.tage:
            full = self.tage.resolve(tage_read, bim_taken, self.tage.alt_ctr)
            if any(cond and info.provider != BASE for cond, info in zip(conds, full.meta.slots)):
                masked.add("tage_provider")
        if not enables.loop:
            if any(slot.confident for slot in self.loop.lookup(start_pc, slots).slots):
                masked.add("loop_override")
        if not enables.ras and ras.valid:
            if any(slot.valid and slot.kind in (CfiKind.RET, CfiKind.POP_PUSH) for slot in slots):
                masked.add("ras_top")
        if not enables.itp and indirect_slot(slots) is not None:
            would = self.itp.predict(start_pc, self.history.itp_folds(), self.history.path, btb_target)
            if would.hit:
                masked.add("itp_target")
        return frozenset(masked)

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
        """Returns True when the block pops an empty return stack (an underflow),
        which counts when the block is written."""
        if lookup.speculated:
            raise ModelError(f"block of entry {idx} speculated twice")
        final = lookup.final
        empty = self.ras.count == 0
        self.history.shift(final.pred.hist_count, final.pred.hist_bits)
        self.history.shift_path(final.pred.taken, final.pred.next_pc)
        self.loop.update(idx, lookup.loop, final.slot_taken)
        lookup.ras_op = self.ras.update(
            idx, final.start_pc, lookup.meta.slots, final.slot_taken, lookup.meta.enables.ras
        )
        lookup.speculated = True
        lookup.underflow = empty and lookup.ras_op in (RasOp.POP, RasOp.POP_PUSH)
        return lookup.underflow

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
        self.counts["BLOCKS"] += 1
        self.counts["RAS_UNDERFLOWS"] += int(lookup.underflow)
        self.counts["LOOP_OVERRIDES"] += sum(int(bool(used)) for used in meta.loop.used)
        self.counts["ITP_PROVIDED"] += int(lookup.itp_provided)

    def start(self, redirect=None):
        """The start redirect: it restores nothing and counts by its kind field."""
        self.queue = []
        if redirect is not None:
            self.counts[f"REDIRECTS{int(redirect.kind)}"] += 1

    # Dropped transfers count as errors only. The caller decides that they
    # are dropped, because the queue here lags the ports by the update pipeline.

    def drop_redirect(self, redirect):
        self.counts["REDIRECT_ERRORS"] += 1

    def drop_commit(self, commit):
        self.counts["COMMIT_ERRORS"] += 1

    def note_override(self):
        """An s2 override, which only the design's timing decides."""
        self.counts["OVERRIDES"] += 1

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

        self.counts[f"REDIRECTS{int(redirect.kind)}"] += 1
        final = entry.final
        layout = [
            (final.slot_valid[slot], final.slot_offset[slot], final.slot_kind[slot] == CfiKind.COND)
            for slot in range(NUM_SLOTS)
        ]
        bits = redirect_bits(layout, redirect.offset, redirect.kind, redirect.taken, effect.voids)
        self.history.restore(entry.meta.history, entry.meta.path)
        self.history.shift(bits.count, bits.bits)
        self.history.shift_path(redirect.kind != CfiKind.NONE and redirect.taken, redirect.target)

        outcomes = self.loop.actual_outcomes(
            redirect.idx, redirect.offset, redirect.kind, redirect.taken, effect.voids
        )
        op, address = actual_op(redirect, final.start_pc) if entry.meta.enables.ras else (RasOp.NONE, 0)
        return effect, Restore(redirect.idx, outcomes, op, address, effect.voids)

    def restore(self, restore):
        self.loop.restore(restore.idx, restore.loop_outcomes)
        self.ras.restore(restore.idx, restore.ras_op, restore.ras_address, restore.voids)

    # Update stage u2: flop-held state changes at once, memory writes are returned

    def commit(self, commit):
        return self.commit_entry(commit).writes

    def commit_entry(self, commit, train=True):
        """Without train (an entry predicted before a table flush whose u2
        comes after the sweep started) only the committed return stack moves."""
        if not self.queue or self.queue[0].idx != (commit.idx & FTQ_IDX_MASK):
            raise ModelError(f"commit of entry {commit.idx}, which is not the oldest")
        entry = self.queue[0]
        meta = entry.meta
        enables = meta.enables

        # Return stack first, so that a commit that disagrees with its entry changes nothing
        try:
            self.ras.commit(entry.idx, meta.start_pc, commit.taken_cfi, enables.ras)
        except RasError as error:
            raise ModelError(str(error)) from None
        self.queue.pop(0)
        self.counts["COMMITS"] += 1
        outcomes = slot_outcomes(meta.slots, entry.end_offset, commit.cond_mask, commit.taken_cfi)
        events = {
            "btb_alloc": 0,
            "tage_alloc": 0,
            "tage_alloc_fail": 0,
            "tage_useful_reset": 0,
            "loop_alloc": 0,
            "itp_alloc": 0,
            "itp_alloc_fail": 0,
            "itp_useful_reset": 0,
        }
        writes = []
        if train:
            writes += self.btb.train(meta, entry.end_offset, commit)
            events["btb_alloc"] = int(self.btb.allocated)
            providers = [slot.provider for slot in meta.tage.slots]
            base_mask = base_train_mask(commit.cond_mask, meta.slots, outcomes, providers)
            writes += self.bim.train(meta, commit, base_mask)
            if enables.tage:
                tage_writes, tage_events = self.tage.train(meta.tage, outcomes)
                writes += tage_writes
                events["tage_alloc"] = tage_events["alloc"]
                events["tage_alloc_fail"] = tage_events["alloc_fail"]
                events["tage_useful_reset"] = tage_events["useful_reset"]
            if enables.loop:
                tage_taken = tuple(slot.tage_taken for slot in meta.tage.slots)
                loop_events = self.loop.train(meta.start_pc, meta.slots, outcomes, meta.loop, tage_taken)
                events["loop_alloc"] = loop_events["alloc"]
            if trains(enables.itp, meta.slots, commit.taken_cfi):
                itp_writes, itp_events = self.itp.train(meta.itp or ZERO_META, commit.taken_cfi.target)
                writes += itp_writes
                events["itp_alloc"] = itp_events["alloc"]
                events["itp_alloc_fail"] = itp_events["alloc_fail"]
                events["itp_useful_reset"] = itp_events["useful_reset"]
        self.counts["BTB_ALLOCS"] += events["btb_alloc"]
        self.counts["TAGE_ALLOCS"] += events["tage_alloc"]
        self.counts["TAGE_ALLOC_FAILS"] += events["tage_alloc_fail"]
        self.counts["USEFUL_RESETS"] += events["tage_useful_reset"]
        self.counts["LOOP_ALLOCS"] += events["loop_alloc"]
        self.counts["ITP_ALLOCS"] += events["itp_alloc"]
        self.counts["ITP_ALLOC_FAILS"] += events["itp_alloc_fail"]
        self.counts["ITP_USEFUL_RESETS"] += events["itp_useful_reset"]
        return CommitResult(writes, events, outcomes, meta, train)

    def apply(self, write):
        if isinstance(write, BtbWrite):
            self.btb.apply(write)
        elif isinstance(write, BimWrite):
            self.bim.apply(write)
        elif isinstance(write, TageWrite):
            self.tage.apply(write)
        elif isinstance(write, ItpWrite):
            self.itp.apply(write)
        else:
            raise TypeError(write)
