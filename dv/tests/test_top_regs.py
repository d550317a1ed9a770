# Register and reset tests of the top level

import re
import shutil
import subprocess

import pytest

from test_top import ROOT, case_name, run_case, top_build  # noqa: F401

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
    ("top_regs", "counters_model", "itp_switch", 15000, 709, ["REDIRECTS7", "ITP_PROVIDED", "ITP_ALLOCS"]),
    ("top_regs", "flush_status", "random:35", 6000, 707, []),
    ("top_reset", "reset_first_access", "random:36", 12000, 801, []),
    ("top_reset", "reset_in_sweep", "random:37", 4000, 802, []),
]


@pytest.mark.parametrize(
    "case", CASES, ids=[case_name(test, program, seed) for _, test, program, _, seed, _ in CASES]
)
def test_top_regs(top_build, case):  # noqa: F811
    module, test, program, cycles, seed, counted = case
    run_case(top_build, module, test, program, cycles, seed, env={"TOP_COUNTED": ",".join(counted)})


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
        "DBP_CTRL_RESET": top_regs.CTRL_RESET,
        "DBP_STATUS_RESET": top_regs.STATUS_BUSY,
        "DBP_CTRL_PF_EN_SHIFT": 5,
        "DBP_CTRL_FREEZE_SHIFT": 8,
        "DBP_CMD_FLUSH_SHIFT": 0,
        "DBP_CMD_CLEAR_SHIFT": 1,
        "DBP_STATUS_BUSY_SHIFT": 0,
        "DBP_STATUS_RUNNING_SHIFT": 1,
        "DBP_ERR_REDIRECT_SHIFT": 0,
        "DBP_ERR_COMMIT_SHIFT": 1,
        "DBP_ERR_FILL_SHIFT": 2,
        "DBP_ERR_REDIRECT_IDX_SHIFT": top_regs.ERR_REDIRECT_SHIFT,
        "DBP_ERR_COMMIT_IDX_SHIFT": top_regs.ERR_COMMIT_SHIFT,
        "DBP_ERR_FILL_ID_SHIFT": top_regs.ERR_FILL_SHIFT,
        "DBP_CNT_COUNT": len(top_regs.COUNTER_NAMES),
    }
    for part, shift in (("UBTB", 0), ("TAGE", 1), ("LOOP", 2), ("RAS", 3), ("ITP", 4)):
        expected[f"DBP_CTRL_{part}_EN_SHIFT"] = shift
    for name, n in top_regs.COUNTERS.items():
        if not name.startswith("REDIRECTS"):
            expected[f"DBP_CNT_{name}"] = n
    wrong = {name: (defines.get(name), value) for name, value in expected.items() if defines.get(name) != value}
    print(f"{len(expected)} header values compared")
    assert not wrong, f"header (seen, specified): {wrong}"


def test_register_header_redirect_counters(tmp_path):
    """DBP_CNT_REDIRECTS gives counter 19 for kind 7 and n = k + 2 below, as the compiler evaluates it."""
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to evaluate the header's macros"
    source = tmp_path / "redirects.c"
    source.write_text(
        '#include <stdio.h>\n#include "dbp_regs.h"\n'
        "int main(void) {\n"
        "  for (unsigned kind = DBP_KIND_NONE; kind <= DBP_KIND_ICALL; kind++)\n"
        '    printf("%u %u %#x\\n", kind, DBP_CNT_REDIRECTS(kind), DBP_CNT_LO(DBP_CNT_REDIRECTS(kind)));\n'
        '  printf("last %#x\\n", DBP_CNT_HI(DBP_CNT_COUNT - 1));\n'
        "  return 0;\n}\n"
    )
    binary = tmp_path / "redirects"
    subprocess.run([compiler, "-std=c99", "-Wall", "-Werror", "-I", str(HEADER.parent), "-o", str(binary), str(source)], check=True)
    lines = subprocess.run([str(binary)], capture_output=True, text=True, check=True).stdout.splitlines()
    print("\n".join(lines))
    seen = {int(kind): int(n) for kind, n, _ in (line.split() for line in lines[:-1])}
    assert seen == {kind: top_regs.COUNTERS[f"REDIRECTS{kind}"] for kind in range(8)}
    assert seen[7] == 19 and 9 not in seen.values()
    assert lines[-1] == f"last {top_regs.LAST_ADDRESS:#x}"


def test_register_map_of_model():
    """The reference model counts the counters in the order of the register map."""
    from model.control import COUNTER_NAMES, CTRL_RESET

    assert tuple(COUNTER_NAMES) == top_regs.COUNTER_NAMES
    assert CTRL_RESET == top_regs.CTRL_RESET
    assert max(top_regs.MAPPED) == top_regs.LAST_ADDRESS
    assert top_regs.CTRL_ENABLES == 0x1F and top_regs.CTRL_RESET == 0x3F
    assert top_regs.LAST_ADDRESS == 0x14C and top_regs.COUNTERS["FILL_PROTOCOL_ERRORS"] == 33
