"""Indirect target predictor and path history model, checked against cases worked by hand."""

import random
import sys
from pathlib import Path

import pytest

DV_DIR = Path(__file__).resolve().parents[1]
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

from model import (  # noqa: E402
    BtbEntry,
    CfiKind,
    Commit,
    Enables,
    Predictor,
    Redirect,
    Slot,
    TakenCfi,
    bim_row,
    btb_set,
    btb_tag,
    make_pc,
)
from model.control import (  # noqa: E402
    COUNTER_NAMES,
    CTRL_ITP_EN,
    CTRL_PF_EN,
    CTRL_RESET,
    EVENT_COUNTERS,
    EVENT_FIELDS,
    EVENT_WIDTH,
    NUM_CFI_KINDS,
    PARTS,
    decode_events,
)
from model.history import (  # noqa: E402
    ITP_HIST_LENGTHS,
    ITP_TAG_WIDTHS,
    Folds,
    GlobalHistory,
    ItpFolds,
    path_bits,
    path_shift,
)
from model.itp import (  # noqa: E402
    EMPTY_ENTRY,
    LFSR_SEED,
    ZERO_META,
    Itp,
    ItpEntry,
    ItpMeta,
    ItpPred,
    ItpRead,
    ItpWrite,
    indirect_slot,
    itp_index,
    itp_tag,
    trains,
)
from model.loop import LOOP_CONF_MAX, LoopEntry, loop_tag, slot_pc  # noqa: E402
from model.predictor import OBS_BITS, Observed  # noqa: E402
from model.ras import RasOp, ras_op  # noqa: E402
from model.tage import LFSR_SEED as TAGE_LFSR_SEED  # noqa: E402
from model.tage import TageWrite, lfsr_step  # noqa: E402

PC = 0x12345678

# PC fields worked by hand: PC[7:0] = 0x78, PC[15:8] = 0x56, PC >> 18 = 0x48D
PC_ROW = 0x78 ^ 0x56
PC_TAGS = (0x08D, 0x08D, 0x48D, 0x48D, 0x48D)

# PC[25:18] of the chunk is 5, so with no history and no path every ITP tag
# is 5 and the swept entries (tag 0) miss
CHUNK = 0x15234
START = make_pc(CHUNK, 0)
CALLEE = make_pc(CHUNK + 8, 0)
BTB_TARGET = make_pc(0x2000, 0)
TARGET_A = make_pc(0x3A00, 2)
TARGET_B = make_pc(0x3B00, 4)
TARGET_C = make_pc(0x3C00, 6)


def fold_literal(bits, length, width):
    """The formula as written: XOR over j of h_j * 2^(j mod width)."""
    value = 0
    for j in range(min(length, len(bits))):
        if bits[j]:
            value ^= 1 << (j % width)
    return value


def history_with(*positions):
    history = GlobalHistory()
    history.restore(sum(1 << position for position in positions))
    return history


def rows_of(history, path, pc=PC):
    folds = history.itp_folds()
    return tuple((itp_index(table, pc, folds, path), itp_tag(table, pc, folds, path)) for table in range(5))


# Predictor helpers

def put(model, offset, kind, way, target=BTB_TARGET, rvc=False, pc=START):
    model.btb.memory[btb_set(pc)][way] = BtbEntry(True, btb_tag(pc), offset, kind, rvc, target)
    model.btb.valid[btb_set(pc)][way] = True


def itp_entry(model, table, target, conf, pc=START, useful=0):
    """Make table (1 for T1) hit for pc with the model's current history and path."""
    read = model.itp.read(pc, model.history.itp_folds(), model.history.path)
    row, tag = read.rows[table - 1]
    model.itp.tables[table - 1][row] = ItpEntry(tag, target, conf)
    model.itp.useful[table - 1][row] = useful
    return row, tag


def block(model, idx, pc=START, enables=Enables()):
    lookup = model.lookup(pc, enables)
    model.speculate(idx, lookup)
    model.write_final(idx, lookup.final, lookup.meta, lookup)
    return lookup


def commit(model, idx, cfi=None, cond_mask=0):
    result = model.commit_entry(Commit(idx, cond_mask, cfi or TakenCfi()))
    for write in result.writes:
        model.apply(write)
    return result


def ijump(target, offset=8, kind=CfiKind.IJUMP):
    return TakenCfi(True, offset, kind, False, target)


# Folded histories and hashes

def test_itp_folds_match_formula():
    rng = random.Random(11)
    for trial in range(100):
        bits = [rng.randrange(2) for _ in range(700)]
        history = GlobalHistory()
        for bit in reversed(bits):
            history.shift(1, bit)
        for table, (length, tag_width) in enumerate(zip(ITP_HIST_LENGTHS, ITP_TAG_WIDTHS)):
            entry = history.itp_folds().tables[table]
            assert entry.idx == fold_literal(bits, length, 8)
            assert entry.tag == fold_literal(bits, length, tag_width)
            assert entry.tag_short == fold_literal(bits, length, tag_width - 1)
    print(f"{trial + 1} random histories give the ITP folds of the formula")


def test_itp_folds_pack_layout():
    folds = history_with(0, 13, 179, 639).itp_folds()
    value = folds.pack()
    assert value.bit_length() <= 5 * 33
    assert ItpFolds.unpack(value) == folds
    # T1 in the lowest 33 bits: idx[7:0] above tag[12:0] above tag_short[11:0]
    t1 = folds.tables[0]
    assert value & ((1 << 33) - 1) == (t1.idx << 25) | (t1.tag << 12) | t1.tag_short
    t5 = folds.tables[4]
    assert value >> (4 * 33) == (t5.idx << 25) | (t5.tag << 12) | t5.tag_short
    print("itp_folds_t packs T1 lowest, idx above tag above tag_short")


