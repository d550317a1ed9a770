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
import threading
import time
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


def run_row(row, limit, keep):
    """Apply one mutant to its own copy, check it builds and run its test."""
    tree = copy_tree(WORK / row["id"])
    try:
        return judge(tree, row, limit)
    finally:
        if not keep:
            shutil.rmtree(tree, ignore_errors=True)


def judge(tree, row, limit):
    try:
        line = apply_mutant(tree, row["file"], int(row["line"]), row["old"], row["new"])
    except LineGone as error:
        return "line gone", 0.0, str(error)
    ok, messages = check_build(tree, row["file"])
    if not ok:
        return "no build", 0.0, "; ".join(messages[:3])
    status, seconds = run_test(tree, row["test"], limit, WORK / f"{row['id']}.log")
    outcome = {
        "pass": "survived",
        "fail": "killed",
        "timeout": "timed out",
        "no build": "no build",
        "no tests": "no tests",
    }[status]
    note = f"line {line}" + (", watchdog expired" if status == "timeout" else "")
    return outcome, seconds, note


def run_all(rows, jobs, factor, keep):
    """Run the baselines and the rows on jobs threads.

    Every baseline runs in one copy of the unchanged tree, so each simulator
    is built once there and the compiler cache holds its objects for the
    rows. A row starts as soon as its own test's baseline has passed, and the
    rows of the longest tests go first. Returns the row results in table
    order and the baselines.
    """
    uses = {}
    for row in rows:
        uses[row["test"]] = uses.get(row["test"], 0) + 1
    waiting = sorted(uses, key=lambda test: (-uses[test], test))
    base = {}
    ready = []
    results = {}
    errors = []
    running = [0]
    state = threading.Condition()
    tree = copy_tree(WORK / "base")

    def one_baseline(test):
        number = sorted(uses).index(test)
        print(f"baseline {test}: running", flush=True)
        status, seconds = run_test(tree, test, None, WORK / f"base{number}.log")
        print(f"baseline {test}: {status} in {seconds:.0f} s", flush=True)
        return status, seconds

    def one_row(row, limit):
        outcome, seconds, note = run_row(row, limit, keep)
        print(f"{row['id']} {row['file']}:{row['line']} {row['kind']} {row['fault']}: "
              f"{outcome} ({seconds:.0f} s, {note})", flush=True)
        return outcome, seconds, note

    def next_task():
        """Baselines first, then the ready row with the longest baseline, None when all is done."""
        with state:
            while True:
                broken = any(status != "pass" for status, _ in base.values())
                if errors:
                    return None
                if waiting:
                    running[0] += 1
                    return ("baseline", waiting.pop(0))
                if ready and not broken:
                    running[0] += 1
                    ready.sort(key=lambda item: (-base[item[1]["test"]][1], item[0]))
                    return ("row",) + ready.pop(0)
                if running[0] == 0 or broken:
                    return None
                state.wait()

    def worker():
        while True:
            task = next_task()
            if task is None:
                return
            try:
                if task[0] == "baseline":
                    test = task[1]
                    outcome = one_baseline(test)
                    with state:
                        base[test] = outcome
                        if outcome[0] == "pass":
                            limit = factor * outcome[1] + 60
                            ready.extend((index, row, limit) for index, row in enumerate(rows)
                                         if row["test"] == test)
                else:
                    _, index, row, limit = task
                    outcome = one_row(row, limit)
                    with state:
                        results[index] = (row,) + outcome
            except Exception as error:
                with state:
                    errors.append(error)
                raise
            finally:
                with state:
                    running[0] -= 1
                    state.notify_all()

    threads = [threading.Thread(target=worker) for _ in range(jobs)]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    if errors:
        raise errors[0]
    if not keep:
        shutil.rmtree(tree, ignore_errors=True)
    if all(status == "pass" for status, _ in base.values()) and len(results) != len(rows):
        raise RuntimeError(f"{len(results)} of {len(rows)} rows ran")
    return [results[index] for index in sorted(results)], base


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
    results, base = run_all(rows, args.jobs, args.watchdog_factor, args.keep)
    broken = [test for test, (status, _) in sorted(base.items()) if status != "pass"]
    if broken:
        print("the unchanged design fails " + ", ".join(broken) + ", so no mutant can be judged")
        return 1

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
