# Reference model against hand-worked cases

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import (  # noqa: E402
    BtbEntry,
    CfiKind,
    Commit,
    Meta,
    ModelError,
    Predictor,
    Redirect,
    TakenCfi,
    bim_row,
    btb_set,
    btb_tag,
    make_pc,
    plru_touch,
    plru_victim,
    redirect_effect,
)
from model.ras import RasOp  # noqa: E402

# The swept TAGE entries hold tag 0, so the chunk keeps PC[25:18] nonzero
# and its blocks miss every tagged table, leaving the bimodal base to predict
CHUNK = 0x15234
START = make_pc(CHUNK, 0)


def put(model, offset, kind, way, target=0x5000, rvc=False, pc=START):
    """Write one BTB way for the chunk of pc."""
    model.btb.memory[btb_set(pc)][way] = BtbEntry(True, btb_tag(pc), offset, kind, rvc, target)
    model.btb.valid[btb_set(pc)][way] = True


def set_counter(model, offset, value, pc=START):
    model.bim.rows[bim_row(pc)][offset] = value


def train(model, idx, start_pc, commit):
    """Predict a block, enter it as entry idx, commit it and apply the writes."""
    final, meta = model.predict(start_pc)
    model.write_final(idx, final, meta)
    writes = model.commit(commit)
    for write in writes:
        model.apply(write)
    return final, writes


# Hashes

@pytest.mark.parametrize(
    "chunk, set_index, tag, row",
    [
        (0x3, 0x3, 0x0000, 0x003),
        ((0xABCD << 9) | 0x1FF, 0x1FF, 0xABCD, 0x032),
        ((0x1FF << 25) | (0x1 << 9), 0x000, 0x01FE, 0x001),
    ],
)
def test_hashes(chunk, set_index, tag, row):
    pc = make_pc(chunk, 7)
    assert btb_set(pc) == set_index
    assert btb_tag(pc) == tag
    assert bim_row(pc) == row


# Block prediction

def test_empty_tables_fall_through():
    model = Predictor()
    final, meta = model.predict(make_pc(CHUNK, 5))
    assert final.pred.end_offset == 15
    assert not final.pred.taken
    assert final.pred.next_pc == make_pc(CHUNK + 1, 0)
    assert (final.pred.hist_count, final.pred.hist_bits) == (0, 0)
    assert final.slot_valid == (False, False)
    assert meta.bim_ctrs == (1,) * 16


def test_fall_through_wraps_the_address_space():
    final, _ = Predictor().predict(make_pc((1 << 34) - 1, 3))
    assert final.pred.next_pc == 0


def test_slots_in_offset_order_lowest_way_on_tie():
    model = Predictor()
    put(model, 9, CfiKind.COND, way=2)
    put(model, 3, CfiKind.COND, way=1)
    put(model, 3, CfiKind.COND, way=0)
    put(model, 12, CfiKind.COND, way=3)
    lookup = model.btb.lookup(START)
    assert [(slot.offset, slot.way) for slot in lookup.slots] == [(3, 0), (9, 2)]
    assert lookup.third

    # Hits below the start offset do not count
    lookup = model.btb.lookup(make_pc(CHUNK, 4))
    assert [(slot.offset, slot.way) for slot in lookup.slots] == [(9, 2), (12, 3)]
    assert not lookup.third


def test_other_tag_misses():
    model = Predictor()
    other = make_pc(CHUNK + (1 << 9), 0)
    assert btb_set(other) == btb_set(START)
    put(model, 4, CfiKind.JUMP, way=0, pc=other)
    assert not model.btb.lookup(START).slots[0].valid


def test_conditional_takes_bimodal_upper_bit():
    model = Predictor()
    put(model, 4, CfiKind.COND, way=0, target=0x7777)
    final, _ = model.predict(START)
    assert not final.pred.taken
    assert final.slot_taken == (False, False)
    assert (final.pred.hist_count, final.pred.hist_bits) == (1, 0)

    set_counter(model, 4, 2)
    final, _ = model.predict(START)
    assert final.pred.taken and final.pred.end_offset == 4 and final.pred.next_pc == 0x7777
    assert final.slot_taken == (True, False)
    assert (final.pred.hist_count, final.pred.hist_bits) == (1, 1)


