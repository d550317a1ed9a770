"""Memory wrapper unit tests on Verilator."""

from pathlib import Path

import sys

import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner
from simbuild import build_root, coverage_args

ROOT = Path(__file__).resolve().parents[2]
BUILD_ROOT = build_root(ROOT)
TEST_MODULE_DIR = Path(__file__).resolve().parent / "ram"
TEST_COUNT = 6
SEED = 1931

# Depth, width and the storage each shape must map to
SHAPES = [
    (64, 32, "flop"),
    (512, 63, "macro"),
    (256, 32, "macro"),
    (64, 168, "macro"),
]


@pytest.mark.parametrize("depth,width,mapping", SHAPES, ids=[f"{d}x{w}" for d, w, _ in SHAPES])
def test_ram(depth, width, mapping):
    build_dir = BUILD_ROOT / "tests" / f"ram_{depth}x{width}"
    sources = [
        ROOT / "rtl" / "common" / "dbp_ram_1r1w.sv",
        ROOT / "dv" / "macros" / "fakeregfile_64x64.v",
    ]
    print(f"building {depth} x {width} in {build_dir}")
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        hdl_toplevel="dbp_ram_1r1w",
        parameters={"Depth": depth, "Width": width},
        build_dir=build_dir,
        build_args=["--assert", "--x-assign", "unique", "--x-initial", "unique"] + coverage_args(),
        timescale=("1ns", "1ps"),
    )
    # The simulator finds the test module through this process's path
    if str(TEST_MODULE_DIR) not in sys.path:
        sys.path.insert(0, str(TEST_MODULE_DIR))
    print(f"running {TEST_COUNT} tests, seed {SEED}")
    results = runner.test(
        hdl_toplevel="dbp_ram_1r1w",
        test_module="ram_tests",
        test_dir=build_dir,
        build_dir=build_dir,
        seed=SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{SEED}"],
        extra_env={"RAM_DEPTH": str(depth), "RAM_MAPPING": mapping},
    )
    tests, failed = get_results(results)
    assert tests == TEST_COUNT, f"{tests} of {TEST_COUNT} tests ran"
    assert failed == 0, f"{failed} of {tests} tests failed"
