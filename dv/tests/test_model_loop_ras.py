"""Loop predictor and return address stack models, checked against cases worked by hand."""

import random
import sys
from collections import Counter
from pathlib import Path

import pytest

DV_DIR = Path(__file__).resolve().parents[1]
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

from model.defs import EMPTY_SLOT, CfiKind, Redirect, Slot, TakenCfi, make_pc, offset_of  # noqa: E402
from model.loop import (  # noqa: E402
    LOOP_COUNT_MAX,
    LOOP_ENTRIES,
    LoopError,
    LoopLookup,
    LoopMeta,
    LoopPredictor,
    LoopSlot,
    loop_tag,
)
from model.ras import (  # noqa: E402
    RAS_DEPTH,
    Position,
    Ras,
    RasError,
    RasOp,
    RasRead,
    RasSlot,
    RasTop,
    actual_op,
    pushes,
    ras_op,
    return_address,
)

CHUNK = 0x12345
LOOP_OFFSET = 6
OTHER_OFFSET = 2


def cond_slot(offset):
    return Slot(True, offset, CfiKind.COND, False, make_pc(CHUNK - 1, 0), 0)


LOOP_SLOTS = (cond_slot(LOOP_OFFSET), EMPTY_SLOT)
LOOP_START = make_pc(CHUNK, 4)
LOOP_PC = make_pc(CHUNK, LOOP_OFFSET)


class LoopRun:
    """One block per branch instance, predicted, corrected at once when wrong, and committed."""

    def __init__(self):
        self.loop = LoopPredictor()
        self.idx = 0

    def next_idx(self):
        idx = self.idx
        self.idx = (self.idx + 1) % 64
        return idx

    def branch(self, outcome, tage_taken=True, start=LOOP_START, slots=LOOP_SLOTS):
        lookup = self.loop.lookup(start, slots)
        final = lookup.directions((tage_taken, False))[0]
        idx = self.next_idx()
        self.loop.update(idx, lookup, (final, False))
        if final != outcome:
            outcomes = self.loop.actual_outcomes(idx, slots[0].offset, CfiKind.COND, outcome)
            self.loop.restore(idx, outcomes)
        events = self.loop.train(start, slots, (outcome, None), lookup.meta(), (tage_taken, False))
        return lookup, final, events

    def loop_pass(self, trip, tage_taken=True, start=LOOP_START, slots=LOOP_SLOTS):
        """trip iterations taken, then the exit; returns the final directions."""
        finals = []
        for outcome in [True] * trip + [False]:
            finals.append(self.branch(outcome, tage_taken, start, slots)[1])
        return finals

    def entry(self, pc=LOOP_PC):
        idx = self.loop.find(loop_tag(pc))
        return None if idx is None else self.loop.entries[idx]


def filler(number):
    """A branch of its own chunk, at offset 0, that the loop table has not seen."""
    start = make_pc(CHUNK + 0x40 + number, 0)
    return start, (cond_slot(0), EMPTY_SLOT)


# Loop predictor

def test_loop_tag_hand_values():
    print("loop tag of two addresses")
    assert loop_tag(0x12345678) == 0x5678 ^ 0x1234 == 0x444C
    # Bits 37:32 play no part
    assert loop_tag((0x3F << 32) | 0x12345678) == 0x444C


def test_loop_learns_trip_and_becomes_confident():
    run = LoopRun()

    print("first pass: misses, the exit mispredicts and allocates")
    for _ in range(3):
        lookup, final, events = run.branch(True)
        assert not lookup.slots[0].hit and final and not events["alloc"]
    lookup, final, events = run.branch(False)
    assert not lookup.slots[0].hit and final and events["alloc"]
    entry = run.entry()
    assert run.loop.find(loop_tag(LOOP_PC)) == 0
    assert (entry.valid, entry.direction, entry.trip, entry.count, entry.confidence, entry.age) == (
        True, True, 0, 0, 0, 7)
    assert run.loop.spec_counts[0] == 0

    print("second pass: the committed count learns the trip of 3")
    for expected in (1, 2, 3):
        lookup, final, _ = run.branch(True)
        assert lookup.slots[0].hit and not lookup.slots[0].confident
        assert entry.count == expected and run.loop.spec_counts[0] == expected
    # TAGE says taken at the exit, the count reaches 4 in s2 and the restore brings 0
    run.branch(False)
    assert (entry.trip, entry.confidence, entry.count) == (3, 0, 0)
    assert run.loop.spec_counts[0] == 0

    print("three more passes raise the confidence to 3")
    for expected in (1, 2, 3):
        assert run.loop_pass(3) == [True, True, True, True]
        assert (entry.trip, entry.confidence, entry.count) == (3, expected, 0)

    print("confident: taken three times, then the exit at the trip count")
    directions = []
    for outcome in (True, True, True, False):
        lookup, final, _ = run.branch(outcome)
        assert lookup.slots[0].confident and lookup.used == (True, False)
        directions.append(final)
    assert directions == [True, True, True, False]
    assert run.loop.spec_counts[0] == 0
    assert (entry.valid, entry.trip, entry.confidence, entry.age) == (True, 3, 3, 7)

    print("loop prediction follows the speculative count ahead of commit")
    blocks = []
    for _ in range(4):
        lookup = run.loop.lookup(LOOP_START, LOOP_SLOTS)
        final = lookup.directions((True, False))[0]
        run.loop.update(run.next_idx(), lookup, (final, False))
        blocks.append((final, run.loop.spec_counts[0]))
    assert blocks == [(True, 1), (True, 2), (True, 3), (False, 0)]


def test_loop_trip_change_resets_confidence():
    run = LoopRun()
    run.loop_pass(3)
    run.loop_pass(3)
    run.loop_pass(3)
    run.loop_pass(3)
    entry = run.entry()
    assert (entry.trip, entry.confidence) == (3, 2)

    print("five iterations on an entry that is not confident: trip 5, confidence 0")
    assert run.loop_pass(5) == [True] * 6
    assert (entry.valid, entry.trip, entry.confidence, entry.count) == (True, 5, 0, 0)

    print("three passes of 5 make it confident again, with the exit after 5")
    for _ in range(3):
        run.loop_pass(5)
    assert entry.confidence == 3
    assert run.loop_pass(5) == [True] * 5 + [False]


