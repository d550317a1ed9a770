# Reference model with parts disabled, table flushes and event counts

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))

from model import (  # noqa: E402
    COUNTER_NAMES,
    BtbEntry,
    CfiKind,
    Commit,
    Enables,
    Predictor,
    Redirect,
    TakenCfi,
    bim_row,
    btb_set,
    btb_tag,
    make_pc,
)
from model.loop import LOOP_CONF_MAX, LoopEntry, loop_tag, slot_pc  # noqa: E402
from model.tage import BASE, LFSR_SEED  # noqa: E402

# PC[25:18] is nonzero, so the swept TAGE entries (tag 0) miss
CHUNK = 0x15234
START = make_pc(CHUNK, 0)
CALLEE = make_pc(CHUNK + 8, 0)
TAGE_OFF = Enables(tage=False)
LOOP_OFF = Enables(loop=False)
RAS_OFF = Enables(ras=False)


def put(model, offset, kind, way, target=0x5000, rvc=False, pc=START):
    model.btb.memory[btb_set(pc)][way] = BtbEntry(True, btb_tag(pc), offset, kind, rvc, target)
    model.btb.valid[btb_set(pc)][way] = True


def tage_hit(model, pc, table, slot, ctr):
    read = model.tage.read(pc, model.history.folds())
    row, tag = read.rows[table - 1]
    model.tage.tags[table - 1][row][slot] = tag
    model.tage.ctrs[table - 1][row][slot] = ctr


def block(model, idx, pc, enables):
    """Predict, speculate and write one block as queue entry idx."""
    lookup = model.lookup(pc, enables)
    model.speculate(idx, lookup)
    model.write_final(idx, lookup.final, lookup.meta, lookup)
    return lookup


def commit(model, idx, cond_mask=0, cfi=None, train=True):
    result = model.commit_entry(Commit(idx, cond_mask, cfi or TakenCfi()), train)
    for write in result.writes:
        model.apply(write)
    return result


# TAGE disabled

def test_tage_off_takes_bimodal_and_trains_base_only():
    model = Predictor()
    put(model, 4, CfiKind.COND, way=0, target=0x7777)
    model.bim.rows[bim_row(START)][4] = 0
    tage_hit(model, START, 3, 0, 3)
    assert model.lookup(START).final.pred.taken
    lookup = block(model, 0, START, TAGE_OFF)
    slot = lookup.meta.tage.slots[0]
    assert not lookup.final.pred.taken
    assert (slot.provider, slot.alt, slot.tage_taken) == (BASE, BASE, False)
    assert "tage_provider" in lookup.masked
    print("with TAGE off the block takes the bimodal direction and records no provider")

    # Entry 0 (taken, mispredicted) trains only the base
    taken = TakenCfi(True, 4, CfiKind.COND, False, 0x7777)
    lfsr, alt = model.tage.lfsr, model.tage.alt_ctr
    before = [[row[:] for row in table] for table in model.tage.ctrs]
    result = commit(model, 0, 1 << 4, taken)
    assert model.bim.rows[bim_row(START)][4] == 1
    assert model.tage.ctrs == before and (model.tage.lfsr, model.tage.alt_ctr) == (lfsr, alt)
    assert result.events["tage_alloc"] == 0 and result.events["tage_alloc_fail"] == 0
    print("its commit steps the bimodal counter and leaves every TAGE state alone")

    # With TAGE on again the tagged provider trains instead of the base
    tage_hit(model, START, 3, 0, 2)
    lookup = block(model, 1, START, Enables())
    assert lookup.final.pred.taken and lookup.meta.tage.slots[0].provider == 3
    commit(model, 1, 1 << 4, taken)
    assert model.bim.rows[bim_row(START)][4] == 1
    row, _ = lookup.meta.tage.rows[2]
    assert model.tage.ctrs[2][row][0] == 3
    print("and the enabled block trains its T3 provider, not the base")


def test_tage_off_mispredict_allocates_nothing():
    model = Predictor()
    put(model, 4, CfiKind.COND, way=0)
    model.bim.rows[bim_row(START)][4] = 2
    block(model, 0, START, TAGE_OFF)
    result = commit(model, 0, 1 << 4)
    assert result.events["tage_alloc"] == 0 and model.tage.lfsr == LFSR_SEED
    model.bim.rows[bim_row(START)][4] = 2
    block(model, 1, START, Enables())
    result = commit(model, 1, 1 << 4)
    assert result.events["tage_alloc"] == 1 and model.tage.lfsr != LFSR_SEED
    print("a wrong bimodal direction allocates only with TAGE on")


# Loop predictor disabled

