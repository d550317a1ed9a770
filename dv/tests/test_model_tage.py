"""TAGE and global history model, checked against cases worked by hand."""

import random
import sys
from pathlib import Path

import pytest

DV_DIR = Path(__file__).resolve().parents[1]
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

from model.defs import CfiKind, Slot, TakenCfi  # noqa: E402
from model.history import (  # noqa: E402
    TAGE_HIST_LENGTHS,
    TAGE_TAG_WIDTHS,
    Folds,
    GlobalHistory,
    block_bits,
    fold,
    redirect_bits,
)
from model.tage import (  # noqa: E402
    LFSR_SEED,
    Tage,
    TageMeta,
    TagePred,
    TageSlotMeta,
    lfsr_step,
    slot_outcomes,
    tage_index,
    tage_tag,
)

PC = 0x12345678

# PC fields worked by hand: PC[8:0] = 0x078, PC[17:9] = 0x02B, PC >> 18 = 0x48D
PC_ROW = 0x053
PC_TAGS = (0x8D, 0x08D, 0x08D, 0x48D, 0x48D, 0x48D)


def history_with(*positions):
    history = GlobalHistory()
    history.restore(sum(1 << position for position in positions))
    return history


def fold_literal(bits, length, width):
    """The formula as written: XOR over j of h_j * 2^(j mod width)."""
    value = 0
    for j in range(length):
        if j < len(bits) and bits[j]:
            value ^= 1 << (j % width)
    return value


def row_meta(history, pc=PC):
    folds = history.folds()
    return tuple((tage_index(table, pc, folds), tage_tag(table, pc, folds)) for table in range(6))


def slot_meta(provider, alt, ctr, provider_taken, alt_taken, tage_taken):
    return TageSlotMeta(provider, alt, ctr, provider_taken, alt_taken, tage_taken)


BASE_SLOT = slot_meta(0, 0, 0, False, False, False)


# Folded history

def test_fold_hand_values():
    print("fold of h_0, h_9 and h_10 set")
    history = sum(1 << j for j in (0, 9, 10))
    # h_0 and h_9 meet at position 0 and cancel, h_10 lands at position 1
    assert fold(history, 11, 9) == 0b10
    # Width 8: positions 0, 1 and 2
    assert fold(history, 11, 8) == 0b111
    # Length 4 keeps h_0 only
    assert fold(history, 4, 9) == 0b1
    # Bit 639 is the last of T6, at positions 639 mod 9 = 0, mod 13 = 2, mod 12 = 3
    assert fold(1 << 639, 640, 9) == 1
    assert fold(1 << 639, 640, 13) == 1 << 2
    assert fold(1 << 639, 640, 12) == 1 << 3
    # Bit 640 is outside every table
    assert fold(1 << 640, 640, 9) == 0


def test_fold_matches_formula_on_random_histories():
    rng = random.Random(5)
    for trial in range(200):
        bits = [rng.randrange(2) for _ in range(700)]
        history = GlobalHistory()
        for bit in reversed(bits):
            history.shift(1, bit)
        for table, (length, tag_width) in enumerate(zip(TAGE_HIST_LENGTHS, TAGE_TAG_WIDTHS)):
            entry = history.folds().tables[table]
            assert entry.idx == fold_literal(bits, length, 9)
            assert entry.tag == fold_literal(bits, length, tag_width)
            assert entry.tag_short == fold_literal(bits, length, tag_width - 1)
    print(f"{trial + 1} random histories match the formula")


def test_fold_matches_circular_registers():
    """A circular register per fold, updated by rotate, insert and remove, agrees with a direct fold."""
    rng = random.Random(7)
    history = GlobalHistory()
    registers = {}
    for length, tag_width in zip(TAGE_HIST_LENGTHS, TAGE_TAG_WIDTHS):
        for width in (9, tag_width, tag_width - 1):
            registers[(length, width)] = 0
    for step in range(3000):
        bit = rng.randrange(2)
        for (length, width), value in registers.items():
            leaving = history.bit(length - 1)
            value = ((value << 1) | (value >> (width - 1))) & ((1 << width) - 1)
            value ^= bit
            value ^= leaving << (length % width)
            registers[(length, width)] = value
        history.shift(1, bit)
        if step % 97 == 0:
            for (length, width), value in registers.items():
                assert value == fold(history.bits, length, width), (step, length, width)
    print("circular registers agree over 3000 shifts")


