#!/usr/bin/env python3
"""Conditional-branch accuracy of the TAGE path against a gshare.

With --loop, the TAGE path with and without the loop predictor on the nested-loop workloads.
"""

import argparse
import hashlib
import multiprocessing
import os
import pickle
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV_DIR = HERE.parent
ROOT = DV_DIR.parent
for path in (HERE, DV_DIR):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from frontend import FrontEnd, Gshare, LoopTagePath, TagePath  # noqa: E402
from programs import CFLAGS, TraceError, program_sources, program_stream, require_tools  # noqa: E402
from synthetic import CASES, synthetic_stream  # noqa: E402

PROGRAM_DIR = DV_DIR / "tests" / "cases" / "programs"
CASE_DIR = DV_DIR / "tests" / "cases"
TARGET_REDUCTION = 0.25
PREDICTORS = {"TAGE": TagePath, "gshare": Gshare}
LOOP_PREDICTORS = {"TAGE": TagePath, "TAGE+loop": LoopTagePath}
PREDICTOR_CLASSES = {**PREDICTORS, **LOOP_PREDICTORS}
LOOP_WORKLOADS = ("loops", "matrix", "synthetic:acc_nested_loops")


def log(message):
    print(message, flush=True)


# Streams, cached by the hash of their sources

def source_key(paths, extra):
    digest = hashlib.sha256(extra.encode())
    for path in paths:
        digest.update(path.read_bytes())
    return digest.hexdigest()[:16]


def build_streams(args, cache_dir):
    require_tools()
    support, sources = program_sources(PROGRAM_DIR)
    if not sources:
        raise TraceError(f"no programs in {PROGRAM_DIR}")
    work = []
    for source in sources:
        if args.only and source.stem not in args.only:
            continue
        key = source_key([*support, PROGRAM_DIR / "common.h", source], " ".join(CFLAGS))
        path = cache_dir / f"{source.stem}-{key}.pickle"
        if not path.exists():
            started = time.time()
            log(f"tracing {source.name} under QEMU user mode")
            stream = program_stream(source, support, cache_dir / "elf")
            path.write_bytes(pickle.dumps(stream))
            log(f"  {len(stream)} instructions in {time.time() - started:.1f} s")
        work.append(path)
    for case in CASES:
        name = f"synthetic:{case}"
        if args.only and name not in args.only and case not in args.only:
            continue
        key = source_key([CASE_DIR / f"{case}.s"], f"{args.synthetic_length}:{args.seed}")
        path = cache_dir / f"{case}-{key}.pickle"
        if not path.exists():
            log(f"walking {case} for {args.synthetic_length} instructions")
            stream, depth = synthetic_stream(case, args.synthetic_length, args.seed)
            path.write_bytes(pickle.dumps(stream))
            log(f"  deepest call level {depth}")
        work.append(path)
    return work


# One stream under one predictor

def run_one(job):
    stream_path, predictor, depth, wrong_path, limit = job
    stream = pickle.loads(Path(stream_path).read_bytes())
    started = time.time()
    front_end = FrontEnd(PREDICTOR_CLASSES[predictor](), depth=depth, wrong_path=wrong_path)
    stats = front_end.run(stream, limit)
    if isinstance(front_end.direction, TagePath):
        for name, value in front_end.direction.tage.events.items():
            stats[f"tage_{name}"] = value
    if isinstance(front_end.direction, LoopTagePath):
        for name, value in front_end.direction.loop.events.items():
            stats[f"loop_{name}"] = value
    return stream.name, predictor, dict(stats), time.time() - started


def mpki(count, instructions):
    return 1000.0 * count / instructions if instructions else 0.0


def aggregate(results, names, predictors=PREDICTORS):
    """Mispredictions per thousand instructions over a group of workloads."""
    figures = {}
    for predictor in predictors:
        instructions = direction = everything = 0
        for name in names:
            stats = results[(name, predictor)]
            instructions += stats.get("instructions", 0)
            direction += stats.get("cond_miss_direction", 0)
            everything += stats.get("cond_miss_direction", 0) + stats.get("cond_miss_btb", 0)
        figures[predictor] = (instructions, mpki(direction, instructions), mpki(everything, instructions))
    return figures