def test_loop_confident_wrong_invalidates():
    run = LoopRun()
    for _ in range(5):
        run.loop_pass(3)
    entry = run.entry()
    assert entry.confidence == 3

    print("a fourth iteration where the entry predicts the exit")
    for _ in range(3):
        run.branch(True)
    lookup, final, _ = run.branch(True)
    assert lookup.slots[0].confident and not lookup.slots[0].taken and not final
    # The restore takes the count from 3 to 4, and the commit invalidates
    assert not run.loop.entries[0].valid
    assert run.loop.spec_counts[0] == 4
    assert run.entry() is None

    print("the next exit misses, TAGE is wrong, and entry 0 is allocated again")
    lookup, final, events = run.branch(False)
    assert not lookup.slots[0].hit and events["alloc"]
    entry = run.loop.entries[0]
    assert (entry.valid, entry.tag, entry.direction, entry.trip, entry.confidence, entry.age) == (
        True, loop_tag(LOOP_PC), True, 0, 0, 7)
    assert run.loop.spec_counts[0] == 0


def test_loop_ages_and_allocation():
    run = LoopRun()

    print("five fillers take entries 0 to 4")
    for number in range(5):
        start, slots = filler(number)
        assert run.branch(False, True, start, slots)[2]["alloc"]

    print("the loop branch takes entry 5 and becomes confident with trip 1")
    for _ in range(5):
        run.loop_pass(1)
    assert run.loop.find(loop_tag(LOOP_PC)) == 5
    assert run.loop.entries[5].confidence == 3

    print("26 more fillers fill the table")
    for number in range(5, 31):
        start, slots = filler(number)
        assert run.branch(False, True, start, slots)[2]["alloc"]
    assert all(entry.valid and entry.age == 7 for entry in run.loop.entries)

    print("a miss with every age nonzero allocates nothing and ages every entry")
    start, slots = filler(40)
    _, _, events = run.branch(False, True, start, slots)
    assert not events["alloc"] and events["alloc_fail"]
    assert [entry.age for entry in run.loop.entries] == [6] * LOOP_ENTRIES
    assert run.loop.find(loop_tag(make_pc(CHUNK + 0x40 + 40, 0))) is None

    print("a miss with a correct TAGE prediction changes nothing")
    _, _, events = run.branch(True, True, start, slots)
    assert not events["alloc"] and not events["alloc_fail"]
    assert [entry.age for entry in run.loop.entries] == [6] * LOOP_ENTRIES

    print("a hit without the override keeps the age, even with TAGE wrong")
    start, slots = filler(3)
    _, final, _ = run.branch(False, True, start, slots)
    assert final and run.loop.entries[3].valid and run.loop.entries[3].age == 6

    print("override right with TAGE right keeps the age, with TAGE wrong raises it")
    run.branch(True)
    assert run.loop.entries[5].age == 6
    run.branch(False)
    assert run.loop.entries[5].age == 7
    assert [entry.age for position, entry in enumerate(run.loop.entries) if position != 5] == [6] * 31

    print("a wrong override invalidates entry 5, and the next allocation takes it")
    run.branch(True)
    lookup, final, _ = run.branch(True)
    assert lookup.used == (True, False) and not final
    assert not run.loop.entries[5].valid
    start, slots = filler(41)
    assert run.branch(False, True, start, slots)[2]["alloc"]
    assert run.loop.entries[5].tag == loop_tag(make_pc(CHUNK + 0x40 + 41, 0))

    print("six failed allocations bring every other age to 0, then entry 0 is taken")
    for _ in range(6):
        assert run.branch(False, True, *filler(40))[2]["alloc_fail"]
    assert [entry.age for entry in run.loop.entries] == [0] * 5 + [1] + [0] * 26
    assert run.branch(False, True, *filler(40))[2]["alloc"]
    assert run.loop.entries[0].tag == loop_tag(make_pc(CHUNK + 0x40 + 40, 0))
    assert run.loop.entries[0].age == 7
    print("the next allocation takes entry 1, the lowest with age 0")
    assert run.branch(False, True, *filler(42))[2]["alloc"]
    assert run.loop.entries[1].tag == loop_tag(make_pc(CHUNK + 0x40 + 42, 0))


def test_loop_age_saturates():
    run = LoopRun()
    for _ in range(5):
        run.loop_pass(2)
    entry = run.entry()
    assert entry.confidence == 3 and entry.age == 7
    print("override right and TAGE wrong at age 7 keeps 7")
    run.loop_pass(2)
    assert entry.age == 7 and entry.valid


def test_loop_too_long_invalidates():
    loop = LoopPredictor()
    meta = LoopMeta()
    print("allocate, then 1,023 committed iterations")
    loop.train(LOOP_START, LOOP_SLOTS, (False, None), meta, (True, False))
    entry = loop.entries[0]
    for _ in range(LOOP_COUNT_MAX):
        loop.train(LOOP_START, LOOP_SLOTS, (True, None), meta, (True, False))
    assert entry.valid and entry.count == LOOP_COUNT_MAX
    print("the next iteration invalidates the entry")
    loop.train(LOOP_START, LOOP_SLOTS, (True, None), meta, (True, False))
    assert not entry.valid

    print("the speculative count saturates at 1,023")
    loop = LoopPredictor()
    loop.train(LOOP_START, LOOP_SLOTS, (False, None), meta, (True, False))
    for step in range(LOOP_COUNT_MAX + 5):
        loop.update(step % 64, loop.lookup(LOOP_START, LOOP_SLOTS), (True, False))
    assert loop.spec_counts[0] == LOOP_COUNT_MAX


def test_loop_lookup_searches_conditional_slots_only():
    run = LoopRun()
    run.loop_pass(1)
    jump = Slot(True, LOOP_OFFSET, CfiKind.JUMP, False, 0, 0)
    print("a jump at the loop branch's address does not search")
    lookup = run.loop.lookup(LOOP_START, (jump, EMPTY_SLOT))
    assert lookup.slots[0] == LoopSlot(offset=LOOP_OFFSET)
    lookup = run.loop.lookup(LOOP_START, LOOP_SLOTS)
    assert lookup.slots[0].hit and lookup.slots[0].idx == 0