def test_periodic_pattern_folds_to_zero():
    # TTN repeated: each residue of 10 gets three equal bits of a pattern that XORs to zero
    for phase in range(3):
        history = GlobalHistory()
        for step in range(700 + phase):
            history.shift(1, 0 if step % 3 == 2 else 1)
        folds = history.folds()
        assert folds.tables[2].tag == 0
        assert folds.tables[2].idx != 0
        assert folds.tables[2].tag_short != 0
    print("TTN folds to zero at T3's tag width in every phase")


def test_folds_pack_round_trip():
    history = history_with(0, 5, 77, 300, 639)
    folds = history.folds()
    value = folds.pack()
    assert value.bit_length() <= 6 * 34
    assert Folds.unpack(value) == folds
    # T1 sits in the lowest 34 bits: idx above tag above tag_short
    low = value & ((1 << 34) - 1)
    t1 = folds.tables[0]
    assert low == (t1.idx << 25) | (t1.tag << 12) | t1.tag_short


# Index and tag

def test_index_and_tag_with_zero_history():
    folds = GlobalHistory().folds()
    for table in range(6):
        assert tage_index(table, PC, folds) == PC_ROW
        assert tage_tag(table, PC, folds) == PC_TAGS[table]


def test_index_and_tag_with_newest_bit():
    # h_0 folds to 1 at every width, so the tag takes 1 XOR (1 << 1) = 3
    folds = history_with(0).folds()
    for table in range(6):
        assert tage_index(table, PC, folds) == PC_ROW ^ 1
        assert tage_tag(table, PC, folds) == PC_TAGS[table] ^ 3


def test_index_and_tag_with_older_bits():
    # h_3 lies inside T1's four bits and folds to 8 at every width of T1
    folds = history_with(3).folds()
    assert tage_index(0, PC, folds) == 0x05B
    assert tage_tag(0, PC, folds) == 0x8D ^ 0x08 ^ 0x10
    # h_639 reaches T6 only
    folds = history_with(639).folds()
    assert tage_index(5, PC, folds) == PC_ROW ^ 1
    assert tage_tag(5, PC, folds) == 0x48D ^ 0x004 ^ 0x010
    assert tage_index(4, PC, folds) == PC_ROW
    assert tage_tag(4, PC, folds) == PC_TAGS[4]


# Lookup

def put(tage, table, slot, tag, ctr, row=PC_ROW):
    tage.tags[table - 1][row][slot] = tag
    tage.ctrs[table - 1][row][slot] = ctr


def test_provider_is_longest_hit_and_alternate_next():
    tage = Tage()
    folds = GlobalHistory().folds()
    put(tage, 2, 0, PC_TAGS[1], 2)
    put(tage, 5, 0, PC_TAGS[4], -2)
    put(tage, 6, 0, PC_TAGS[5] ^ 1, 3)
    pred = tage.predict(PC, folds, (True, True))
    assert pred.meta.slots[0] == slot_meta(5, 2, -2, False, True, False)
    assert pred.taken[0] is False
    # Slot 1 has no hit: T0 provides and is the alternate
    assert pred.meta.slots[1] == slot_meta(0, 0, 0, True, True, True)
    assert pred.meta.rows == tuple((PC_ROW, tag) for tag in PC_TAGS)


def test_single_hit_has_base_alternate():
    tage = Tage()
    folds = GlobalHistory().folds()
    put(tage, 3, 1, PC_TAGS[2], 1)
    pred = tage.predict(PC, folds, (False, False))
    assert pred.meta.slots[1] == slot_meta(3, 0, 1, True, False, True)
    assert pred.meta.slots[0] == slot_meta(0, 0, 0, False, False, False)


def test_weak_provider_uses_alternate_from_eight():
    folds = GlobalHistory().folds()
    for alt_ctr, expected in ((8, False), (15, False), (7, True), (0, True)):
        tage = Tage()
        tage.alt_ctr = alt_ctr
        put(tage, 4, 0, PC_TAGS[3], 0)
        put(tage, 1, 0, PC_TAGS[0], -3)
        pred = tage.predict(PC, folds, (True, True))
        assert pred.meta.slots[0] == slot_meta(4, 1, 0, True, False, expected)
    # A weak not-taken provider with the base alternate
    tage = Tage()
    put(tage, 6, 0, PC_TAGS[5], -1)
    pred = tage.predict(PC, folds, (True, False))
    assert pred.taken[0] is True
    assert pred.meta.slots[0] == slot_meta(6, 0, -1, False, True, True)
    # A strong provider ignores the alternate-use counter
    tage = Tage()
    put(tage, 6, 0, PC_TAGS[5], 1)
    pred = tage.predict(PC, folds, (False, False))
    assert pred.taken[0] is True


