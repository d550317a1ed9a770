#!/usr/bin/env python3
"""Conditional-branch accuracy of the design over short traces, against a gshare under the same delay,
and its indirect target accuracy with the ITP enabled and disabled."""

import argparse
import json
import multiprocessing
import os
import pickle
import subprocess
import sys
import time
from collections import Counter
from pathlib import Path
from types import SimpleNamespace

HERE = Path(__file__).resolve().parent
DV_DIR = HERE.parent
ROOT = DV_DIR.parent
for path in (HERE, DV_DIR):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

from frontend import INDIRECT, FrontEnd, Gshare, LoopTagePath, TagePath  # noqa: E402
from model.control import CTRL_ITP_EN, CTRL_LOOP_EN, CTRL_RESET  # noqa: E402
from programs import GCC, QEMU, TraceError  # noqa: E402
from run import LOOP_WORKLOADS, WITH_ITP, build_streams, change, reduction  # noqa: E402
from traces import LOOKAHEAD, read_trace, stream_prefix, write_trace  # noqa: E402

BUILD_ROOT = Path(os.environ.get("DBP_BUILD_ROOT", ROOT / "build"))
TEST_FILE = DV_DIR / "tests" / "test_top_accuracy.py"
MODELS = {"gshare": Gshare, "TAGE": TagePath, "TAGE+loop": LoopTagePath, "TAGE+ITP": TagePath}
DEFAULT_INSTRUCTIONS = 50000

# CTRL of the TAGE-path runs, of the loop predictor's runs and of the TAGE-path runs without the ITP
TAGE_CTRL = CTRL_RESET & ~CTRL_LOOP_EN
LOOP_CTRL = CTRL_RESET
ITP_OFF_CTRL = TAGE_CTRL & ~CTRL_ITP_EN


def log(message):
    print(message, flush=True)


def file_name(workload):
    return workload.replace("synthetic:", "")


# Short traces

def tool_versions():
    """First version line of the compiler and of the emulator, which shape the program traces."""
    versions = []
    for tool in (GCC, QEMU):
        try:
            result = subprocess.run([tool, "--version"], capture_output=True, text=True)
        except FileNotFoundError:
            raise TraceError(f"{tool} is not installed") from None
        versions.append(result.stdout.splitlines()[0] if result.stdout else tool)
    return versions


def make_traces(args, trace_dir, comments):
    cache_dir = args.build_dir / "streams"
    cache_dir.mkdir(parents=True, exist_ok=True)
    length = args.instructions + LOOKAHEAD
    options = SimpleNamespace(only=args.only, synthetic_length=length, seed=1)
    names = []
    for stream_path in build_streams(options, cache_dir):
        stream = pickle.loads(stream_path.read_bytes())
        if args.programs_only and stream.name.startswith("synthetic:"):
            continue
        if len(stream) < length:
            raise TraceError(f"{stream.name} runs only {len(stream)} instructions, fewer than {length}")
        path = trace_dir / f"{file_name(stream.name)}.trace.gz"
        if stream.name.startswith("synthetic:"):
            source = f"walked from dv/tests/cases/{file_name(stream.name)}.s with seed {options.seed}"
            notes = [comments[0], source]
        else:
            notes = comments
        write_trace(stream_prefix(stream, length), path, notes)
        log(f"  {path.name}: {length} instructions, {path.stat().st_size} bytes")
        names.append(stream.name)
    return names


# Design runs

def ctrl_text(ctrl):
    return "" if ctrl is None else f"{ctrl:#x}"


def figures_name(name, ctrl):
    """Figures file of one run, named after its case in test_top_accuracy.py."""
    return f"{file_name(name)}-reset.json" if ctrl is None else f"{file_name(name)}-ctrl{ctrl:02x}.json"


def run_design(args, trace_dir, figures_dir, runs):
    env = dict(os.environ)
    env["DBP_ACCURACY_TRACES"] = str(trace_dir)
    env["DBP_ACCURACY_RUNS"] = ",".join(f"{file_name(name)}:{ctrl_text(ctrl)}" for name, ctrl in runs)
    env["DBP_ACCURACY_FIGURES"] = str(figures_dir)
    command = [sys.executable, "-m", "pytest", "-v", "-p", "no:cacheprovider", str(TEST_FILE), "-k", "rtl_trace"]
    if args.jobs > 1:
        command += ["-n", str(args.jobs)]
    log(f"running {len(runs)} design runs on {args.jobs} workers: {' '.join(command[1:])}")
    return subprocess.run(command, cwd=ROOT, env=env).returncode


def indirect_count(trace, count):
    stream = stream_prefix(read_trace(trace), count)
    return sum(1 for kind in stream.kind if kind in INDIRECT)


