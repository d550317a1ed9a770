"""Miss queue unit tests on Verilator."""

import sys
import time
from pathlib import Path

import pytest
from cocotb_tools.check_results import get_results
from simbuild import build_once, build_root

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
    # The simulator finds the test module through this process's path
    if str(TEST_MODULE_DIR) not in sys.path:
        sys.path.insert(0, str(TEST_MODULE_DIR))
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"]
    if name in L2_ERROR_TESTS:
        plusargs.append("+dbp_l2_protocol_errors")
    print(f"running {name}, seed {SEED}")
    results = runner.test(
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        test_module="mq_tests",
        test_filter=f"^mq_tests\\.{name}$",
        build_dir=build_dir,
        test_dir=test_dir,
        results_xml=str(test_dir / "results.xml"),
        seed=SEED,
        plusargs=plusargs,
    )
    tests, failed = get_results(results)
    assert tests == 1, f"{tests} tests ran for {name}"
    assert failed == 0, f"{name} failed"