def test_loop_packing():
    print("loop_s2_t and loop_meta_t packing")
    lookup = LoopLookup((LoopSlot(True, 5, True, True, 6), LoopSlot(True, 31, False, False, 9)))
    assert lookup.pack() == ((0x80 | (31 << 2)) << 8) | 0x97
    meta = lookup.meta()
    assert meta == LoopMeta((True, False), (True, False))
    assert meta.pack() == 0b0101
    assert LoopMeta.unpack(0b1001) == LoopMeta((False, True), (True, False))


def two_slot_block(run, other_taken, loop_offset=LOOP_OFFSET):
    """Block with another branch in slot 0 and the loop branch in slot 1."""
    start = make_pc(CHUNK, 0)
    slots = (cond_slot(OTHER_OFFSET), cond_slot(loop_offset))
    lookup = run.loop.lookup(start, slots)
    finals = lookup.directions((other_taken, True))
    idx = run.next_idx()
    run.loop.update(idx, lookup, finals)
    return idx, lookup, finals


def test_loop_restore_after_wrong_path():
    run = LoopRun()
    for _ in range(5):
        run.loop_pass(3)
    assert run.entry().confidence == 3 and run.loop.spec_counts[0] == 0

    print("one iteration on the correct path, then a wrong path of three blocks")
    lookup = run.loop.lookup(LOOP_START, LOOP_SLOTS)
    run.loop.update(run.next_idx(), lookup, (True, False))
    assert run.loop.spec_counts[0] == 1
    block, lookup, finals = two_slot_block(run, False)
    assert lookup.slots[0].hit is False and lookup.slots[1].idx == 0 and finals == (False, True)
    assert run.loop.checkpoints[block].counts[0] == 1
    for _ in range(2):
        lookup = run.loop.lookup(LOOP_START, LOOP_SLOTS)
        run.loop.update(run.next_idx(), lookup, lookup.directions((True, False)))
    assert run.loop.spec_counts[0] == 0

    print("slot 0 was taken: the loop branch was not reached, the count returns to 1")
    run.loop.restore(block, run.loop.actual_outcomes(block, OTHER_OFFSET, CfiKind.COND, True))
    assert run.loop.spec_counts[0] == 1
    assert run.loop.lookup(LOOP_START, LOOP_SLOTS).slots[0].taken

    print("the loop branch itself redirects: taken gives 2, not taken gives 0")
    run.loop.restore(block, run.loop.actual_outcomes(block, LOOP_OFFSET, CfiKind.COND, True))
    assert run.loop.spec_counts[0] == 2
    run.loop.restore(block, run.loop.actual_outcomes(block, LOOP_OFFSET, CfiKind.COND, False))
    assert run.loop.spec_counts[0] == 0

    print("a jump after the loop branch: the loop branch was not taken")
    run.loop.restore(block, run.loop.actual_outcomes(block, 12, CfiKind.JUMP, True))
    assert run.loop.spec_counts[0] == 0

    print("a voided entry applies nothing")
    run.loop.restore(block, run.loop.actual_outcomes(block, 0, CfiKind.NONE, False, voided=True))
    assert run.loop.spec_counts[0] == 1


def test_loop_restore_not_taken_direction():
    run = LoopRun()
    start = make_pc(CHUNK, 0)
    down = (cond_slot(OTHER_OFFSET), EMPTY_SLOT)
    print("a loop branch that iterates not taken, trip 2, learnt with TAGE saying not taken")
    for _ in range(5):
        for outcome in (False, False, True):
            run.branch(outcome, False, start, down)
    idx = run.loop.find(loop_tag(make_pc(CHUNK, OTHER_OFFSET)))
    entry = run.loop.entries[idx]
    assert (entry.direction, entry.trip, entry.confidence) == (False, 2, 3)

    print("slot 0 below the redirect offset counts as not taken, an iteration")
    lookup = run.loop.lookup(start, down)
    run.loop.update(run.next_idx(), lookup, lookup.directions((False, False)))
    assert run.loop.spec_counts[idx] == 1
    slots = (cond_slot(OTHER_OFFSET), cond_slot(LOOP_OFFSET))
    lookup = run.loop.lookup(start, slots)
    assert lookup.slots[0].confident and not lookup.slots[0].taken and not lookup.slots[1].hit
    block = run.next_idx()
    run.loop.update(block, lookup, (False, True))
    assert run.loop.spec_counts[idx] == 2
    run.loop.update(run.next_idx(), run.loop.lookup(start, down), (True, False))
    assert run.loop.spec_counts[idx] == 0
    run.loop.restore(block, run.loop.actual_outcomes(block, LOOP_OFFSET, CfiKind.COND, False))
    assert run.loop.spec_counts[idx] == 2

    print("a replay at the loop offset adds only the iteration below it")
    run.loop.restore(block, run.loop.actual_outcomes(block, LOOP_OFFSET, CfiKind.NONE, False))
    assert run.loop.spec_counts[idx] == 2
    print("a redirect of slot 0 itself, taken, is the exit")
    run.loop.restore(block, run.loop.actual_outcomes(block, OTHER_OFFSET, CfiKind.COND, True))
    assert run.loop.spec_counts[idx] == 0


def test_loop_slot_after_taken_slot_is_not_reached():
    run = LoopRun()
    start = make_pc(CHUNK, 0)
    print("both branches of a block hit, slot 0 is taken")
    for _ in range(2):
        run.loop_pass(2)
    run.branch(False, True, start, (cond_slot(OTHER_OFFSET), EMPTY_SLOT))
    slots = (cond_slot(OTHER_OFFSET), cond_slot(LOOP_OFFSET))
    lookup = run.loop.lookup(start, slots)
    assert lookup.slots[0].hit and lookup.slots[1].hit
    other, loop_idx = lookup.slots[0].idx, lookup.slots[1].idx
    assert other != loop_idx
    run.loop.update(run.next_idx(), lookup, (True, True))
    assert run.loop.spec_counts[other] == 1 and run.loop.spec_counts[loop_idx] == 0
    print("slot 0 not taken: both counts move")
    run.loop.update(run.next_idx(), lookup, (False, True))
    assert run.loop.spec_counts[other] == 0 and run.loop.spec_counts[loop_idx] == 1


