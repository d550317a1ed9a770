# Memory read gating, per-slot event counts and the useful-counter reset at the top level

import pytest

from test_top import RUNS_DIR, case_name, run_case, top_build  # noqa: F401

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


@pytest.mark.parametrize(
    "case", CASES, ids=[case_name(test, program, seed) for test, program, _, seed, _ in CASES]
)
def test_top_review(top_build, case):  # noqa: F811
    test, program, cycles, seed, cover = case
    read_log = RUNS_DIR / case_name(test, program, seed) / READ_LOG
    read_log.unlink(missing_ok=True)
    run_case(
        top_build,
        "top_review",
        test,
        program,
        cycles,
        seed,
        plusargs=[f"+ram_read_log={read_log}"],
        cover=cover,
        env={"TOP_READ_LOG": str(read_log)},
    )
