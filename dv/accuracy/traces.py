"""Short instruction traces stored as runs between taken control-flow instructions."""

import gzip
from array import array
from pathlib import Path

from model.defs import CHUNK_HALFWORDS, FTQ_DEPTH, CfiKind
from programs import Stream, TraceError

FORMAT = "dbp-trace 1"
COND = int(CfiKind.COND)
NONE = int(CfiKind.NONE)
KINDS = {int(kind) for kind in CfiKind}

# Instructions that the top-level backend may walk past the oldest live entry, with one block to
# spare, so a trace holds this many beyond those that a run commits
LOOKAHEAD = (FTQ_DEPTH + 1) * CHUNK_HALFWORDS


def stream_prefix(stream, count):
    """The first count instructions of a stream, as a stream of their own."""
    count = min(count, len(stream))
    return Stream(
        stream.name,
        stream.pc[:count],
        stream.size[:count],
        stream.kind[:count],
        stream.taken[:count],
        stream.next_pc[:count],
    )


def write_trace(stream, path, comments):
    """Writes the instruction table and the sequential runs of a stream, gzip-compressed.

    Every run but the last ends with a taken instruction, whose next PC is the
    start of the following run. The last instruction's outcome has a record of
    its own. Addresses are byte addresses.
    """
    table = {}
    runs = []
    start = 0
    for position in range(len(stream)):
        pc = stream.pc[position]
        entry = (stream.size[position], stream.kind[position])
        if table.setdefault(pc, entry) != entry:
            raise TraceError(f"{stream.name}: instruction at {pc << 1:#x} changes size or kind")
        last = position + 1 == len(stream)
        if stream.taken[position] or last:
            runs.append((stream.pc[start], position - start + 1))
            start = position + 1
            if not last and stream.next_pc[position] != stream.pc[start]:
                raise TraceError(f"{stream.name}: next PC of {pc << 1:#x} is not the following instruction")

    # Write the header, the instruction table and the runs
    lines = [FORMAT]
    lines += [f"# {comment}" for comment in comments]
    lines += [
        f"name {stream.name}",
        f"instructions {len(stream)}",
    ]
    for pc in sorted(table):
        size, kind = table[pc]
        lines.append(f"i {pc << 1:x} {size << 1} {kind}")
    for pc, count in runs:
        lines.append(f"r {pc << 1:x} {count}")
    if len(stream):
        lines.append(f"e {stream.next_pc[-1] << 1:x} {int(bool(stream.taken[-1]))}")
    path = Path(path)
    path.parent.mkdir(parents=True, exist_ok=True)
    with gzip.GzipFile(path, "wb", mtime=0) as handle:
        handle.write(("\n".join(lines) + "\n").encode("ascii"))


def read_trace(path):
    """The stream of a trace file, checked for a consistent control flow."""
    path = Path(path)
    with gzip.open(path, "rt", encoding="ascii") as handle:
        lines = handle.read().splitlines()
    if not lines or lines[0] != FORMAT:
        raise TraceError(f"{path}: not a trace file of format '{FORMAT}'")
    name = None
    count = None
    table = {}
    runs = []
    end = None
    for number, line in enumerate(lines[1:], start=2):
        if not line or line.startswith("#"):
            continue
        words = line.split()
        if words[0] == "name":
            name = words[1]
        elif words[0] == "instructions":
            count = int(words[1])
        elif words[0] == "i":
            kind = int(words[3])
            if kind not in KINDS:
                raise TraceError(f"{path}:{number}: unknown instruction kind {kind}")
            table[int(words[1], 16) >> 1] = (int(words[2]) >> 1, kind)
        elif words[0] == "r":
            runs.append((int(words[1], 16) >> 1, int(words[2])))
        elif words[0] == "e":
            end = (int(words[1], 16) >> 1, bool(int(words[2])))
        else:
            raise TraceError(f"{path}:{number}: unknown record {words[0]}")
    if name is None or count is None or (count and end is None):
        raise TraceError(f"{path}: name, instruction count or end record missing")

    # Rebuild every instruction of every run
    pc_list = array("q")
    size_list = array("b")
    kind_list = array("b")
    taken_list = array("b")
    next_list = array("q")
    for number, (start, length) in enumerate(runs):
        last_run = number + 1 == len(runs)
        pc = start
        for position in range(length):
            entry = table.get(pc)
            if entry is None:
                raise TraceError(f"{path}: no instruction at {pc << 1:#x}")
            size, kind = entry
            final = position + 1 == length
            taken = final and not last_run
            if final and last_run:
                following, taken = end
            elif taken:
                following = runs[number + 1][0]
            else:
                following = pc + size
            if not taken and kind not in (NONE, COND):
                raise TraceError(f"{path}: unconditional transfer at {pc << 1:#x} inside a run")
            if taken and kind == NONE:
                raise TraceError(f"{path}: run ends at {pc << 1:#x}, which is not a control-flow instruction")
            pc_list.append(pc)
            size_list.append(size)
            kind_list.append(kind)
            taken_list.append(taken)
            next_list.append(following)
            pc = following
    if len(pc_list) != count:
        raise TraceError(f"{path}: runs hold {len(pc_list)} instructions, the header says {count}")
    return Stream(name, pc_list, size_list, kind_list, taken_list, next_list)
