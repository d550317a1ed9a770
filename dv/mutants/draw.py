#!/usr/bin/env python3
"""Draw one-line RTL faults and append them to the mutant table."""

import argparse
import csv
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

from workspace import apply_mutant, check_build, copy_tree

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.csv"
COLUMNS = ["id", "file", "line", "kind", "fault", "old", "new", "test", "seed", "waiver"]

# Name parts that make an assignment control logic
CONTROL_WORDS = {
    "valid", "ready", "fire", "ptr", "en", "state", "squash", "override",
    "restart", "flush", "busy", "room", "started", "stall", "advance",
}

# Lines that hold no mutable logic
SKIP_START = re.compile(
    r"^(?:(?:logic|wire|reg|bit|int|integer|byte|shortint|longint|localparam|parameter|typedef|"
    r"genvar|input|output|inout|import|export|module|endmodule|package|endpackage|function|"
    r"endfunction|task|endtask|struct|enum|union|always_ff|always_comb|always_latch|always|initial|"
    r"final|begin|end|endcase|endgenerate|generate|unique|priority|assert|assume|cover|property|"
    r"endproperty|sequence|endsequence|bind|foreach)\b|else\s*begin|else$|for\s*\(|case[zx]?\s*\(|"
    r"default\s*:\s*begin|\$|`|\.|\)|\}|[a-z_][a-z0-9_]*\s+u_)",
)
RESET_BRANCH = re.compile(r"^(end\s+else\s+)?if\s*\(\s*!\s*rst_n")
STATEMENT = re.compile(r"^(assign\s+)?[A-Za-z_][\w.\[\]:+\-' ]*\s*(<=|=)[^=]")
CONDITION = re.compile(r"^(end\s+)?(else\s+)?if\s*\(")
CASE_ITEM = re.compile(r"^[\w'.:]+(\s*,\s*[\w'.:]+)*\s*:\s*[A-Za-z_]")

TOKEN = re.compile(
    r"\s+|\d*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+|'[01xXzZ]|\d[\d_]*|"
    r"[A-Za-z_$][\w$]*|===|!==|<<<|>>>|<=|>=|==|!=|&&|\|\||<<|>>|\+:|-:|::|\*\*|~&|~\||~\^|\^~|."
)

# Binary operator precedence, higher binds tighter
PRECEDENCE = {
    "**": 12, "*": 11, "/": 11, "%": 11, "+": 10, "-": 10, "<<": 9, ">>": 9, "<<<": 9, ">>>": 9,
    "<": 8, "<=": 8, ">": 8, ">=": 8, "==": 7, "!=": 7, "===": 7, "!==": 7, "&": 6, "^": 5,
    "~^": 5, "^~": 5, "|": 4, "&&": 3, "||": 2,
}
FAULTS = ["invert", "eq_ne", "and_or", "off_by_one", "const01", "lt_le", "drop_term"]


def tokenize(text):
    return TOKEN.findall(text)


def is_operand_end(token):
    return bool(re.match(r"[\w$']", token)) or token in (")", "]", "}")


def binary_positions(tokens):
    """Index of every token that stands as a binary operator."""
    result = []
    previous = None
    for index, token in enumerate(tokens):
        if token.isspace():
            continue
        if token in PRECEDENCE and previous is not None and is_operand_end(previous):
            result.append(index)
        previous = token
    return result


def operand_end(tokens, start, level):
    """End of the operand from start, through operators that bind tighter than level."""
    depth = 0
    index = start
    binary = set(binary_positions(tokens))
    last = start
    while index < len(tokens):
        token = tokens[index]
        if token in ("(", "[", "{"):
            depth += 1
        elif token in (")", "]", "}"):
            if depth == 0:
                break
            depth -= 1
        elif depth == 0:
            if token in (";", ",", "?", ":"):
                break
            if index in binary and PRECEDENCE[token] <= level:
                break
        if not token.isspace():
            last = index + 1
        index += 1
    return last


