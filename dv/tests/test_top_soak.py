# Top-level cases kept from long runs on new seeds

import json

import pytest

from test_top import case_name, run_case, top_build  # noqa: F401

def random_state(seed):
    return ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]


# Module, test, program, cycles, seed, plusargs, mark
CASES = [
    ("top_cases", "reset_traffic", "random:1056", 4000, 20060, random_state(4009), None),
    ("top_reset", "reset_first_access", "random:1100", 4000, 20129, random_state(4012), None),
    ("top_cases", "stream", "random:1201", 2000, 20201, random_state(4101), None),
]

# Prefetch case, program, cycles, seed, memory settings, backend settings, cover points the run must hit, mark.
# The memory and backend settings replace those of the case.
PREFETCH_CASES = [
    (
        "pf_enable",
        "alias",
        4000,
        722239,
        dict(latency=(1, 4), refill_ready_rate=0.2, l2_ready_rate=0.5, beat_gap_rate=0.0, inval_rate=0.05),
        dict(replay_rate=0.03),
        ["mq_prefetch_drop_fill1_stale", "mq_prefetch_drop_filled_stale", "mq_first_beat_withdrawn"],
        None,
    ),
    (
        "pf_enable",
        "random:30875",
        4000,
        717586,
        dict(latency=(2, 8), refill_ready_rate=0.8, inval_rate=0.05, fetch_stall=False),
        {},
        ["mq_retiring_after_reissue", "mq_release_spares_merge", "mq_prefetch_drop_fill1_stale"],
        None,
    ),
    (
        "backpressure",
        "random:37330",
        8000,
        828153,
        dict(sets=64, ways=8, latency=(0, 0), line_gap_rate=0.0, inval_rate=0.002, error_rate=0.7),
        {},
        ["mq_error_demand_line", "mq_error_prefetch_line", "mq_prefetch_drop_fill1_stale"],
        None,
    ),
    (
        "reset_traffic",
        "random:51838",
        4000,
        820961,
        dict(sets=1, ways=1, probe_ready_rate=0.02, line_gap_rate=0.9, inval_rate=0.01, fetch_stall=False),
        dict(ready_rate=1.0),
        ["mq_inval_demand_waiting", "mq_reset_fills_outstanding", "mq_miss_first_cycle"],
        None,
    ),
]


def randinit_suffix(plusargs):
    return f"-randinit{plusargs[-1].rsplit('+', 1)[-1]}"


def case_id(case):
    _, test, program, _, seed, plusargs, _ = case
    return case_name(test, program, seed, randinit_suffix(plusargs))


def prefetch_id(case):
    test, program, _, seed, *_ = case
    return case_name(test, program, seed, "-soak")


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=case[-1] or ()) for case in CASES],
    ids=[case_id(case) for case in CASES],
)
def test_top_soak(top_build, case):  # noqa: F811
    module, test, program, cycles, seed, plusargs, _ = case
    run_case(top_build, module, test, program, cycles, seed, randinit_suffix(plusargs), plusargs)


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=case[-1] or ()) for case in PREFETCH_CASES],
    ids=[prefetch_id(case) for case in PREFETCH_CASES],
)
def test_top_soak_prefetch(top_build, case):  # noqa: F811
    test, program, cycles, seed, memory, backend, cover, _ = case
    env = {"TOP_SOAK_CASE": test, "TOP_SOAK_MEMORY": json.dumps(memory), "TOP_SOAK_BACKEND": json.dumps(backend)}
    run_case(top_build, "top_prefetch", "soak_case", program, cycles, seed, f"-{test}", cover=cover, env=env)
