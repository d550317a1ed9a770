# Top-level tests of requests that meet on one entry, row or port

import pytest

from test_top import case_name, run_case, top_build  # noqa: F401

# Test, program, cycles, seed, cover points the run must hit
CASES = [
    ("meetings", "random:51", 15000, 1101, []),
    ("meetings", "random:54", 15000, 1105, []),
    ("last_entry", "tight_loop", 10000, 1103, []),
    ("flush_edges", "random:53", 12000, 1104, []),
    ("itp_rows", "itp_same_row", 24000, 1106, []),
]


@pytest.mark.parametrize(
    "case", CASES, ids=[case_name(test, program, seed) for test, program, _, seed, _ in CASES]
)
def test_top_meet(top_build, case):  # noqa: F811
    test, program, cycles, seed, cover = case
    run_case(top_build, "top_meet", test, program, cycles, seed, cover=cover)
