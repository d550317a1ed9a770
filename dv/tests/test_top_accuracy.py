# Conditional-branch accuracy of the design

import json
import os
from pathlib import Path

import pytest

from test_top import BUILD_DIR, ROOT, RUNS_DIR, TOPLEVEL, case_name, run_case, top_build  # noqa: F401

TRACE_DIR = ROOT / "dv" / "tests" / "cases" / "traces"

# Program, cycles, seed
CASES = [
    ("acc_nested_loops", 24000, 601),
]

# Committed short traces, seed, cover points the run must hit
TRACE_CASES = [
    ("tree", 611, []),
    ("dispatch", 612, ["itp_provided_ijump", "itp_beats_btb"]),
]

# Traces and CTRL values chosen by make accuracy-rtl, as NAME:CTRL with CTRL empty for the value after reset
RTL_TRACE_DIR = Path(os.environ.get("DBP_ACCURACY_TRACES", "."))
RTL_FIGURES = os.environ.get("DBP_ACCURACY_FIGURES")
RTL_CASES = [tuple(run.split(":")) for run in os.environ.get("DBP_ACCURACY_RUNS", "").split(",") if run]


def rtl_case_id(case):
    name, ctrl = case
    return f"{name}-ctrl{int(ctrl, 0):02x}" if ctrl else f"{name}-reset"


def run_trace(runner, name, trace, seed, ctrl, figures_file, cover=()):
    figures_file.unlink(missing_ok=True)
    runner.test(
        test_module="top_accuracy",
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase="short_trace",
        seed=seed,
        build_dir=BUILD_DIR,
        test_dir=RUNS_DIR / name,
        extra_env={
            "TOP_TRACE": str(trace),
            "TOP_SEED": str(seed),
            "TOP_CTRL": ctrl,
            "TOP_FIGURES": str(figures_file),
            "TOP_REQUIRE": ",".join(cover),
        },
        timescale=("1ns", "1ps"),
    )
    if not figures_file.exists():
        pytest.fail(f"the run left no figures in {figures_file}")
    figures = json.loads(figures_file.read_text())
    print(
        f"{figures['trace']}: {figures['committed_instructions']} instructions and {figures['cond_branches']} "
        f"conditional branches committed, {figures['direction_per_kilobranch']:.2f} direction mispredictions "
        f"per 1000 conditional branches ({figures['conditional_per_kilobranch']:.2f} with BTB misses), "
        f"{figures['indirect_per_kilobranch']:.2f} target mispredictions per 1000 of the "
        f"{figures['indirect_branches']} indirect jumps and calls, training delay {figures['mean_training_delay']:.1f} blocks"
    )
    return figures


@pytest.mark.parametrize("case", CASES, ids=[f"{case[0]}-{case[2]}" for case in CASES])
def test_top_accuracy(top_build, case):  # noqa: F811
    program, cycles, seed = case
    figures_file = RUNS_DIR / case_name("accuracy", program, seed) / "figures.json"
    figures_file.unlink(missing_ok=True)
    run_case(top_build, "top_accuracy", "accuracy", program, cycles, seed, env={"TOP_FIGURES": str(figures_file)})
    if not figures_file.exists():
        pytest.fail(f"the run left no figures in {figures_file}")
    figures = json.loads(figures_file.read_text())
    print(
        f"{program}: {figures['committed_instructions']} instructions committed, "
        f"{figures['direction_mpki']:.2f} conditional direction mispredictions per 1000 instructions "
        f"({figures['conditional_mpki']:.2f} with BTB misses), "
        f"{figures['mean_blocks_in_flight']:.1f} blocks in flight on average"
    )


@pytest.mark.parametrize("case", TRACE_CASES, ids=[f"trace-{case[0]}-{case[1]}" for case in TRACE_CASES])
def test_top_trace(top_build, case):  # noqa: F811
    name, seed, cover = case
    trace = TRACE_DIR / f"{name}.trace.gz"
    if not trace.exists():
        pytest.fail(f"committed trace {trace} is missing")
    figures_file = RUNS_DIR / f"trace-{name}-{seed}.json"
    run_trace(top_build, f"trace-{name}-{seed}", trace, seed, "", figures_file, cover)


# Defined only for make accuracy-rtl, so that make test reports no empty case list as skipped
if RTL_CASES:

    @pytest.mark.parametrize("case", RTL_CASES, ids=[rtl_case_id(case) for case in RTL_CASES])
    def test_top_rtl_trace(top_build, case):  # noqa: F811
        name, ctrl = case
        figures_dir = Path(RTL_FIGURES) if RTL_FIGURES else RUNS_DIR
        figures_dir.mkdir(parents=True, exist_ok=True)
        trace = RTL_TRACE_DIR / f"{name}.trace.gz"
        run_name = rtl_case_id(case)
        run_trace(top_build, f"rtl-{run_name}", trace, 621, ctrl, figures_dir / f"{run_name}.json")


# Traces and PF_EN values chosen by make prefetch, as NAME:PF_EN
PREFETCH_RUNS = [tuple(run.split(":")) for run in os.environ.get("DBP_PREFETCH_RUNS", "").split(",") if run]
PREFETCH_INSTRUCTIONS = os.environ.get("DBP_PREFETCH_INSTRUCTIONS", "0")

if PREFETCH_RUNS:

    @pytest.mark.parametrize("case", PREFETCH_RUNS, ids=[f"{name}-pf{enable}" for name, enable in PREFETCH_RUNS])
    def test_top_prefetch_figure(top_build, case):  # noqa: F811
        name, enable = case
        figures_dir = Path(RTL_FIGURES) if RTL_FIGURES else RUNS_DIR
        figures_dir.mkdir(parents=True, exist_ok=True)
        figures_file = figures_dir / f"{name}-pf{enable}.json"
        figures_file.unlink(missing_ok=True)
        top_build.test(
            test_module="top_accuracy",
            hdl_toplevel=TOPLEVEL,
            hdl_toplevel_lang="verilog",
            testcase="prefetch_trace",
            seed=631,
            build_dir=BUILD_DIR,
            test_dir=RUNS_DIR / f"prefetch-{name}-pf{enable}",
            extra_env={
                "TOP_TRACE": str(RTL_TRACE_DIR / f"{name}.trace.gz"),
                "TOP_SEED": "631",
                "TOP_PF_EN": enable,
                "TOP_INSTRUCTIONS": PREFETCH_INSTRUCTIONS,
                "TOP_FIGURES": str(figures_file),
            },
            timescale=("1ns", "1ps"),
        )
        if not figures_file.exists():
            pytest.fail(f"the run left no figures in {figures_file}")
