# Top-level tests of the indirect target predictor

import pytest

from test_top import case_name, run_case, top_build  # noqa: F401

# Test, program, cycles, seed, cover points the run must hit
CASES = [
    ("dispatch_path", "itp_dispatch", 16000, 1201, []),
    ("indirect_kinds", "itp_switch", 12000, 1202, []),
    ("weak_provider", "itp_fptr", 12000, 1203, []),
    ("longest_miss", "itp_fptr", 12000, 1204, []),
    ("own_lfsr", "itp_both_alloc", 24000, 1205, []),
    ("itp_enable", "itp_switch", 16000, 1206, []),
    ("itp_enable", "itp_calls", 16000, 1207, []),
    ("useful_reset", "itp_useful_reset", 90000, 1208, []),
    ("swept_entries", "itp_swept", 4000, 1209, []),
]


@pytest.mark.parametrize(
    "case", CASES, ids=[case_name(test, program, seed) for test, program, _, seed, _ in CASES]
)
def test_top_itp(top_build, case):  # noqa: F811
    test, program, cycles, seed, cover = case
    run_case(top_build, "top_itp", test, program, cycles, seed, cover=cover)