def test_initialized_tables_hit_a_zero_tag():
    # After the sweep every entry holds tag 0 and counter -1
    tage = Tage()
    pc = 0x3 << 9  # PC[8:0] = 0, PC[17:9] = 3, PC >> 18 = 0
    pred = tage.predict(pc, GlobalHistory().folds(), (True, True))
    assert pred.meta.rows[0] == (3, 0)
    assert pred.meta.slots[0] == slot_meta(6, 5, -1, False, False, False)


def test_alternate_use_counter_read_at_s1():
    tage = Tage()
    folds = GlobalHistory().folds()
    put(tage, 2, 0, PC_TAGS[1], 0)
    read = tage.read(PC, folds)
    assert tage.resolve(read, (False, False), 8).taken[0] is False
    assert tage.resolve(read, (False, False), 7).taken[0] is True


# Training

def meta_with(slot0=BASE_SLOT, slot1=BASE_SLOT, history=None):
    return TageMeta(row_meta(history or GlobalHistory()), (slot0, slot1))


def test_alternate_use_counter_training():
    weak = slot_meta(3, 1, 0, True, False, False)
    tage = Tage()
    tage.train(meta_with(weak), (False, None))
    assert tage.alt_ctr == 9  # the alternate was right
    tage.train(meta_with(weak), (True, None))
    tage.train(meta_with(weak), (True, None))
    assert tage.alt_ctr == 7
    tage.alt_ctr = 15
    tage.train(meta_with(weak), (False, None))
    assert tage.alt_ctr == 15
    tage.alt_ctr = 0
    tage.train(meta_with(weak), (True, None))
    assert tage.alt_ctr == 0
    # Equal predictions, a strong provider or a base provider leave it alone
    tage.alt_ctr = 8
    tage.train(meta_with(slot_meta(3, 1, -1, False, False, False)), (True, None))
    tage.train(meta_with(slot_meta(3, 1, 2, True, False, True)), (False, None))
    tage.train(meta_with(slot_meta(0, 0, 0, True, False, True)), (False, None))
    assert tage.alt_ctr == 8


def test_provider_counter_written_back_with_tag():
    meta = meta_with(slot_meta(3, 0, 3, True, True, True))
    writes, _ = Tage().train(meta, (True, None))
    assert [(w.table, w.row, w.entries) for w in writes] == [(2, PC_ROW, ((PC_TAGS[2], 3), None))]
    writes, _ = Tage().train(meta, (False, None))
    assert writes[0].entries == ((PC_TAGS[2], 2), None)
    meta = meta_with(slot1=slot_meta(5, 2, -4, False, False, False))
    writes, _ = Tage().train(meta, (None, False))
    assert [(w.table, w.entries) for w in writes] == [(4, (None, (PC_TAGS[4], -4)))]
    # A base provider writes no tagged table when it is right
    writes, _ = Tage().train(meta_with(slot_meta(0, 0, 0, True, True, True)), (True, None))
    assert writes == []


def test_useful_counter_training():
    tage = Tage()
    right = slot_meta(2, 0, 1, True, False, True)
    for expected in (1, 2, 3, 3):
        tage.train(meta_with(right), (True, None))
        assert tage.useful[1][PC_ROW][0] == expected
    # Wrong provider counts down; equal predictions leave it
    tage.train(meta_with(slot_meta(2, 0, 1, True, True, True)), (False, None))
    assert tage.useful[1][PC_ROW][0] == 3
    tage.train(meta_with(right), (False, None))
    assert tage.useful[1][PC_ROW][0] == 2
    assert tage.useful[1][PC_ROW][1] == 0


def test_allocation_picks_by_lfsr_bit_zero():
    # Provider T2 wrong: T3 to T6 are candidates, 0xACE1 has bit 0 set, so T4
    tage = Tage()
    assert tage.lfsr == LFSR_SEED
    writes, events = tage.train(meta_with(slot_meta(2, 0, 1, True, True, True)), (False, None))
    assert [(w.table, w.entries) for w in writes] == [
        (1, ((PC_TAGS[1], 0), None)),
        (3, ((PC_TAGS[3], -1), None)),
    ]
    assert events["alloc"] and not events["alloc_fail"]
    assert tage.lfsr == 0x59C3
    # Bit 0 clear picks the shortest, here a base provider so T1
    tage.lfsr = 0xCE1E
    writes, _ = tage.train(meta_with(slot1=BASE_SLOT), (None, True))
    assert [(w.table, w.entries) for w in writes] == [(0, (None, (PC_TAGS[0], 0)))]
    assert tage.lfsr == 0x9C3C


