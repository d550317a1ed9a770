#!/usr/bin/env python3
"""Formal proofs

Runs every task of every .sby file in dv/formal with SymbiYosys, a few at a
time, and fails unless each one passes. A failed, undecided or timed-out
proof fails the run.
"""

import argparse
import os
import re
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]

DONE_PATTERN = re.compile(r"DONE \((\w+), rc=\d+\)")
FAILED_PATTERN = re.compile(r"failed assertion (\S+) at")
FAULTS_TASK = "faults"


def sby_tasks(sby_file):
    """Task names of one .sby file, or a single unnamed task."""
    tasks = []
    section = None
    for raw in sby_file.read_text().splitlines():
        line = raw.split("#", 1)[0].strip()
        if line.startswith("[") and line.endswith("]"):
            section = line[1:-1].strip()
        elif section == "tasks" and line:
            tasks.append(line.split()[0].rstrip(":"))
    return tasks or [None]


def list_jobs(root, faults=False):
    """Every (job name, .sby file, task) under dv/formal of a tree.

    The faults tasks, which drop the induction lemmas for the planted faults,
    are left out unless asked for.
    """
    jobs = []
    for sby_file in sorted((root / "dv" / "formal").glob("*.sby")):
        for task in sby_tasks(sby_file):
            if task == FAULTS_TASK and not faults:
                continue
            name = sby_file.stem if task is None else f"{sby_file.stem}_{task}"
            jobs.append((name, sby_file, task))
    return jobs


def run_job(job, build_dir, timeout):
    """Run one proof and return its status, time and failed assertions."""
    name, sby_file, task = job
    work_dir = build_dir / name
    log_path = build_dir / f"{name}.log"
    build_dir.mkdir(parents=True, exist_ok=True)
    command = ["sby", "-f", "-d", str(work_dir), sby_file.name]
    if task is not None:
        command.append(task)
    env = dict(os.environ, TMPDIR="/tmp")
    start = time.monotonic()
    with open(log_path, "w") as log:
        process = subprocess.Popen(
            command,
            cwd=sby_file.parent,
            stdout=log,
            stderr=subprocess.STDOUT,
            env=env,
            start_new_session=True,
        )
        try:
            process.wait(timeout=timeout)
            status = None
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGTERM)
            process.wait()
            status = "TIMEOUT"
    seconds = time.monotonic() - start
    text = log_path.read_text(errors="replace")
    if status is None:
        found = DONE_PATTERN.findall(text)
        status = found[-1] if found else "ERROR"
    failed = sorted({check.split(".")[-1] for check in FAILED_PATTERN.findall(text)})
    return name, status, seconds, failed


def run_jobs(jobs, build_dir, parallel, timeout, quiet=False):
    """Run the proofs a few at a time and return their results by name."""
    build_dir.mkdir(parents=True, exist_ok=True)
    results = {}
    with ThreadPoolExecutor(max_workers=parallel) as pool:
        pending = {}
        for job in jobs:
            if not quiet:
                print(f"formal: start {job[0]}", flush=True)
            pending[pool.submit(run_job, job, build_dir, timeout)] = job[0]
        for future in as_completed(pending):
            name, status, seconds, failed = future.result()
            results[name] = (status, seconds, failed)
            if not quiet:
                detail = f" ({', '.join(failed)})" if failed else ""
                print(f"formal: {name} {status} in {seconds:.1f} s{detail}", flush=True)
    return results


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--root", type=Path, default=ROOT, help="tree to prove")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "formal", help="work folder")
    parser.add_argument("--jobs", type=int, default=4, help="proofs run at once")
    parser.add_argument("--timeout", type=float, default=240.0, help="seconds per proof")
    parser.add_argument("names", nargs="*", help="run only these jobs, as the summary names them")
    args = parser.parse_args()

    jobs = list_jobs(args.root.resolve(), faults=bool(args.names))
    if args.names:
        unknown = set(args.names) - {job[0] for job in jobs}
        if unknown:
            print(f"formal: no such proof: {', '.join(sorted(unknown))}")
            return 1
        jobs = [job for job in jobs if job[0] in args.names]
    if not jobs:
        print("formal: no proofs found")
        return 1

    start = time.monotonic()
    results = run_jobs(jobs, args.build.resolve(), args.jobs, args.timeout)

    print(f"formal: {len(results)} proofs in {time.monotonic() - start:.0f} s")
    failures = 0
    for name in sorted(results):
        status, seconds, failed = results[name]
        print(f"  {name:28s} {status:8s} {seconds:7.1f} s")
        if status != "PASS":
            failures += 1
            for check in failed:
                print(f"    failed: {check}")
    if failures:
        print(f"formal: {failures} of {len(results)} proofs did not pass; logs in {args.build}")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