def test_jump_in_slot_one_after_not_taken_branch():
    model = Predictor()
    put(model, 2, CfiKind.COND, way=3)
    put(model, 6, CfiKind.CALL, way=1, target=0x9000)
    final, _ = model.predict(START)
    assert final.pred.taken and final.pred.end_offset == 6 and final.pred.next_pc == 0x9000
    assert final.slot_kind == (CfiKind.COND, CfiKind.CALL)
    assert final.slot_taken == (False, True)
    assert (final.pred.hist_count, final.pred.hist_bits) == (1, 0)


def test_two_conditional_slots_give_two_bits():
    model = Predictor()
    put(model, 2, CfiKind.COND, way=0)
    put(model, 5, CfiKind.COND, way=1, target=0x4444)
    set_counter(model, 5, 3)
    final, _ = model.predict(START)
    assert final.pred.end_offset == 5 and final.pred.next_pc == 0x4444
    assert (final.pred.hist_count, final.pred.hist_bits) == (2, 0b10)


def test_taken_jump_in_slot_zero_adds_no_bit():
    model = Predictor()
    put(model, 1, CfiKind.JUMP, way=0, target=0x100)
    put(model, 3, CfiKind.COND, way=1)
    set_counter(model, 3, 3)
    final, _ = model.predict(START)
    assert final.pred.end_offset == 1
    assert (final.pred.hist_count, final.pred.hist_bits) == (0, 0)

    # Slot 1 keeps its own direction although it is not reached
    assert final.slot_taken == (True, True)


@pytest.mark.parametrize("rvc, step", [(True, 1), (False, 2)])
def test_cut_block_ends_after_slot_one(rvc, step):
    model = Predictor()
    put(model, 2, CfiKind.COND, way=0)
    put(model, 7, CfiKind.COND, way=1, rvc=rvc)
    put(model, 11, CfiKind.JUMP, way=2)
    final, _ = model.predict(START)
    assert final.pred.end_offset == 7
    assert not final.pred.taken
    assert final.pred.next_pc == make_pc(CHUNK, 7) + step
    assert (final.pred.hist_count, final.pred.hist_bits) == (2, 0)


def test_return_takes_btb_target():
    model = Predictor()
    put(model, 0, CfiKind.RET, way=0, target=0xABC)
    final, _ = model.predict(START)
    assert final.pred.taken and final.pred.next_pc == 0xABC


# Pseudo-LRU

def test_plru_victim_and_touch():
    assert plru_victim(0b000) == 0
    bits = plru_touch(0, 0)
    assert bits & 1 == 1 and plru_victim(bits) == 2
    bits = plru_touch(bits, 2)
    assert plru_victim(bits) == 1
    bits = plru_touch(bits, 1)
    assert plru_victim(bits) == 3
    bits = plru_touch(bits, 3)
    assert plru_victim(bits) == 0


# BTB training

def jump_commit(idx, offset, target, kind=CfiKind.JUMP, rvc=False, mask=0):
    return Commit(idx, mask, TakenCfi(True, offset, kind, rvc, target))


def test_allocation_fills_lowest_invalid_way_then_victim():
    model = Predictor()
    for way, offset in enumerate((3, 5, 7, 9)):
        train(model, way, make_pc(CHUNK, offset), jump_commit(way, offset, 0x100 + way))
        assert model.btb.memory[btb_set(START)][way].offset == offset
    assert model.btb.events["alloc_invalid"] == 4

    # Touches 0, 1, 2, 3 leave b0 clear and b1 pointing at way 0
    train(model, 4, make_pc(CHUNK, 11), jump_commit(4, 11, 0x200))
    assert model.btb.memory[btb_set(START)][0].offset == 11
    assert model.btb.events["alloc_victim"] == 1


