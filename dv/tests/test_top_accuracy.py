# Conditional-branch accuracy of the design on nested loops

import json

import pytest

from test_top import BUILD_DIR, TOPLEVEL, top_build  # noqa: F401

# Program, cycles, seed
CASES = [
    ("acc_nested_loops", 24000, 601),
]


@pytest.mark.parametrize("case", CASES, ids=[f"{case[0]}-{case[2]}" for case in CASES])
def test_top_accuracy(top_build, case):  # noqa: F811
    program, cycles, seed = case
    run_dir = BUILD_DIR / "runs" / f"accuracy-{program}-{seed}"
    figures_file = run_dir / "figures.json"
    figures_file.unlink(missing_ok=True)
    top_build.test(
        test_module="top_accuracy",
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase="accuracy",
        seed=seed,
        build_dir=BUILD_DIR,
        test_dir=run_dir,
        extra_env={
            "TOP_PROGRAM": program,
            "TOP_CYCLES": str(cycles),
            "TOP_SEED": str(seed),
            "TOP_FIGURES": str(figures_file),
        },
        timescale=("1ns", "1ps"),
    )
    if not figures_file.exists():
        pytest.fail(f"the run left no figures in {figures_file}")
    figures = json.loads(figures_file.read_text())
    print(
        f"{program}: {figures['committed_instructions']} instructions committed, "
        f"{figures['direction_mpki']:.2f} conditional direction mispredictions per 1000 instructions "
        f"({figures['conditional_mpki']:.2f} with BTB misses), "
        f"{figures['mean_blocks_in_flight']:.1f} blocks in flight on average"
    )