def test_lfsr_sequence():
    sequence = [LFSR_SEED]
    for _ in range(5):
        sequence.append(lfsr_step(sequence[-1]))
    assert sequence == [0xACE1, 0x59C3, 0xB387, 0x670F, 0xCE1E, 0x9C3C]


def test_allocation_skips_useful_entries():
    tage = Tage()
    for table in (2, 3, 4):
        tage.useful[table][PC_ROW][0] = 1
    writes, _ = tage.train(meta_with(slot_meta(2, 0, 0, True, True, True)), (False, None))
    # Only T6 is free, whatever the LFSR says
    assert [w.table for w in writes] == [1, 5]
    assert writes[1].entries == ((PC_TAGS[5], -1), None)
    # Two candidates far apart: T3 and T6 free, bit 0 of 0x59C3 set picks T6
    tage = Tage()
    tage.lfsr = 0x59C3
    tage.useful[3][PC_ROW][0] = 2
    tage.useful[4][PC_ROW][0] = 3
    writes, _ = tage.train(meta_with(slot_meta(2, 0, 0, True, True, True)), (False, None))
    assert [w.table for w in writes] == [1, 5]


def test_no_allocation_when_right_or_from_t6():
    tage = Tage()
    writes, events = tage.train(meta_with(slot_meta(6, 2, 0, True, False, True)), (False, None))
    assert [w.table for w in writes] == [5]
    assert tage.lfsr == LFSR_SEED and not events["alloc"]
    writes, _ = tage.train(meta_with(slot_meta(3, 0, 2, True, False, True)), (True, None))
    assert [w.table for w in writes] == [2]
    assert tage.lfsr == LFSR_SEED


def test_failed_allocation_decrements_and_counts():
    tage = Tage()
    for table in range(3, 6):
        tage.useful[table][PC_ROW][0] = 2
    tage.useful[3][PC_ROW][1] = 1
    writes, events = tage.train(meta_with(slot_meta(3, 0, 2, True, False, True)), (False, None))
    assert [w.table for w in writes] == [2]
    assert [tage.useful[table][PC_ROW][0] for table in range(3, 6)] == [1, 1, 1]
    assert tage.useful[3][PC_ROW][1] == 1
    assert tage.fail_ctr == 1 and events["alloc_fail"] and not events["alloc"]
    assert tage.lfsr == 0x59C3


def test_useful_reset_at_255_failures():
    tage = Tage()
    tage.useful[0][7][1] = 3
    for table in range(6):
        tage.useful[table][PC_ROW][0] = 1
    tage.fail_ctr = 254
    tage.useful[5][PC_ROW][0] = 3
    writes, events = tage.train(meta_with(slot_meta(5, 0, 2, True, False, True)), (False, None))
    assert events["useful_reset"]
    assert tage.fail_ctr == 0
    assert all(value == 0 for table in tage.useful for row in table for value in row)
    # The counter did not reach 255 before
    tage.fail_ctr = 253
    tage.useful[5][PC_ROW][0] = 3
    _, events = tage.train(meta_with(slot_meta(5, 0, 2, True, False, True)), (False, None))
    assert not events["useful_reset"] and tage.fail_ctr == 254


def test_slot_one_sees_slot_zero_updates():
    # Slot 0 allocates and steps the LFSR to 0x59C3, slot 1 then also picks the second shortest
    tage = Tage()
    tage.lfsr = 0xACE1
    meta = meta_with(slot_meta(4, 0, 0, True, True, True), slot_meta(4, 0, 0, True, True, True))
    writes, _ = tage.train(meta, (False, False))
    assert [(w.table, w.entries) for w in writes] == [
        (3, ((PC_TAGS[3], -1), (PC_TAGS[3], -1))),
        (5, ((PC_TAGS[5], -1), (PC_TAGS[5], -1))),
    ]
    assert tage.lfsr == 0xB387
    # The alternate-use counter moves twice in one commit
    tage = Tage()
    weak = slot_meta(2, 0, -1, False, True, True)
    tage.train(meta_with(weak, weak), (True, True))
    assert tage.alt_ctr == 10


def test_meta_pack_round_trip():
    meta = meta_with(slot_meta(5, 2, -2, False, True, True), slot_meta(0, 0, 0, True, True, True), history_with(1, 44))
    pred = TagePred((True, False), meta)
    value = pred.pack()
    assert value.bit_length() <= 158
    assert TagePred.unpack(value) == pred
    # Slot 0 is the lowest 12 bits: provider, alternate, counter, three directions
    assert value & 0xFFF == (5 << 9) | (2 << 6) | (0b110 << 3) | 0b011
    assert value >> 157 == 0 and (value >> 156) & 1 == 1


