"""History manager unit tests on Verilator."""

from pathlib import Path

import sys

from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "tests"))
from simbuild import build_root, coverage_args  # noqa: E402

BUILD_ROOT = build_root(ROOT)
TEST_MODULE_DIR = Path(__file__).resolve().parent
TEST_COUNT = 9
SEED = 2207


def test_hist():
    build_dir = BUILD_ROOT / "hist" / "sim"
    sources = [
        ROOT / "rtl" / "dbp_pkg.sv",
        ROOT / "rtl" / "common" / "dbp_ram_1r1w.sv",
        ROOT / "dv" / "macros" / "fakeregfile_64x64.v",
        ROOT / "rtl" / "dbp_hist_window.sv",
        ROOT / "rtl" / "dbp_hist_fold.sv",
        ROOT / "rtl" / "dbp_hist.sv",
        ROOT / "dv" / "checkers" / "dbp_hist_checker.sv",
    ]
    print(f"building dbp_hist in {build_dir}")
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="dbp_hist",
        build_dir=build_dir,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"] + coverage_args(),
        timescale=("1ns", "1ps"),
    )
    # The simulator finds the test module through this process's path
    if str(TEST_MODULE_DIR) not in sys.path:
        sys.path.insert(0, str(TEST_MODULE_DIR))
    print(f"running {TEST_COUNT} tests, seed {SEED}")
    results = runner.test(
        hdl_toplevel="dbp_hist",
        test_module="hist_tests",
        test_dir=build_dir,
        build_dir=build_dir,
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
    )
    tests, failed = get_results(results)
    assert tests == TEST_COUNT, f"{tests} of {TEST_COUNT} tests ran"
    assert failed == 0, f"{failed} of {tests} tests failed"
