"""Return address stack unit tests on Verilator."""

from pathlib import Path

import pytest
from simbuild import build_once, build_root, run_unit_test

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
    run_unit_test(runner, build_dir, test_dir, TOPLEVEL, "ras_tests", name, SEED, (TEST_MODULE_DIR,))
