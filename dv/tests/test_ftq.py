"""Fetch target queue unit tests on Verilator."""

import time
from pathlib import Path

import pytest
from simbuild import build_once, build_root, run_unit_test

ROOT = Path(__file__).resolve().parents[2]
BUILD_ROOT = build_root(ROOT)
TEST_MODULE_DIR = Path(__file__).resolve().parent / "ftq"
BUILD_DIR = BUILD_ROOT / "vftq"
TOPLEVEL = "dbp_ftq"
SEED = 2417

TESTS = [
    "test_start_redirect",
    "test_first_cycle_accesses",
    "test_redirect_kinds",
    "test_override_flush",
    "test_redirect_queue_full",
    "test_commit_errors",
    "test_redirect_errors",
    "test_errors_same_cycle",
    "test_redirect_commit_same_cycle",
    "test_back_to_back_redirects",
    "test_reset_mid_traffic",
    "test_random_flow",
    "test_random_full",
    "test_random_storm",
    "test_random_errors",
    "test_random_resets",
]


def sources():
    """Port visibility, package, memory wrapper and macro models, the queue and its checker."""
    rtl = ROOT / "rtl"
    units = sorted(rtl.glob("dbp_ftq*.sv"))
    macros = sorted((ROOT / "dv" / "macros").glob("*.v"))
    checker = ROOT / "dv" / "checkers" / "dbp_ftq_checker.sv"
    public = TEST_MODULE_DIR / "ftq_public.vlt"
    files = [
        public,
        rtl / "dbp_pkg.sv",
        rtl / "common" / "dbp_ram_1r1w.sv",
        *macros,
        *units,
        checker,
    ]
    missing = [str(path) for path in files if not path.is_file()]
    if not units:
        missing.append(str(rtl / "dbp_ftq.sv"))
    if not macros:
        missing.append(str(ROOT / "dv" / "macros" / "*.v"))
    if missing:
        pytest.fail(f"sources missing: {', '.join(missing)}")
    return files


@pytest.fixture(scope="session")
def ftq_build():
    files = sources()
    build_dir = BUILD_DIR / "sim"
    start = time.monotonic()
    # Take back the runner's own --public-flat-rw, because the bench reaches only the ports,
    # which ftq_public.vlt marks, and a fully public model compiles slower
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
def test_ftq(ftq_build, name):
    runner, build_dir = ftq_build
    test_dir = BUILD_DIR / "run" / name
    run_unit_test(runner, build_dir, test_dir, TOPLEVEL, "ftq_tests", name, SEED, (TEST_MODULE_DIR,))