def test_recent_allocation_absorbs_a_second_miss():
    model = Predictor()
    final_a, meta_a = model.predict(START)
    final_b, meta_b = model.predict(START)
    model.write_final(0, final_a, meta_a)
    model.write_final(1, final_b, meta_b)
    for write in model.commit(jump_commit(0, 6, 0x300)):
        model.apply(write)
    for write in model.commit(jump_commit(1, 6, 0x340)):
        model.apply(write)
    ways = [entry for entry in model.btb.memory[btb_set(START)] if entry.valid]
    assert len(ways) == 1 and ways[0].target == 0x340
    assert model.btb.events["buffer_rewrite"] == 1


def test_hit_rewrite_only_when_changed():
    model = Predictor()
    put(model, 4, CfiKind.JUMP, way=2, target=0x500)
    _, writes = train(model, 0, START, jump_commit(0, 4, 0x500))
    assert writes == []
    assert model.btb.plru[btb_set(START)] == plru_touch(0, 2)
    _, writes = train(model, 1, START, jump_commit(1, 4, 0x600, rvc=True))
    assert len(writes) == 1
    entry = model.btb.memory[btb_set(START)][2]
    assert entry.target == 0x600 and entry.rvc


def test_unconfirmed_slot_is_invalidated():
    model = Predictor()
    put(model, 2, CfiKind.COND, way=0)
    put(model, 8, CfiKind.COND, way=1)
    final, meta = model.predict(START)
    model.write_final(0, final, meta)

    # A redirect at offset 5 ends the entry before the second slot
    model.redirect(Redirect(0, 5, CfiKind.NONE, False, False, make_pc(CHUNK, 6)))
    for write in model.commit(Commit(0, 0, TakenCfi())):
        model.apply(write)
    assert not model.btb.memory[btb_set(START)][0].valid
    assert model.btb.memory[btb_set(START)][1].valid


def test_conditional_slot_confirmed_by_mask():
    model = Predictor()
    put(model, 2, CfiKind.COND, way=0)
    _, writes = train(model, 0, START, Commit(0, 1 << 2, TakenCfi()))
    assert model.btb.memory[btb_set(START)][0].valid
    assert [type(write).__name__ for write in writes] == ["BimWrite"]


def test_stale_way_is_used():
    model = Predictor()
    put(model, 3, CfiKind.COND, way=1)
    final, meta = model.predict(START)
    model.write_final(0, final, meta)

    # Way 1 now holds a different branch, but the entry still names it
    put(model, 10, CfiKind.JUMP, way=1)
    for write in model.commit(Commit(0, 0, TakenCfi())):
        model.apply(write)
    assert not model.btb.memory[btb_set(START)][1].valid


# Bimodal training

def test_bimodal_steps_from_prediction_values():
    model = Predictor()
    set_counter(model, 1, 3)
    set_counter(model, 4, 0)
    final, meta = model.predict(START)
    model.write_final(0, final, meta)

    # Counters change after the read; training still starts from the read values
    set_counter(model, 1, 0)
    set_counter(model, 9, 2)
    commit = Commit(0, (1 << 1) | (1 << 4) | (1 << 6), TakenCfi(True, 6, CfiKind.COND, False, 0x80))
    for write in model.commit(commit):
        model.apply(write)
    row = model.bim.rows[bim_row(START)]
    assert row[1] == 2
    assert row[4] == 0
    assert row[6] == 2
    assert row[9] == 2


def test_empty_mask_writes_nothing():
    model = Predictor()
    _, writes = train(model, 0, START, Commit(0, 0, TakenCfi(True, 3, CfiKind.JUMP, False, 0x40)))
    assert not any(type(write).__name__ == "BimWrite" for write in writes)


# Redirect kinds

@pytest.mark.parametrize(
    "kind, replay, empty, offset, voids, end",
    [
        (CfiKind.COND, False, False, 7, False, 7),
        (CfiKind.RET, False, False, 9, False, 9),
        (CfiKind.NONE, False, False, 7, False, 7),
        (CfiKind.NONE, True, False, 7, False, 6),
        (CfiKind.NONE, True, True, 7, True, None),
        (CfiKind.NONE, True, False, 3, True, None),
    ],
)
def test_redirect_effect(kind, replay, empty, offset, voids, end):
    effect = redirect_effect(Redirect(0, offset, kind, True, False, 0x10, replay, empty), 3)
    assert effect.voids == voids
    if not voids:
        assert effect.end_offset == end