def number_value(token):
    """Size, base (with its sign letter) and value of a literal, or None."""
    match = re.fullmatch(r"(\d*)'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", token)
    if match:
        size, signed, base, digits = match.groups()
        radix = {"b": 2, "o": 8, "d": 10, "h": 16}[base.lower()]
        return size, signed + base, int(digits.replace("_", ""), radix)
    match = re.fullmatch(r"\d[\d_]*", token)
    if match:
        return "", "", int(token.replace("_", ""))
    return None


def format_number(size, base, value):
    if not base:
        return str(value)
    radix = base[-1].lower()
    digits = {"b": format(value, "b"), "o": format(value, "o"), "d": str(value), "h": format(value, "x")}
    return f"{size}'{base}{digits[radix]}"


def split_line(text):
    """Code, span that may change, comment and role (condition, return or left side) of a line."""
    code, marker, comment = text.partition("//")
    comment = marker + comment
    stripped = code.strip()
    start = len(code) - len(code.lstrip())
    if CONDITION.match(stripped):
        open_index = code.index("(")
        depth = 0
        for index in range(open_index, len(code)):
            if code[index] == "(":
                depth += 1
            elif code[index] == ")":
                depth -= 1
                if depth == 0:
                    return code, (open_index + 1, index), comment, "condition"
        return None
    body = stripped
    offset = start
    case_item = CASE_ITEM.match(stripped)
    if case_item and not STATEMENT.match(stripped):
        colon = stripped.index(":")
        body = stripped[colon + 1:].lstrip()
        offset = start + len(stripped) - len(body)
    if body.startswith("return ") and body.endswith(";"):
        return code, (offset + 7, offset + len(body) - 1), comment, "return"
    if STATEMENT.match(body) and body.endswith(";"):
        tokens = tokenize(body)
        position = 0
        depth = 0
        for token in tokens:
            if token in ("(", "[", "{"):
                depth += 1
            elif token in (")", "]", "}"):
                depth -= 1
            elif depth == 0 and token in ("=", "<="):
                return code, (offset + position + len(token), offset + len(body) - 1), comment, body[:position]
            position += len(token)
    return None


def lhs_is_control(lhs):
    name = re.sub(r"\[[^\]]*\]", "", lhs.replace("assign", "")).strip()
    parts = re.split(r"[._\s]+", name)
    return any(part in CONTROL_WORDS for part in parts)


def candidates(region, invert_operator):
    """Every fault that applies to an expression, as (fault, new expression)."""
    tokens = tokenize(region)
    found = []
    binary = binary_positions(tokens)

    def replaced(index, text):
        return "".join(tokens[:index] + [text] + tokens[index + 1:])

    stripped = region.strip()
    if stripped and number_value(stripped) is None and stripped not in ("'0", "'1"):
        found.append(("invert", region[: len(region) - len(region.lstrip())] + f"{invert_operator}({stripped})"
                      + region[len(region.rstrip()):]))
    for index in binary:
        token = tokens[index]
        swaps = {"==": "!=", "!=": "==", "&&": "||", "||": "&&", "&": "|", "|": "&",
                 "<": "<=", "<=": "<", ">": ">=", ">=": ">", "+": "-", "-": "+"}
        families = {"==": "eq_ne", "!=": "eq_ne", "&&": "and_or", "||": "and_or", "&": "and_or",
                    "|": "and_or", "<": "lt_le", "<=": "lt_le", ">": "lt_le", ">=": "lt_le",
                    "+": "off_by_one", "-": "off_by_one"}
        if token in swaps:
            found.append((families[token], replaced(index, swaps[token])))
        if token in ("&&", "||", "&", "|"):
            start = index + 1
            while start < len(tokens) and tokens[start].isspace():
                start += 1
            end = operand_end(tokens, start, PRECEDENCE[token])
            cut = index
            while cut > 0 and tokens[cut - 1].isspace():
                cut -= 1
            if end > start:
                found.append(("drop_term", "".join(tokens[:cut] + tokens[end:])))
    for index, token in enumerate(tokens):
        if token in ("'0", "'1"):
            found.append(("const01", replaced(index, "'1" if token == "'0" else "'0")))
            continue
        number = number_value(token)
        if number is None:
            continue
        size, base, value = number
        if value in (0, 1):
            found.append(("const01", replaced(index, format_number(size, base, 1 - value))))
        limit = (1 << int(size)) - 1 if size else None
        bumped = value + 1 if limit is None or value < limit else value - 1
        # Skip a step that only repeats the 0/1 swap
        if not (value in (0, 1) and bumped == 1 - value):
            found.append(("off_by_one", replaced(index, format_number(size, base, bumped))))
    return [(fault, text) for fault, text in found if text != region]