def test_itp_hash_zero_history_and_path():
    folds = GlobalHistory().itp_folds()
    for table in range(5):
        assert itp_index(table, PC, folds, 0) == 0x2E
        assert itp_tag(table, PC, folds, 0) == PC_TAGS[table]
    print("with no history and no path the index is PC[7:0] ^ PC[15:8] and the tag PC[18+T-1:18]")


def test_itp_hash_path_only():
    # P = 0xABCD. T1 keeps m = 0x000D, T2 m = 0x2BCD, T3 to T5 all of P.
    # T1: index 0x2E ^ 0x0D ^ 0x00 = 0x23, swap(m) = 0x0D00 -> 9 bits 0x100, tag 0x08D ^ 0x100
    # T2: index 0x2E ^ 0xCD ^ 0x2B = 0xC8, swap(m) = 0xCD2B -> 10 bits 0x12B, tag 0x08D ^ 0x12B
    # T3: index 0x2E ^ 0xCD ^ 0xAB = 0x48, swap(P) = 0xCDAB -> 11 bits 0x5AB, tag 0x48D ^ 0x5AB
    # T4, T5: swap(P) -> 12 and 13 bits 0xDAB, tag 0x48D ^ 0xDAB
    assert rows_of(GlobalHistory(), 0xABCD) == (
        (0x23, 0x18D),
        (0xC8, 0x1A6),
        (0x48, 0x126),
        (0x48, 0x926),
        (0x48, 0x926),
    )
    print("the path history reaches each table through its mask, byte swap and tag width")


def test_itp_hash_history_only():
    # h_0 folds to 1 at every width: index ^ 1, tag ^ (1 ^ 2)
    assert rows_of(history_with(0), 0) == tuple((0x2E ^ 1, tag ^ 3) for tag in PC_TAGS)

    # h_13 reaches T2 on (L = 14): positions 13 mod 8 = 5, 13 mod 10 = 3, 13 mod 9 = 4
    rows = rows_of(history_with(13), 0)
    assert rows[0] == (0x2E, PC_TAGS[0])
    assert rows[1] == (0x2E ^ 0x20, 0x08D ^ 0x08 ^ (0x10 << 1))

    # h_179 is T4's oldest bit: 179 mod 8 = 3, mod 12 = 11, mod 11 = 3.
    # T5 also sees it: mod 13 = 10, mod 12 = 11
    rows = rows_of(history_with(179), 0)
    assert rows[2] == (0x2E, PC_TAGS[2])
    assert rows[3] == (0x26, 0x48D ^ 0x800 ^ (0x008 << 1))
    assert rows[4] == (0x26, 0x48D ^ 0x400 ^ (0x800 << 1))

    # h_639 reaches T5 only: 639 mod 8 = 7, mod 13 = 2, mod 12 = 3
    rows = rows_of(history_with(639), 0)
    assert rows[:4] == tuple((0x2E, tag) for tag in PC_TAGS[:4])
    assert rows[4] == (0x2E ^ 0x80, 0x48D ^ 0x004 ^ (0x008 << 1))
    print("history bits fold into each ITP table by its own lengths and widths")


def test_itp_hash_history_and_path():
    # XOR of the two cases above for T3: index 0x48 ^ 1, tag 0x126 ^ 3
    rows = rows_of(history_with(0), 0xABCD)
    assert rows[2] == (0x49, 0x125)
    print("history and path combine by XOR")


# Path history

def test_path_bits_and_shift():
    # 0xC5: 01 ^ 01 ^ 00 ^ 11 = 3; 0x67: 11 ^ 01 ^ 10 ^ 01 = 1; bits above 7 do not count
    assert path_bits(0xC5) == 3
    assert path_bits(0x1234567) == 1
    assert path_bits(0xFFFFFF00) == 0
    path = path_shift(0, True, 0xC5)
    assert path == 0x0003
    path = path_shift(path, True, 0x1234567)
    assert path == 0x000D
    assert path_shift(path, False, 0xC5) == 0x000D
    # Eight steps fill the 16 bits, the ninth pushes the first out
    path = path_shift(0, True, 0xC5)
    for _ in range(7):
        path = path_shift(path, True, 0)
    assert path == 0xC000
    assert path_shift(path, True, 0) == 0
    print("a taken block shifts two bits from its target's low byte, a not-taken one nothing")


def test_path_shift_at_prediction_and_observed():
    model = Predictor()
    target = make_pc(CHUNK + 0x40, 5)
    put(model, 6, CfiKind.JUMP, way=0, target=target)
    lookup = block(model, 0, START)
    assert lookup.final.pred.taken and lookup.observed.path == 0
    assert model.history.path == path_bits(target)
    lookup = block(model, 1, START)
    assert lookup.observed.path == path_bits(target)
    assert lookup.meta.path == path_bits(target)
    assert model.history.path == (path_bits(target) << 2) | path_bits(target)

    # A fall-through block leaves the path alone
    other = make_pc(CHUNK + 1, 0)
    before = model.history.path
    lookup = block(model, 2, other)
    assert not lookup.final.pred.taken and model.history.path == before
    assert lookup.observed.itp_folds == model.history.itp_folds().pack()
    assert lookup.observed.folds == model.history.folds().pack()
    print("blocks shift the path with their final taken target and report the path they used")


