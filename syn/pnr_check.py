#!/usr/bin/env python3
"""Layout sign-off check"""

import argparse
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

SLACK = r"(-?\d+(?:\.\d+)?(?:e-?\d+)?|none)"

SIGNOFF_LINES = {
    "slack": re.compile(rf"slack (\w+) (setup|hold) {SLACK}$"),
    "reset": re.compile(rf"reset (\w+) (setup|hold) {SLACK}$"),
    "delays": re.compile(r"port delays (begin|end)$"),
    "missing": re.compile(r"port delays: (.+)$"),
    "nets": re.compile(r"nets signal (\d+) unrouted (\d+)$"),
    "instances": re.compile(r"instances cells (\d+) macros (\d+)$"),
    "area": re.compile(r"area (\d+(?:\.\d+)?)$"),
}

DRC_LINES = (
    re.compile(r"violation type: .+$"),
    re.compile(r"srcs: .*$"),
    re.compile(r"bbox = \(.*\) - \(.*\) on Layer \w+$"),
)


def fail(message):
    print(f"pnr-check: FAIL: {message}")
    sys.exit(1)


def read_signoff(path):
    """Parse the figures written by the final-report hook."""
    if not path.is_file():
        fail(f"missing report {path}")
    figures = {"slack": {}, "reset": {}, "delays": [], "missing": []}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        for kind, pattern in SIGNOFF_LINES.items():
            match = pattern.match(line)
            if match:
                break
        else:
            fail(f"{path.name}:{number}: unparsed line '{line}'")
        if kind in ("slack", "reset"):
            figures[kind][(match[1], match[2])] = None if match[3] == "none" else float(match[3])
        elif kind == "delays":
            figures["delays"].append(match[1])
        elif kind == "missing":
            figures["missing"].append(match[1].strip())
        elif kind == "nets":
            figures["nets"] = int(match[1])
            figures["unrouted"] = int(match[2])
        elif kind == "instances":
            figures["cells"] = int(match[1])
            figures["macros"] = int(match[2])
        else:
            figures["area"] = float(match[1])
    for kind in ("slack", "reset"):
        for corner in CORNERS:
            for check in CHECKS:
                if (corner, check) not in figures[kind]:
                    fail(f"{path.name}: no '{kind}' {check} line for corner {corner}")
    if figures["delays"] != ["begin", "end"]:
        fail(f"{path.name}: port delay list not framed by one begin and one end line")
    for key in ("nets", "cells", "area"):
        if key not in figures:
            fail(f"{path.name}: no '{key}' line")
    return figures


def count_drc(path):
    """Count the router's remaining DRC violations."""
    if not path.is_file():
        fail(f"missing report {path}")
    violations = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line:
            continue
        if not any(pattern.match(line) for pattern in DRC_LINES):
            fail(f"{path.name}:{number}: unparsed line '{line}'")
        if line.startswith("violation type"):
            violations += 1
    return violations


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("work", type=Path, help="layout work folder")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--design", default="dbp")
    args = parser.parse_args()

    reports = args.work / "reports" / args.platform / args.design / "base"
    print(f"pnr-check: reading {reports}")
    figures = read_signoff(reports / "6_signoff.rpt")
    violations = count_drc(reports / "5_route_drc.rpt")

    # Print the figures, then judge them
    for kind, label in (("slack", "worst"), ("reset", "reset input")):
        for corner in CORNERS:
            for check in CHECKS:
                slack = figures[kind][(corner, check)]
                shown = "no path" if slack is None else f"{slack:.2f} ps"
                print(f"pnr-check: {corner} {label} {check} slack {shown}")
    for line in figures["missing"]:
        print(f"pnr-check: port delays: {line}")
    print(f"pnr-check: {figures['nets']} signal nets, {figures['unrouted']} unrouted")
    print(f"pnr-check: {violations} router DRC violations")
    print(f"pnr-check: {figures['cells']} cells, {figures['macros']} macros, {figures['area']:.1f} um2")

    errors = []
    for kind, label in (("slack", ""), ("reset", " from the reset input")):
        for (corner, check), slack in sorted(figures[kind].items()):
            if slack is None:
                errors.append(f"no {check} path{label} at corner {corner}")
            elif slack < 0:
                errors.append(f"negative {check} slack{label} {slack:.2f} ps at corner {corner}")
    if figures["missing"]:
        errors.append("ports without an input or output delay")
    if figures["unrouted"]:
        errors.append(f"{figures['unrouted']} unrouted nets")
    if violations:
        errors.append(f"{violations} router DRC violations")
    for error in errors:
        print(f"pnr-check: FAIL: {error}")
    if errors:
        sys.exit(1)
    print("pnr-check: PASS")


if __name__ == "__main__":
    main()
