#!/usr/bin/env python3
"""Check the miss-queue protocol models with rumur."""

import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
MODELS = ("mq_messages", "mq_pipeline")
TIME_LIMIT = 300


def check(name, build):
    source = HERE / f"{name}.m"
    generated = build / f"{name}.c"
    verifier = build / name
    log = build / f"{name}.log"

    # Generate and compile the verifier
    print(f"model: generating {name}", flush=True)
    subprocess.run(["rumur", "--output", str(generated), str(source)], check=True)
    print(f"model: compiling {name}", flush=True)
    subprocess.run(["cc", "-O2", "-mcx16", "-o", str(verifier), str(generated), "-lpthread"],
                   check=True)

    # Run it with the time limit of a model run
    print(f"model: checking {name}", flush=True)
    start = time.monotonic()
    try:
        with open(log, "w") as out:
            result = subprocess.run([str(verifier)], stdout=out, stderr=subprocess.STDOUT,
                                    timeout=TIME_LIMIT)
    except subprocess.TimeoutExpired:
        print(f"model: {name} ran past {TIME_LIMIT} s, see {log}")
        return False
    elapsed = time.monotonic() - start

    text = log.read_text()
    explored = re.search(r"(\d+) states, (\d+) rules fired", text)
    clean = result.returncode == 0 and "No error found." in text and explored
    states = explored.group(1) if explored else "?"
    verdict = "passed" if clean else "FAILED"
    print(f"model: {name} {verdict}, {states} states in {elapsed:.0f} s (log {log})", flush=True)
    return bool(clean)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="build/model", help="output folder")
    args = parser.parse_args()

    if shutil.which("rumur") is None:
        print("model: rumur is not on PATH")
        return 1
    build = Path(args.build)
    build.mkdir(parents=True, exist_ok=True)

    failed = [name for name in MODELS if not check(name, build)]
    if failed:
        print(f"model: failed: {' '.join(failed)}")
        return 1
    print("model: all models passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