def test_path_restore_on_redirect():
    model = Predictor()
    put(model, 4, CfiKind.COND, way=0, target=make_pc(CHUNK, 12))
    put(model, 8, CfiKind.IJUMP, way=1, target=make_pc(CHUNK + 3, 1))
    model.bim.rows[bim_row(START)][4] = 0
    model.history.shift_path(True, 0x2)
    block(model, 0, START)
    block(model, 1, make_pc(CHUNK + 3, 1))
    assert model.history.path == (0x2 << 2) | path_bits(make_pc(CHUNK + 3, 1))

    # A taken CFI redirect of entry 0: its snapshot, then its actual target
    model.redirect(Redirect(0, 8, CfiKind.IJUMP, True, False, 0x1F7))
    assert model.history.path == (0x2 << 2) | path_bits(0x1F7)

    # A not-taken conditional, a completed non-CFI instruction and a voided
    # entry restore the snapshot only
    for redirect in (
        Redirect(0, 4, CfiKind.COND, False, False, make_pc(CHUNK, 5)),
        Redirect(0, 2, CfiKind.NONE, False, False, make_pc(CHUNK, 3)),
        Redirect(0, 0, CfiKind.NONE, False, False, START, replay=True, empty=True),
    ):
        model = Predictor()
        put(model, 4, CfiKind.COND, way=0, target=make_pc(CHUNK, 12))
        put(model, 8, CfiKind.IJUMP, way=1, target=make_pc(CHUNK + 3, 1))
        model.history.shift_path(True, 0x2)
        block(model, 0, START)
        assert model.history.path != 0x2
        effect, _ = model.redirect(redirect)
        assert model.history.path == 0x2, redirect
    assert effect.voids

    # A taken conditional redirect shifts its target like any taken CFI
    model = Predictor()
    put(model, 4, CfiKind.COND, way=0, target=make_pc(CHUNK, 12))
    model.bim.rows[bim_row(START)][4] = 0
    block(model, 0, START)
    assert model.history.path == 0
    model.redirect(Redirect(0, 4, CfiKind.COND, True, False, 0x3))
    assert model.history.path == 3
    print("a redirect restores the path from the snapshot and shifts only a taken CFI's target")


# Lookup

def read_with(entries, rows=None):
    rows = rows or tuple((7, 0x10 + table) for table in range(5))
    return ItpRead(rows, tuple(entries))


def hit(table, target, conf):
    return ItpEntry(0x10 + table - 1, target, conf)


MISS = ItpEntry(0x1FFF, 0x999, 3)


def test_lookup_provider_alternate_and_target():
    # No hit: BTB target, provider and alternate 0
    pred = Itp.resolve(read_with([MISS] * 5), BTB_TARGET)
    assert not pred.hit
    assert (pred.meta.provider, pred.meta.alt, pred.meta.provider_conf, pred.meta.provider_target) == (0, 0, 0, 0)
    assert pred.meta.alt_target == BTB_TARGET and pred.meta.predicted_target == BTB_TARGET

    # One hit with confidence above 0 gives its target
    pred = Itp.resolve(read_with([MISS, MISS, hit(3, TARGET_A, 1), MISS, MISS]), BTB_TARGET)
    assert pred.hit and pred.target == TARGET_A
    assert (pred.meta.provider, pred.meta.alt) == (3, 0) and pred.meta.alt_target == BTB_TARGET

    # One hit with confidence 0 and no alternate gives nothing
    pred = Itp.resolve(read_with([MISS, MISS, hit(3, TARGET_A, 0), MISS, MISS]), BTB_TARGET)
    assert not pred.hit
    assert (pred.meta.provider, pred.meta.alt, pred.meta.provider_target) == (3, 0, TARGET_A)
    assert pred.meta.predicted_target == BTB_TARGET

    # Confidence 0 with an alternate takes the alternate's target, whatever its confidence
    pred = Itp.resolve(read_with([hit(1, TARGET_B, 0), MISS, hit(3, TARGET_A, 0), MISS, MISS]), BTB_TARGET)
    assert pred.hit and pred.target == TARGET_B
    assert (pred.meta.provider, pred.meta.alt, pred.meta.alt_target) == (3, 1, TARGET_B)

    # Confidence above 0 ignores the alternate
    pred = Itp.resolve(read_with([hit(1, TARGET_B, 3), MISS, hit(3, TARGET_A, 2), MISS, MISS]), BTB_TARGET)
    assert pred.hit and pred.target == TARGET_A

    # The alternate is the next longest hit, not the shortest
    entries = [hit(1, TARGET_C, 3), hit(2, TARGET_B, 3), MISS, MISS, hit(5, TARGET_A, 0)]
    pred = Itp.resolve(read_with(entries), BTB_TARGET)
    assert (pred.meta.provider, pred.meta.alt, pred.target) == (5, 2, TARGET_B)
    print("provider, alternate and the confidence-0 rule as specified")


def test_swept_entries_never_hit():
    # The sweep leaves valid 0, tag 0, target 0 and confidence 0 everywhere. A
    # PC whose tags are all zero matches every swept tag, and none of them hits.
    itp = Itp()
    pred = itp.predict(0x00, GlobalHistory().itp_folds(), 0, BTB_TARGET)
    assert (pred.meta.provider, pred.meta.alt) == (0, 0)
    assert not pred.hit and pred.meta.predicted_target == BTB_TARGET

    # Swept entries whose tags match are neither provider nor alternate
    swept = [ItpEntry(0x10 + table, 0, conf, valid=False) for table, conf in enumerate((0, 3, 0, 1, 0))]
    pred = Itp.resolve(read_with(swept), BTB_TARGET)
    assert (pred.hit, pred.meta.provider, pred.meta.alt) == (False, 0, 0)
    entries = list(swept)
    entries[1] = hit(2, TARGET_A, 0)
    pred = Itp.resolve(read_with(entries), BTB_TARGET)
    assert (pred.hit, pred.meta.provider, pred.meta.alt) == (False, 2, 0)
    assert pred.meta.alt_target == BTB_TARGET
    print("swept entries never hit, so their target 0 is never predicted")


