"""Prefetch scan and miss queue model, checked against cases worked by hand."""

import sys
from pathlib import Path

import pytest

DV_DIR = Path(__file__).resolve().parents[1]
if str(DV_DIR) not in sys.path:
    sys.path.insert(0, str(DV_DIR))

from model.prefetch import (  # noqa: E402
    FillBeat,
    Inputs,
    L2Request,
    MissQueue,
    Outcome,
    PrefetchError,
    Refill,
    ScanChecker,
    State,
    block_lines,
    in_window,
    line_a,
)

LINE = 0x1234
OTHER = 0x5678
DATA0 = 0xAAAA
DATA1 = 0xBBBB


def run(queue, plan, cycles):
    """Step from cycle 0. plan maps a cycle to Inputs fields. Returns the outputs and steps by cycle."""
    outputs = {}
    steps = {}
    for cycle in range(cycles):
        outputs[cycle] = queue.outputs()
        steps[cycle] = queue.step(Inputs(**plan.get(cycle, {})))
    return outputs, steps


def started():
    queue = MissQueue()
    queue.start(0)
    return queue


def probe(plan, cycle, line, idx=0, outcome=Outcome.MISSING):
    """A probe taken in cycle and its response two cycles later."""
    plan.setdefault(cycle, {}).update(probe_taken=True, probe_idx=idx)
    plan.setdefault(cycle + 2, {}).update(rsp_valid=True, rsp_outcome=outcome, rsp_line=line)


def fill(plan, cycle, id, last, data=0, error=False):
    plan.setdefault(cycle, {}).update(fill_valid=True, fill=FillBeat(id, data, last, error))


def add(plan, cycle, **fields):
    plan.setdefault(cycle, {}).update(fields)


def events(steps, name):
    return {cycle: step.events[name] for cycle, step in steps.items() if step.events[name]}


# Lines of a block

def test_block_lines():
    # Start PC 0x30 is VA 0x60: line 3, lower chunk
    assert line_a(0x30) == 0x1
    assert block_lines(0x30, 15, True, True) == (0x1, 0x2)
    assert block_lines(0x20, 15, True, True) == (0x1,)
    assert block_lines(0x30, 14, True, True) == (0x1,)
    assert block_lines(0x30, 15, False, True) == (0x1,)
    assert block_lines(0x30, 15, True, False) == (0x1,)


def test_window_wraps():
    assert in_window(63, 127, 1)
    assert in_window(0, 127, 1)
    assert not in_window(1, 127, 1)
    assert not in_window(5, 10, 10)
    assert not in_window(10, 10, 80)
    assert in_window(8, 10, 73)


# Demand path

def test_demand_opens_and_issues():
    queue = started()
    outputs, steps = run(queue, {0: dict(miss_valid=True, miss_line=LINE)}, 4)
    assert outputs[0].miss_ready
    assert events(steps, "DEMAND_MISSES") == {0: 1}
    assert steps[0].c_result == "open" and steps[0].c_entry == 0
    assert outputs[2].request is None
    assert steps[2].loaded == 0
    assert outputs[3].request == L2Request(LINE, 0, False)


def test_fill_refill_and_retiring_window():
    queue = started()
    plan = {0: dict(miss_valid=True, miss_line=LINE), 3: dict(req_ready=True)}
    fill(plan, 5, 0, False, DATA0)
    fill(plan, 6, 0, True, DATA1)
    add(plan, 6, refill_ready=True)
    add(plan, 7, refill_ready=True)

    # A prefetch of the line in the window is dropped, after it opens an entry
    probe(plan, 7, LINE, idx=9)
    probe(plan, 9, LINE, idx=9)
    add(plan, 11, req_ready=True)
    outputs, steps = run(queue, plan, 13)
    assert outputs[6].refill == Refill(LINE, 0, DATA0, False, False, True)
    assert outputs[7].refill == Refill(LINE, 1, DATA1, True, False, True)
    assert not outputs[6].inval_ready and not outputs[7].inval_ready
    assert outputs[8].inval_ready
    assert steps[7].retired == 0
    assert steps[9].c_result == "drop_retiring"
    assert queue.entries[0].state == State.WAIT and queue.entries[0].idx == 9
    assert steps[11].c_result == "open" and steps[11].c_entry == 0


def test_demand_in_same_cycle_as_probe_result_is_refused():
    queue = started()
    plan = {}
    probe(plan, 0, OTHER)
    add(plan, 2, miss_valid=True, miss_line=LINE)
    add(plan, 3, miss_valid=True, miss_line=LINE)
    outputs, steps = run(queue, plan, 4)
    assert not outputs[2].miss_ready
    assert outputs[3].miss_ready
    assert events(steps, "DEMAND_MISSES") == {3: 1}