def test_loop_allocation_wins_same_cycle():
    run = LoopRun()
    for _ in range(5):
        run.loop_pass(3)
    print("two iterations ahead of commit, then a block that snapshots count 2")
    for _ in range(2):
        run.loop.update(run.next_idx(), run.loop.lookup(LOOP_START, LOOP_SLOTS), (True, False))
    block = run.next_idx()
    run.loop.update(block, run.loop.lookup(LOOP_START, LOOP_SLOTS), (True, False))
    assert run.loop.checkpoints[block].counts[0] == 2

    print("an earlier commit invalidates entry 0 with a wrong override")
    wrong = LoopMeta((True, False), (False, False))
    run.loop.train(LOOP_START, LOOP_SLOTS, (True, None), wrong, (True, False))
    assert not run.loop.entries[0].valid

    print("a restore and an allocation of entry 0 in one cycle: the allocation wins")
    run.loop.restore(block, (None, None))
    assert run.loop.spec_counts[0] == 2
    start, slots = filler(0)
    assert run.loop.train(start, slots, (False, None), LoopMeta(), (True, False))["alloc"]
    assert run.loop.spec_counts[0] == 0 and run.loop.entries[0].direction

    print("a later restore brings back the count from before the allocation")
    run.loop.restore(block, (None, None))
    assert run.loop.spec_counts[0] == 2

    print("an s2 update and an allocation in one cycle: the allocation wins")
    run.loop.spec_counts[0] = 0
    lookup = run.loop.lookup(start, slots)
    assert lookup.slots[0].idx == 0
    run.loop.train(start, slots, (True, None), LoopMeta(), (True, False))
    run.loop.update(run.next_idx(), lookup, (True, False))
    assert run.loop.spec_counts[0] == 1
    run.loop.train(start, slots, (True, None), LoopMeta((True, False), (False, False)), (True, False))
    assert not run.loop.entries[0].valid
    block = run.next_idx()
    snapshot = run.loop.update(block, lookup, (True, False))
    assert run.loop.train(LOOP_START, LOOP_SLOTS, (False, None), LoopMeta(), (True, False))["alloc"]
    assert snapshot.counts[0] == 1
    assert run.loop.spec_counts[0] == 0
    assert run.loop.entries[0].tag == loop_tag(LOOP_PC)


def test_loop_update_uses_entry_as_held_in_s2():
    run = LoopRun()
    for _ in range(5):
        run.loop_pass(3)
    print("s1 hits entry 0, a commit replaces it before s2")
    lookup = run.loop.lookup(LOOP_START, LOOP_SLOTS)
    assert lookup.slots[0].idx == 0 and lookup.slots[0].taken
    wrong = LoopMeta((True, False), (False, False))
    run.loop.train(LOOP_START, LOOP_SLOTS, (True, None), wrong, (True, False))
    start, slots = filler(0)
    run.loop.train(start, slots, (True, None), LoopMeta(), (False, False))
    assert run.loop.entries[0].valid and not run.loop.entries[0].direction
    print("the s2 update compares with the new entry's direction (not taken)")
    run.loop.update(run.next_idx(), lookup, (True, False))
    assert run.loop.spec_counts[0] == 0
    run.loop.update(run.next_idx(), lookup, (False, False))
    assert run.loop.spec_counts[0] == 1


def test_loop_sweep_and_missing_checkpoint():
    run = LoopRun()
    for _ in range(5):
        run.loop_pass(3)
    run.loop.update(run.next_idx(), run.loop.lookup(LOOP_START, LOOP_SLOTS), (True, False))
    print("the sweep clears every entry and count, and keeps the checkpoints")
    kept = dict(run.loop.checkpoints)
    run.loop.sweep()
    assert all(not entry.valid for entry in run.loop.entries)
    assert run.loop.spec_counts == [0] * LOOP_ENTRIES
    assert run.loop.checkpoints == kept
    assert not run.loop.lookup(LOOP_START, LOOP_SLOTS).slots[0].hit
    print("a restore with no checkpoint is an error")
    run.loop.reset()
    with pytest.raises(LoopError):
        run.loop.restore(3, (None, None))


# Return address stack

RAS_CHUNK = 0x2000


class RasRun:
    """Blocks with one call, return or pop-then-push slot each, by queue index."""

    def __init__(self):
        self.ras = Ras()
        self.blocks = {}
        self.idx = 0

    def block(self, kind, chunk, offset=4, rvc=False, idx=None):
        """Read the top in s1, then apply the block in s2. Returns the s1 read."""
        if idx is None:
            idx = self.idx
            self.idx = (self.idx + 1) % 64
        start = make_pc(chunk, 0)
        slot = Slot(True, offset, kind, rvc, make_pc(chunk + 0x100, 0), 0)
        read = self.ras.read()
        self.ras.update(idx, start, (slot, EMPTY_SLOT), (True, False))
        self.blocks[idx] = (start, slot)
        return read

    def plain(self, chunk, idx=None):
        """A block that ends without a call or return."""
        if idx is None:
            idx = self.idx
            self.idx = (self.idx + 1) % 64
        start = make_pc(chunk, 0)
        slot = Slot(True, 3, CfiKind.COND, False, 0, 0)
        self.ras.update(idx, start, (slot, EMPTY_SLOT), (False, False))
        self.blocks[idx] = (start, slot)
        return idx

    def commit(self, idx, taken_cfi=None):
        start, slot = self.blocks[idx]
        if taken_cfi is None:
            if slot.kind == CfiKind.COND:
                taken_cfi = TakenCfi()
            else:
                taken_cfi = TakenCfi(True, slot.offset, slot.kind, slot.rvc, slot.target)
        return self.ras.commit(idx, start, taken_cfi)

    def redirect(self, idx, kind, offset, rvc=False, voided=False):
        start, _ = self.blocks[idx]
        redirect = Redirect(idx, offset, kind, kind != CfiKind.NONE, rvc, 0)
        op, address = actual_op(redirect, start)
        self.ras.restore(idx, op, address, voided)