def test_slots_that_train():
    cond0 = Slot(True, 3, CfiKind.COND)
    cond1 = Slot(True, 9, CfiKind.COND)
    jump1 = Slot(True, 9, CfiKind.JUMP)
    taken9 = TakenCfi(True, 9, CfiKind.COND)
    assert slot_outcomes((cond0, cond1), 9, (1 << 3) | (1 << 9), taken9) == (False, True)
    # Not in the mask, above the end, or not conditional
    assert slot_outcomes((cond0, cond1), 9, 1 << 9, taken9) == (None, True)
    assert slot_outcomes((cond0, cond1), 3, 1 << 3, TakenCfi(True, 3, CfiKind.COND)) == (True, None)
    assert slot_outcomes((cond0, jump1), 9, 1 << 3, TakenCfi(True, 9, CfiKind.JUMP)) == (False, None)
    assert slot_outcomes((Slot(), Slot()), 15, 0xFFFF, taken9) == (None, None)


# History bits

def test_block_bits():
    cond, jump = CfiKind.COND, CfiKind.JUMP
    bits = block_bits([(True, cond, False), (True, cond, True)])
    assert (bits.count, bits.bits) == (2, 0b10)
    bits = block_bits([(True, cond, True), (True, cond, True)])
    assert (bits.count, bits.bits) == (1, 0b1)
    bits = block_bits([(True, jump, True), (True, cond, True)])
    assert (bits.count, bits.bits) == (0, 0)
    bits = block_bits([(True, cond, False), (True, jump, True)])
    assert (bits.count, bits.bits) == (1, 0)
    bits = block_bits([(False, cond, False), (False, cond, False)])
    assert (bits.count, bits.bits) == (0, 0)


def test_redirect_bits():
    layout = [(True, 4, True), (True, 10, True)]
    # Slot 1 resolves taken: a zero for slot 0, then a one
    bits = redirect_bits(layout, 10, CfiKind.COND, True)
    assert (bits.count, bits.bits) == (2, 0b10)
    # Slot 0 resolves taken
    bits = redirect_bits(layout, 4, CfiKind.COND, True)
    assert (bits.count, bits.bits) == (1, 1)
    # A branch that was in no slot adds nothing of its own
    bits = redirect_bits(layout, 7, CfiKind.COND, True)
    assert (bits.count, bits.bits) == (1, 0)
    # A non-CFI redirect and a replay add only the zeros
    bits = redirect_bits(layout, 12, CfiKind.NONE, False)
    assert (bits.count, bits.bits) == (2, 0)
    # A voided entry adds nothing
    bits = redirect_bits(layout, 4, CfiKind.NONE, False, voided=True)
    assert (bits.count, bits.bits) == (0, 0)
    # A jump slot below the redirect adds no zero
    bits = redirect_bits([(True, 2, False), (True, 6, True)], 6, CfiKind.COND, False)
    assert (bits.count, bits.bits) == (1, 0)


def test_snapshot_and_restore():
    history = history_with(0, 2)
    snapshot = history.snapshot()
    folds = history.folds()
    history.shift(2, 0b11)
    assert history.bits == 0b10111
    assert history.folds() != folds
    history.restore(snapshot)
    assert history.folds() == folds
    history.shift(1, 0)
    assert history.bits == 0b1010


@pytest.mark.parametrize("seed", [1, 2])
def test_model_invariant_allocation_never_over_useful(seed):
    """Random training keeps every allocation on a zero useful counter."""
    rng = random.Random(seed)
    tage = Tage()
    history = GlobalHistory()
    pcs = [rng.getrandbits(38) for _ in range(24)]
    allocations = 0
    for step in range(4000):
        pc = rng.choice(pcs)
        pred = tage.predict(pc, history.folds(), (rng.random() < 0.5, rng.random() < 0.5))
        before = {
            (table, slot): tage.useful[table][pred.meta.rows[table][0]][slot]
            for table in range(6)
            for slot in range(2)
        }
        outcomes = (rng.random() < 0.7, rng.random() < 0.3 if rng.random() < 0.5 else None)
        writes, events = tage.train(pred.meta, outcomes)
        for write in writes:
            for slot, entry in enumerate(write.entries):
                if entry is None:
                    continue
                info = pred.meta.slots[slot]
                if write.table + 1 > info.provider:
                    allocations += 1
                    assert before[(write.table, slot)] == 0
            tage.apply(write)
        history.shift(1, int(outcomes[0]))
    assert allocations > 100
    print(f"{allocations} allocations, all on free entries")