# Stage C against W

def test_prefetch_meets_write_stage():
    queue = started()
    plan = {}
    probe(plan, 0, LINE, idx=1)
    probe(plan, 1, LINE, idx=2)
    outputs, steps = run(queue, plan, 5)
    assert steps[2].c_result == "open"
    assert steps[3].c_result == "drop_w"
    assert sum(entry.live for entry in queue.entries) == 1


def test_demand_merges_into_write_stage():
    queue = started()
    plan = {}
    probe(plan, 0, LINE, idx=4)
    add(plan, 3, miss_valid=True, miss_line=LINE)
    outputs, steps = run(queue, plan, 6)
    assert steps[3].c_result == "merge_w" and steps[3].c_entry == 0

    # The merge is written at the end of 4, after the load read the flag
    assert steps[4].loaded == 0
    assert outputs[5].request == L2Request(LINE, 0, True)
    assert not events(steps, "DEMAND_LATE")
    assert queue.entries[0].demand


def test_demand_late_and_lowest_free_entry():
    queue = started()
    plan = {}
    probe(plan, 0, OTHER, idx=1)
    probe(plan, 1, LINE, idx=2)
    add(plan, 6, miss_valid=True, miss_line=LINE)
    outputs, steps = run(queue, plan, 8)
    assert (steps[2].c_entry, steps[3].c_entry) == (0, 1)

    # Entry 1 was loaded at 5 behind entry 0, and is ISSUED at W
    assert steps[6].c_result == "merge_wait"
    assert events(steps, "DEMAND_LATE") == {}
    queue = started()
    add(plan, 4, req_ready=True)
    add(plan, 5, req_ready=True)
    outputs, steps = run(queue, plan, 8)
    assert steps[6].c_result == "merge_issued"
    assert steps[7].merge_state == State.ISSUED
    assert events(steps, "DEMAND_LATE") == {7: 1}


def test_issue_demand_first_then_oldest():
    queue = started()
    plan = {}
    probe(plan, 0, 0x10, idx=1)
    probe(plan, 1, 0x11, idx=2)
    add(plan, 4, miss_valid=True, miss_line=0x12)
    add(plan, 4, req_ready=False)
    for cycle in range(7, 11):
        add(plan, cycle, req_ready=True)
    outputs, steps = run(queue, plan, 11)

    # Entry 0 loaded at 3, then demand entry 2 ahead of older entry 1
    assert outputs[7].request == L2Request(0x10, 0, True)
    assert outputs[8].request == L2Request(0x12, 2, False)
    assert outputs[9].request == L2Request(0x11, 1, True)
    assert events(steps, "PF_ISSUED") == {7: 1, 9: 1}


# Budget

def test_room_and_demand_ready_budget():
    queue = started()
    for number in range(14):
        queue.entries[number].state = State.ISSUED
        queue.entries[number].line = 0x100 + number
    outputs, _ = run(queue, {}, 1)
    assert not outputs[0].room and outputs[0].miss_ready

    # With three entries free, one probe in flight takes the room
    queue = started()
    for number in range(13):
        queue.entries[number].state = State.ISSUED
        queue.entries[number].line = 0x100 + number
    plan = {}
    probe(plan, 0, 0x200, idx=1)
    outputs, _ = run(queue, plan, 3)
    assert outputs[0].room and not outputs[1].room
    assert outputs[1].miss_ready and not outputs[2].miss_ready


def test_waiting_demand_blocks_room_next_cycle():
    queue = started()
    plan = {}
    probe(plan, 0, OTHER, outcome=Outcome.PRESENT)
    add(plan, 2, miss_valid=True, miss_line=LINE)
    add(plan, 3, miss_valid=True, miss_line=LINE)
    outputs, steps = run(queue, plan, 5)
    assert outputs[2].room and not outputs[2].miss_ready
    assert not outputs[3].room
    assert events(steps, "PF_PRESENT") == {2: 1}
    assert events(steps, "DEMAND_MISSES") == {3: 1}


# Redirect

def test_redirect_frees_waiting_prefetches_in_range():
    queue = started()
    plan = {}
    probe(plan, 0, 0x10, idx=62)
    probe(plan, 1, 0x11, idx=1)
    probe(plan, 2, 0x12, idx=5)

    # Entry 0 sits in the request register, entries 1 and 2 wait
    add(plan, 6, release=(63, 4))
    outputs, steps = run(queue, plan, 8)
    assert steps[6].freed_by_release == (1,)
    assert events(steps, "PF_FLUSHED") == {6: 1}
    assert queue.entries[0].state == State.ISSUED
    assert queue.entries[2].state == State.WAIT


