"""Synthetic instruction streams from the project's program descriptions in dv/tests/cases."""

import sys
from array import array
from pathlib import Path

from programs import Stream

TOP_DIR = Path(__file__).resolve().parents[1] / "tests" / "top"
if str(TOP_DIR) not in sys.path:
    sys.path.insert(0, str(TOP_DIR))

from top_program import Executor, Program  # noqa: E402

CASES = ("acc_triples", "acc_nested_loops", "acc_recursion")


def synthetic_stream(case, length, seed):
    """Runs a case on its true path for length instructions."""
    executor = Executor(Program.load(case), seed)
    pc = array("q")
    size = array("b")
    kind = array("b")
    taken = array("b")
    next_pc = array("q")
    for _ in range(length):
        inst = executor.step()
        pc.append(inst.pc)
        size.append(inst.size // 2)
        kind.append(int(inst.kind))
        taken.append(bool(inst.taken))
        next_pc.append(inst.next_pc)
    return Stream(f"synthetic:{case}", pc, size, kind, taken, next_pc), executor.max_depth
