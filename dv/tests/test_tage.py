"""TAGE unit tests on Verilator."""

from pathlib import Path

import pytest
from simbuild import build_once, build_root, run_unit_test

ROOT = Path(__file__).resolve().parents[2]
BUILD_ROOT = build_root(ROOT)
TEST_MODULE_DIR = Path(__file__).resolve().parent / "tage"
BUILD_DIR = BUILD_ROOT / "acc" / "tage"
TOPLEVEL = "dbp_tage"
SEED = 3191

TESTS = [
    "test_directed_training",
    "test_random_stream_a",
    "test_random_stream_b",
    "test_random_stream_c",
    "test_periodic_fold_zero",
    "test_useful_reset_in_burst",
    "test_useful_reset_second_slot",
    "test_commit_meets_lookup",
    "test_correlated_triples",
    "test_allocation_invariant",
    "test_reset_in_traffic",
    "test_alloc_both_slots",
    "test_disabled_and_untrained",
    "test_table_flush",
]


def sources():
    """Package, memory wrapper and macro models, the unit and its checker."""
    rtl = ROOT / "rtl"
    units = sorted(rtl.glob("dbp_tage*.sv"))
    macros = sorted((ROOT / "dv" / "macros").glob("*.v"))
    checker = ROOT / "dv" / "checkers" / "dbp_tage_checker.sv"
    public = TEST_MODULE_DIR / "tage_public.vlt"
    files = [public, rtl / "dbp_pkg.sv", rtl / "common" / "dbp_ram_1r1w.sv", *macros, *units, checker]
    missing = [str(path) for path in files if not path.is_file()]
    if not units:
        missing.append(str(rtl / "dbp_tage.sv"))
    if not macros:
        missing.append(str(ROOT / "dv" / "macros" / "*.v"))
    if missing:
        pytest.fail(f"sources missing: {', '.join(missing)}")
    return files


@pytest.fixture(scope="session")
def tage_build():
    # The bench reads ports only, so the runner's --public-flat-rw is taken back,
    # and the useful-counter arrays make the model large, so it is built at -O1
    runner = build_once(
        BUILD_DIR / "sim",
        sources(),
        TOPLEVEL,
        [
            "--no-public-flat-rw",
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
def test_tage(tage_build, name):
    runner, build_dir = tage_build
    test_dir = BUILD_DIR / "run" / name
    run_unit_test(runner, build_dir, test_dir, TOPLEVEL, "tage_tests", name, SEED, (TEST_MODULE_DIR, ROOT / "dv"))