# Model runs

def run_model(job):
    key, trace, model, delays, count = job
    stream = stream_prefix(read_trace(trace), count)
    front_end = FrontEnd(
        MODELS[model](), wrong_path=False, wrong_path_time=False, delays=delays, itp=model in WITH_ITP
    )
    return key, front_end.run(stream)


def per_kilo(misses, branches):
    return 1000.0 * misses / branches if branches else 0.0


def report_gshare(rows, tage_label, model_label):
    header = (
        f"{'workload':28} {'instr':>8} {'branches':>8} {'delay':>6} "
        f"{tage_label:>10} {'gshare':>8} {'reduction':>9}   {model_label:>11}"
    )
    log("")
    log("Conditional direction mispredictions per 1000 conditional branches over short traces")
    log(f"{tage_label} is the design. Gshare and {model_label} run on the model with the design's training delays,")
    log("whose mean in blocks is the delay column.")
    log(header)
    log("-" * len(header))

    def line(label, group, delay=""):
        instructions = sum(row["instructions"] for row in group)
        branches = sum(row["branches"] for row in group)
        design = per_kilo(sum(row["design"] for row in group), branches)
        gshare = per_kilo(sum(row["gshare"] for row in group), sum(row["gshare_branches"] for row in group))
        model = per_kilo(sum(row["model"] for row in group), sum(row["model_branches"] for row in group))
        log(
            f"{label:28} {instructions:8d} {branches:8d} {delay:>6} "
            f"{design:10.2f} {gshare:8.2f} {reduction(design, gshare):>9}   {model:11.2f}"
        )
        return design, gshare, model

    for row in rows:
        line(row["name"], [row], f"{row['delay']:.1f}")
    log("-" * len(header))
    programs = [row for row in rows if not row["name"].startswith("synthetic:")]
    synthetic = [row for row in rows if row["name"].startswith("synthetic:")]
    if programs:
        line("RISC-V programs", programs)
    if synthetic:
        line("synthetic streams", synthetic)
    return line("all workloads", rows)


def report_loop(rows):
    header = (
        f"{'workload':28} {'instr':>8} {'branches':>8} {'LOOP_EN=1':>10} {'LOOP_EN=0':>10} {'change':>8} "
        f"{'overrides':>9} {'saves':>6} {'wrong':>6}"
    )
    log("")
    log("Loop predictor on the design: conditional direction mispredictions per 1000 conditional branches")
    log(header)
    log("-" * len(header))
    totals = {"on": 0, "off": 0, "on_branches": 0, "off_branches": 0}
    for row in rows:
        on, off = row["on"], row["off"]
        rate_on = per_kilo(on["cond_direction_misses"], on["cond_branches"])
        rate_off = per_kilo(off["cond_direction_misses"], off["cond_branches"])
        log(
            f"{row['name']:28} {on['committed_instructions']:8d} {on['cond_branches']:8d} "
            f"{rate_on:10.2f} {rate_off:10.2f} {change(rate_on, rate_off):>8} "
            f"{on['loop_overrides']:9d} {on['loop_beats_tage']:6d} {on['loop_override_wrong']:6d}"
        )
        totals["on"] += on["cond_direction_misses"]
        totals["off"] += off["cond_direction_misses"]
        totals["on_branches"] += on["cond_branches"]
        totals["off_branches"] += off["cond_branches"]
    log("-" * len(header))
    rate_on = per_kilo(totals["on"], totals["on_branches"])
    rate_off = per_kilo(totals["off"], totals["off_branches"])
    log(f"{'nested-loop workloads':28} {'':8} {totals['on_branches']:8d} {rate_on:10.2f} {rate_off:10.2f} "
        f"{change(rate_on, rate_off):>8}")
    return rate_on, rate_off