def call_address(chunk, offset=4, rvc=False):
    return make_pc(chunk, offset) + (1 if rvc else 2)


def test_ras_return_address_hand_values():
    print("return addresses of a 4-byte and a 2-byte call")
    start = make_pc(RAS_CHUNK, 1)
    assert return_address(start, 4, False) == make_pc(RAS_CHUNK, 6)
    assert return_address(start, 4, True) == make_pc(RAS_CHUNK, 5)
    # A 2-byte call in the last halfword returns to the next chunk
    assert return_address(start, 15, True) == make_pc(RAS_CHUNK + 1, 0)
    assert return_address(start, 15, False) == make_pc(RAS_CHUNK + 1, 1)


def test_ras_push_pop_and_underflow():
    run = RasRun()
    print("two calls, then three returns")
    assert run.block(CfiKind.CALL, RAS_CHUNK) == RasRead(False, 0)
    assert run.block(CfiKind.CALL, RAS_CHUNK + 1, 15, True) == RasRead(True, call_address(RAS_CHUNK))
    assert run.ras.count == 2
    assert run.block(CfiKind.RET, RAS_CHUNK + 5) == RasRead(True, make_pc(RAS_CHUNK + 2, 0))
    assert run.block(CfiKind.RET, RAS_CHUNK + 6) == RasRead(True, call_address(RAS_CHUNK))
    run.ras.cross_check()
    assert run.ras.count == 0
    print("a return at count 0 gives nothing and changes nothing")
    top = run.ras.top
    assert run.block(CfiKind.RET, RAS_CHUNK + 7) == RasRead(False, 0)
    assert run.ras.top == top and run.ras.events["underflow"] == 1
    run.ras.cross_check()


def test_ras_deep_recursion_speculative():
    run = RasRun()
    addresses = [call_address(RAS_CHUNK + depth) for depth in range(20)]
    print("20 calls in flight, count saturates at 16")
    for depth in range(20):
        run.block(CfiKind.CALL, RAS_CHUNK + depth)
    assert run.ras.count == RAS_DEPTH
    assert run.ras.speculative_stack() == addresses[4:]
    run.ras.cross_check()

    print("20 returns: the newest 16 predict, the last 4 give no prediction")
    reads = [run.block(CfiKind.RET, RAS_CHUNK + 0x100 + depth) for depth in range(20)]
    assert reads[:16] == [RasRead(True, address) for address in reversed(addresses[4:])]
    assert reads[16:] == [RasRead(False, 0)] * 4
    assert run.ras.count == 0
    run.ras.cross_check()


def test_ras_deep_recursion_committed():
    run = RasRun()
    addresses = [call_address(RAS_CHUNK + depth) for depth in range(20)]
    for depth in range(20):
        run.block(CfiKind.CALL, RAS_CHUNK + depth)
    print("the 20 calls commit, dropping the 4 oldest")
    for idx in range(20):
        assert run.commit(idx) == RasOp.PUSH
    assert run.ras.pointer == 20 % RAS_DEPTH and run.ras.committed_count == RAS_DEPTH
    assert run.ras.committed_stack() == addresses[4:]
    assert run.ras.top == RasTop(Position.committed(4), RAS_DEPTH)
    run.ras.cross_check()

    print("20 returns read the committed stack, wrapping below position 0")
    reads = [run.block(CfiKind.RET, RAS_CHUNK + 0x100 + depth) for depth in range(20)]
    assert reads[:16] == [RasRead(True, address) for address in reversed(addresses[4:])]
    assert reads[16:] == [RasRead(False, 0)] * 4
    assert run.ras.top == RasTop(Position.committed(4), 0)

    print("the returns commit, the last 4 pop nothing")
    for idx in range(20, 40):
        run.commit(idx)
    assert run.ras.committed_count == 0 and run.ras.pointer == 4
    assert run.ras.events["commit_underflow"] == 4
    run.ras.cross_check()


def test_ras_wrong_path_undone():
    run = RasRun()
    base = call_address(RAS_CHUNK)
    run.block(CfiKind.CALL, RAS_CHUNK)
    run.commit(0)
    print("call a, call b, two returns and a call, all in flight")
    run.block(CfiKind.CALL, RAS_CHUNK + 1)
    run.block(CfiKind.CALL, RAS_CHUNK + 2)
    assert run.block(CfiKind.RET, RAS_CHUNK + 3) == RasRead(True, call_address(RAS_CHUNK + 2))
    assert run.block(CfiKind.RET, RAS_CHUNK + 4) == RasRead(True, call_address(RAS_CHUNK + 1))
    run.block(CfiKind.CALL, RAS_CHUNK + 5)
    assert run.ras.live == [1, 2, 3, 4, 5]
    assert run.ras.speculative_stack() == [base, call_address(RAS_CHUNK + 5)]

    print("b's block ended at a branch before its call: back to [z, a]")
    run.redirect(2, CfiKind.COND, 2)
    assert run.ras.live == [1, 2]
    assert run.ras.speculative_stack() == [base, call_address(RAS_CHUNK + 1)]
    assert run.ras.read() == RasRead(True, call_address(RAS_CHUNK + 1))
    run.ras.cross_check()

    print("the corrected path calls f")
    run.block(CfiKind.CALL, RAS_CHUNK + 6)
    assert run.ras.speculative_stack() == [base, call_address(RAS_CHUNK + 1), call_address(RAS_CHUNK + 6)]
    run.ras.cross_check()

    print("a's instruction was a return: [z] popped, the stack is empty")
    run.redirect(1, CfiKind.RET, 4)
    assert run.ras.count == 0 and run.ras.read() == RasRead(False, 0)
    assert run.ras.committed_stack() == [base]
    run.ras.cross_check()

    print("a redirected again at an earlier 2-byte call at offset 1")
    run.redirect(1, CfiKind.CALL, 1, rvc=True)
    assert run.ras.speculative_stack() == [base, make_pc(RAS_CHUNK + 1, 2)]
    run.ras.cross_check()

    print("a redirect that voids entry 1 applies nothing, and the index is taken again")
    run.redirect(1, CfiKind.NONE, 0, voided=True)
    assert run.ras.speculative_stack() == [base] and run.ras.live == []
    run.block(CfiKind.CALL, RAS_CHUNK + 9, idx=1)
    assert run.ras.speculative_stack() == [base, call_address(RAS_CHUNK + 9)]
    run.ras.cross_check()