def confident_loop(model, offset, trip, count):
    tag = loop_tag(slot_pc(START, offset))
    model.loop.entries[0] = LoopEntry(True, tag, True, trip, 0, LOOP_CONF_MAX, 7)
    model.loop.spec_counts[0] = count


def test_loop_off_misses_and_keeps_counts():
    model = Predictor()
    put(model, 4, CfiKind.COND, way=0)
    model.bim.rows[bim_row(START)][4] = 3
    confident_loop(model, 4, trip=5, count=5)
    lookup = block(model, 0, START, LOOP_OFF)
    assert lookup.final.pred.taken and lookup.observed.loop_used == (False, False)
    assert "loop_override" in lookup.masked and model.loop.spec_counts[0] == 5
    lookup = block(model, 1, START, Enables())
    assert not lookup.final.pred.taken and lookup.observed.loop_used == (True, False)
    assert model.loop.spec_counts[0] == 0
    print("the disabled loop predictor neither overrides nor counts, the enabled one exits")

    # The disabled block commits an exit mismatch: no training, no invalidation
    entry = model.loop.entries[0]
    before = (entry.valid, entry.count, entry.confidence, entry.trip)
    result = commit(model, 0, 1 << 4)
    assert (entry.valid, entry.count, entry.confidence, entry.trip) == before
    assert result.events["loop_alloc"] == 0
    print("and its commit leaves the entry alone")


def test_loop_off_redirect_restores_counts_without_outcome():
    model = Predictor()
    put(model, 4, CfiKind.COND, way=0)
    model.bim.rows[bim_row(START)][4] = 3
    confident_loop(model, 4, trip=9, count=2)
    block(model, 0, START, LOOP_OFF)
    block(model, 1, START, Enables())
    assert model.loop.spec_counts[0] == 3
    _, restore = model.redirect(Redirect(0, 4, CfiKind.COND, True, False, 0x5000))
    assert restore.loop_outcomes == (None, None)
    model.restore(restore)
    assert model.loop.spec_counts[0] == 2
    print("a redirect of a loop-off block restores its snapshot and applies no outcome")


def test_loop_off_miss_allocates_nothing():
    model = Predictor()
    put(model, 4, CfiKind.COND, way=0)
    block(model, 0, START, LOOP_OFF)
    result = commit(model, 0, 1 << 4, TakenCfi(True, 4, CfiKind.COND, False, 0x5000))
    assert result.events["loop_alloc"] == 0 and not any(entry.valid for entry in model.loop.entries)
    print("a wrong TAGE direction allocates no loop entry with the loop predictor off")


# Return stack disabled

def test_ras_off_call_and_return():
    model = Predictor()
    put(model, 6, CfiKind.CALL, way=0, target=CALLEE)
    put(model, 2, CfiKind.RET, way=0, target=0xABC, pc=CALLEE)
    block(model, 0, START, Enables())
    assert model.ras.count == 1
    lookup = block(model, 1, CALLEE, RAS_OFF)
    assert lookup.final.pred.next_pc == 0xABC and model.ras.count == 1
    assert "ras_top" in lookup.masked and not lookup.observed.ras_valid
    lookup = block(model, 2, START, RAS_OFF)
    assert model.ras.count == 1
    print("a disabled stack gives the BTB target and neither pops nor pushes")

    ret = TakenCfi(True, 2, CfiKind.RET, False, make_pc(CHUNK, 6) + 2)
    call = TakenCfi(True, 6, CfiKind.CALL, False, CALLEE)
    commit(model, 0, 0, call)
    commit(model, 1, 0, ret)
    commit(model, 2, 0, call)
    assert model.ras.committed_stack() == [make_pc(CHUNK, 6) + 2]
    model.ras.cross_check()
    print("their commits leave the committed stack as the enabled call left it")


def test_ras_off_pop_of_empty_stack_is_no_underflow():
    model = Predictor()
    put(model, 2, CfiKind.RET, way=0, target=0xABC)
    block(model, 0, START, RAS_OFF)
    block(model, 1, START, Enables())
    assert model.counters()["RAS_UNDERFLOWS"] == 1
    print("only the enabled return counts an underflow")


def test_ras_off_redirect_applies_no_operation():
    model = Predictor()
    put(model, 6, CfiKind.CALL, way=0, target=CALLEE)
    put(model, 1, CfiKind.CALL, way=0, target=0x9000, pc=CALLEE)
    block(model, 0, START, Enables())
    block(model, 1, CALLEE, Enables())
    assert model.ras.count == 2

    # Entry 0 is redirected with its call, as its enables were: one push
    _, restore = model.redirect(Redirect(0, 6, CfiKind.CALL, True, False, CALLEE))
    model.restore(restore)
    assert model.ras.count == 1
    model.ras.cross_check()

    # A disabled entry's redirect only brings back the snapshot
    block(model, 1, CALLEE, RAS_OFF)
    block(model, 2, CALLEE, Enables())
    assert model.ras.count == 2
    _, restore = model.redirect(Redirect(1, 1, CfiKind.CALL, True, False, 0x9000))
    model.restore(restore)
    assert model.ras.count == 1
    model.ras.cross_check()
    print("a redirect applies the call of an enabled entry and nothing for a disabled one")


