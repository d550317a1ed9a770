"""One Verilator build per test session, shared by parallel workers."""

import fcntl
import hashlib
import os
import subprocess
from pathlib import Path

import cocotb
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
