# Top-level cases kept from long runs on new seeds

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


def randinit_suffix(plusargs):
    return f"-randinit{plusargs[-1].rsplit('+', 1)[-1]}"


def case_id(case):
    _, test, program, _, seed, plusargs, _ = case
    return case_name(test, program, seed, randinit_suffix(plusargs))


@pytest.mark.parametrize(
    "case",
    [pytest.param(case, marks=case[-1] or ()) for case in CASES],
    ids=[case_id(case) for case in CASES],
)
def test_top_soak(top_build, case):  # noqa: F811
    module, test, program, cycles, seed, plusargs, _ = case
    run_case(top_build, module, test, program, cycles, seed, randinit_suffix(plusargs), plusargs)
