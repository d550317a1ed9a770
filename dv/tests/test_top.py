# Top-level tests on Verilator

import fcntl
import hashlib
import os
import subprocess
import sys
from pathlib import Path

import cocotb
import cocotb_tools.runner
import pytest
from cocotb_tools.runner import get_runner
from simbuild import build_root, coverage_args

ROOT = Path(__file__).resolve().parents[2]
BUILD_ROOT = build_root(ROOT)
TOP_DIR = Path(__file__).resolve().parent / "top"
BUILD_DIR = BUILD_ROOT / "vtop"
RUNS_DIR = BUILD_DIR / "runs"
SIM_LIST = ROOT / "dv" / "sim.f"
WRAPPER = ROOT / "dv" / "tb" / "dbp_tb.sv"
TOPLEVEL = "dbp_tb"

# Lint has its own target, so warnings do not stop the simulation build.
# Unique X values let +verilator+rand+reset+2 start every flop and memory
# from random contents. The bench reaches the design through the wrapper's
# ports only, so nothing else is made visible to VPI. Splitting the C++ at
# 20,000 statements instead of 3,000 gives a fifth of the code. With -O1 the
# build takes about half a minute, and -O2 would double that to save about
# a quarter of the run time, which comes out even on eight cores.
BUILD_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--no-public-flat-rw",
    "-O3",
    "--output-split",
    "20000",
    "-CFLAGS",
    "-O1",
] + coverage_args()