def test_entry_valid_bit_packing():
    entry = ItpEntry(0x1ABC, TARGET_A, 2)
    assert entry.valid and entry.pack() & 1 == 1
    assert ItpEntry.unpack(entry.pack()) == entry
    assert EMPTY_ENTRY.pack() == 0 and ItpEntry.unpack(0) == EMPTY_ENTRY and not EMPTY_ENTRY.valid
    print("itp_entry_t keeps the valid bit in bit 0, clear in a swept entry")


# PC[30:18] of this chunk is 0, so with no history and no path every ITP tag
# is 0. Both targets have PC[7:0] = 0, so the path history stays 0.
ZERO_TAG_CHUNK = 0x1234
ZERO_TAG_START = make_pc(ZERO_TAG_CHUNK, 0)
ZERO_PATH_TARGET = make_pc(0x3A00, 0)


def test_swept_entries_after_reset_and_flush():
    model = Predictor()
    for phase in ("reset", "flush"):
        put(model, 8, CfiKind.IJUMP, way=0, pc=ZERO_TAG_START)

        # Every table's tag matches its swept entry, and the BTB target is taken
        lookup = block(model, 0, ZERO_TAG_START)
        assert all(tag == 0 for _, tag in lookup.itp_rows)
        assert all(not model.itp.tables[table][row].valid for table, (row, _) in enumerate(lookup.itp_rows))
        assert (lookup.itp.meta.provider, lookup.itp.meta.alt) == (0, 0)
        assert not lookup.itp.hit and not lookup.itp_provided
        assert lookup.final.pred.next_pc == BTB_TARGET

        # The wrong target allocates one valid entry, T2 from the seed, beside
        # four swept ones, and the BTB learns the target
        result = commit(model, 0, ijump(ZERO_PATH_TARGET))
        assert [(w.table, w.entry) for w in result.writes if isinstance(w, ItpWrite)] == [
            (1, ItpEntry(0, ZERO_PATH_TARGET, 0))
        ]
        lookup = block(model, 1, ZERO_TAG_START)
        assert all(tag == 0 for _, tag in lookup.itp_rows)
        assert (lookup.itp.meta.provider, lookup.itp.meta.alt) == (2, 0)
        assert not lookup.itp.hit and lookup.final.pred.next_pc == ZERO_PATH_TARGET
        commit(model, 1, ijump(ZERO_PATH_TARGET))
        assert model.history.path == 0
        print(f"after a {phase}, swept entries that match the tag give no provider, alternate or target 0")
        model.flush()


def test_indirect_slot_takes_itp_target():
    model = Predictor()
    put(model, 8, CfiKind.IJUMP, way=0)
    lookup = model.lookup(START)
    assert lookup.final.pred.next_pc == BTB_TARGET and not lookup.itp_provided
    assert lookup.meta.itp.alt_target == BTB_TARGET and lookup.meta.itp.provider == 0

    itp_entry(model, 2, TARGET_A, 1)
    lookup = block(model, 0)
    assert lookup.final.pred.next_pc == TARGET_A and lookup.final.pred.end_offset == 8
    assert (lookup.final.pred.kind, lookup.final.pred.rvc) == (CfiKind.IJUMP, False)
    assert lookup.itp_provided and lookup.itp.hit
    assert model.counters()["ITP_PROVIDED"] == 1
    assert len(lookup.itp_rows) == 5
    print("an indirect jump slot takes the ITP target and counts as ITP-provided")


def test_indirect_call_slot_behind_conditional():
    model = Predictor()
    put(model, 3, CfiKind.COND, way=0, target=make_pc(CHUNK, 12))
    put(model, 8, CfiKind.ICALL, way=1, rvc=True)
    itp_entry(model, 4, TARGET_B, 2)

    # Slot 0 not taken: the call in slot 1 takes the ITP target
    model.bim.rows[bim_row(START)][3] = 0
    lookup = model.lookup(START)
    assert lookup.final.pred.next_pc == TARGET_B and lookup.itp_provided
    assert (lookup.final.pred.kind, lookup.final.pred.rvc) == (CfiKind.ICALL, True)

    # Slot 0 taken: the block ends before the call, no ITP-provided block
    model.bim.rows[bim_row(START)][3] = 3
    lookup = model.lookup(START)
    assert lookup.final.pred.next_pc == make_pc(CHUNK, 12)
    assert lookup.itp.hit and not lookup.itp_provided
    print("the indirect slot may be slot 1, and counts only when the block ends with it")


def test_return_keeps_stack_and_first_indirect_slot_only():
    model = Predictor()
    put(model, 2, CfiKind.RET, way=0)
    put(model, 8, CfiKind.IJUMP, way=1)
    assert indirect_slot(model.btb.lookup(START).slots) == 1
    itp_entry(model, 1, TARGET_A, 3)
    assert model.lookup(START).final.pred.next_pc == BTB_TARGET

    slots = (Slot(True, 2, CfiKind.IJUMP), Slot(True, 9, CfiKind.ICALL))
    assert indirect_slot(slots) == 0
    assert indirect_slot((Slot(True, 2, CfiKind.JUMP), Slot(True, 9, CfiKind.CALL))) is None
    print("returns keep the BTB or stack target and only the first indirect slot is predicted")


# Training

def meta(provider=0, alt=0, conf=0, provider_target=0, alt_target=BTB_TARGET):
    rows = tuple((0x40 + table, 0x100 + table) for table in range(5))
    return ItpMeta(rows, provider, alt, conf, provider_target, alt_target)