# Table flush

def test_flush_clears_tables_and_keeps_lfsr_history_stack():
    model = Predictor()
    put(model, 4, CfiKind.COND, way=0)
    put(model, 6, CfiKind.CALL, way=1, target=CALLEE)
    model.bim.rows[bim_row(START)][4] = 0
    tage_hit(model, START, 2, 0, 2)
    model.tage.useful[1][3][0] = 2
    model.tage.alt_ctr = 3
    model.tage.fail_ctr = 9
    model.tage.lfsr = 0x1234
    confident_loop(model, 4, trip=5, count=1)
    block(model, 0, START, Enables())
    history, stack = model.history.bits, model.ras.speculative_stack()
    model.flush()
    assert not any(any(row) for row in model.btb.valid) and model.btb.alloc_buffer == [None] * 4
    assert model.bim.rows[bim_row(START)][4] == 1
    assert not any(tag for table in model.tage.tags for row in table for tag in row)
    assert not any(value for table in model.tage.useful for row in table for value in row)
    assert (model.tage.alt_ctr, model.tage.fail_ctr, model.tage.lfsr) == (8, 0, 0x1234)
    assert not any(entry.valid for entry in model.loop.entries) and not any(model.loop.spec_counts)
    assert (model.history.bits, model.ras.speculative_stack()) == (history, stack)
    print("a flush sweeps every table and keeps the LFSR, the history and the stack")


def test_untrained_commit_moves_only_the_stack():
    model = Predictor()
    put(model, 6, CfiKind.CALL, way=0, target=CALLEE)
    block(model, 0, START, Enables())
    block(model, 1, CALLEE, Enables())
    model.flush()
    call = TakenCfi(True, 6, CfiKind.CALL, False, CALLEE)
    result = commit(model, 0, 0, call, train=False)
    assert result.writes == [] and not result.trained and result.events["btb_alloc"] == 0
    assert not any(any(row) for row in model.btb.valid)
    assert model.ras.committed_stack() == [make_pc(CHUNK, 6) + 2]
    result = commit(model, 1, 0, TakenCfi(True, 3, CfiKind.JUMP, False, START), train=False)
    assert model.counters()["COMMITS"] == 2 and model.counters()["BTB_ALLOCS"] == 0
    print("a commit that may not train still pushes the committed stack and counts")


# Counters

def test_counters():
    model = Predictor()
    assert set(model.counters()) == set(COUNTER_NAMES) and len(COUNTER_NAMES) == 34
    model.start(Redirect(5, 0, CfiKind.RET, False, False, START))
    put(model, 4, CfiKind.COND, way=0)
    put(model, 9, CfiKind.COND, way=1)
    model.bim.rows[bim_row(START)][4] = 3
    block(model, 0, START, Enables())
    block(model, 1, START, Enables())
    _, restore = model.redirect(Redirect(0, 9, CfiKind.COND, True, False, 0x6000))
    model.restore(restore)
    model.drop_redirect(Redirect(40, 2, CfiKind.JUMP, True, False, 0))
    model.drop_commit(Commit(33))
    model.note_override()

    # Both slots mispredicted: two allocations of each kind in one commit
    result = commit(model, 0, (1 << 4) | (1 << 9), TakenCfi(True, 9, CfiKind.COND, False, 0x6000))
    assert result.events["tage_alloc"] == 2 and result.events["loop_alloc"] == 2

    # A jump the BTB does not hold
    block(model, 2, CALLEE, Enables())
    result = commit(model, 2, 0, TakenCfi(True, 3, CfiKind.JUMP, False, START))
    assert result.events["btb_alloc"] == 1
    counts = model.counters()
    want = {
        "BLOCKS": 3,
        "OVERRIDES": 1,
        "REDIRECTS1": 1,
        "REDIRECTS5": 1,
        "COMMITS": 2,
        "BTB_ALLOCS": 1,
        "TAGE_ALLOCS": 2,
        "LOOP_ALLOCS": 2,
        "REDIRECT_ERRORS": 1,
        "COMMIT_ERRORS": 1,
    }
    assert counts == {name: want.get(name, 0) for name in COUNTER_NAMES}
    model.reset()
    assert not any(model.counters().values())
    print("every event counts once, per slot where both slots can raise it, dropped transfers as errors only")
