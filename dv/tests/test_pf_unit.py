"""Prefetch scan unit tests on Verilator."""

from pathlib import Path

import pytest
from simbuild import build_once, build_root, run_unit_test

ROOT = Path(__file__).resolve().parents[2]
BUILD_ROOT = build_root(ROOT)
TEST_MODULE_DIR = Path(__file__).resolve().parent / "pf"
BUILD_DIR = BUILD_ROOT / "pf"
TOPLEVEL = "dbp_pf"
SEED = 3181

TESTS = [
    "test_in_order_scan",
    "test_filter",
    "test_next_line",
    "test_fetch_passes",
    "test_redirect_back",
    "test_full_window",
    "test_pf_en_clear",
    "test_room_low",
    "test_demand_wait",
    "test_inflight",
    "test_responses",
    "test_reset_mid_traffic",
    "test_random",
]


def sources():
    """Port visibility, package, the unit and its checker."""
    files = [
        TEST_MODULE_DIR / "pf_public.vlt",
        ROOT / "rtl" / "dbp_pkg.sv",
        ROOT / "rtl" / "dbp_pf.sv",
        ROOT / "dv" / "checkers" / "dbp_pf_checker.sv",
    ]
    missing = [str(path) for path in files if not path.is_file()]
    if missing:
        pytest.fail(f"sources missing: {', '.join(missing)}")
    return files


@pytest.fixture(scope="session")
def pf_build():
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
def test_pf(pf_build, name):
    runner, build_dir = pf_build
    test_dir = BUILD_DIR / "run" / name
    run_unit_test(runner, build_dir, test_dir, TOPLEVEL, "pf_tests", name, SEED, (TEST_MODULE_DIR,))