def test_provider_entry_training():
    itp = Itp()
    # Right: confidence up, saturating at 3, written even when unchanged
    writes, _ = itp.train(meta(3, 0, 1, TARGET_A, TARGET_A), TARGET_A)
    assert writes == [ItpWrite(2, 0x42, ItpEntry(0x102, TARGET_A, 2))]
    writes, _ = itp.train(meta(3, 0, 3, TARGET_A, TARGET_A), TARGET_A)
    assert writes == [ItpWrite(2, 0x42, ItpEntry(0x102, TARGET_A, 3))]
    # Wrong with confidence above 0: down one, target kept (and a longer table allocates)
    writes, _ = itp.train(meta(3, 0, 2, TARGET_A, TARGET_A), TARGET_B)
    assert writes[0] == ItpWrite(2, 0x42, ItpEntry(0x102, TARGET_A, 1))
    # Wrong with confidence 0: the target is replaced, confidence stays 0
    writes, _ = itp.train(meta(5, 2, 0, TARGET_A, TARGET_B), TARGET_C)
    assert writes == [ItpWrite(4, 0x44, ItpEntry(0x104, TARGET_C, 0))]
    # No provider writes no provider entry
    writes, _ = itp.train(meta(0, 0, 0, 0, TARGET_C), TARGET_C)
    assert writes == []
    print("the provider entry trains from the values read at prediction")


def test_useful_bit_rule():
    itp = Itp()
    # Provider right, alternate target wrong: set
    itp.train(meta(2, 0, 1, TARGET_A, BTB_TARGET), TARGET_A)
    assert itp.useful[1][0x41] == 1
    # Both right: left alone
    itp = Itp()
    itp.train(meta(2, 1, 1, TARGET_A, TARGET_A), TARGET_A)
    assert itp.useful[1][0x41] == 0
    # Provider wrong: left alone, also not cleared
    itp.useful[1][0x41] = 1
    itp.train(meta(2, 1, 2, TARGET_B, TARGET_A), TARGET_A)
    assert itp.useful[1][0x41] == 1
    # A confidence-0 provider right while its alternate (the prediction) was wrong
    itp = Itp()
    writes, events = itp.train(meta(2, 1, 0, TARGET_A, TARGET_B), TARGET_A)
    assert itp.useful[1][0x41] == 1 and events["alloc"] == 1
    assert writes[0] == ItpWrite(1, 0x41, ItpEntry(0x101, TARGET_A, 1))
    print("the useful bit is set when the provider is right and the alternate target is not")


def test_allocation_two_and_one_candidates():
    # No provider, wrong BTB target: T1 to T5 free, 0x9E37 has bit 0 set, so T2
    itp = Itp()
    assert itp.lfsr == LFSR_SEED == 0x9E37
    writes, events = itp.train(meta(), TARGET_C)
    assert writes == [ItpWrite(1, 0x41, ItpEntry(0x101, TARGET_C, 0))]
    assert events == {"alloc": 1, "alloc_fail": 0, "useful_reset": 0}
    assert itp.lfsr == 0x3C6F
    # Bit 0 clear picks the shortest candidate, above a T2 provider that is T3
    itp.lfsr = 0xF1BE
    writes, _ = itp.train(meta(2, 0, 1, TARGET_A), TARGET_C)
    assert [(w.table, w.entry) for w in writes] == [
        (1, ItpEntry(0x101, TARGET_A, 0)),
        (2, ItpEntry(0x102, TARGET_C, 0)),
    ]
    assert itp.lfsr == 0xE37D
    # One candidate is taken whatever the LFSR holds: T3 and T5 useful, T4 free
    for lfsr in (0xF1BE, 0x9E37):
        itp = Itp()
        itp.lfsr = lfsr
        itp.useful[2][0x42] = 1
        itp.useful[4][0x44] = 1
        writes, _ = itp.train(meta(2, 0, 1, TARGET_A), TARGET_C)
        assert [w.table for w in writes] == [1, 3]
        assert itp.lfsr == lfsr_step(lfsr)
    # Two candidates far apart: T2 and T5 free, bit 0 set picks T5
    itp = Itp()
    for table in (0, 2, 3):
        itp.useful[table][0x40 + table] = 1
    writes, _ = itp.train(meta(), TARGET_C)
    assert [w.table for w in writes] == [4]
    print("allocation picks between the two shortest free tables by bit 0 of the ITP LFSR")


def test_no_allocation_when_predicted_target_right():
    itp = Itp()
    # Provider of confidence 0 is wrong, but the alternate target (the prediction) is right
    writes, events = itp.train(meta(3, 1, 0, TARGET_A, TARGET_B), TARGET_B)
    assert [w.table for w in writes] == [2] and not any(events.values())
    assert itp.lfsr == LFSR_SEED
    print("a right predicted target allocates nothing and leaves the LFSR")


def test_failed_allocation_clears_and_counts():
    itp = Itp()
    for table in range(2, 5):
        itp.useful[table][0x40 + table] = 1
    itp.useful[3][0x10] = 1
    writes, events = itp.train(meta(2, 0, 2, TARGET_A), TARGET_C)
    assert [w.table for w in writes] == [1]
    assert [itp.useful[table][0x40 + table] for table in range(2, 5)] == [0, 0, 0]
    assert itp.useful[3][0x10] == 1
    assert itp.fail_ctr == 1 and events == {"alloc": 0, "alloc_fail": 1, "useful_reset": 0}
    assert itp.lfsr == 0x3C6F
    print("with no free table the candidates' useful bits clear, the counter and the LFSR step")


def test_useful_reset_at_255():
    itp = Itp()
    itp.useful[0][9] = 1
    for table in range(1, 5):
        itp.useful[table][0x40 + table] = 1
    itp.fail_ctr = 254
    _, events = itp.train(meta(1, 0, 1, TARGET_A), TARGET_C)
    assert events == {"alloc": 0, "alloc_fail": 1, "useful_reset": 1}
    assert itp.fail_ctr == 0
    assert not any(bit for table in itp.useful for bit in table)
    # One short of 255 does not reset
    itp.fail_ctr = 253
    for table in range(1, 5):
        itp.useful[table][0x40 + table] = 1
    itp.useful[0][9] = 1
    _, events = itp.train(meta(1, 0, 1, TARGET_A), TARGET_C)
    assert not events["useful_reset"] and itp.fail_ctr == 254 and itp.useful[0][9] == 1
    print("the 255th failed allocation clears every ITP useful bit and the counter")


