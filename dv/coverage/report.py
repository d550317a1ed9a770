"""Coverage merge and report."""

import argparse
import csv
import re
import shutil
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from collections import Counter, defaultdict
from functools import lru_cache
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))

from model.defs import CfiKind  # noqa: E402

TARGET = 90.0
BRANCH_LINE_ARMS = {"if", "else", "elsif", "case"}
COVER_LINE = re.compile(r"cover points: (.*)$")
ANSI = re.compile(r"\x1b\[[0-9;]*m")

# Kinds each wildcard of the test plan stands for
WILDCARDS = {
    "redirect_kind_*": [kind.name.lower() for kind in CfiKind],
    "slot_kind_*": [kind.name.lower() for kind in CfiKind if kind != CfiKind.NONE],
}


class Point:
    def __init__(self, fields, count):
        self.file = fields["f"]
        self.line = int(fields["l"])
        self.column = int(fields.get("n", "0"))
        self.type = fields.get("t", "")
        self.comment = fields.get("o", "")
        self.lines = parse_lines(fields.get("S", ""))
        self.count = count

    @property
    def is_branch(self):
        return self.type == "branch" or (self.type == "line" and self.comment in BRANCH_LINE_ARMS)


def parse_lines(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_points(dat_file):
    """Sum the points of every instance, parameter set and build by source position."""
    points = {}
    for raw in dat_file.read_text().splitlines():
        if not raw.startswith("C '"):
            continue
        body, _, count = raw[3:].rpartition("' ")
        fields = dict(item.split("\x02", 1) for item in body.split("\x01") if item)
        point = Point(fields, int(count))
        if point.type not in ("line", "branch"):
            raise SystemExit(f"coverage: unexpected point type {point.type!r} in {dat_file}")
        key = (source_path(point.file), point.line, point.column, point.type, point.comment)
        if key in points:
            points[key].count += point.count
            points[key].lines |= point.lines
        else:
            point.file = key[0]
            points[key] = point
    return list(points.values())


def source_path(name):
    path = Path(name)
    if not path.is_absolute():
        path = ROOT / path
    try:
        return path.resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return path.as_posix()


def read_exclusions(exclusions_file):
    rows = []
    with exclusions_file.open(newline="") as handle:
        for row in csv.DictReader(line for line in handle if not line.startswith("#")):
            if not row["reason"].strip():
                raise SystemExit(f"coverage: exclusion {row['file']}:{row['line']} gives no reason")
            rows.append(row)
    return rows


def apply_exclusions(points, rows):
    """Mark excluded points and return the problems with the list itself."""
    problems = []
    for row in rows:
        path = ROOT / row["file"]
        line = int(row["line"])
        source = path.read_text().splitlines() if path.is_file() else []
        if line > len(source) or row["text"] not in source[line - 1]:
            problems.append(f"{row['file']}:{line} no longer holds {row['text']!r}")
            continue
        matched = [
            point
            for point in points
            if point.file == row["file"] and point.line == line and point.comment == row["point"]
        ]
        if not matched:
            problems.append(f"{row['file']}:{line} has no {row['point']} point")
        for point in matched:
            point.excluded = row["reason"]
            if point.count:
                problems.append(f"{row['file']}:{line} {row['point']} was reached {point.count} times")
    return problems


def figures(points):
    """Line and branch totals per source file."""
    units = defaultdict(lambda: {"lines": {}, "branches": [0, 0]})
    for point in points:
        if getattr(point, "excluded", None):
            continue
        unit = units[point.file]
        for line in point.lines:
            unit["lines"][line] = unit["lines"].get(line, False) or point.count > 0
        if point.is_branch:
            unit["branches"][0] += point.count > 0
            unit["branches"][1] += 1
    return units


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    share = f"{percent(hit, total):5.1f}%" if total else "     -"
    return f"{hit:>6}/{total:<5}{share}"


def plan_cover_points(plan_file):
    """Every point named in the first column of the plan's cover point table."""
    text = plan_file.read_text()
    match = re.search(r"^Cover points\n-+\n(.*?)(?=^\S[^\n]*\n[-=~]+\n)", text, re.S | re.M)
    if not match:
        raise SystemExit(f"coverage: no cover point section in {plan_file}")
    names = []
    for row in re.split(r"^   \* - ", match.group(1), flags=re.M)[2:]:
        first_cell = re.split(r"^     - ", row, flags=re.M)[0]
        for name in re.findall(r"``([a-z0-9_*]+)``", first_cell):
            if name.endswith("*"):
                if name not in WILDCARDS:
                    raise SystemExit(f"coverage: no expansion for {name} in {plan_file}")
                names += [name[:-1] + kind for kind in WILDCARDS[name]]
            else:
                names.append(name)
    return names


def read_results(junit_file):
    """Outcome of every test and the cover point counts that the top-level runs printed."""
    counts = Counter()
    outcomes = Counter()
    problems = []
    runs = 0
    for case in ElementTree.parse(junit_file).iter("testcase"):
        name = f"{case.get('classname')}::{case.get('name')}"
        if case.find("failure") is not None or case.find("error") is not None:
            outcomes["failed"] += 1
            problems.append(f"{name} failed")
        elif case.find("skipped") is not None:
            kind = case.find("skipped").get("type", "")
            outcomes["known failure" if kind == "pytest.xfail" else "skipped"] += 1
            if kind != "pytest.xfail":
                problems.append(f"{name} was skipped")
        else:
            outcomes["passed"] += 1
        output = case.find("system-out")
        for line in ANSI.sub("", output.text or "").splitlines() if output is not None else []:
            found = COVER_LINE.search(line)
            if found:
                runs += 1
                for item in found.group(1).split(", "):
                    point, _, number = item.strip().rpartition(" ")
                    counts[point] += int(number)
    return counts, outcomes, problems, runs


@lru_cache(maxsize=None)
def source_lines(path):
    return (ROOT / path).read_text().splitlines()


def source_text(path, line):
    lines = source_lines(path)
    return lines[line - 1].strip() if line <= len(lines) else ""


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, required=True, help="build folder of the coverage run")
    parser.add_argument("--junit", type=Path, required=True, help="pytest results with captured output")
    parser.add_argument("--exclusions", type=Path, default=ROOT / "dv" / "coverage" / "exclusions.csv")
    parser.add_argument("--plan", type=Path, default=ROOT / "doc" / "verification.rst")
    parser.add_argument("--rtl", default="rtl/")
    args = parser.parse_args()
    out_dir = args.build / "report"
    out_dir.mkdir(parents=True, exist_ok=True)
    failures = []

    # Merge every run's points
    dat_files = sorted(path for path in args.build.rglob("coverage.dat") if out_dir not in path.parents)
    if not dat_files:
        raise SystemExit(f"coverage: no coverage.dat under {args.build}")
    merged = out_dir / "merged.dat"
    print(f"coverage: merging {len(dat_files)} runs into {merged}")
    subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, dat_files)], check=True)
    shutil.rmtree(out_dir / "annotated", ignore_errors=True)
    subprocess.run(
        ["verilator_coverage", "--annotate", str(out_dir / "annotated"), "--annotate-points", str(merged)],
        cwd=ROOT,
        check=True,
        stdout=subprocess.DEVNULL,
    )

    # Keep the shipped RTL only
    points = [point for point in read_points(merged) if point.file.startswith(args.rtl)]
    if not points:
        raise SystemExit(f"coverage: no point of {args.rtl} in {merged}")
    rows = read_exclusions(args.exclusions)
    print(f"coverage: {len(points)} points in {args.rtl}, {len(rows)} exclusions")
    failures += [f"exclusion {problem}" for problem in apply_exclusions(points, rows)]

    # Count lines and branches per unit and for the block
    units = figures(points)
    unmeasured = sorted(
        path.relative_to(ROOT).as_posix()
        for path in (ROOT / args.rtl).rglob("*.sv")
        if path.relative_to(ROOT).as_posix() not in units
    )
    failures += [f"{path} has no point, so no test builds it or it holds no procedural code" for path in unmeasured]
    report = [f"{'unit':<22}{'lines':>18}{'branches':>18}"]
    line_hit = line_total = branch_hit = branch_total = 0
    for path in sorted(units):
        unit = units[path]
        hit, total = sum(unit["lines"].values()), len(unit["lines"])
        arms_hit, arms = unit["branches"]
        line_hit, line_total = line_hit + hit, line_total + total
        branch_hit, branch_total = branch_hit + arms_hit, branch_total + arms
        report.append(f"{Path(path).stem:<22}{figure(hit, total)}{figure(arms_hit, arms)}")
    report += [f"{Path(path).stem:<22}{'not measured':>18}" for path in unmeasured]
    block_lines = percent(line_hit, line_total)
    block_branches = percent(branch_hit, branch_total)
    report.append(f"{'block':<22}{figure(line_hit, line_total)}{figure(branch_hit, branch_total)}")
    if block_lines < TARGET:
        failures.append(f"block line coverage {block_lines:.1f}% is below {TARGET:.0f}%")
    if block_branches < TARGET:
        failures.append(f"block branch coverage {block_branches:.1f}% is below {TARGET:.0f}%")

    # List the points never reached
    holes = ["", "Points never reached (file:line point: source)"]
    for point in sorted(points, key=lambda point: (point.file, point.line, point.column)):
        if not point.count and not getattr(point, "excluded", None):
            holes.append(f"{point.file}:{point.line} {point.comment}: {source_text(point.file, point.line)}")

    # Check the cover points of the plan
    counts, outcomes, problems, runs = read_results(args.junit)
    failures += problems
    plan = plan_cover_points(args.plan)
    missing = [name for name in plan if counts[name] == 0]
    cover = ["", f"Cover points of the plan over {runs} top-level runs"]
    cover += [f"{name:<40}{counts[name]:>10}" for name in plan]
    if not runs:
        failures.append("no top-level run printed its cover points")
    failures += [f"cover point not hit: {name}" for name in missing]

    # Print and keep the report
    summary = ", ".join(f"{number} {outcome}" for outcome, number in sorted(outcomes.items()))
    text = "\n".join([f"tests: {summary}", ""] + report + cover + holes) + "\n"
    (out_dir / "report.txt").write_text(text)
    print("\n".join([f"coverage: tests {summary}"] + report))
    print(f"coverage: {len(holes) - 2} points never reached, {len(plan) - len(missing)} of {len(plan)} cover points hit")
    print(f"coverage: report in {out_dir / 'report.txt'}, annotated sources in {out_dir / 'annotated'}")
    for failure in failures:
        print(f"coverage: FAIL {failure}")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