def report(results):
    """Per-workload and group figures, conditional mispredictions per thousand instructions."""
    names = sorted({name for name, _ in results}, key=lambda name: (name.startswith("synthetic"), name))
    header = (
        f"{'workload':28} {'instr':>9} {'cond':>8} "
        f"{'TAGE dir':>9} {'gshare dir':>10} {'reduction':>9}   "
        f"{'TAGE all':>9} {'gshare all':>10} {'reduction':>9}"
    )

    def line(label, figures, branches=""):
        tage = figures["TAGE"]
        gshare = figures["gshare"]
        log(
            f"{label:28} {tage[0]:9d} {branches:>8} "
            f"{tage[1]:9.2f} {gshare[1]:10.2f} {reduction(tage[1], gshare[1]):>9}   "
            f"{tage[2]:9.2f} {gshare[2]:10.2f} {reduction(tage[2], gshare[2]):>9}"
        )

    log("")
    log("Conditional mispredictions per 1000 instructions (dir: branches in a BTB slot, all: with BTB misses)")
    log(header)
    log("-" * len(header))
    for name in names:
        line(name, aggregate(results, [name]), str(results[(name, "TAGE")].get("cond_branches", 0)))
    log("-" * len(header))
    programs = [name for name in names if not name.startswith("synthetic")]
    synthetic = [name for name in names if name.startswith("synthetic")]
    if programs:
        line("RISC-V programs", aggregate(results, programs))
    if synthetic:
        line("synthetic streams", aggregate(results, synthetic))
    overall = aggregate(results, names)
    line("all workloads", overall)

    # Training activity of the tagged tables
    log("")
    log("TAGE allocations and failed allocations per 1000 instructions, and useful-counter resets")
    log(f"{'workload':28} {'allocations':>11} {'failed':>8} {'resets':>8}")
    for name in names:
        stats = results[(name, "TAGE")]
        instructions = stats.get("instructions", 0)
        log(
            f"{name:28} {mpki(stats.get('tage_alloc', 0), instructions):11.2f} "
            f"{mpki(stats.get('tage_alloc_fail', 0), instructions):8.2f} "
            f"{stats.get('tage_useful_reset', 0):8d}"
        )
    return overall


def report_loop(results):
    """TAGE path with and without the loop predictor, per workload and over the group."""
    names = sorted({name for name, _ in results}, key=lambda name: (name.startswith("synthetic"), name))
    header = (
        f"{'workload':28} {'instr':>9} {'cond':>8} "
        f"{'TAGE dir':>9} {'+loop dir':>9} {'change':>8}   "
        f"{'TAGE all':>9} {'+loop all':>9} {'change':>8}"
    )

    def line(label, figures, branches=""):
        tage = figures["TAGE"]
        loop = figures["TAGE+loop"]
        log(
            f"{label:28} {tage[0]:9d} {branches:>8} "
            f"{tage[1]:9.2f} {loop[1]:9.2f} {change(loop[1], tage[1]):>8}   "
            f"{tage[2]:9.2f} {loop[2]:9.2f} {change(loop[2], tage[2]):>8}"
        )

    log("")
    log("Conditional mispredictions per 1000 instructions (dir: branches in a BTB slot, all: with BTB misses)")
    log(header)
    log("-" * len(header))
    for name in names:
        line(name, aggregate(results, [name], LOOP_PREDICTORS), str(results[(name, "TAGE")].get("cond_branches", 0)))
    log("-" * len(header))
    overall = aggregate(results, names, LOOP_PREDICTORS)
    line("nested-loop workloads", overall)

    # Activity of the loop predictor
    log("")
    log("Loop predictor events per workload")
    events = ("alloc", "alloc_fail", "trip_change", "override_saves", "override_wrong", "too_long", "restore")
    log(f"{'workload':28} " + " ".join(f"{event:>14}" for event in events))
    for name in names:
        stats = results[(name, "TAGE+loop")]
        log(f"{name:28} " + " ".join(f"{stats.get('loop_' + event, 0):14d}" for event in events))
    return overall


