"""One Verilator build per test session, shared by parallel workers."""

import fcntl
import hashlib
import os
import subprocess
import sys
from pathlib import Path

import cocotb
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

PACKAGE_CONFIG = Path(__file__).resolve().parents[1] / "coverage" / "package.vlt"


def coverage_enabled():
    return os.environ.get("DBP_COVERAGE") == "1"


def coverage_args():
    """Line and branch points only, so toggle and expression counts stay out of the figures."""
    return ["--coverage-line", str(PACKAGE_CONFIG)] if coverage_enabled() else []


def build_root(root):
    """Builds with coverage go to their own folder, so they never replace the plain ones."""
    default = root / "build" / "cov" if coverage_enabled() else root / "build"
    return Path(os.environ.get("DBP_BUILD_ROOT", default))


def build_once(build_dir, sources, toplevel, build_args, timescale=("1ns", "1ps")):
    """Build unless the stamp of sources, options and tool versions matches.

    The first worker to take the lock builds, the others wait and reuse it.
    """
    build_dir.mkdir(parents=True, exist_ok=True)
    build_args = list(build_args) + coverage_args()
    runner = get_runner("verilator")
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True, check=True).stdout
    digest = hashlib.sha256(" ".join(list(build_args) + [toplevel, version, cocotb.__version__]).encode())
    for path in sources:
        digest.update(str(path).encode())
        digest.update(path.read_bytes())
    stamp = digest.hexdigest()
    with open(build_dir / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        stamp_file = build_dir / "build.stamp"
        if not (stamp_file.exists() and stamp_file.read_text() == stamp and (build_dir / toplevel).exists()):
            print(f"building {toplevel} from {len(sources)} files in {build_dir}")
            runner.build(
                sources=sources,
                hdl_toplevel=toplevel,
                build_dir=build_dir,
                build_args=build_args,
                timescale=timescale,
            )
            stamp_file.write_text(stamp)
        else:
            print(f"reusing the build of {toplevel} in {build_dir}")
    return runner


def run_unit_test(runner, build_dir, test_dir, toplevel, module, name, seed, paths, plusargs=()):
    """Run one test of a unit testbench, which must run once and pass."""
    # The simulator finds the test module through this process's path
    for path in paths:
        if str(path) not in sys.path:
            sys.path.insert(0, str(path))
    print(f"running {name}, seed {seed}")
    results = runner.test(
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        test_module=module,
        test_filter=f"^{module}\\.{name}$",
        build_dir=build_dir,
        test_dir=test_dir,
        results_xml=str(test_dir / "results.xml"),
        seed=seed,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs],
    )
    tests, failed = get_results(results)
    assert tests == 1, f"{tests} tests ran for {name}"
    assert failed == 0, f"{name} failed"
