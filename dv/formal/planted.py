#!/usr/bin/env python3
"""Planted faults

Applies each deliberate fault of planted.csv to its own copy of the tree and
runs the proof or the top-level simulation that the row names. A row passes
when its expected assertion fires. The product never carries these faults.
"""

import argparse
import csv
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
sys.path.insert(0, str(HERE))

from run import list_jobs, run_job  # noqa: E402
from workspace import LineGone, apply_mutant, copy_tree  # noqa: E402

TABLE = HERE / "planted.csv"
SIM_PREFIX = "sim "


def run_proof(tree, job_name, timeout):
    """Status and failed assertions of one proof in the copy."""
    jobs = [job for job in list_jobs(tree, faults=True) if job[0] == job_name]
    if not jobs:
        return "NO PROOF", []
    _, status, _, failed = run_job(jobs[0], tree / "build" / "formal", timeout)
    return status, failed


def run_simulation(tree, case, timeout):
    """Status and failed assertions of one top-level run in the copy."""
    log_path = tree / "build" / "formal_sim.log"
    log_path.parent.mkdir(parents=True, exist_ok=True)
    with open(log_path, "w") as log:
        try:
            result = subprocess.run(
                ["make", "-C", str(tree), "formal-sim", f"FORMAL_SIM_CASES={case}"],
                stdout=log,
                stderr=subprocess.STDOUT,
                timeout=timeout,
            )
        except subprocess.TimeoutExpired:
            return "TIMEOUT", []
    failed = []
    for checks in (tree / "build" / "formal" / "sim").glob("*/failed_checks.txt"):
        failed += checks.read_text().split()
    return ("PASS" if result.returncode == 0 else "FAIL"), failed


def run_row(row, build_dir, timeout):
    """Apply one fault to a fresh copy and say whether its assertion fired."""
    tree = copy_tree(build_dir / row["id"])
    try:
        apply_mutant(tree, row["file"], 0, row["old"], row["new"])
    except LineGone as error:
        return row, "LINE GONE", [], str(error)
    if row["run"].startswith(SIM_PREFIX):
        status, failed = run_simulation(tree, row["run"][len(SIM_PREFIX):], timeout)
    else:
        status, failed = run_proof(tree, row["run"], timeout)
    fired = [check for check in failed if check.split(".")[-1] == row["check"]]
    verdict = "FIRED" if fired else "MISSED"
    return row, verdict, failed, status


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "formal" / "planted")
    parser.add_argument("--jobs", type=int, default=2, help="rows run at once")
    parser.add_argument("--timeout", type=float, default=600.0, help="seconds per row")
    parser.add_argument("ids", nargs="*", help="run only these rows")
    args = parser.parse_args()

    with open(TABLE, newline="") as table:
        rows = list(csv.DictReader(table))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if not rows:
        print("planted: no rows to run")
        return 1

    start = time.monotonic()
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = []
        for row in rows:
            print(f"planted: start {row['id']} ({row['property']}, {row['run']})", flush=True)
            futures.append(pool.submit(run_row, row, args.build.resolve(), args.timeout))
        for future in as_completed(futures):
            row, verdict, failed, status = future.result()
            results.append((row, verdict, failed, status))
            print(f"planted: {row['id']} {verdict}: expected {row['check']}, run {status}", flush=True)

    print(f"planted: {len(results)} faults in {time.monotonic() - start:.0f} s")
    missed = 0
    for row, verdict, failed, status in sorted(results, key=lambda result: result[0]["id"]):
        print(f"  {row['id']:5s} {verdict:9s} {row['check']:32s} {row['run']}")
        if verdict != "FIRED":
            missed += 1
            print(f"    run {status}, failed: {', '.join(failed) or 'none'}")
    if missed:
        print(f"planted: {missed} of {len(results)} faults were not caught")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
