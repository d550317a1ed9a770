# Memory read gating, per-slot event counts and the useful-counter reset at the top level

import pytest

from test_top import BUILD_DIR, CASE_CTRL, TOPLEVEL, top_build  # noqa: F401

READ_LOG = "ram_reads.log"

# Test, program, cycles, seed, cover points the run must hit
CASES = [
    ("read_gating", "random:41", 12000, 901, []),
    ("tage_off_reads", "random:42", 12000, 902, []),
    ("itp_off_reads", "itp_switch", 12000, 907, []),
    ("slot_events", "two_slot_alloc", 10000, 903, ["tage_alloc_both_slots"]),
    ("slot_events", "loop_two_alloc", 20000, 904, ["loop_alloc_both_slots"]),
    ("slot_events", "alloc_fail_two_slots", 30000, 906, ["tage_alloc_fail_both_slots"]),
    ("useful_reset", "useful_reset", 60000, 905, []),
]


def case_id(case):
    test, program, _, seed, _ = case
    return f"{test}-{program.replace(':', '')}-{seed}"


@pytest.mark.parametrize("case", CASES, ids=[case_id(case) for case in CASES])
def test_top_review(top_build, case):  # noqa: F811
    test, program, cycles, seed, cover = case
    run_dir = BUILD_DIR / "runs" / case_id(case)
    read_log = run_dir / READ_LOG
    read_log.unlink(missing_ok=True)
    top_build.test(
        test_module="top_review",
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase=test,
        seed=seed,
        build_dir=BUILD_DIR,
        test_dir=run_dir,
        plusargs=[f"+ram_read_log={read_log}"],
        extra_env={
            "TOP_PROGRAM": program,
            "TOP_CYCLES": str(cycles),
            "TOP_SEED": str(seed),
            "TOP_REQUIRE": ",".join(cover),
            "TOP_READ_LOG": str(read_log),
            "TOP_START_CTRL": CASE_CTRL.get(case_id(case), ""),
        },
        timescale=("1ns", "1ps"),
    )
