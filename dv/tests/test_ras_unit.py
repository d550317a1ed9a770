"""Return address stack unit tests on Verilator."""

import sys
from pathlib import Path

import pytest
from cocotb_tools.check_results import get_results
from simbuild import build_once, build_root

ROOT = Path(__file__).resolve().parents[2]
BUILD_ROOT = build_root(ROOT)
TEST_MODULE_DIR = Path(__file__).resolve().parent / "ras"
BUILD_DIR = BUILD_ROOT / "ras"
TOPLEVEL = "dbp_ras"
SEED = 5077

TESTS = [
    "test_calls_and_returns",
    "test_deep_recursion",
    "test_unwind_through_commits",
    "test_long_call",
    "test_wrong_path_undo",
    "test_pop_then_push",
    "test_full_queue",
    "test_random_long",
    "test_reset_in_traffic",
    "test_disabled_stack",
]


def sources():
    """Package, the unit and its checker."""
    files = [
        ROOT / "rtl" / "dbp_pkg.sv",
        ROOT / "rtl" / "dbp_ras.sv",
        ROOT / "dv" / "checkers" / "dbp_ras_checker.sv",
    ]
    missing = [str(path) for path in files if not path.is_file()]
    if missing:
        pytest.fail(f"sources missing: {', '.join(missing)}")
    return files


@pytest.fixture(scope="session")
def ras_build():
    runner = build_once(
        BUILD_DIR / "sim",
        sources(),
        TOPLEVEL,
        [
            "--assert",
            "--x-assign",
            "unique",
            "--x-initial",
            "unique",
            "-Wno-fatal",
            "-CFLAGS",
            "-O1",
        ],
    )
    return runner, BUILD_DIR / "sim"


@pytest.mark.parametrize("name", TESTS)
def test_ras(ras_build, name):
    runner, build_dir = ras_build
    test_dir = BUILD_DIR / "run" / name
    # The simulator finds the test modules through this process's path
    if str(TEST_MODULE_DIR) not in sys.path:
        sys.path.insert(0, str(TEST_MODULE_DIR))
    print(f"running {name}, seed {SEED}")
    results = runner.test(
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        test_module="ras_tests",
        test_filter=f"^ras_tests\\.{name}$",
        build_dir=build_dir,
        test_dir=test_dir,
        results_xml=str(test_dir / "results.xml"),
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
    )
    tests, failed = get_results(results)
    assert tests == 1, f"{tests} tests ran for {name}"
    assert failed == 0, f"{name} failed"