def test_redirect_spares_merge_and_demand_in_compare():
    queue = started()
    plan = {}
    probe(plan, 0, LINE, idx=3)
    probe(plan, 1, OTHER, idx=3)
    add(plan, 4, req_ready=False)
    add(plan, 5, miss_valid=True, miss_line=OTHER)
    add(plan, 5, release=(0, 8))
    add(plan, 6, miss_valid=True, miss_line=LINE)
    add(plan, 7, release=(0, 8))
    outputs, steps = run(queue, plan, 9)

    # Entry 0 went to the request register, entry 1 is matched by the demand in C
    assert steps[5].c_result == "merge_wait" and steps[5].freed_by_release == ()
    assert steps[6].c_result == "merge_issued"
    assert steps[7].freed_by_release == ()
    assert queue.entries[1].demand


# Invalidation

def test_invalidation_frees_stales_and_drops():
    queue = started()
    plan = {}
    probe(plan, 0, 0x10, idx=1)
    probe(plan, 1, 0x11, idx=2)
    for cycle in (2, 3, 4):
        add(plan, cycle, miss_valid=True, miss_line=0x12)
    probe(plan, 5, 0x13, idx=3)
    add(plan, 5, req_ready=True)
    fill(plan, 7, 0, False, DATA0)
    add(plan, 8, inval_valid=True)
    add(plan, 9, inval_valid=True)
    fill(plan, 9, 0, True, DATA1)
    outputs, steps = run(queue, plan, 12)

    # The demand miss waits out both results and opens entry 2
    assert events(steps, "DEMAND_MISSES") == {4: 1}
    assert steps[4].c_entry == 2 and steps[7].c_entry == 3
    assert outputs[6].request == L2Request(0x11, 1, True)

    # Beat 0 is shown at 8, so the invalidation waits a cycle
    assert outputs[8].refill is not None and not outputs[8].inval_ready
    assert steps[9].inval_taken
    assert steps[9].staled == (0, 1) and steps[9].freed_by_inval == (3,)
    assert queue.entries[2].state == State.WAIT

    # Both beats of the stale line are dropped, not presented
    assert outputs[10].refill is None and steps[10].dropped.beat == 0
    assert steps[11].dropped.last
    assert events(steps, "STALE_DROPS") == {11: 1}
    assert queue.entries[0].state == State.FREE
    assert queue.entries[1].stale


def test_stale_demand_line_issues_again():
    queue = started()
    plan = {0: dict(miss_valid=True, miss_line=LINE), 3: dict(req_ready=True), 4: dict(inval_valid=True)}
    fill(plan, 6, 0, False)
    fill(plan, 7, 0, True)
    add(plan, 10, req_ready=True)
    outputs, steps = run(queue, plan, 11)
    assert steps[4].staled == (0,)
    assert events(steps, "STALE_DROPS") == {8: 1}
    assert steps[8].reissued == 0
    assert steps[9].loaded == 0
    assert outputs[10].request == L2Request(LINE, 0, False)
    assert queue.entries[0].age == 0


def test_first_beat_held_after_invalidation():
    queue = started()
    plan = {0: dict(miss_valid=True, miss_line=LINE), 3: dict(req_ready=True)}
    fill(plan, 5, 0, False, DATA0)
    add(plan, 6, inval_valid=True)
    add(plan, 7, inval_valid=True)
    outputs, steps = run(queue, plan, 9)

    # Beat 0 is shown at 6 with the invalidation waiting, withdrawn at 7 and dropped at 8
    assert outputs[6].refill is not None and not outputs[6].inval_ready
    assert outputs[7].refill is None and outputs[7].inval_ready
    assert steps[7].inval_taken
    assert steps[8].dropped.beat == 0


def test_demand_miss_skips_retiring_and_invalidation_frees_it():
    queue = started()
    plan = {0: dict(miss_valid=True, miss_line=LINE), 3: dict(req_ready=True)}
    fill(plan, 5, 0, False)
    fill(plan, 6, 0, True)
    add(plan, 6, refill_ready=True)
    add(plan, 7, refill_ready=True)
    add(plan, 8, inval_valid=True)
    add(plan, 9, miss_valid=True, miss_line=LINE)
    outputs, steps = run(queue, plan, 11)
    assert steps[8].inval_taken and steps[8].freed_by_inval == (0,)
    assert steps[9].c_result == "open" and steps[9].c_entry == 0


