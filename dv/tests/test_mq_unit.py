"""Miss queue unit tests on Verilator."""

import time
from pathlib import Path

import pytest
from simbuild import build_once, build_root, run_unit_test

ROOT = Path(__file__).resolve().parents[2]
BUILD_ROOT = build_root(ROOT)
TEST_MODULE_DIR = Path(__file__).resolve().parent / "mq"
BUILD_DIR = BUILD_ROOT / "vmq"
TOPLEVEL = "dbp_mq"
SEED = 3301

TESTS = [
    "test_merge_waiting",
    "test_merge_issued",
    "test_merge_filling",
    "test_merge_retiring",
    "test_merge_stale",
    "test_probe_race",
    "test_inval_waiting",
    "test_inval_skid",
    "test_inval_mid_line",
    "test_inval_demand",
    "test_redirect_release",
    "test_full_queue",
    "test_out_of_order_fills",
    "test_fill_errors",
    "test_protocol_errors",
    "test_backpressure",
    "test_reset_mid_traffic",
    "test_random",
    "test_probe_meets_stale_merge",
    "test_reissue_clears_error",
    "test_miss_withdrawn",
    "test_merge_holds_refill",
]

# Tests that break the L2 rules on purpose, so the checker leaves those rules out
L2_ERROR_TESTS = {"test_protocol_errors"}


def sources():
    """Port visibility, package, the queue and its checker."""
    rtl = ROOT / "rtl"
    units = sorted(rtl.glob("dbp_mq*.sv"))
    checker = ROOT / "dv" / "checkers" / "dbp_mq_checker.sv"
    public = TEST_MODULE_DIR / "mq_public.vlt"
    files = [public, rtl / "dbp_pkg.sv", *units, checker]
    missing = [str(path) for path in files if not path.is_file()]
    if not units:
        missing.append(str(rtl / "dbp_mq.sv"))
    if missing:
        pytest.fail(f"sources missing: {', '.join(missing)}")
    return files


@pytest.fixture(scope="session")
def mq_build():
    files = sources()
    build_dir = BUILD_DIR / "sim"
    start = time.monotonic()
    # Take back the runner's own --public-flat-rw, because the bench reaches only the ports
    runner = build_once(
        build_dir,
        files,
        TOPLEVEL,
        [
            "--no-public-flat-rw",
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            "-Wno-fatal",
        ],
    )
    print(f"build of {TOPLEVEL} ready after {time.monotonic() - start:.1f} s")
    return runner, build_dir


@pytest.mark.parametrize("name", TESTS)
def test_mq(mq_build, name):
    runner, build_dir = mq_build
    test_dir = BUILD_DIR / "run" / name
    plusargs = ["+dbp_l2_protocol_errors"] if name in L2_ERROR_TESTS else []
    run_unit_test(runner, build_dir, test_dir, TOPLEVEL, "mq_tests", name, SEED, (TEST_MODULE_DIR,), plusargs)