for path in (TOP_DIR, ROOT / "dv"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

RANDOM_INIT = ["+verilator+rand+reset+2", "+verilator+seed+305"]

# CTRL of cases whose rounds rely on an indirect jump that takes the BTB's last
# target, written during the sweep after reset: the ITP off, the rest as after reset
ITP_OFF = "0x2f"
CASE_CTRL = {
    "directed-alloc_fail-212": ITP_OFF,
    "counters_model-alloc_fail-708": ITP_OFF,
    "useful_reset-useful_reset-905": ITP_OFF,
}

# Cases whose returns must all take the right target once the label's block has committed
CASE_RETURNS = {
    "directed-kind_alias-220": "again",
}

# Test, program, cycles, seed, plusargs and cover points the run must hit
CASES = [
    ("stream", "random:11", 25000, 101, [], []),
    ("stream", "random:12", 25000, 102, [], []),
    ("stream", "random:13", 25000, 103, [], []),
    ("stream", "random:14", 25000, 104, [], []),
    ("stream", "random:25", 15000, 305, RANDOM_INIT, []),
    ("directed", "tight_loop", 6000, 201, [], []),
    ("directed", "nested_loops", 12000, 202, [], ["redirect_kind_cond"]),
    ("directed", "recursion", 12000, 203, [], ["redirect_kind_ret", "redirect_kind_call", "ras_return_btb_target", "ras_overflow"]),
    ("directed", "triples", 12000, 204, [], ["two_history_bits", "tage_beats_base"]),
    ("directed", "periodic", 12000, 205, [], ["redirect_not_taken"]),
    ("directed", "straddle", 8000, 206, [], ["straddle_start"]),
    ("directed", "alias", 8000, 207, [], ["redirect_split_end", "redirect_kind_none", "btb_invalidate"]),
    ("directed", "indirect", 10000, 208, [], ["redirect_kind_ijump", "redirect_kind_pop_push", "btb_hit_rewrite"]),
    ("directed", "two_slots", 8000, 209, [], ["cut_block", "slot1_taken", "btb_alloc_victim"]),
    ("directed", "buffer_gap", 12000, 210, [], ["btb_buffer_gap_decides", "long_stall"]),
    ("directed", "fold_zero", 6000, 211, [], ["fold_zero_at_one_width", "tage_provider_tagged"]),
    ("directed", "alloc_fail", 20000, 212, [], ["tage_alloc_fail"]),
    ("directed", "same_row", 8000, 213, [], ["redirect_meets_commit_row", "tage_read_meets_write"]),
    (
        "directed",
        "return_stack",
        12000,
        214,
        [],
        ["ras_wrong_path_push", "ras_wrong_path_undone", "ras_long_call", "ras_pop_push", "ras_checked_nonempty"],
    ),
    ("directed", "long_loops", 12000, 215, [], ["loop_override", "loop_beats_tage"]),
    (
        "directed",
        "loop_noisy",
        12000,
        216,
        [],
        ["loop_override", "loop_beats_tage", "loop_wrong_path_undone", "loop_restore_applies_outcome"],
    ),
    (
        "directed",
        "itp_calls",
        10000,
        217,
        [],
        ["ras_return_after_icall", "redirect_kind_icall", "ras_wrong_path_push", "ras_checked_nonempty"],
    ),
    ("directed", "itp_dispatch", 8000, 218, [], ["itp_provided_ijump", "itp_provider_t5"]),
    ("directed", "return_alias", 6000, 219, [], ["redirect_kind_mismatch", "redirect_kind_ret"]),
    (
        "directed",
        "kind_alias",
        8000,
        220,
        [],
        ["redirect_kind_mismatch", "redirect_kind_ret", "ras_path_checked_nonempty", "exact_return_checked"],
    ),
    ("illegal", "random:21", 15000, 301, [], []),
    ("queue_full", "tight_loop", 10000, 302, [], ["redirect_waits_for_commit"]),
    ("queue_full", "random:22", 15000, 306, [], []),
    ("queue_full", "recursion", 12000, 307, [], ["redirect_queue_full_deep_stack"]),
    ("queue_full", "itp_switch", 24000, 308, [], ["redirect_queue_full_indirect"]),
    ("back_to_back", "random:23", 15000, 303, [], []),
    ("back_to_back", "itp_fptr", 12000, 309, [], ["redirect_back_to_back_indirect"]),
    ("reset_traffic", "random:24", 16000, 304, [], []),
    ("targets", "tight_loop", 4000, 401, [], []),
    ("targets", "random:26", 10000, 402, [], []),
    ("targets", "itp_dispatch", 6000, 403, [], ["itp_override"]),
    ("register_port", "tight_loop", 0, 501, [], []),
    ("enables", "random:31", 16000, 601, [], []),
    ("enables", "random:32", 16000, 602, [], []),
    ("enables", "random:33", 16000, 603, [], []),
    ("enables", "loop_noisy", 12000, 604, [], ["loop_override_masked"]),
    ("enables", "return_stack", 12000, 605, [], ["ras_top_masked"]),
    ("table_flush", "random:34", 9000, 701, [], []),
    ("table_flush", "random:35", 9000, 702, [], []),
    ("table_flush", "nested_loops", 9000, 703, [], []),
    (
        "table_flush",
        "itp_dispatch",
        9000,
        704,
        [],
        ["flush_indirect_in_flight", "flush_indirect_live", "flush_commit_untrained_indirect"],
    ),
]


# Cases that time a single event against the blocks in flight, where fetch
# keeps its own backpressure and does not wait for its cache misses. The
# cache still raises and checks every demand miss.
CASE_MEMORY = {
    "counters_model-alloc_fail-708": "no_stall",
    "useful_reset-useful_reset-905": "no_stall",
    "slot_events-alloc_fail_two_slots-906": "no_stall",
    "useful_reset-itp_useful_reset-1208": "no_stall",
    "meetings-random51-1101": "no_stall",
}


def case_name(test, program, seed, suffix=""):
    """Test id of a top-level case, which also names its run folder."""
    return f"{test}-{program.replace(':', '')}-{seed}{suffix}"


def case_id(case):
    test, program, _, seed, plusargs, _ = case
    return case_name(test, program, seed, "-randinit" if plusargs else "")


def list_sources(file_list, seen=None):
    """Every file a Verilator file list names, nested lists included."""
    seen = seen if seen is not None else []
    for raw in file_list.read_text().splitlines():
        line = raw.split("//", 1)[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            list_sources(ROOT / line[3:].strip(), seen)
        elif not line.startswith(("-", "+")):
            seen.append(ROOT / line)
    return seen


def build_stamp():
    """Hash of the tool versions, options and every source file."""
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True, check=True).stdout
    digest = hashlib.sha256(" ".join(BUILD_ARGS + [version, cocotb.__version__]).encode())
    for path in list_sources(SIM_LIST) + [WRAPPER]:
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    return digest.hexdigest()


@pytest.fixture(scope="session")
def top_build():
    """Build the simulator once, whichever worker gets here first."""
    if not SIM_LIST.exists():
        pytest.fail(f"simulation file list {SIM_LIST} is missing")
    BUILD_DIR.mkdir(parents=True, exist_ok=True)
    runner = get_runner("verilator")

    # The other workers wait on the lock, so the C++ compile may use every core
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = os.cpu_count() or 1
    with open(BUILD_DIR / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp = build_stamp()
        stamp_file = BUILD_DIR / "build.stamp"
        binary = BUILD_DIR / TOPLEVEL
        if not (binary.exists() and stamp_file.exists() and stamp_file.read_text() == stamp):
            runner.build(
                sources=[WRAPPER],
                build_args=["-f", str(SIM_LIST)] + BUILD_ARGS,
                hdl_toplevel=TOPLEVEL,
                build_dir=BUILD_DIR,
                cwd=ROOT,
                timescale=("1ns", "1ps"),
            )
            stamp_file.write_text(stamp)
    return runner


def run_case(runner, module, test, program, cycles, seed, suffix="", plusargs=(), cover=(), env=None):
    """Run one cocotb test of the top level in the run folder named by its test id."""
    name = case_name(test, program, seed, suffix)
    runner.test(
        test_module=module,
        hdl_toplevel=TOPLEVEL,
        hdl_toplevel_lang="verilog",
        testcase=test,
        seed=seed,
        build_dir=BUILD_DIR,
        test_dir=RUNS_DIR / name,
        plusargs=list(plusargs),
        extra_env={
            "TOP_PROGRAM": program,
            "TOP_CYCLES": str(cycles),
            "TOP_SEED": str(seed),
            "TOP_REQUIRE": ",".join(cover),
            "TOP_START_CTRL": CASE_CTRL.get(name, ""),
            "TOP_MEMORY": CASE_MEMORY.get(name, ""),
            "TOP_EXACT_RETURNS": CASE_RETURNS.get(name, ""),
            **(env or {}),
        },
        timescale=("1ns", "1ps"),
    )


@pytest.mark.parametrize("case", CASES, ids=[case_id(case) for case in CASES])
def test_top(top_build, case):
    test, program, cycles, seed, plusargs, cover = case
    suffix = "-randinit" if plusargs else ""

    # Every case checks the return stack after its redirects against the true path
    cover = [*cover, "ras_path_checked"]
    run_case(top_build, "top_cases", test, program, cycles, seed, suffix, plusargs, cover)
