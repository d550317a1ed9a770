"""Loop predictor unit tests on Verilator."""

from pathlib import Path

import pytest
from simbuild import build_once, build_root, run_unit_test

ROOT = Path(__file__).resolve().parents[2]
BUILD_ROOT = build_root(ROOT)
TEST_MODULE_DIR = Path(__file__).resolve().parent / "loop"
BUILD_DIR = BUILD_ROOT / "loop"
TOPLEVEL = "dbp_loop"
SEED = 5717

TESTS = [
    "test_program_loops",
    "test_program_short_trips",
    "test_random_ports",
    "test_commits_back_to_back",
    "test_count_overflow",
    "test_spec_count_saturates",
    "test_restore_meets_alloc",
    "test_table_flush",
    "test_reset_in_traffic",
    "test_disabled_parts",
]


def sources():
    """Package, memory wrapper and macro models, the unit and its checkers."""
    rtl = ROOT / "rtl"
    checkers = ROOT / "dv" / "checkers"
    macros = sorted((ROOT / "dv" / "macros").glob("*.v"))
    files = [
        rtl / "dbp_pkg.sv",
        rtl / "common" / "dbp_ram_1r1w.sv",
        *macros,
        rtl / "dbp_loop_train.sv",
        rtl / "dbp_loop.sv",
        checkers / "dbp_loop_checker.sv",
        checkers / "dbp_loop_train_checker.sv",
    ]
    missing = [str(path) for path in files if not path.is_file()]
    if not macros:
        missing.append(str(ROOT / "dv" / "macros" / "*.v"))
    if missing:
        pytest.fail(f"sources missing: {', '.join(missing)}")
    return files


@pytest.fixture(scope="session")
def loop_build():
    runner = build_once(
        BUILD_DIR / "sim",
        sources(),
        TOPLEVEL,
        ["--assert", "-Wno-fatal", "-O3", "-CFLAGS", "-O1"],
    )
    return runner, BUILD_DIR / "sim"


@pytest.mark.parametrize("name", TESTS)
def test_loop(loop_build, name):
    runner, build_dir = loop_build
    test_dir = BUILD_DIR / "run" / name
    run_unit_test(runner, build_dir, test_dir, TOPLEVEL, "loop_tests", name, SEED, (TEST_MODULE_DIR,))