def report_itp(rows):
    header = (
        f"{'workload':28} {'instr':>8} {'indirect':>8} {'ITP_EN=1':>9} {'ITP_EN=0':>9} {'reduction':>9} "
        f"{'provided':>8}   {'cond 1':>7} {'cond 0':>7}   {'model 1':>8} {'model 0':>8}"
    )
    log("")
    log("ITP on the design: indirect target mispredictions per 1000 indirect jumps and calls, LOOP_EN = 0")
    log("(every redirect of an indirect jump or call, BTB misses included; provided: blocks written with the ITP")
    log("target, wrong-path blocks included; cond: conditional direction mispredictions per 1000 conditional")
    log("branches; model: the TAGE path with and without the ITP at each run's training delays)")
    log(header)
    log("-" * len(header))
    totals = Counter()

    def add(group, misses, branches):
        totals[group] += misses
        totals[f"{group}_branches"] += branches
        return per_kilo(misses, branches)

    def rate(group):
        return per_kilo(totals[group], totals[f"{group}_branches"])

    for row in rows:
        on, off, model_on, model_off = row["on"], row["off"], row["model_on"], row["model_off"]
        log(
            f"{row['name']:28} {on['committed_instructions']:8d} {on['indirect_branches']:8d} "
            f"{add('on', on['indirect_target_misses'], on['indirect_branches']):9.2f} "
            f"{add('off', off['indirect_target_misses'], off['indirect_branches']):9.2f} "
            f"{reduction(rate_of(on), rate_of(off)):>9} {on['itp_provided']:8d}   "
            f"{on['direction_per_kilobranch']:7.2f} {off['direction_per_kilobranch']:7.2f}   "
            f"{add('model_on', model_misses(model_on), model_on['indirect_branches']):8.2f} "
            f"{add('model_off', model_misses(model_off), model_off['indirect_branches']):8.2f}"
        )
    log("-" * len(header))
    log(
        f"{'programs with indirect CFIs':28} {'':8} {totals['on_branches']:8d} {rate('on'):9.2f} {rate('off'):9.2f} "
        f"{reduction(rate('on'), rate('off')):>9} {'':8}   {'':7} {'':7}   "
        f"{rate('model_on'):8.2f} {rate('model_off'):8.2f}"
    )
    return rate("on"), rate("off"), rate("model_on"), rate("model_off")


def rate_of(figures):
    """Indirect target mispredictions per 1000 indirect jumps and calls of one design run."""
    return per_kilo(figures["indirect_target_misses"], figures["indirect_branches"])


def model_misses(stats):
    return stats["indirect_miss_target"] + stats["indirect_miss_btb"]


