# Register and reset tests of the top level

import re

import pytest

from test_top import BUILD_DIR, ROOT, TOPLEVEL, top_build  # noqa: F401

# The import of test_top puts the cocotb modules on the path
import top_regs  # noqa: E402

HEADER = ROOT / "include" / "dbp_regs.h"

# Module, test, program, cycles, seed, counters that must count
CASES = [
    ("top_regs", "register_reset", "tight_loop", 0, 701, []),
    ("top_regs", "register_access", "random:31", 0, 702, []),
    ("top_regs", "register_decode", "tight_loop", 0, 703, []),
    ("top_regs", "error_capture", "random:32", 3000, 704, []),
    ("top_regs", "counter_control", "random:33", 12000, 705, []),
    ("top_regs", "counters_model", "random:34", 15000, 706, ["LOOP_OVERRIDES", "RAS_UNDERFLOWS"]),
    ("top_regs", "counters_model", "alloc_fail", 15000, 708, ["TAGE_ALLOC_FAILS"]),
    ("top_regs", "flush_status", "random:35", 6000, 707, []),
    ("top_reset", "reset_first_access", "random:36", 12000, 801, []),
    ("top_reset", "reset_in_sweep", "random:37", 4000, 802, []),
]


def case_id(case):
    _, test, program, _, seed, _ = case
    return f"{test}-{program.replace(':', '')}-{seed}"


@pytest.mark.parametrize("case", CASES, ids=[case_id(case) for case in CASES])
def test_top_regs(top_build, case):  # noqa: F811
    module, test, program, cycles, seed, counted = case
    top_build.test(
        test_module=module,
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase=test,
        seed=seed,
        build_dir=BUILD_DIR,
        test_dir=BUILD_DIR / "runs" / case_id(case),
        extra_env={
            "TOP_PROGRAM": program,
            "TOP_CYCLES": str(cycles),
            "TOP_SEED": str(seed),
            "TOP_COUNTED": ",".join(counted),
        },
        timescale=("1ns", "1ps"),
    )


def test_register_header():
    """The C header gives the map of the interface specification."""
    defines = {}
    for name, value in re.findall(r"^#define\s+(DBP_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\s*$", HEADER.read_text(), re.M):
        defines[name] = int(value, 0)
    expected = {
        "DBP_ID_OFFSET": top_regs.ID,
        "DBP_CTRL_OFFSET": top_regs.CTRL,
        "DBP_CMD_OFFSET": top_regs.CMD,
        "DBP_STATUS_OFFSET": top_regs.STATUS,
        "DBP_ERR_OFFSET": top_regs.ERR,
        "DBP_CNT_BASE": top_regs.COUNTER_BASE,
        "DBP_CNT_STRIDE": 8,
        "DBP_ID_VALUE": top_regs.ID_VALUE,
        "DBP_CTRL_RESET": top_regs.CTRL_ENABLES,
        "DBP_STATUS_RESET": top_regs.STATUS_BUSY,
        "DBP_CTRL_FREEZE_SHIFT": 8,
        "DBP_CMD_FLUSH_SHIFT": 0,
        "DBP_CMD_CLEAR_SHIFT": 1,
        "DBP_STATUS_BUSY_SHIFT": 0,
        "DBP_STATUS_RUNNING_SHIFT": 1,
        "DBP_ERR_REDIRECT_SHIFT": 0,
        "DBP_ERR_COMMIT_SHIFT": 1,
        "DBP_ERR_REDIRECT_IDX_SHIFT": top_regs.ERR_REDIRECT_SHIFT,
        "DBP_ERR_COMMIT_IDX_SHIFT": top_regs.ERR_COMMIT_SHIFT,
        "DBP_CNT_COUNT": len(top_regs.COUNTER_NAMES),
    }
    for part, shift in (("UBTB", 0), ("TAGE", 1), ("LOOP", 2), ("RAS", 3)):
        expected[f"DBP_CTRL_{part}_EN_SHIFT"] = shift
    for name, n in top_regs.COUNTERS.items():
        if not name.startswith("REDIRECTS"):
            expected[f"DBP_CNT_{name}"] = n
    wrong = {name: (defines.get(name), value) for name, value in expected.items() if defines.get(name) != value}
    print(f"{len(expected)} header values compared")
    assert not wrong, f"header (seen, specified): {wrong}"