def test_ras_pop_then_push():
    run = RasRun()
    first = call_address(RAS_CHUNK)
    run.block(CfiKind.CALL, RAS_CHUNK)
    run.block(CfiKind.CALL, RAS_CHUNK + 1)
    print("pop-then-push replaces the top and keeps the count")
    read = run.block(CfiKind.POP_PUSH, RAS_CHUNK + 2, 8)
    assert read == RasRead(True, call_address(RAS_CHUNK + 1))
    assert run.ras.count == 2
    assert run.ras.speculative_stack() == [first, call_address(RAS_CHUNK + 2, 8)]
    assert run.block(CfiKind.RET, RAS_CHUNK + 3) == RasRead(True, call_address(RAS_CHUNK + 2, 8))
    assert run.block(CfiKind.RET, RAS_CHUNK + 4) == RasRead(True, first)
    print("pop-then-push at count 0 pushes only")
    run.block(CfiKind.POP_PUSH, RAS_CHUNK + 5, 8, True)
    assert run.ras.speculative_stack() == [call_address(RAS_CHUNK + 5, 8, True)]
    run.ras.cross_check()

    print("the same blocks commit")
    for idx in range(6):
        run.commit(idx)
    assert run.ras.committed_stack() == [call_address(RAS_CHUNK + 5, 8, True)]
    assert run.ras.top == RasTop(Position.committed(run.ras.pointer), 1)
    run.ras.cross_check()

    print("a redirect with an actual pop-then-push")
    run.block(CfiKind.CALL, RAS_CHUNK + 6)
    run.plain(RAS_CHUNK + 7)
    run.redirect(7, CfiKind.POP_PUSH, 10)
    assert run.ras.speculative_stack() == [call_address(RAS_CHUNK + 5, 8, True), call_address(RAS_CHUNK + 7, 10)]
    run.ras.cross_check()


def test_ras_pop_then_push_full():
    run = RasRun()
    addresses = [call_address(RAS_CHUNK + depth) for depth in range(16)]
    for depth in range(16):
        run.block(CfiKind.CALL, RAS_CHUNK + depth)
    print("pop-then-push on a full stack drops nothing")
    run.block(CfiKind.POP_PUSH, RAS_CHUNK + 0x40, 8)
    assert run.ras.count == RAS_DEPTH
    assert run.ras.speculative_stack() == addresses[:15] + [call_address(RAS_CHUNK + 0x40, 8)]
    run.ras.cross_check()


def test_ras_commit_before_return_converts():
    run = RasRun()
    c_address = call_address(RAS_CHUNK)
    d_address = call_address(RAS_CHUNK + 1)
    print("calls at entries 0 and 1, then a plain block at entry 2")
    run.block(CfiKind.CALL, RAS_CHUNK)
    run.block(CfiKind.CALL, RAS_CHUNK + 1)
    run.plain(RAS_CHUNK + 2)
    assert run.ras.top == RasTop(Position.queue(1), 2)
    assert run.ras.slots[1].link == Position.queue(0)
    assert run.ras.checkpoints[2] == RasTop(Position.queue(1), 2)

    print("entry 0 commits: the link of entry 1 becomes committed position 1")
    run.commit(0)
    assert run.ras.pointer == 1 and run.ras.stack[1] == c_address
    assert run.ras.slots[1].link == Position.committed(1)
    assert run.ras.top == RasTop(Position.queue(1), 2)

    print("entry 1 commits: the top and entry 2's snapshot become position 2")
    run.commit(1)
    assert run.ras.top == RasTop(Position.committed(2), 2)
    assert run.ras.checkpoints[2] == RasTop(Position.committed(2), 2)
    run.ras.cross_check()

    print("indices 0 and 1 are taken again, by a call and a return")
    e_address = call_address(RAS_CHUNK + 3)
    run.block(CfiKind.CALL, RAS_CHUNK + 3, idx=0)
    assert run.ras.slots[0].link == Position.committed(2)
    assert run.block(CfiKind.RET, RAS_CHUNK + 4, idx=1) == RasRead(True, e_address)
    assert run.block(CfiKind.RET, RAS_CHUNK + 5, idx=3) == RasRead(True, d_address)
    assert run.block(CfiKind.RET, RAS_CHUNK + 6, idx=4) == RasRead(True, c_address)
    assert run.ras.count == 0
    run.ras.cross_check()

    print("a redirect of entry 2 restores the converted snapshot")
    run.redirect(2, CfiKind.NONE, 5)
    assert run.ras.top == RasTop(Position.committed(2), 2)
    assert run.ras.read() == RasRead(True, d_address)
    assert run.ras.live == [2]
    run.ras.cross_check()


def test_ras_order_errors():
    run = RasRun()
    run.block(CfiKind.CALL, RAS_CHUNK)
    run.block(CfiKind.CALL, RAS_CHUNK + 1)
    print("a commit of an entry that is not the oldest is an error")
    with pytest.raises(RasError):
        run.commit(1)
    print("an update of a live entry is an error")
    with pytest.raises(RasError):
        run.block(CfiKind.CALL, RAS_CHUNK + 2, idx=0)
    print("a redirect of an entry that is not live is an error")
    with pytest.raises(RasError):
        run.ras.restore(9, RasOp.NONE, 0)


def test_ras_cross_check_fails_on_difference():
    run = RasRun()
    run.block(CfiKind.CALL, RAS_CHUNK)
    run.block(CfiKind.CALL, RAS_CHUNK + 1)
    print("a corrupted slot is caught by the list view")
    slot = run.ras.slots[1]
    run.ras.slots[1] = type(slot)(slot.address ^ 1, slot.link)
    with pytest.raises(RasError):
        run.ras.cross_check()



