#!/usr/bin/env python3
"""Conditional-branch accuracy of the TAGE path against a gshare, and indirect targets with and without the ITP.

With --loop, the TAGE path with and without the loop predictor on the nested-loop workloads.
With --useful, the useful counters and allocations of TAGE and the ITP over time.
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
from model.history import ITP_TABLES, TAGE_TABLES  # noqa: E402
from programs import CFLAGS, TraceError, program_sources, program_stream, require_tools  # noqa: E402
from synthetic import CASES, synthetic_stream  # noqa: E402

PROGRAM_DIR = DV_DIR / "tests" / "cases" / "programs"
CASE_DIR = DV_DIR / "tests" / "cases"
BUILD_ROOT = Path(os.environ.get("DBP_BUILD_ROOT", ROOT / "build"))
TARGET_REDUCTION = 0.25
PREDICTORS = {"TAGE": TagePath, "gshare": Gshare, "TAGE+ITP": TagePath}
LOOP_PREDICTORS = {"TAGE": TagePath, "TAGE+loop": LoopTagePath}
USEFUL_PREDICTORS = {"TAGE+ITP": TagePath}
PREDICTOR_CLASSES = {**PREDICTORS, **LOOP_PREDICTORS}
WITH_ITP = ("TAGE+ITP",)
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
    stream_path, predictor, depth, wrong_path, limit, sample_every = job
    stream = pickle.loads(Path(stream_path).read_bytes())
    started = time.time()
    front_end = FrontEnd(
        PREDICTOR_CLASSES[predictor](),
        depth=depth,
        wrong_path=wrong_path,
        itp=predictor in WITH_ITP,
        sample_every=sample_every,
    )
    stats = front_end.run(stream, limit)
    if isinstance(front_end.direction, TagePath):
        for name, value in front_end.direction.tage.events.items():
            stats[f"tage_{name}"] = value
    if isinstance(front_end.direction, LoopTagePath):
        for name, value in front_end.direction.loop.events.items():
            stats[f"loop_{name}"] = value
    if front_end.itp is not None:
        for name, value in front_end.itp.events.items():
            stats[f"itp_{name}"] = value
    return stream.name, predictor, dict(stats), front_end.samples, time.time() - started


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


def indirect_figures(results, names, predictor):
    """Indirect CFIs and their target mispredictions per thousand, in a slot and with BTB misses."""
    branches = target = everything = 0
    for name in names:
        stats = results[(name, predictor)]
        branches += stats.get("indirect_branches", 0)
        target += stats.get("indirect_miss_target", 0)
        everything += stats.get("indirect_miss_target", 0) + stats.get("indirect_miss_btb", 0)
    return branches, mpki(target, branches), mpki(everything, branches)


def report_indirect(results):
    """Indirect target mispredictions with the ITP off and on, and the conditional figures of both."""
    names = sorted({name for name, _ in results}, key=lambda name: (name.startswith("synthetic"), name))
    header = (
        f"{'workload':28} {'instr':>9} {'indirect':>8} "
        f"{'BTB tgt':>8} {'ITP tgt':>8} {'reduction':>9}   "
        f"{'BTB all':>8} {'ITP all':>8} {'reduction':>9}   "
        f"{'cond off':>8} {'cond on':>8} {'change':>7}"
    )

    def line(label, group):
        off = indirect_figures(results, group, "TAGE")
        on = indirect_figures(results, group, "TAGE+ITP")
        cond = aggregate(results, group, ("TAGE", "TAGE+ITP"))
        log(
            f"{label:28} {cond['TAGE'][0]:9d} {off[0]:8d} "
            f"{off[1]:8.2f} {on[1]:8.2f} {reduction(on[1], off[1]):>9}   "
            f"{off[2]:8.2f} {on[2]:8.2f} {reduction(on[2], off[2]):>9}   "
            f"{cond['TAGE'][1]:8.2f} {cond['TAGE+ITP'][1]:8.2f} {change(cond['TAGE+ITP'][1], cond['TAGE'][1]):>7}"
        )
        return off, on, cond

    log("")
    log(
        "Indirect target mispredictions per 1000 indirect jumps and calls, with the BTB target alone (ITP off) "
        "and with the ITP"
    )
    log("(tgt: in an indirect slot, all: with BTB misses; cond: conditional direction mispredictions per 1000")
    log("instructions of the TAGE path with the ITP off and on)")
    log(header)
    log("-" * len(header))
    indirect = [name for name in names if results[(name, "TAGE")].get("indirect_branches", 0)]
    for name in indirect:
        line(name, [name])
    log("-" * len(header))
    if indirect:
        line("with indirect CFIs", indirect)
    overall = line("all workloads", names)
    without = [name for name in names if name not in indirect]
    if without:
        log(f"no indirect jump or call in {', '.join(without)}")

    # Training activity of the ITP
    log("")
    log("ITP trainings, allocations and failed allocations per 1000 indirect jumps and calls, and useful-bit resets")
    log(f"{'workload':28} {'trainings':>9} {'allocations':>11} {'failed':>8} {'resets':>8}")
    for name in indirect:
        stats = results[(name, "TAGE+ITP")]
        branches = stats.get("indirect_branches", 0)
        log(
            f"{name:28} {mpki(stats.get('itp_train', 0), branches):9.1f} "
            f"{mpki(stats.get('itp_alloc', 0), branches):11.2f} "
            f"{mpki(stats.get('itp_alloc_fail', 0), branches):8.2f} "
            f"{stats.get('itp_useful_reset', 0):8d}"
        )
    return overall


def report_useful(results, samples, sample_every):
    """Useful counters and bits over time and allocations per table, TAGE and ITP together."""
    names = sorted({name for name, _ in results}, key=lambda name: (name.startswith("synthetic"), name))
    tables = [f"T{table}" for table in range(1, TAGE_TABLES + 1)] + [f"I{table}" for table in range(1, ITP_TABLES + 1)]
    header = f"{'workload':28} {'commits':>8} " + " ".join(f"{table:>5}" for table in tables)
    log("")
    log(
        f"Share of nonzero TAGE useful counters (T1 to T6) and of set ITP useful bits (I1 to I5) in percent, "
        f"every {sample_every} commits"
    )
    log(header)
    log("-" * len(header))
    for name in names:
        for commits, shares in samples[(name, "TAGE+ITP")]:
            log(f"{name:28} {commits:8d} " + " ".join(f"{100 * share:5.1f}" for share in shares))

    # Mean share over every sample of every workload
    every = [shares for name in names for _, shares in samples[(name, "TAGE+ITP")]]
    log("-" * len(header))
    if every:
        means = [sum(shares[table] for shares in every) / len(every) for table in range(len(tables))]
        label = f"mean of {len(every)} samples"
        log(f"{label:28} {'':8} " + " ".join(f"{100 * mean:5.1f}" for mean in means))

    # Allocations per table
    header = (
        f"{'workload':28} {'instr':>9} "
        + " ".join(f"{table:>6}" for table in tables[:TAGE_TABLES])
        + f" {'fail':>6} {'resets':>6}   "
        + " ".join(f"{table:>6}" for table in tables[TAGE_TABLES:])
        + f" {'fail':>6} {'resets':>6}"
    )
    log("")
    log("Allocations per table and failed allocations per 1000 instructions, and useful-counter and useful-bit resets")
    log(header)
    log("-" * len(header))

    def line(label, group):
        instructions = sum(results[(name, "TAGE+ITP")].get("instructions", 0) for name in group)

        def total(event):
            return sum(results[(name, "TAGE+ITP")].get(event, 0) for name in group)

        tage = [mpki(total(f"tage_alloc_t{table}"), instructions) for table in range(1, TAGE_TABLES + 1)]
        itp = [mpki(total(f"itp_alloc_t{table}"), instructions) for table in range(1, ITP_TABLES + 1)]
        log(
            f"{label:28} {instructions:9d} "
            + " ".join(f"{rate:6.2f}" for rate in tage)
            + f" {mpki(total('tage_alloc_fail'), instructions):6.2f} {total('tage_useful_reset'):6d}   "
            + " ".join(f"{rate:6.2f}" for rate in itp)
            + f" {mpki(total('itp_alloc_fail'), instructions):6.2f} {total('itp_useful_reset'):6d}"
        )

    for name in names:
        line(name, [name])
    log("-" * len(header))
    line("all workloads", names)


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
    parser.add_argument("--build-dir", type=Path, default=BUILD_ROOT / "acc" / "accuracy")
    parser.add_argument(
        "--loop",
        action="store_true",
        help="compare the TAGE path with and without the loop predictor on the nested-loop workloads "
        f"({', '.join(LOOP_WORKLOADS)} unless --only names others); sets no target",
    )
    parser.add_argument(
        "--useful",
        action="store_true",
        help="sample the useful counters of TAGE and the useful bits of the ITP and count allocations per table, "
        "on the TAGE path with the ITP; sets no target",
    )
    parser.add_argument("--sample-every", type=int, default=20000, help="commits between samples of --useful")
    args = parser.parse_args()
    if args.loop and args.useful:
        parser.error("--loop and --useful run apart")
    if args.loop and not args.only:
        args.only = list(LOOP_WORKLOADS)
    predictors = LOOP_PREDICTORS if args.loop else USEFUL_PREDICTORS if args.useful else PREDICTORS
    sample_every = args.sample_every if args.useful else None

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
        (str(path), predictor, args.depth, args.wrong_path, args.limit, sample_every)
        for path in streams
        for predictor in predictors
    ]
    log(
        f"running {len(jobs)} front-end simulations on {args.jobs} processes, depth {args.depth} blocks, "
        f"wrong-path lookups {'on' if args.wrong_path else 'off'}"
    )
    results = {}
    samples = {}
    with multiprocessing.Pool(min(args.jobs, len(jobs))) as pool:
        for name, predictor, stats, taken, seconds in pool.imap_unordered(run_one, jobs):
            results[(name, predictor)] = stats
            samples[(name, predictor)] = taken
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

    if args.useful:
        report_useful(results, samples, args.sample_every)
        log(f"useful study took {time.time() - started:.0f} s")
        return 0

    overall = report(results)
    off, on, cond = report_indirect(results)
    tage, gshare = overall["TAGE"][1], overall["gshare"][1]
    achieved = (gshare - tage) / gshare if gshare else 0.0
    met = achieved >= TARGET_REDUCTION
    misses = {
        predictor: sum(stats.get("cond_miss_direction", 0) for (_, name), stats in results.items() if name == predictor)
        for predictor in ("TAGE", "TAGE+ITP")
    }
    log("")
    log(
        f"ITP: {off[1]:.2f} to {on[1]:.2f} indirect target mispredictions per 1000 indirect jumps and calls over "
        f"all workloads ({reduction(on[1], off[1])} fewer), {off[2]:.2f} to {on[2]:.2f} with BTB misses; "
        f"{misses['TAGE']} conditional direction mispredictions of the TAGE path with the ITP off and "
        f"{misses['TAGE+ITP']} with it on ({cond['TAGE'][1]:.2f} and {cond['TAGE+ITP'][1]:.2f} per 1000 instructions)"
    )
    log(
        f"target: at least {100 * TARGET_REDUCTION:.0f}% fewer conditional direction mispredictions "
        f"for TAGE over all workloads; measured {100 * achieved:.1f}%: {'met' if met else 'MISSED'}"
    )
    log(f"accuracy study took {time.time() - started:.0f} s")
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