def test_redirect_drops_younger_entries():
    model = Predictor()
    for idx in range(3):
        final, meta = model.predict(make_pc(CHUNK + idx, 0))
        model.write_final(idx, final, meta)
    model.redirect(Redirect(1, 4, CfiKind.JUMP, True, False, 0x20))
    assert [entry.idx for entry in model.queue] == [0, 1]
    assert model.queue[1].end_offset == 4
    model.redirect(Redirect(1, 0, CfiKind.NONE, False, False, 0x20, True, False))
    assert [entry.idx for entry in model.queue] == [0]


def test_allocation_buffer_positions():
    model = Predictor()
    starts = [make_pc(CHUNK + step, 0) for step in range(5)]
    btb = model.btb

    def run(meta, end_offset, commit):
        for write in btb.train(meta, end_offset, commit):
            btb.apply(write)

    # Four allocations, newest first in the buffer
    for start in starts[:4]:
        run(Meta(start), 15, jump_commit(0, 4, 0x100))
    assert [record.set for record in btb.alloc_buffer] == [btb_set(start) for start in reversed(starts[:4])]

    # Invalidating the second allocation leaves a hole where its record was
    lookup = btb.lookup(starts[1])
    run(Meta(starts[1], lookup.slots), 15, Commit(0, 0, TakenCfi()))
    assert btb.alloc_buffer[2] is None

    # The next push drops the last position, so the oldest record goes
    run(Meta(starts[4]), 15, jump_commit(0, 4, 0x100))
    assert btb.alloc_buffer[3] is None
    assert all(record is None or record.set != btb_set(starts[0]) for record in btb.alloc_buffer)

    # A second miss of the oldest branch therefore allocates a second way
    run(Meta(starts[0]), 15, jump_commit(0, 4, 0x180))
    assert btb.events["buffer_rewrite"] == 0
    assert sum(entry.valid for entry in btb.memory[btb_set(starts[0])]) == 2


# TAGE, history, return stack and the redirect restore

def tage_hit(model, pc, table, slot, ctr):
    """Give the block at pc a hit in a tagged table under the current history."""
    read = model.tage.read(pc, model.history.folds())
    row, tag = read.rows[table - 1]
    model.tage.tags[table - 1][row][slot] = tag
    model.tage.ctrs[table - 1][row][slot] = ctr


def test_tagged_provider_overrides_bimodal():
    model = Predictor()
    put(model, 4, CfiKind.COND, way=0, target=0x7777)
    set_counter(model, 4, 0)
    tage_hit(model, START, 3, 0, 2)
    final, meta = model.predict(START)
    assert final.pred.taken and final.pred.next_pc == 0x7777
    assert meta.tage.slots[0].provider == 3 and meta.tage.slots[0].alt == 0
    print("a strong T3 entry overrides a not-taken bimodal counter")


def test_weak_provider_defers_to_alternate():
    model = Predictor()
    put(model, 4, CfiKind.COND, way=0, target=0x7777)
    set_counter(model, 4, 3)
    tage_hit(model, START, 2, 0, -1)
    final, _ = model.predict(START)
    assert final.pred.taken
    model.tage.alt_ctr = 7
    final, _ = model.predict(START)
    assert not final.pred.taken
    print("a weak provider takes the bimodal alternate while the counter is 8 or more")


def test_history_advances_with_final_bits_only():
    model = Predictor()
    put(model, 4, CfiKind.COND, way=0)
    put(model, 9, CfiKind.COND, way=1, target=0x6000)
    set_counter(model, 9, 3)
    final, meta = model.predict(START)
    model.write_final(0, final, meta)
    assert (final.pred.hist_count, final.pred.hist_bits) == (2, 0b10)
    assert model.history.bits == 0b01
    # The next block hashes with the two new bits, its own bits not yet in
    _, next_meta = model.predict(make_pc(CHUNK + 1, 0))
    assert next_meta.history == 0b01
    print("history holds slot 0's zero then slot 1's one")