def test_ras_slots_and_links():
    run = RasRun()
    print("a plain block and a return write no slot")
    run.block(CfiKind.CALL, RAS_CHUNK, idx=0)
    pushed = run.ras.top.position
    run.plain(RAS_CHUNK + 1, idx=1)
    run.block(CfiKind.RET, RAS_CHUNK + 2, idx=2)
    assert sorted(run.ras.slots) == [0]
    assert run.ras.slots[0] == RasSlot(call_address(RAS_CHUNK), Position.committed(0))
    assert run.ras.checkpoints[2] == RasTop(pushed, 1)

    print("a pop-then-push links to where its pop lands")
    run.block(CfiKind.CALL, RAS_CHUNK + 3, idx=3)
    run.block(CfiKind.CALL, RAS_CHUNK + 4, idx=4)
    run.block(CfiKind.POP_PUSH, RAS_CHUNK + 5, 8, idx=5)
    assert run.ras.slots[5] == RasSlot(call_address(RAS_CHUNK + 5, 8), Position.queue(3))
    assert run.ras.speculative_stack() == [call_address(RAS_CHUNK + 3), call_address(RAS_CHUNK + 5, 8)]

    print("a block with the stack disabled applies nothing and writes no slot")
    slot = Slot(True, 4, CfiKind.CALL, False, 0, 0)
    top = run.ras.top
    assert run.ras.update(6, make_pc(RAS_CHUNK + 6, 0), (slot, EMPTY_SLOT), (True, False), enabled=False) == RasOp.NONE
    assert run.ras.top == top and 6 not in run.ras.slots
    run.ras.cross_check()

    print("a redirect of entry 4 as a jump drops its slot")
    run.redirect(4, CfiKind.JUMP, 4)
    assert run.ras.live == [0, 1, 2, 3, 4] and sorted(run.ras.slots) == [0, 3]
    assert run.ras.speculative_stack() == [call_address(RAS_CHUNK + 3)]
    run.ras.cross_check()

    print("a position naming an entry without a slot is never read")
    run.ras.top = RasTop(Position.queue(4), 1)
    with pytest.raises(RasError):
        run.ras.read()


def agreement_state(ras):
    return (ras.top, ras.pointer, ras.committed_count, list(ras.live), dict(ras.slots), dict(ras.checkpoints))


def test_ras_commit_must_apply_last_op():
    run = RasRun()
    target = make_pc(RAS_CHUNK + 0x80, 0)
    run.block(CfiKind.CALL, RAS_CHUNK, 0)
    run.plain(RAS_CHUNK + 1)
    run.block(CfiKind.RET, RAS_CHUNK + 2)
    before = agreement_state(run.ras)

    print("a call pushed in s2 cannot commit as a jump, nor as a call of the other length")
    with pytest.raises(RasError):
        run.commit(0, TakenCfi(True, 0, CfiKind.JUMP, False, target))
    with pytest.raises(RasError):
        run.commit(0, TakenCfi(True, 0, CfiKind.CALL, True, target))
    assert agreement_state(run.ras) == before

    print("an indirect call of the same length agrees, because it pushes the same address")
    assert run.commit(0, TakenCfi(True, 0, CfiKind.ICALL, False, target)) == RasOp.PUSH
    assert run.ras.committed_stack() == [call_address(RAS_CHUNK, 0)]

    print("a block that applied nothing cannot commit a call or a return")
    with pytest.raises(RasError):
        run.commit(1, TakenCfi(True, 3, CfiKind.CALL, False, target))
    with pytest.raises(RasError):
        run.commit(1, TakenCfi(True, 3, CfiKind.RET, False, target))
    assert run.commit(1, TakenCfi(True, 3, CfiKind.COND, False, target)) == RasOp.NONE

    print("a return cannot commit as a pop-then-push")
    with pytest.raises(RasError):
        run.commit(2, TakenCfi(True, 4, CfiKind.POP_PUSH, False, target))
    assert run.commit(2) == RasOp.POP
    assert run.ras.committed_stack() == [] and run.ras.live == []
    run.ras.cross_check()


def test_ras_commit_follows_last_redirect():
    run = RasRun()
    target = make_pc(RAS_CHUNK + 0x80, 0)
    run.block(CfiKind.CALL, RAS_CHUNK, 4)

    print("a call redirected as a jump commits as a jump")
    run.redirect(0, CfiKind.JUMP, 4)
    with pytest.raises(RasError):
        run.commit(0)
    print("redirected again at a 2-byte call at offset 2, it commits as that call")
    run.redirect(0, CfiKind.CALL, 2, rvc=True)
    with pytest.raises(RasError):
        run.commit(0, TakenCfi(True, 4, CfiKind.JUMP, False, target))
    assert run.commit(0, TakenCfi(True, 2, CfiKind.CALL, True, target)) == RasOp.PUSH
    assert run.ras.committed_stack() == [call_address(RAS_CHUNK, 2, True)]

    print("a block with the stack disabled commits its call without a push")
    slot = Slot(True, 4, CfiKind.CALL, False, target, 0)
    run.ras.update(1, make_pc(RAS_CHUNK + 1, 0), (slot, EMPTY_SLOT), (True, False), enabled=False)
    call = TakenCfi(True, 4, CfiKind.CALL, False, target)
    assert run.ras.commit(1, make_pc(RAS_CHUNK + 1, 0), call, enabled=False) == RasOp.NONE
    assert run.ras.committed_stack() == [call_address(RAS_CHUNK, 2, True)]
    run.ras.cross_check()