def test_t5_provider_neither_allocates_nor_counts():
    itp = Itp()
    itp.fail_ctr = 254
    writes, events = itp.train(meta(5, 3, 2, TARGET_A, TARGET_B), TARGET_C)
    assert writes == [ItpWrite(4, 0x44, ItpEntry(0x104, TARGET_A, 1))]
    assert not any(events.values())
    assert itp.fail_ctr == 254 and itp.lfsr == LFSR_SEED
    print("a wrong target from T5 trains T5 only")


def test_meta_alternate_target():
    # Provider T3 of confidence 0 with target A, alternate T1 with target B
    model = Predictor()
    put(model, 8, CfiKind.IJUMP, way=0)
    itp_entry(model, 3, TARGET_A, 0)
    itp_entry(model, 1, TARGET_B, 2)
    lookup = block(model, 0)
    info = lookup.meta.itp
    assert (info.provider, info.alt, info.provider_conf) == (3, 1, 0)
    assert (info.provider_target, info.alt_target) == (TARGET_A, TARGET_B)
    assert lookup.final.pred.next_pc == TARGET_B == info.predicted_target

    # The branch goes to C: the final target B was wrong, so T4 or T5
    # allocates, T5 by bit 0 of 0x9E37. T3 had confidence 0 and takes C.
    result = commit(model, 0, ijump(TARGET_C))
    assert result.events["itp_alloc"] == 1
    itp_writes = [w for w in result.writes if isinstance(w, ItpWrite)]
    assert [w.table for w in itp_writes] == [2, 4]
    assert itp_writes[0].entry.target == TARGET_C and itp_writes[1].entry.target == TARGET_C

    # With no alternate the alternate target is the indirect slot's BTB target
    model = Predictor()
    put(model, 8, CfiKind.IJUMP, way=0)
    itp_entry(model, 3, TARGET_A, 0)
    info = model.lookup(START).meta.itp
    assert (info.provider, info.alt, info.alt_target) == (3, 0, BTB_TARGET)

    # And zero in a block without an indirect slot
    model = Predictor()
    put(model, 8, CfiKind.JUMP, way=0)
    itp_entry(model, 3, TARGET_A, 2)
    info = model.lookup(START).meta.itp
    assert (info.provider, info.alt_target) == (3, 0)
    print("the meta keeps the alternate's target, or the BTB target, or zero")


def test_training_needs_indirect_slot_at_taken_offset():
    slots = (Slot(True, 3, CfiKind.COND), Slot(True, 8, CfiKind.IJUMP))
    assert trains(True, slots, ijump(TARGET_A))
    assert trains(True, slots, ijump(TARGET_A, kind=CfiKind.ICALL))
    assert not trains(False, slots, ijump(TARGET_A))
    assert not trains(True, slots, ijump(TARGET_A, offset=10))
    assert not trains(True, slots, TakenCfi(True, 8, CfiKind.JUMP, False, TARGET_A))
    assert not trains(True, slots, TakenCfi(True, 3, CfiKind.COND, False, TARGET_A))
    assert not trains(True, slots, TakenCfi())

    # An indirect jump that was in no slot allocates only in the BTB
    model = Predictor()
    block(model, 0)
    result = commit(model, 0, ijump(TARGET_A))
    assert result.events["btb_alloc"] == 1 and result.events["itp_alloc"] == 0
    assert not [w for w in result.writes if isinstance(w, ItpWrite)] and model.itp.lfsr == LFSR_SEED
    print("only an indirect taken CFI at the indirect slot's offset trains the ITP")


def test_tage_and_itp_allocate_with_own_lfsrs():
    """A confident loop exit overrides a taken TAGE direction, so the block
    reaches its indirect jump, and both TAGE and the ITP were wrong."""

    def setup(enables):
        model = Predictor()
        put(model, 4, CfiKind.COND, way=0, target=make_pc(CHUNK, 12))
        put(model, 8, CfiKind.IJUMP, way=1)
        model.bim.rows[bim_row(START)][4] = 3
        model.loop.entries[0] = LoopEntry(True, loop_tag(slot_pc(START, 4)), True, 5, 0, LOOP_CONF_MAX, 7)
        model.loop.spec_counts[0] = 5
        model.itp.lfsr = 0xF1BE
        lookup = block(model, 0, START, enables)
        assert lookup.final.pred.next_pc == BTB_TARGET and lookup.meta.loop.used[0]
        return model, commit(model, 0, ijump(TARGET_C), cond_mask=1 << 4)

    model, result = setup(Enables())
    assert result.events["tage_alloc"] == 1 and result.events["itp_alloc"] == 1
    # TAGE's 0xACE1 has bit 0 set (T2), the ITP's 0xF1BE has it clear (T1)
    assert [w.table for w in result.writes if isinstance(w, TageWrite)] == [1]
    assert [w.table for w in result.writes if isinstance(w, ItpWrite)] == [0]
    assert model.tage.lfsr == 0x59C3 and model.itp.lfsr == 0xE37D
    print("one commit allocates in TAGE and in the ITP, each stepping its own LFSR once")

    model, result = setup(Enables(tage=False))
    assert result.events["tage_alloc"] == 0 and result.events["itp_alloc"] == 1
    assert model.tage.lfsr == TAGE_LFSR_SEED and model.itp.lfsr == 0xE37D
    print("with TAGE off the ITP allocation leaves TAGE's LFSR alone")


