# Design runs over short traces with CTRL as given, for make accuracy-rtl

import os
import sys
from pathlib import Path

import pytest

TESTS_DIR = Path(__file__).resolve().parents[1] / "tests"
if str(TESTS_DIR) not in sys.path:
    sys.path.insert(0, str(TESTS_DIR))

from test_top import BUILD_DIR, TOPLEVEL, top_build  # noqa: E402,F401

# The seed of the runs of test_top_accuracy.py, so that a run here with the same CTRL repeats one of those
SEED = 621

# Traces and CTRL values chosen by make accuracy-rtl, as NAME:CTRL
TRACE_DIR = Path(os.environ.get("DBP_ACCURACY_TRACES", "."))
FIGURES_DIR = Path(os.environ.get("DBP_ACCURACY_FIGURES", BUILD_DIR / "runs"))
RUNS = [tuple(run.split(":")) for run in os.environ.get("DBP_ACCURACY_CTRL_RUNS", "").split(",") if run]


def case_id(run):
    name, ctrl = run
    return f"{name}-ctrl{int(ctrl, 0):02x}"


@pytest.mark.parametrize("run", RUNS, ids=[case_id(run) for run in RUNS])
def test_ctrl_trace(top_build, run):  # noqa: F811
    name, ctrl = run
    case = case_id(run)
    FIGURES_DIR.mkdir(parents=True, exist_ok=True)
    figures = FIGURES_DIR / f"{case}.json"
    figures.unlink(missing_ok=True)
    top_build.test(
        test_module="ctrl_trace",
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase="short_trace_ctrl",
        seed=SEED,
        build_dir=BUILD_DIR,
        test_dir=BUILD_DIR / "runs" / f"rtl-{case}",
        extra_env={
            "TOP_TRACE": str(TRACE_DIR / f"{name}.trace.gz"),
            "TOP_SEED": str(SEED),
            "TOP_CTRL": ctrl,
            "TOP_FIGURES": str(figures),
        },
        timescale=("1ns", "1ps"),
    )
    if not figures.exists():
        pytest.fail(f"the run left no figures in {figures}")