# Fill errors

def test_fill_error_frees_without_window():
    queue = started()
    plan = {0: dict(miss_valid=True, miss_line=LINE), 3: dict(req_ready=True)}
    fill(plan, 5, 0, False, DATA0, error=True)
    fill(plan, 6, 0, True, DATA1)
    add(plan, 6, refill_ready=True)
    add(plan, 7, refill_ready=True)
    probe(plan, 6, LINE, idx=2)
    outputs, steps = run(queue, plan, 10)
    assert outputs[6].refill.error and not outputs[7].refill.error
    assert events(steps, "FILL_ERRORS") == {6: 1}
    assert queue.entries[0].state == State.WAIT and not queue.entries[0].demand
    assert steps[8].c_result == "open"


def test_protocol_errors_keep_first_id():
    queue = started()
    plan = {}
    fill(plan, 1, 5, False)
    fill(plan, 2, 3, True)
    outputs, steps = run(queue, plan, 4)
    assert steps[1].fill_error == "FREE"
    assert events(steps, "FILL_PROTOCOL_ERRORS") == {1: 1, 2: 1}
    assert queue.error_id == 5
    assert not queue.skid

    # A beat after the last beat
    queue = started()
    plan = {0: dict(miss_valid=True, miss_line=LINE), 3: dict(req_ready=True)}
    fill(plan, 5, 0, False)
    fill(plan, 6, 0, True)
    add(plan, 6, refill_ready=True)
    fill(plan, 7, 0, True)
    outputs, steps = run(queue, plan, 8)
    assert steps[7].fill_error == "FILLED"
    assert queue.error_id == 0


def test_beat_before_request_taken_is_an_error():
    queue = started()
    plan = {0: dict(miss_valid=True, miss_line=LINE)}
    fill(plan, 3, 0, False)
    add(plan, 4, req_ready=True)
    fill(plan, 4, 0, False)
    fill(plan, 5, 0, False)
    outputs, steps = run(queue, plan, 6)
    assert steps[3].fill_error == "ISSUED" and steps[4].fill_error == "ISSUED"
    assert steps[5].fill_taken and steps[5].fill_error is None
    assert queue.entries[0].state == State.FILL1


def test_skid_full_lowers_fill_ready():
    queue = started()
    plan = {0: dict(miss_valid=True, miss_line=LINE), 3: dict(req_ready=True)}
    fill(plan, 5, 0, False)
    fill(plan, 6, 0, True)
    outputs, _ = run(queue, plan, 8)
    assert outputs[6].fill_ready and not outputs[7].fill_ready


def test_head_waits_for_merge_into_its_entry():
    queue = started()
    plan = {}
    probe(plan, 0, LINE, idx=1)
    add(plan, 5, req_ready=True)
    fill(plan, 7, 0, False)
    fill(plan, 8, 0, True)
    for cycle in range(9, 12):
        add(plan, cycle, refill_ready=True)
    add(plan, 8, miss_valid=True, miss_line=LINE)
    outputs, steps = run(queue, plan, 12)

    # The merge is in W at 9, so beat 0 stays and both beats carry the demand flag
    assert outputs[8].refill.demand is False
    assert outputs[9].refill is None
    assert outputs[10].refill == Refill(LINE, 0, 0, False, False, True)
    assert outputs[11].refill.last and outputs[11].refill.demand
    assert events(steps, "DEMAND_LATE") == {9: 1}


def test_no_probe_response_is_a_stimulus_fault():
    queue = started()
    with pytest.raises(PrefetchError):
        run(queue, {0: dict(probe_taken=True)}, 3)


# Scan rules

def test_scan_checker_rules():
    scan = ScanChecker()
    lines = (0x40, 0x41)
    assert scan.check(0, 5, 0x40, 3, 9, True, True, lines) == []
    faults = scan.check(0, 9, 0x42, 3, 9, False, False, lines)
    assert len(faults) == 4
    scan.accepted(0, 5, 0x40)
    assert scan.order(5, 0x41, 3, 9, lines) is None
    assert scan.order(4, 0x30, 3, 9, None) is not None
    assert scan.check(1, 6, 0x40, 3, 9, True, True, None)
    scan.invalidated()
    assert scan.check(2, 6, 0x40, 3, 9, True, True, None) == []

    # A redirect that moves the final pointer back restarts the order
    scan.pointers(3, 9, False)
    assert scan.pointers(3, 5, False)
    assert scan.order(4, 0x30, 3, 5, None) is None
