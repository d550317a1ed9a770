#!/usr/bin/env python3
"""Demand misses and fetch stall cycles of the design with the instruction prefetcher off and on."""

import argparse
import json
import os
import pickle
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV_DIR = HERE.parent
ROOT = DV_DIR.parent
for path in (HERE, DV_DIR):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from programs import CFLAGS, TraceError, program_stream, require_tools  # noqa: E402
from run import source_key  # noqa: E402
from traces import LOOKAHEAD, stream_prefix, write_trace  # noqa: E402

PROGRAM_DIR = DV_DIR / "tests" / "cases" / "programs"
LARGE_DIR = PROGRAM_DIR / "large"
TEST_FILE = DV_DIR / "tests" / "test_top_accuracy.py"
BUILD_ROOT = Path(os.environ.get("DBP_BUILD_ROOT", ROOT / "build"))
DEFAULT_INSTRUCTIONS = 120000


def log(message):
    print(message, flush=True)


def make_traces(args, trace_dir):
    """Compile and trace each large program once, then cut it to the run length."""
    require_tools()
    support = [PROGRAM_DIR / "start.S", PROGRAM_DIR / "runtime.c"]
    sources = sorted(LARGE_DIR.glob("*.c"))
    if args.only:
        sources = [source for source in sources if source.stem in args.only]
    cache_dir = args.build_dir / "streams"
    cache_dir.mkdir(parents=True, exist_ok=True)
    length = args.instructions + LOOKAHEAD
    names = []
    for source in sources:
        key = source_key([*support, PROGRAM_DIR / "common.h", LARGE_DIR / "bank.h", source], " ".join(CFLAGS))
        cached = cache_dir / f"{source.stem}-{key}.pickle"
        if cached.exists():
            stream = pickle.loads(cached.read_bytes())
        else:
            log(f"tracing {source.name} under QEMU user mode")
            stream = program_stream(source, support, cache_dir / "elf")
            cached.write_bytes(pickle.dumps(stream))
        if len(stream) < length:
            raise TraceError(f"{source.stem} runs only {len(stream)} instructions, fewer than {length}")
        executed = dict(zip(stream.pc[:length], stream.size[:length]))
        code = sum(2 * size for size in executed.values())
        path = trace_dir / f"{source.stem}.trace.gz"
        write_trace(stream_prefix(stream, length), path, [f"made by make prefetch from {source.name}"])
        log(f"  {path.name}: {length} instructions, {code // 1024} KiB of code executed")
        names.append(source.stem)
    return names


def run_design(args, trace_dir, figures_dir, names):
    env = dict(os.environ)
    env["DBP_ACCURACY_TRACES"] = str(trace_dir)
    env["DBP_ACCURACY_FIGURES"] = str(figures_dir)
    env["DBP_PREFETCH_RUNS"] = ",".join(f"{name}:{enable}" for name in names for enable in (0, 1))
    env["DBP_PREFETCH_INSTRUCTIONS"] = str(args.instructions)
    command = [sys.executable, "-m", "pytest", "-v", "-p", "no:cacheprovider", str(TEST_FILE), "-k", "prefetch_figure"]
    if args.jobs > 1:
        command += ["-n", str(args.jobs)]
    log(f"running {2 * len(names)} design runs on {args.jobs} workers: {' '.join(command[1:])}")
    return subprocess.run(command, cwd=ROOT, env=env).returncode


def per_kilo(count, instructions):
    return 1000.0 * count / instructions if instructions else 0.0


def report(names, figures):
    header = (
        f"{'program':16} {'PF_EN':>5} {'instr':>8} {'cycles':>8} {'IPC':>5} "
        f"{'misses/ki':>9} {'stalls/ki':>9} {'prefetches':>10} {'useful':>7}"
    )
    log("")
    log("Demand misses and fetch stall cycles per 1000 committed instructions")
    log(header)
    log("-" * len(header))
    for name in names:
        for enable in (0, 1):
            run = figures.get((name, enable))
            if run is None:
                log(f"{name:16} {enable:>5} {'no figures':>8}")
                continue
            instructions = run["committed_instructions"]
            log(
                f"{name:16} {enable:>5} {instructions:8d} {run['cycles']:8d} "
                f"{instructions / run['cycles'] if run['cycles'] else 0.0:5.2f} "
                f"{per_kilo(run['demand_misses'], instructions):9.2f} "
                f"{per_kilo(run['fetch_stall_cycles'], instructions):9.1f} "
                f"{run['prefetch_requests']:10d} {run['prefetch_refills']:7d}"
            )
    settings = {run["memory_settings"] for run in figures.values()}
    for line in sorted(settings):
        log(f"models: {line}")


def main():
    parser = argparse.ArgumentParser(
        description=__doc__.splitlines()[0],
        epilog="Exits with 1 when a design run fails its checks and 2 when a trace cannot be made.",
    )
    parser.add_argument("--instructions", type=int, default=DEFAULT_INSTRUCTIONS, help="instructions committed per run")
    parser.add_argument("--only", nargs="*", help="program names to run")
    parser.add_argument("--jobs", type=int, default=4, help="design runs in parallel")
    parser.add_argument("--build-dir", type=Path, default=BUILD_ROOT / "prefetch")
    args = parser.parse_args()
    started = time.time()

    # Trace the programs
    trace_dir = (args.build_dir / "traces").resolve()
    trace_dir.mkdir(parents=True, exist_ok=True)
    log(f"writing traces of {args.instructions} + {LOOKAHEAD} instructions into {trace_dir}")
    try:
        names = make_traces(args, trace_dir)
    except TraceError as error:
        log(f"prefetch: {error}")
        return 2
    if not names:
        log("prefetch: no program selected")
        return 2

    # Run each trace with PF_EN clear and set
    figures_dir = (args.build_dir / "figures").resolve()
    figures_dir.mkdir(parents=True, exist_ok=True)
    for old in figures_dir.glob("*.json"):
        old.unlink()
    status = run_design(args, trace_dir, figures_dir, names)
    figures = {}
    for name in names:
        for enable in (0, 1):
            path = figures_dir / f"{name}-pf{enable}.json"
            if path.exists():
                figures[(name, enable)] = json.loads(path.read_text())
    report(names, figures)
    log(f"prefetch took {time.time() - started:.0f} s")
    return 0 if status == 0 and len(figures) == 2 * len(names) else 1


if __name__ == "__main__":
    sys.exit(main())