def test_ras_aliased_jump_redirected():
    """H calls M, M calls F, F calls T and jumps to B, and B's tail call
    jumps to T. B's chunk shares F's BTB way, so B's block is predicted as a
    4-byte call at offset 0."""
    run = RasRun()
    h_chunk, m_chunk, f_chunk, b_chunk, t_chunk = 0x20000, 0x21000, 0x12345, 0x14A006945, 0x30000
    m_return = call_address(m_chunk, 0, True)

    print("H, M and F call, T returns to F, F jumps to B")
    run.block(CfiKind.CALL, h_chunk, 0, True)
    run.block(CfiKind.CALL, m_chunk, 0, True)
    run.block(CfiKind.CALL, f_chunk, 0)
    assert run.block(CfiKind.RET, t_chunk, 2) == RasRead(True, call_address(f_chunk, 0))
    run.block(CfiKind.JUMP, f_chunk, 2)

    print("B's block pushes as a call, and the backend redirects it as a jump")
    b_idx = run.idx
    run.block(CfiKind.CALL, b_chunk, 0)
    assert run.ras.read() == RasRead(True, call_address(b_chunk, 0))
    run.redirect(b_idx, CfiKind.JUMP, 0)
    assert run.ras.read() == RasRead(True, m_return) and run.ras.count == 2

    print("T returns to M and M to H")
    assert run.block(CfiKind.RET, t_chunk, 2) == RasRead(True, m_return)
    assert run.block(CfiKind.RET, m_chunk, 1) == RasRead(True, call_address(h_chunk, 0, True))
    run.ras.cross_check()

    print("every block commits as the stack applied it last")
    jump = TakenCfi(True, 0, CfiKind.JUMP, False, make_pc(t_chunk, 0))
    for idx in range(run.idx):
        run.commit(idx, jump if idx == b_idx else None)
    assert run.ras.committed_stack() == [] and run.ras.count == 0 and run.ras.live == []
    run.ras.cross_check()


STACK_KINDS = (CfiKind.CALL, CfiKind.ICALL, CfiKind.RET, CfiKind.POP_PUSH, CfiKind.JUMP, CfiKind.COND)


def agreeing_cfi(kind, offset, rvc):
    if kind == CfiKind.NONE:
        return TakenCfi()
    return TakenCfi(True, offset, kind, rvc, 0)


def disagreeing_cfi(rng, kind, offset, rvc):
    """A taken instruction whose stack operation or return address differs from kind's."""
    op = ras_op(kind)
    if pushes(op) and rng.random() < 0.5:
        return TakenCfi(True, offset, kind, not rvc, 0)
    other = rng.choice([candidate for candidate in STACK_KINDS if ras_op(candidate) != op])
    return TakenCfi(True, offset, other, rvc, 0)


@pytest.mark.parametrize("seed", [1, 2, 3])
def test_ras_random_against_lists(seed):
    """Blocks, redirects and commits in a legal order, every commit agreeing
    with the last operation of its entry. The stack is compared with the
    list stacks after every step."""
    rng = random.Random(seed)
    ras = Ras()
    applied = {}
    starts = {}
    head = tail = 0
    seen = Counter()
    print(f"seed {seed}: 20000 random steps")
    for step in range(20000):
        live = len(ras.live)
        choice = rng.random()

        # Alternate call-heavy and return-heavy phases to reach both ends of the stack
        if step % 500 == 0:
            weights = rng.choice(((4, 4, 1, 1, 2, 2, 2), (1, 1, 6, 1, 2, 2, 2), (1, 1, 1, 1, 1, 1, 1)))

        # New block in s2, its top read in s1 first
        if live < 48 and (live == 0 or choice < 0.5):
            kind = rng.choices(STACK_KINDS + (CfiKind.NONE,), weights)[0]
            offset, rvc = rng.randrange(16), rng.random() < 0.5
            enabled = rng.random() < 0.9
            start = make_pc(rng.randrange(1 << 20), rng.randrange(offset + 1))
            slot = Slot(kind != CfiKind.NONE, offset, kind, rvc, 0, 0)
            taken = kind != CfiKind.NONE and (kind != CfiKind.COND or rng.random() < 0.5)
            assert ras.read() == ras.shadow.read()
            count = ras.count
            op = ras.update(tail, start, (slot, EMPTY_SLOT), (taken, False), enabled)
            if pushes(op) and count == RAS_DEPTH:
                seen["overflow"] += 1
            applied[tail] = (kind if taken else CfiKind.NONE, offset, rvc, enabled)
            starts[tail] = start
            tail = (tail + 1) % 64

        # Redirect of a live entry, voiding it at times
        elif choice < 0.65:
            idx = rng.choice(ras.live)
            kind = rng.choice(STACK_KINDS + (CfiKind.NONE,))
            offset, rvc = rng.randrange(offset_of(starts[idx]), 16), rng.random() < 0.5
            voided = kind == CfiKind.NONE and rng.random() < 0.3
            enabled = applied[idx][3]
            redirect = Redirect(idx, offset, kind, kind != CfiKind.NONE, rvc, 0)
            op, address = actual_op(redirect, starts[idx]) if enabled else (RasOp.NONE, 0)
            if any(pushes(ras.ops[entry]) for entry in ras.live[ras.live.index(idx) + 1:]):
                seen["wrong_path_push"] += 1
            ras.restore(idx, op, address, voided)
            applied[idx] = (kind, offset, rvc, enabled)
            tail = idx if voided else (idx + 1) % 64

        # Commit of the oldest entry, tried first with a disagreeing operation
        else:
            idx = ras.live[0]
            assert idx == head
            kind, offset, rvc, enabled = applied[idx]
            if enabled and rng.random() < 0.1:
                before = (agreement_state(ras), ras.committed_stack(), ras.speculative_stack())
                with pytest.raises(RasError):
                    ras.commit(idx, starts[idx], disagreeing_cfi(rng, kind, offset, rvc))
                assert (agreement_state(ras), ras.committed_stack(), ras.speculative_stack()) == before
                seen["disagreement"] += 1
            op = ras.commit(idx, starts[idx], agreeing_cfi(kind, offset, rvc), enabled)
            if pushes(op) and ras.count and ras.top.position == Position.committed(ras.pointer):
                seen["top_converted"] += 1
            head = (head + 1) % 64
        ras.cross_check()
        assert ras.read() == ras.shadow.read()
        if ras.count == RAS_DEPTH:
            seen["full"] += 1

    seen.update(ras.events)
    print(f"seed {seed}: {dict(seen)}")
    for name in ("overflow", "wrong_path_push", "disagreement", "top_converted", "full", "underflow",
                 "commit_underflow", "restore"):
        assert seen[name] > 0, f"random run never reached {name}"
