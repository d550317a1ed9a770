#!/usr/bin/env python3
"""Run every mutant of the table against its test and report the survivors."""

import argparse
import csv
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from workspace import ROOT, LineGone, apply_mutant, check_build, copy_tree

TABLE = Path(__file__).resolve().parent / "mutants.csv"
WORK = ROOT / "build" / "mutants"
MAX_WAIVERS = 2

# A simulator build that failed inside the test, as opposed to a failing check
BUILD_FAILURE = re.compile(
    r"%Error: Exiting due to|\.(cpp|h):\d+:\d+: error:|\*\*\* \[[^\]]*(verilated|V\w+)\.mk:"
)


def test_command(test):
    """Command for a test field: a pytest node id or file, else a make target."""
    if "::" in test or test.endswith(".py") or test.startswith("dv/"):
        return [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", *shlex.split(test)]
    return ["make", "--no-print-directory", *shlex.split(test)]


def run_test(tree, test, limit, log_path):
    """Run the test in tree under a wall-clock watchdog. Returns (status, seconds)."""
    start = time.monotonic()
    with log_path.open("w") as log:
        process = subprocess.Popen(
            test_command(test), cwd=tree, stdout=log, stderr=subprocess.STDOUT,
            stdin=subprocess.DEVNULL, start_new_session=True,
        )
        try:
            returncode = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            # Stop the simulator too, which runs in the test's own process group
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout", time.monotonic() - start
    seconds = time.monotonic() - start
    if returncode == 0:
        return "pass", seconds
    text = log_path.read_text(errors="replace")
    if returncode == 5:
        return "no tests", seconds
    if BUILD_FAILURE.search(text) and "Assertion failed" not in text:
        return "no build", seconds
    return "fail", seconds


def baseline(tests, jobs, keep):
    """Run each test on the unchanged design, to size the watchdog."""
    results = {}

    def one(numbered):
        number, test = numbered
        tree = copy_tree(WORK / f"base{number}")
        print(f"baseline {test}: running", flush=True)
        status, seconds = run_test(tree, test, None, WORK / f"base{number}.log")
        print(f"baseline {test}: {status} in {seconds:.0f} s", flush=True)
        if not keep:
            shutil.rmtree(tree, ignore_errors=True)
        return test, status, seconds

    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for test, status, seconds in pool.map(one, enumerate(sorted(tests))):
            results[test] = (status, seconds)
    return results


def run_row(row, limits, keep):
    """Apply one mutant to its own copy, check it builds and run its test."""
    tree = copy_tree(WORK / row["id"])
    try:
        return judge(tree, row, limits)
    finally:
        if not keep:
            shutil.rmtree(tree, ignore_errors=True)


def judge(tree, row, limits):
    try:
        line = apply_mutant(tree, row["file"], int(row["line"]), row["old"], row["new"])
    except LineGone as error:
        return "line gone", 0.0, str(error)
    ok, messages = check_build(tree, row["file"])
    if not ok:
        return "no build", 0.0, "; ".join(messages[:3])
    status, seconds = run_test(tree, row["test"], limits[row["test"]], WORK / f"{row['id']}.log")
    outcome = {
        "pass": "survived",
        "fail": "killed",
        "timeout": "timed out",
        "no build": "no build",
        "no tests": "no tests",
    }[status]
    note = f"line {line}" + (", watchdog expired" if status == "timeout" else "")
    return outcome, seconds, note


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--ids", help="comma-separated row ids to run, all rows if absent")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--keep", action="store_true", help="keep each mutant's copy of the tree")
    parser.add_argument("--watchdog-factor", type=float, default=4.0,
                        help="a run may take this many times its baseline, plus one minute")
    args = parser.parse_args()

    if not args.table.exists():
        print(f"mutant table {args.table} is missing")
        return 1
    with args.table.open(newline="") as stream:
        rows = list(csv.DictReader(stream))
    if args.ids:
        wanted = set(args.ids.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    if not rows:
        print("no mutants to run")
        return 1
    waived = [row for row in rows if row.get("waiver", "").strip()]
    if len(waived) > MAX_WAIVERS:
        print(f"{len(waived)} mutants are waived, at most {MAX_WAIVERS} may be")
        return 1

    WORK.mkdir(parents=True, exist_ok=True)
    print(f"{len(rows)} mutants, {args.jobs} at a time, work in {WORK}", flush=True)
    base = baseline({row["test"] for row in rows}, args.jobs, args.keep)
    broken = [test for test, (status, _) in base.items() if status != "pass"]
    if broken:
        print("the unchanged design fails " + ", ".join(broken) + ", so no mutant can be judged")
        return 1
    limits = {test: args.watchdog_factor * seconds + 60 for test, (_, seconds) in base.items()}

    def one(row):
        outcome, seconds, note = run_row(row, limits, args.keep)
        print(f"{row['id']} {row['file']}:{row['line']} {row['kind']} {row['fault']}: "
              f"{outcome} ({seconds:.0f} s, {note})", flush=True)
        return row, outcome, seconds, note

    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = list(pool.map(one, rows))

    report = WORK / "results.csv"
    with report.open("w", newline="") as stream:
        writer = csv.writer(stream, lineterminator="\n")
        writer.writerow(["id", "file", "line", "kind", "fault", "test", "outcome", "seconds", "note", "waiver"])
        for row, outcome, seconds, note in results:
            writer.writerow([row["id"], row["file"], row["line"], row["kind"], row["fault"], row["test"],
                             outcome, f"{seconds:.0f}", note, row.get("waiver", "")])

    counts = {}
    for _, outcome, _, _ in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    print("summary: " + ", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))
    print(f"results in {report}")

    failed = False
    for row, outcome, _, _ in results:
        waiver = row.get("waiver", "").strip()
        if outcome == "survived" and waiver:
            print(f"{row['id']} survives, waived: {waiver}")
        elif outcome == "survived":
            print(f"{row['id']} survives {row['test']}")
            failed = True
        elif outcome in ("no build", "line gone"):
            print(f"{row['id']} cannot be judged ({outcome}) and must leave the table")
            failed = True
        elif outcome == "timed out":
            print(f"{row['id']}: the wall-clock watchdog stopped {row['test']}, which is no kill")
            failed = True
        elif outcome == "no tests":
            print(f"{row['id']}: {row['test']} collected no test")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