def test_return_takes_top_of_stack():
    model = Predictor()
    put(model, 6, CfiKind.CALL, way=0, target=make_pc(CHUNK + 8, 0))
    callee = make_pc(CHUNK + 8, 0)
    put(model, 2, CfiKind.RET, way=0, target=0xABC, pc=callee)
    final, meta = model.predict(START)
    model.write_final(0, final, meta)
    final, meta = model.predict(callee)
    assert final.pred.next_pc == make_pc(CHUNK, 6) + 2
    model.write_final(1, final, meta)
    assert model.ras.count == 0
    # With the stack empty the BTB target comes back
    final, _ = model.predict(callee)
    assert final.pred.next_pc == 0xABC
    print("a return takes the pushed address, then the BTB target once the stack is empty")


def aliased_jump_model():
    """O calls B. B's jump to T shares A's BTB way, which holds A's call to T,
    so B's block is predicted as a call and pushes."""
    model = Predictor()
    a_start = START
    b_start = make_pc(CHUNK ^ (1 << 25) ^ (1 << 9), 0)
    o_start = make_pc(CHUNK + 0x20, 0)
    callee = make_pc(CHUNK + 8, 0)
    assert (btb_set(b_start), btb_tag(b_start)) == (btb_set(a_start), btb_tag(a_start))
    put(model, 0, CfiKind.CALL, way=0, target=callee, pc=a_start)
    put(model, 2, CfiKind.RET, way=0, target=0xABC, pc=callee)
    put(model, 3, CfiKind.CALL, way=0, target=b_start, rvc=True, pc=o_start)

    final, meta = model.predict(o_start)
    model.write_final(0, final, meta)
    final, meta = model.predict(b_start)
    assert final.pred.next_pc == callee and final.slot_kind[0] == CfiKind.CALL
    assert (final.pred.kind, final.pred.rvc) == (CfiKind.CALL, False)
    model.write_final(1, final, meta)
    assert model.ras.count == 2
    return model, b_start, o_start, callee


def test_aliased_jump_commit_without_redirect_is_refused():
    model, _, o_start, callee = aliased_jump_model()
    commit_o = Commit(0, 0, TakenCfi(True, 3, CfiKind.CALL, True, make_pc(CHUNK, 0)))
    for write in model.commit(commit_o):
        model.apply(write)
    stack = model.ras.speculative_stack()
    print("B's block pushed as a call, so its commit as a jump is refused")
    with pytest.raises(ModelError):
        model.commit(Commit(1, 0, TakenCfi(True, 0, CfiKind.JUMP, False, callee)))
    assert [entry.idx for entry in model.queue] == [1] and model.ras.live == [1]
    assert model.ras.speculative_stack() == stack
    assert model.ras.committed_stack() == [make_pc(o_start >> 4, 3) + 1]


def test_aliased_jump_redirect_keeps_return_exact():
    model, b_start, o_start, callee = aliased_jump_model()
    o_return = make_pc(o_start >> 4, 3) + 1

    print("the backend redirects B's jump at the predicted offset and target")
    effect, restore = model.redirect(Redirect(1, 0, CfiKind.JUMP, True, False, callee))
    assert not effect.voids and (effect.end_offset, effect.taken, effect.next_pc) == (0, True, callee)
    assert restore.ras_op == RasOp.NONE
    model.restore(restore)
    assert model.ras.speculative_stack() == [o_return]

    final, _ = model.predict(callee)
    assert final.pred.next_pc == o_return and (final.pred.kind, final.pred.rvc) == (CfiKind.RET, False)
    print("T's return predicts O's return address")

    model.commit(Commit(0, 0, TakenCfi(True, 3, CfiKind.CALL, True, b_start)))
    writes = model.commit(Commit(1, 0, TakenCfi(True, 0, CfiKind.JUMP, False, callee)))
    for write in writes:
        model.apply(write)
    assert model.ras.committed_stack() == [o_return] and model.ras.count == 1
    model.ras.cross_check()
    print("both commits agree with what the stack applied last")