def test_itp_disabled_block():
    model = Predictor()
    put(model, 8, CfiKind.IJUMP, way=0)
    row, _ = itp_entry(model, 2, TARGET_A, 3)
    lookup = block(model, 0, START, Enables(itp=False))
    assert lookup.final.pred.next_pc == BTB_TARGET
    assert lookup.meta.itp == ZERO_META and lookup.itp_rows == () and not lookup.itp_provided
    assert "itp_target" in lookup.masked
    print("a block with the ITP off takes the BTB target and records an all-zero ITP meta")

    # The path and the ITP folds still move
    assert model.history.path == path_bits(BTB_TARGET)
    assert lookup.observed.itp_folds == ItpFolds.of(0).pack()

    # Its commit trains nothing of the ITP, even a wrong target
    lfsr = model.itp.lfsr
    result = commit(model, 0, ijump(TARGET_C))
    assert not [w for w in result.writes if isinstance(w, ItpWrite)]
    assert result.events["itp_alloc"] == 0 and result.events["itp_alloc_fail"] == 0
    assert model.itp.lfsr == lfsr and model.itp.tables[1][row].conf == 3
    assert not any(bit for table in model.itp.useful for bit in table)
    print("and its commit changes no ITP entry, useful bit or LFSR")


def test_flush_keeps_lfsr_and_path():
    model = Predictor()
    put(model, 8, CfiKind.IJUMP, way=0)
    itp_entry(model, 2, TARGET_A, 3, useful=1)
    block(model, 0)
    model.itp.fail_ctr = 17
    model.itp.lfsr = 0x1234
    path = model.history.path
    assert path != 0
    model.flush()
    assert all(entry == EMPTY_ENTRY for table in model.itp.tables for entry in table)
    assert not any(bit for table in model.itp.useful for bit in table)
    assert (model.itp.fail_ctr, model.itp.lfsr, model.history.path) == (0, 0x1234, path)
    model.reset()
    assert (model.itp.lfsr, model.history.path) == (LFSR_SEED, 0)
    print("a flush sweeps the ITP and keeps its LFSR and the path, a reset clears both")


def test_indirect_call_pushes_return_stack():
    assert ras_op(CfiKind.ICALL) == RasOp.PUSH
    model = Predictor()
    put(model, 6, CfiKind.ICALL, way=0, target=CALLEE, rvc=True)
    put(model, 2, CfiKind.RET, way=0, target=0xABC, pc=CALLEE)
    block(model, 0, START)
    assert model.ras.speculative_stack() == [make_pc(CHUNK, 6) + 1]
    lookup = block(model, 1, CALLEE)
    assert lookup.final.pred.next_pc == make_pc(CHUNK, 6) + 1
    print("an indirect call pushes at prediction and its return pops the address")

    # A redirect with an indirect call applies a push in the restore
    _, restore = model.redirect(Redirect(0, 6, CfiKind.ICALL, True, False, CALLEE))
    assert restore.ras_op == RasOp.PUSH and restore.ras_address == make_pc(CHUNK, 6) + 2
    model.restore(restore)
    assert model.ras.speculative_stack() == [make_pc(CHUNK, 6) + 2]
    model.ras.cross_check()

    # The commit pushes the committed stack
    commit(model, 0, TakenCfi(True, 6, CfiKind.ICALL, False, CALLEE))
    assert model.ras.committed_stack() == [make_pc(CHUNK, 6) + 2]
    assert model.counters()["REDIRECTS7"] == 1
    print("the redirect restore and the commit push for an indirect call too")


# Registers, counters and events

def test_control_and_counters():
    assert CTRL_RESET == 0x3F and CTRL_ITP_EN == 1 << 4 and CTRL_PF_EN == 1 << 5
    assert PARTS.index("itp") == 4
    assert Enables.from_ctrl(0x0F).itp is False
    assert Enables.from_ctrl(0x10) == Enables(False, False, False, False, True)
    assert Enables.from_ctrl(CTRL_RESET) == Enables()
    assert Enables(itp=False).ctrl() == 0x0F
    assert NUM_CFI_KINDS == 8
    # Counter numbers of the register map
    assert COUNTER_NAMES[2:9] == tuple(f"REDIRECTS{kind}" for kind in range(7))
    assert COUNTER_NAMES[9] == "COMMITS" and COUNTER_NAMES[18] == "COMMIT_ERRORS"
    assert COUNTER_NAMES[19:24] == ("REDIRECTS7", "ITP_PROVIDED", "ITP_ALLOCS", "ITP_ALLOC_FAILS", "ITP_USEFUL_RESETS")
    assert COUNTER_NAMES[24:] == (
        "PF_PROBES",
        "PF_PRESENT",
        "PF_NO_XLATE",
        "PF_ISSUED",
        "PF_FLUSHED",
        "DEMAND_MISSES",
        "DEMAND_LATE",
        "FILL_ERRORS",
        "STALE_DROPS",
        "FILL_PROTOCOL_ERRORS",
    )
    print("CTRL resets to 0x3F, counters 19 to 23 follow the release 1.0 ones and the prefetch counters 24 to 33")


