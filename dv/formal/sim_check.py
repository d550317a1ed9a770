#!/usr/bin/env python3
"""Simulation result

Reads the cocotb results of one top-level run and the list of bound-checker
assertions that failed in it, and passes only when a test ran, every test
passed and no assertion failed.
"""

import argparse
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def read_results(run_dir):
    """Test count, failed test names and failed assertions of one run."""
    results = run_dir / "results.xml"
    tests = 0
    failed_tests = []
    if results.exists():
        for case in ElementTree.parse(results).iter("testcase"):
            tests += 1
            if case.find("failure") is not None or case.find("error") is not None:
                failed_tests.append(case.get("name"))
    checks_file = run_dir / "failed_checks.txt"
    failed_checks = checks_file.read_text().split() if checks_file.exists() else []
    return tests, failed_tests, failed_checks


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("run_dir", type=Path, help="folder of the run")
    args = parser.parse_args()

    tests, failed_tests, failed_checks = read_results(args.run_dir)
    print(f"sim: {args.run_dir.name}: {tests} tests, {len(failed_tests)} failed, "
          f"{len(failed_checks)} assertions failed")
    for name in failed_tests:
        print(f"  failed test: {name}")
    for check in failed_checks:
        print(f"  failed assertion: {check}")
    if tests == 0:
        print("  no test ran")
    return 0 if tests and not failed_tests and not failed_checks else 1


if __name__ == "__main__":
    sys.exit(main())