def change(new, old):
    if old == 0:
        return "n/a"
    return f"{100.0 * (new - old) / old:+.1f}%"


def reduction(tage, gshare):
    if gshare == 0:
        return "n/a"
    return f"{100.0 * (gshare - tage) / gshare:.1f}%"


def main():
    parser = argparse.ArgumentParser(
        description=__doc__.splitlines()[0],
        epilog="Exits with 1 when the target is missed and 2 when a workload cannot be built or traced.",
    )
    parser.add_argument("--depth", type=int, default=20, help="blocks predicted ahead of resolution")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--only", nargs="*", help="workload names to run")
    parser.add_argument("--limit", type=int, help="instructions per workload")
    parser.add_argument("--synthetic-length", type=int, default=200000)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument(
        "--wrong-path",
        action="store_true",
        help="also predict the blocks on each wrong path (slower, same figures: they change no table)",
    )
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build" / "acc" / "accuracy")
    parser.add_argument(
        "--loop",
        action="store_true",
        help="compare the TAGE path with and without the loop predictor on the nested-loop workloads "
        f"({', '.join(LOOP_WORKLOADS)} unless --only names others); sets no target",
    )
    args = parser.parse_args()
    if args.loop and not args.only:
        args.only = list(LOOP_WORKLOADS)
    predictors = LOOP_PREDICTORS if args.loop else PREDICTORS

    started = time.time()
    cache_dir = args.build_dir
    cache_dir.mkdir(parents=True, exist_ok=True)
    try:
        streams = build_streams(args, cache_dir)
    except TraceError as error:
        log(f"accuracy: {error}")
        return 2
    if not streams:
        log("accuracy: no workload selected")
        return 2

    jobs = [
        (str(path), predictor, args.depth, args.wrong_path, args.limit)
        for path in streams
        for predictor in predictors
    ]
    log(
        f"running {len(jobs)} front-end simulations on {args.jobs} processes, depth {args.depth} blocks, "
        f"wrong-path lookups {'on' if args.wrong_path else 'off'}"
    )
    results = {}
    with multiprocessing.Pool(min(args.jobs, len(jobs))) as pool:
        for name, predictor, stats, seconds in pool.imap_unordered(run_one, jobs):
            results[(name, predictor)] = stats
            log(
                f"  {name:28} {predictor:9} {stats.get('instructions', 0):9d} instructions, "
                f"{stats.get('redirects', 0)} redirects, {seconds:.1f} s"
            )

    missing = [name for name in args.only or [] if not any(key[0] in (name, f"synthetic:{name}") for key in results)]
    if missing:
        log(f"accuracy: no workload named {', '.join(missing)}")
        return 2

    if args.loop:
        overall = report_loop(results)
        tage, loop = overall["TAGE"][1], overall["TAGE+loop"][1]
        log("")
        log(
            f"loop predictor: {tage:.2f} to {loop:.2f} conditional direction mispredictions per 1000 "
            f"instructions over the nested-loop workloads ({change(loop, tage)})"
        )
        log(f"loop study took {time.time() - started:.0f} s")
        return 0

    overall = report(results)
    tage, gshare = overall["TAGE"][1], overall["gshare"][1]
    achieved = (gshare - tage) / gshare if gshare else 0.0
    met = achieved >= TARGET_REDUCTION
    log("")
    log(
        f"target: at least {100 * TARGET_REDUCTION:.0f}% fewer conditional direction mispredictions "
        f"for TAGE over all workloads; measured {100 * achieved:.1f}%: {'met' if met else 'MISSED'}"
    )
    log(f"accuracy study took {time.time() - started:.0f} s")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