def test_events_decode():
    assert EVENT_WIDTH == 40
    names = [name for name, _ in EVENT_FIELDS]
    assert names[-14:-10] == ["itp_provided", "itp_alloc", "itp_alloc_fail", "itp_useful_reset"]
    # The ITP bits sit above the 14 prefetch bits: itp_useful_reset in bit 14
    counts = decode_events(0b01011 << 14)
    itp_counts = tuple(counts[name] for name in ("itp_useful_reset", "itp_alloc_fail", "itp_alloc", "itp_provided"))
    assert itp_counts == (1, 1, 0, 1)
    assert counts["ras_underflow"] == 0
    # The redirect vector sits below block and guess_override: bits 37:30, kind 7 in bit 37
    counts = decode_events(1 << 37)
    assert counts["redirect_7"] == 1 and sum(counts.values()) == 1
    assert EVENT_COUNTERS["redirect_7"] == "REDIRECTS7" and EVENT_COUNTERS["itp_provided"] == "ITP_PROVIDED"
    # Prefetch bits from bit 0: fill_protocol_error, stale_drop, fill_error,
    # demand_late, demand_miss, pf_flushed[4:0], pf_issued, then the scan's no_xlate, present, probe
    counts = decode_events((1 << 13) | (16 << 5) | 1)
    assert (counts["pf_probe"], counts["mq_pf_flushed"], counts["mq_fill_protocol_error"]) == (1, 16, 1)
    assert sum(counts.values()) == 18
    assert EVENT_COUNTERS["mq_pf_flushed"] == "PF_FLUSHED"
    assert set(EVENT_COUNTERS.values()) == set(COUNTER_NAMES) - {"REDIRECT_ERRORS", "COMMIT_ERRORS"}
    print("events_t decodes the ITP bits, redirect kind 7 and the prefetch events")


def test_commit_events_and_counts():
    model = Predictor()
    put(model, 8, CfiKind.IJUMP, way=0)
    itp_entry(model, 1, TARGET_A, 1)
    block(model, 0)
    result = commit(model, 0, ijump(TARGET_C))
    assert result.events["itp_alloc"] == 1
    # Block 1 sees the new path, so it gets its own T1 entry
    for table in range(1, 5):
        model.itp.useful[table] = [1] * 256
    model.itp.fail_ctr = 254
    itp_entry(model, 1, TARGET_B, 1)
    block(model, 1)
    result = commit(model, 1, ijump(TARGET_A))
    assert (result.events["itp_alloc_fail"], result.events["itp_useful_reset"]) == (1, 1)
    counts = model.counters()
    names = ("ITP_PROVIDED", "ITP_ALLOCS", "ITP_ALLOC_FAILS", "ITP_USEFUL_RESETS")
    assert tuple(counts[name] for name in names) == (2, 1, 1, 1)
    print("commit results and counters carry the ITP events")


# Packing for the testbench

def test_observed_pack_layout():
    folds = Folds.of(0x5A5A).pack()
    itp_folds = ItpFolds.of(0x5A5A).pack()
    observed = Observed(folds, True, 0x2ABCDEF123, (False, True), itp_folds, 0xBEEF)
    value = observed.pack()
    assert OBS_BITS == 204 + 165 + 16 + 1 + 38 + 2
    assert value & 0x3 == 0b10
    assert (value >> 2) & ((1 << 38) - 1) == 0x2ABCDEF123
    assert (value >> 40) & 1 == 1
    assert (value >> 41) & 0xFFFF == 0xBEEF
    assert (value >> 57) & ((1 << 165) - 1) == itp_folds
    assert value >> 222 == folds
    assert Observed.unpack(value) == observed
    # An invalid top packs as zero
    assert Observed(folds, False, 0x123, (False, False), itp_folds, 1).pack() & ((1 << 41) - 1) == 0
    print("block_obs_t packs folds, itp_folds, path, ras_valid, ras_top and loop_used")


def test_meta_and_s2_pack():
    info = ItpMeta(tuple((0x10 * table + 1, 0x100 + table) for table in range(5)), 4, 2, 3, TARGET_A, TARGET_B)
    value = info.pack()
    assert value.bit_length() <= 189
    assert value & ((1 << 38) - 1) == TARGET_B
    assert (value >> 38) & ((1 << 38) - 1) == TARGET_A
    assert (value >> 76) & 0x3 == 3 and (value >> 78) & 0x7 == 2 and (value >> 81) & 0x7 == 4
    # Tags above, T1 lowest, then indexes, T5 highest
    assert (value >> 84) & 0x1FFF == 0x100 and (value >> (84 + 4 * 13)) & 0x1FFF == 0x104
    assert (value >> 149) & 0xFF == 0x01 and value >> (149 + 32) == 0x41
    assert ItpMeta.unpack(value) == info
    assert ZERO_META.pack() == 0
    pred = ItpPred(True, TARGET_C, info)
    assert ItpPred.unpack(pred.pack()) == pred and pred.pack() >> 227 == 1
    assert ItpEntry.unpack(ItpEntry(0x1ABC, TARGET_A, 2).pack()) == ItpEntry(0x1ABC, TARGET_A, 2)
    print("itp_meta_t and itp_s2_t round-trip in the package's order")


@pytest.mark.parametrize("seed", [3, 4])
def test_allocation_never_over_useful(seed):
    rng = random.Random(seed)
    itp = Itp()
    history = GlobalHistory()
    pcs = [rng.getrandbits(38) for _ in range(16)]
    targets = [rng.getrandbits(38) for _ in range(6)]
    allocations = 0
    right = 0
    for step in range(4000):
        pc = rng.choice(pcs)
        pred = itp.predict(pc, history.itp_folds(), history.path, targets[0])
        before = [itp.useful[table][pred.meta.rows[table][0]] for table in range(5)]
        target = targets[(pcs.index(pc) + (history.path & 3)) % len(targets)]
        right += int(pred.meta.predicted_target == target)
        writes, _ = itp.train(pred.meta, target)
        for write in writes:
            if write.table + 1 > pred.meta.provider:
                allocations += 1
                assert before[write.table] == 0
            itp.apply(write)
        history.shift(1, rng.randrange(2))
        history.shift_path(True, target)
    assert allocations > 100
    print(f"{allocations} allocations, all on clear useful bits, {right} of 4000 targets right")