def mutable_lines(path):
    """(number, text, kind, faults, span) of every line that a fault can be put on."""
    result = []
    in_block = False
    in_header = False
    in_reset = False
    for number, text in enumerate(path.read_text().splitlines(), start=1):
        stripped = text.strip()
        if in_block:
            if "*/" in stripped:
                in_block = False
            continue
        if stripped.startswith("/*"):
            in_block = "*/" not in stripped
            continue
        if stripped.startswith("module ") or stripped.startswith("module\t"):
            in_header = not stripped.endswith(");")
            continue
        if in_header:
            if stripped.startswith(");"):
                in_header = False
            continue
        if not stripped or stripped.startswith("//"):
            continue
        # Skip reset values, which only a reset in mid-traffic would show
        if RESET_BRANCH.match(stripped):
            in_reset = stripped.endswith("begin")
            continue
        if in_reset:
            in_reset = not stripped.startswith("end")
            if in_reset:
                continue
        if SKIP_START.match(stripped) and not CONDITION.match(stripped):
            continue
        # Generate conditions are fixed at elaboration
        if re.search(r"begin\s*:\s*g_", stripped):
            continue
        split = split_line(text)
        if split is None:
            continue
        code, (start, end), _comment, role = split
        if role == "condition":
            kind = "control"
        elif role == "return":
            kind = "data"
        else:
            kind = "control" if lhs_is_control(role) else "data"
        # Invert a condition logically and a control value bitwise, to keep its width
        faults = candidates(code[start:end], "!" if role == "condition" else "~")
        if role != "condition":
            faults = [item for item in faults if item[0] != "invert" or kind == "control"]
        if not faults:
            continue
        result.append((number, text, kind, faults, (start, end)))
    return result


def changed_lines(file_name, revision):
    """Line numbers of a file that were added or changed since a revision, all of a new file."""
    known = subprocess.run(["git", "cat-file", "-e", f"{revision}:{file_name}"], cwd=ROOT,
                           capture_output=True)
    if known.returncode != 0:
        return None
    result = subprocess.run(["git", "diff", "-U0", revision, "--", file_name], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(first, first + count))
    return numbers


def random_source(key, folder):
    """A byte stream fixed by the key, for shuf."""
    path = Path(folder) / (hashlib.sha256(key.encode()).hexdigest()[:16] + ".bin")
    with path.open("wb") as stream:
        for counter in range(32768):
            stream.write(hashlib.sha256(f"{key}:{counter}".encode()).digest())
    return path


def shuffle_pick(items, count, source):
    if count <= 0 or not items:
        return []
    lines = "".join(f"{index}\n" for index in range(len(items)))
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input=lines, capture_output=True, text=True, check=True,
    )
    return [items[int(value)] for value in result.stdout.split()]


def load_table(path):
    if not path.exists():
        return []
    with path.open(newline="") as stream:
        rows = list(csv.DictReader(stream))
    return rows


def fault_order(faults, chooser):
    """Faults of a line in a seeded order: a family at random, then a site in it."""
    remaining = {}
    for fault, expression in faults:
        remaining.setdefault(fault, []).append(expression)
    order = []
    while remaining:
        family = chooser.choice(sorted(remaining, key=FAULTS.index))
        expression = remaining[family].pop(chooser.randrange(len(remaining[family])))
        order.append((family, expression))
        if not remaining[family]:
            del remaining[family]
    return order


