# Top-level tests of requests that meet on one entry, row or port

import pytest

from test_top import BUILD_DIR, TOPLEVEL, top_build  # noqa: F401

# Test, program, cycles, seed, cover points the run must hit
CASES = [
    ("meetings", "random:51", 15000, 1101, []),
    ("meetings", "random:54", 15000, 1105, []),
    ("last_entry", "tight_loop", 10000, 1103, []),
    ("flush_edges", "random:53", 12000, 1104, []),
    ("itp_rows", "itp_same_row", 12000, 1106, []),
]


def case_id(case):
    test, program, _, seed, _ = case
    return f"{test}-{program.replace(':', '')}-{seed}"


@pytest.mark.parametrize("case", CASES, ids=[case_id(case) for case in CASES])
def test_top_meet(top_build, case):  # noqa: F811
    test, program, cycles, seed, cover = case
    top_build.test(
        test_module="top_meet",
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase=test,
        seed=seed,
        build_dir=BUILD_DIR,
        test_dir=BUILD_DIR / "runs" / case_id(case),
        extra_env={
            "TOP_PROGRAM": program,
            "TOP_CYCLES": str(cycles),
            "TOP_SEED": str(seed),
            "TOP_REQUIRE": ",".join(cover),
        },
        timescale=("1ns", "1ps"),
    )