# Kind and length of the taken slot

def test_taken_slot_gives_kind_and_rvc():
    model = Predictor()
    put(model, 2, CfiKind.COND, way=0)
    put(model, 6, CfiKind.CALL, way=1, target=0x9000, rvc=True)
    final, _ = model.predict(START)
    assert final.pred.taken and final.pred.end_offset == 6
    assert (final.pred.kind, final.pred.rvc) == (CfiKind.CALL, True)
    print("a call in slot 1 behind a branch not taken gives its kind and RVC flag")

    set_counter(model, 2, 3)
    final, _ = model.predict(START)
    assert final.pred.end_offset == 2 and (final.pred.kind, final.pred.rvc) == (CfiKind.COND, False)
    print("the taken branch in slot 0 gives its own")

    model = Predictor()
    put(model, 5, CfiKind.RET, way=0, target=0xABC, rvc=True)
    final, _ = model.predict(START)
    assert (final.pred.kind, final.pred.rvc) == (CfiKind.RET, True)


@pytest.mark.parametrize("case", ["fall_through", "not_taken", "cut"])
def test_block_not_taken_gives_no_kind(case):
    model = Predictor()
    if case != "fall_through":
        put(model, 2, CfiKind.COND, way=0, rvc=True)
    if case == "cut":
        put(model, 7, CfiKind.COND, way=1, rvc=True)
        put(model, 11, CfiKind.CALL, way=2, rvc=True)
    final, _ = model.predict(START)
    assert not final.pred.taken
    assert (final.pred.kind, final.pred.rvc) == (CfiKind.NONE, False)


def test_redirect_restores_history_and_stack():
    model = Predictor()
    put(model, 3, CfiKind.COND, way=0, target=0x5000)
    put(model, 6, CfiKind.CALL, way=1, target=make_pc(CHUNK + 8, 0))
    final, meta = model.predict(START)
    model.write_final(0, final, meta)
    assert final.pred.taken and final.pred.end_offset == 6
    assert model.ras.count == 1 and model.history.bits == 0b0

    # Younger wrong-path block pushes again
    put(model, 1, CfiKind.CALL, way=0, target=0x9000, pc=make_pc(CHUNK + 8, 0))
    final, meta = model.predict(make_pc(CHUNK + 8, 0))
    model.write_final(1, final, meta)
    assert model.ras.count == 2

    # Entry 0's branch was taken: one history bit, no call, entry 1 gone
    effect, restore = model.redirect(Redirect(0, 3, CfiKind.COND, True, False, 0x5000))
    assert not effect.voids and [entry.idx for entry in model.queue] == [0]
    assert model.history.bits == 0b1
    model.restore(restore)
    assert model.ras.count == 0
    print("the redirect shifts the actual bit and undoes both pushes")


def test_bimodal_skips_slots_with_a_tagged_provider():
    """A slot whose provider is a tagged table trains that table only, while a
    slot with the bimodal provider and an unslotted branch train the base."""
    from model.bim import base_train_mask
    from model.defs import Slot
    from model.tage import slot_outcomes

    slots = (Slot(True, 2, CfiKind.COND), Slot(True, 6, CfiKind.COND))
    cond_mask = (1 << 2) | (1 << 6) | (1 << 9)
    taken = TakenCfi(True, 9, CfiKind.COND, False, 0x40)
    outcomes = slot_outcomes(slots, 9, cond_mask, taken)
    assert tuple(outcomes) == (False, False)
    # Slot 0 came from T3, slot 1 from the base
    assert base_train_mask(cond_mask, slots, outcomes, [3, 0]) == (1 << 6) | (1 << 9)
    # Both from the base: every committed branch trains
    assert base_train_mask(cond_mask, slots, outcomes, [0, 0]) == cond_mask
    # A slot beyond the end offset trains nothing and keeps no bit out
    outcomes = slot_outcomes(slots, 4, (1 << 2), TakenCfi())
    assert base_train_mask(1 << 2, slots, outcomes, [0, 5]) == (1 << 2)