def first_building_fault(tree, file_name, number, text, order, span):
    """The first fault in order whose mutant elaborates, or None."""
    start, end = span
    for family, expression in order:
        new_text = text[:start] + expression + text[end:]
        apply_mutant(tree, file_name, number, text, new_text)
        ok, _messages = check_build(tree, file_name)
        apply_mutant(tree, file_name, number, new_text, text)
        if ok:
            return family, new_text
        print(f"  {file_name}:{number} {family} does not build, trying the next fault")
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", nargs=3, action="append", required=True,
                        metavar=("FILE", "COUNT", "TEST"),
                        help="RTL file, number of faults to draw from it, test that must catch them")
    parser.add_argument("--seed", type=int, required=True, help="seed of the shuf random source")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--dry-run", action="store_true", help="print the rows without appending")
    parser.add_argument("--since", metavar="REV",
                        help="draw only lines added or changed since this git revision")
    args = parser.parse_args()

    rows = load_table(args.table)
    taken = {(row["file"], row["old"]) for row in rows}
    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)
    new_rows = []

    with tempfile.TemporaryDirectory() as folder:
        tree = copy_tree(Path(folder) / "tree")
        ok, messages = check_build(tree, args.unit[0][0])
        if not ok:
            print("the unchanged design does not build:")
            print("\n".join(messages))
            return 1

        for file_name, count_text, test in args.unit:
            if not (ROOT / file_name).is_file():
                print(f"{file_name}: no such file")
                return 1
            count = int(count_text)
            lines = [line for line in mutable_lines(ROOT / file_name) if (file_name, line[1]) not in taken]
            if args.since:
                changed = changed_lines(file_name, args.since)
                if changed is not None:
                    lines = [line for line in lines if line[0] in changed]
            control = [line for line in lines if line[2] == "control"]
            data = [line for line in lines if line[2] == "data"]
            control_count = min(count - count // 2, len(control))
            data_count = min(count - control_count, len(data))
            control_count = min(count - data_count, len(control))
            print(f"{file_name}: {len(control)} control and {len(data)} data lines, "
                  f"drawing {control_count} and {data_count}")
            if control_count + data_count < count:
                print(f"{file_name}: only {control_count + data_count} of {count} lines can be drawn")

            # Draw each class in one shuf call and take the first lines that build
            for wanted, pool, kind_name in ((control_count, control, "control"), (data_count, data, "data")):
                source = random_source(f"{args.seed}:{file_name}:{kind_name}", folder)
                drawn = 0
                for number, text, kind, faults, span in shuffle_pick(pool, len(pool), source):
                    if drawn == wanted:
                        break
                    digest = hashlib.sha256(f"{args.seed}:{file_name}:{number}:{text}".encode()).digest()
                    order = fault_order(faults, random.Random(digest))
                    picked = first_building_fault(tree, file_name, number, text, order, span)
                    if picked is None:
                        print(f"  {file_name}:{number} has no fault that builds, drawing another line")
                        continue
                    family, new_text = picked
                    new_rows.append({
                        "id": f"M{next_id:03d}", "file": file_name, "line": str(number), "kind": kind,
                        "fault": family, "old": text, "new": new_text, "test": test,
                        "seed": str(args.seed), "waiver": "",
                    })
                    next_id += 1
                    drawn += 1
                if drawn < wanted:
                    print(f"{file_name}: only {drawn} of {wanted} lines build with a fault")

    for row in new_rows:
        print(f"{row['id']} {row['file']}:{row['line']} {row['kind']} {row['fault']}")
        print(f"  - {row['old'].strip()}")
        print(f"  + {row['new'].strip()}")
    if args.dry_run:
        print(f"dry run, {len(new_rows)} rows not written")
        return 0

    new_table = not args.table.exists()
    with args.table.open("a", newline="") as stream:
        writer = csv.DictWriter(stream, fieldnames=COLUMNS, lineterminator="\n")
        if new_table:
            writer.writeheader()
        writer.writerows(new_rows)
    print(f"appended {len(new_rows)} rows to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