def main():
    parser = argparse.ArgumentParser(
        description=__doc__.splitlines()[0],
        epilog="Exits with 1 when a design run fails its checks and 2 when a trace cannot be made.",
    )
    parser.add_argument(
        "--instructions", type=int, default=DEFAULT_INSTRUCTIONS, help="instructions committed per trace"
    )
    parser.add_argument("--only", nargs="*", help="workload names to run")
    parser.add_argument("--jobs", type=int, default=2, help="design runs in parallel")
    parser.add_argument("--build-dir", type=Path, default=BUILD_ROOT / "accuracy-rtl")
    parser.add_argument(
        "--reset-enables",
        action="store_true",
        help="run each trace once with CTRL as after reset (loop predictor on) and write no register",
    )
    parser.add_argument(
        "--write-traces",
        type=Path,
        metavar="DIR",
        help="only write the short traces of the RISC-V programs into DIR",
    )
    args = parser.parse_args()
    started = time.time()

    # Write the short traces
    args.programs_only = args.write_traces is not None
    trace_dir = (args.write_traces or args.build_dir / "traces").resolve()
    command = "python3 dv/accuracy/rtl.py"
    if args.instructions != DEFAULT_INSTRUCTIONS:
        command += f" --instructions {args.instructions}"
    if args.write_traces:
        command += f" --write-traces {args.write_traces}"
    log(f"writing short traces of {args.instructions} + {LOOKAHEAD} instructions into {trace_dir}")
    try:
        comments = [f"made by {command}", *tool_versions()]
        workloads = make_traces(args, trace_dir, comments)
    except TraceError as error:
        log(f"accuracy-rtl: {error}")
        return 2
    if not workloads:
        log("accuracy-rtl: no workload selected")
        return 2
    if args.write_traces:
        return 0

    # Run the TAGE path on every trace, the loop predictor on the nested-loop workloads and the
    # TAGE path with the ITP disabled on the traces that hold indirect jumps or calls
    indirect = {}
    for name in workloads:
        count = indirect_count(trace_dir / f"{file_name(name)}.trace.gz", args.instructions)
        if count:
            indirect[name] = count
    log(f"indirect jumps and calls in {', '.join(f'{name} ({count})' for name, count in indirect.items()) or 'none'}")
    if args.reset_enables:
        tage_ctrl = None
        runs = [(name, tage_ctrl) for name in workloads]
    else:
        tage_ctrl = TAGE_CTRL
        runs = [(name, tage_ctrl) for name in workloads]
        runs += [(name, LOOP_CTRL) for name in workloads if name in LOOP_WORKLOADS]
        runs += [(name, ITP_OFF_CTRL) for name in indirect]
    figures_dir = (args.build_dir / "figures").resolve()
    figures_dir.mkdir(parents=True, exist_ok=True)
    for old in figures_dir.glob("*.json"):
        old.unlink()
    status = run_design(args, trace_dir, figures_dir, runs)
    figures = {}
    for name, ctrl in runs:
        path = figures_dir / figures_name(name, ctrl)
        if path.exists():
            figures[(name, ctrl)] = json.loads(path.read_text())
    missing = [
        f"{name} (CTRL {ctrl_text(ctrl) or 'as after reset'})" for name, ctrl in runs if (name, ctrl) not in figures
    ]
    if missing:
        log(f"design runs without figures: {', '.join(missing)}")

    # Run gshare and the model's path at each trace's training delays
    model = "TAGE+loop" if args.reset_enables else "TAGE"
    jobs = []
    for name in workloads:
        trace = str(trace_dir / f"{file_name(name)}.trace.gz")
        settings = [(tage_ctrl, predictor, predictor) for predictor in ("gshare", model)]
        if (name, ITP_OFF_CTRL) in figures:
            settings += [(tage_ctrl, "TAGE+ITP", "ITP on"), (ITP_OFF_CTRL, "TAGE", "ITP off")]
        for setting, predictor, label in settings:
            run = figures.get((name, setting))
            if run is None:
                continue
            delays = {int(blocks): count for blocks, count in run["training_delays"].items()}
            jobs.append(((name, label), trace, predictor, delays, run["committed_instructions"]))
    log(f"running {len(jobs)} model runs over the same committed instructions")
    results = {}
    with multiprocessing.Pool(max(1, min(args.jobs, len(jobs)))) as pool:
        for key, stats in pool.imap_unordered(run_model, jobs):
            results[key] = stats
            log(
                f"  {key[0]:28} {key[1]:9} {stats['cond_miss_direction']} of {stats['cond_branches']} "
                f"direction and {stats['indirect_miss_target'] + stats['indirect_miss_btb']} of "
                f"{stats['indirect_branches']} indirect target mispredictions"
            )

    rows = []
    for name in workloads:
        run = figures.get((name, tage_ctrl))
        if run is None:
            continue
        gshare = results[(name, "gshare")]
        reference = results[(name, model)]
        rows.append(
            {
                "name": name,
                "instructions": run["committed_instructions"],
                "branches": run["cond_branches"],
                "delay": run["mean_training_delay"],
                "design": run["cond_direction_misses"],
                "gshare_branches": gshare["cond_branches"],
                "gshare": gshare["cond_miss_direction"],
                "model_branches": reference["cond_branches"],
                "model": reference["cond_miss_direction"],
            }
        )
    if rows:
        label = "TAGE+loop" if args.reset_enables else "TAGE"
        design, gshare, model_rate = report_gshare(rows, f"RTL {label}", f"model {label}")
        log("")
        log(
            f"{label} path on the RTL vs gshare: {design:.2f} against {gshare:.2f} conditional direction "
            f"mispredictions per 1000 conditional branches ({reduction(design, gshare)} fewer) over short traces, "
            f"{reduction(model_rate, gshare)} fewer for the model's {label} path in the same harness"
        )
    loop_rows = [
        {"name": name, "on": figures[(name, LOOP_CTRL)], "off": figures[(name, TAGE_CTRL)]}
        for name in workloads
        if (name, LOOP_CTRL) in figures and (name, TAGE_CTRL) in figures
    ]
    if loop_rows:
        rate_on, rate_off = report_loop(loop_rows)
        log("")
        log(
            f"loop predictor on the RTL: {rate_off:.2f} to {rate_on:.2f} conditional direction mispredictions "
            f"per 1000 conditional branches over the nested-loop workloads ({change(rate_on, rate_off)})"
        )
    elif args.reset_enables:
        log("")
        log("loop predictor on the RTL: not measured, because --reset-enables writes no CTRL")
    itp_rows = [
        {
            "name": name,
            "on": figures[(name, tage_ctrl)],
            "off": figures[(name, ITP_OFF_CTRL)],
            "model_on": results[(name, "ITP on")],
            "model_off": results[(name, "ITP off")],
        }
        for name in workloads
        if (name, tage_ctrl) in figures and (name, ITP_OFF_CTRL) in figures
    ]
    if itp_rows:
        design_on, design_off, model_on, model_off = report_itp(itp_rows)
        log("")
        log(
            f"ITP on the RTL: {design_off:.2f} to {design_on:.2f} indirect target mispredictions per 1000 indirect "
            f"jumps and calls over short traces ({reduction(design_on, design_off)} fewer), ITP_EN 0 against 1; "
            f"{model_off:.2f} to {model_on:.2f} ({reduction(model_on, model_off)} fewer) for the model in the "
            "same harness"
        )
    elif args.reset_enables:
        log("")
        log("ITP on the RTL: not measured, because --reset-enables writes no CTRL")
    log(f"accuracy-rtl took {time.time() - started:.0f} s")
    return 0 if status == 0 and not missing else 1


if __name__ == "__main__":
    sys.exit(main())
