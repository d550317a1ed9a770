# Synthetic programs and their true path

import random
import re
from dataclasses import dataclass, field
from pathlib import Path

from model import CHUNK_HALFWORDS, PC_MASK, CfiKind, offset_of

CASES_DIR = Path(__file__).resolve().parents[1] / "cases"

# Mnemonic: (bytes, kind, operand form), where jal and jalr take their kind from their registers
MNEMONICS = {
    "alu": (4, CfiKind.NONE, "count"),
    "c.alu": (2, CfiKind.NONE, "count"),
    "br": (4, CfiKind.COND, "branch"),
    "c.br": (2, CfiKind.COND, "branch"),
    "j": (4, CfiKind.JUMP, "target"),
    "c.j": (2, CfiKind.JUMP, "target"),
    "jr": (4, CfiKind.IJUMP, "targets"),
    "c.jr": (2, CfiKind.IJUMP, "targets"),
    "call": (4, CfiKind.CALL, "target"),
    # RV32C only, the one 2-byte direct call
    "c.jal": (2, CfiKind.CALL, "target"),
    "callr": (4, CfiKind.ICALL, "targets"),
    "c.callr": (2, CfiKind.ICALL, "targets"),
    "c.jalr": (2, CfiKind.ICALL, "targets"),
    "jal": (4, None, "link"),
    "jalr": (4, None, "registers"),
    "ret": (4, CfiKind.RET, "none"),
    "c.ret": (2, CfiKind.RET, "none"),
    "poppush": (4, CfiKind.POP_PUSH, "none"),
    "c.poppush": (2, CfiKind.POP_PUSH, "none"),
}

LINK_REGISTERS = frozenset(("ra", "t0"))
ABI_REGISTERS = frozenset(
    ["zero", "ra", "sp", "gp", "tp", "fp"]
    + [f"t{n}" for n in range(7)]
    + [f"s{n}" for n in range(12)]
    + [f"a{n}" for n in range(8)]
)


class ProgramError(Exception):
    pass


def register(name):
    """A register by its ABI name where it has one, checked."""
    if name not in ABI_REGISTERS and not re.fullmatch(r"x([0-9]|[12][0-9]|3[01])", name):
        raise ProgramError(f"unknown register {name}")
    return {"x1": "ra", "x5": "t0"}.get(name, name)


def jal_kind(rd):
    return CfiKind.CALL if register(rd) in LINK_REGISTERS else CfiKind.JUMP


def jalr_kind(rd, rs):
    """Kind of a jalr from the return-address hints of its registers."""
    rd = register(rd)
    rs = register(rs)
    links = rd in LINK_REGISTERS
    if links and rs in LINK_REGISTERS and rd != rs:
        return CfiKind.POP_PUSH
    if links:
        return CfiKind.ICALL
    if rs in LINK_REGISTERS:
        return CfiKind.RET
    return CfiKind.IJUMP


@dataclass
class Inst:
    pc: int
    size: int
    kind: CfiKind
    label: str | None = None
    target_names: list = field(default_factory=list)
    targets: list = field(default_factory=list)
    behaviour: str = ""
    line: int = 0
    stall: int = 0

    @property
    def halfwords(self):
        return self.size // 2


@dataclass(frozen=True)
class DynInst:
    pc: int
    size: int
    kind: CfiKind
    taken: bool
    target: int
    next_pc: int
    stall: int = 0

    @property
    def rvc(self):
        return self.size == 2


class Program:
    def __init__(self, name, insts, labels, entry):
        self.name = name
        self.insts = insts
        self.labels = labels
        self.entry = entry

    @classmethod
    def parse(cls, text, name="program"):
        insts = {}
        labels = {}
        pending_labels = []
        pc = None
        entry_name = None
        stall = 0
        for number, raw in cls._expand(text, name):
            line = re.split(r"[#;]", raw, maxsplit=1)[0].strip()
            while line:
                match = re.match(r"^([A-Za-z_][\w.]*):\s*(.*)$", line)
                if not match:
                    break
                pending_labels.append(match.group(1))
                line = match.group(2).strip()
            if not line:
                continue
            words = line.split()
            op = words[0]
            args = words[1:]

            # Directives
            if op == ".org":
                address = int(args[0], 0)
                if address & 1:
                    raise ProgramError(f"{name}:{number}: odd address")
                pc = address >> 1
                continue
            if op == ".entry":
                entry_name = args[0]
                continue
            if op == ".stall":
                stall = int(args[0])
                continue
            if pc is None:
                raise ProgramError(f"{name}:{number}: code before .org")
            if op == ".at":
                offset = int(args[0], 0)
                for pending in pending_labels:
                    labels[pending] = pc
                pending_labels = []
                while offset_of(pc) != offset:
                    insts[pc] = Inst(pc, 2, CfiKind.NONE, line=number)
                    pc += 1
                continue
            if op not in MNEMONICS:
                raise ProgramError(f"{name}:{number}: unknown mnemonic {op}")

            # Instructions
            size, kind, form = MNEMONICS[op]
            count = 1
            target_names = []
            behaviour = ""
            if form == "link":
                if len(args) != 2:
                    raise ProgramError(f"{name}:{number}: jal needs a register and a target")
                kind = jal_kind(args[0])
                form = "target"
                args = args[1:]
            elif form == "registers":
                if len(args) < 2:
                    raise ProgramError(f"{name}:{number}: jalr needs two registers")
                kind = jalr_kind(args[0], args[1])
                args = args[2:]
                form = "targets" if kind in (CfiKind.IJUMP, CfiKind.ICALL) else "none"
                if form == "none" and args:
                    raise ProgramError(f"{name}:{number}: a return takes no targets")
                if form == "targets" and not args:
                    raise ProgramError(f"{name}:{number}: jalr needs its targets")
            if form == "count":
                count = int(args[0]) if args else 1
            elif form == "branch":
                if len(args) != 2:
                    raise ProgramError(f"{name}:{number}: br needs a target and a pattern")
                target_names = [args[0]]
                behaviour = args[1]
            elif form == "target":
                target_names = [args[0]]
            elif form == "targets":
                target_names = args[0].split(",")
                behaviour = args[1] if len(args) > 1 else "cycle"
            for _ in range(count):
                label = pending_labels[-1] if pending_labels else None
                for pending in pending_labels:
                    if pending in labels:
                        raise ProgramError(f"{name}:{number}: label {pending} defined twice")
                    labels[pending] = pc
                pending_labels = []
                straddled = insts.get(pc - 1)
                if pc in insts or pc + size // 2 - 1 in insts or (straddled and straddled.size == 4):
                    raise ProgramError(f"{name}:{number}: code overlaps")
                insts[pc] = Inst(pc, size, kind, label, list(target_names), [], behaviour, number, stall)
                stall = 0
                pc = (pc + size // 2) & PC_MASK
        for pending in pending_labels:
            labels[pending] = pc

        # Check behaviours and resolve targets
        for inst in insts.values():
            if inst.kind == CfiKind.COND:
                Pattern(inst.behaviour, None, {})
            elif inst.behaviour:
                Selector(inst.behaviour, len(inst.target_names), None)
        for inst in insts.values():
            for target_name in inst.target_names:
                if target_name == ".next":
                    inst.targets.append((inst.pc + inst.halfwords) & PC_MASK)
                    continue
                if target_name not in labels:
                    raise ProgramError(f"{name}:{inst.line}: unknown label {target_name}")
                inst.targets.append(labels[target_name])
        if entry_name is not None:
            entry = labels[entry_name]
        else:
            entry = min(insts)
        return cls(name, insts, labels, entry)

    @staticmethod
    def _expand(text, name):
        """Numbered lines with each .rept COUNT ... .endr block repeated."""
        lines = []
        block = None
        for number, raw in enumerate(text.splitlines(), start=1):
            words = re.split(r"[#;]", raw, maxsplit=1)[0].split()
            if words and words[0] == ".rept":
                if block is not None:
                    raise ProgramError(f"{name}:{number}: nested .rept")
                block = (int(words[1], 0), [])
            elif words and words[0] == ".endr":
                if block is None:
                    raise ProgramError(f"{name}:{number}: .endr without .rept")
                lines += block[1] * block[0]
                block = None
            elif block is not None:
                block[1].append((number, raw))
            else:
                lines.append((number, raw))
        if block is not None:
            raise ProgramError(f"{name}: .rept without .endr")
        return lines

    @classmethod
    def load(cls, case_name):
        path = CASES_DIR / f"{case_name}.s"
        return cls.parse(path.read_text(), case_name)


# Conditional branch behaviours

class Pattern:
    def __init__(self, text, rng, history):
        self.text = text
        self.rng = rng
        self.history = history
        self.count = 0
        kind, _, arg = text.partition("=")
        self.kind = kind
        self.arg = arg
        if kind == "period" and not re.fullmatch(r"[TN]+", arg):
            raise ProgramError(f"bad period pattern {text}")
        if kind in ("loop", "exit") and int(arg) < 1:
            raise ProgramError(f"bad count in {text}")
        if kind not in ("T", "N", "first", "bias", "period", "loop", "exit", "corr", "random"):
            raise ProgramError(f"unknown pattern {text}")

    def next(self):
        count = self.count
        self.count += 1
        if self.kind == "T":
            return True
        if self.kind == "N":
            return False
        if self.kind == "first":
            return count == 0
        if self.kind == "random":
            return self.rng.random() < 0.5
        if self.kind == "bias":
            return self.rng.random() < float(self.arg)
        if self.kind == "period":
            return self.arg[count % len(self.arg)] == "T"
        if self.kind == "loop":
            return (count % int(self.arg)) != int(self.arg) - 1
        if self.kind == "exit":
            return (count % int(self.arg)) == int(self.arg) - 1
        return self._correlated()

    def _correlated(self):
        match = re.fullmatch(r"(!?)(\w+)(?:([\^&|])(!?)(\w+))?", self.arg)
        if not match:
            raise ProgramError(f"bad correlation {self.text}")
        first = self.history.get(match.group(2), False) ^ (match.group(1) == "!")
        if match.group(3) is None:
            return first
        second = self.history.get(match.group(5), False) ^ (match.group(4) == "!")
        operator = match.group(3)
        if operator == "^":
            return first ^ second
        if operator == "&":
            return first and second
        return first or second


class Selector:
    def __init__(self, text, count, rng):
        self.text = text
        self.count = count
        self.rng = rng
        self.step = 0
        if text.startswith("period="):
            self.sequence = [int(value) for value in text[7:].split(",")]
        elif text in ("cycle", "random"):
            self.sequence = None
        else:
            raise ProgramError(f"unknown target selection {text}")

    def next(self):
        step = self.step
        self.step += 1
        if self.text == "random":
            return self.rng.randrange(self.count)
        if self.sequence is None:
            return step % self.count
        return self.sequence[step % len(self.sequence)] % self.count


class Executor:
    """Runs a program from its entry and yields the true path."""

    def __init__(self, program, seed):
        self.program = program
        self.pc = program.entry
        self.stack = []
        self.history = {}
        self.max_depth = 0
        rng = random.Random(seed)
        self.state = {}
        for inst in program.insts.values():
            if inst.kind == CfiKind.COND:
                self.state[inst.pc] = Pattern(inst.behaviour, random.Random(rng.random()), self.history)
            elif len(inst.targets) > 1 or inst.behaviour:
                self.state[inst.pc] = Selector(
                    inst.behaviour or "cycle", len(inst.targets), random.Random(rng.random())
                )

    def step(self):
        inst = self.program.insts.get(self.pc)
        if inst is None:
            raise ProgramError(f"{self.program.name}: no instruction at {self.pc << 1:#x}")
        fall = (inst.pc + inst.halfwords) & PC_MASK
        taken = False
        target = 0
        if inst.kind == CfiKind.COND:
            taken = self.state[inst.pc].next()
            target = inst.targets[0]
        elif inst.kind in (CfiKind.JUMP, CfiKind.IJUMP, CfiKind.CALL, CfiKind.ICALL):
            taken = True
            selector = self.state.get(inst.pc)
            target = inst.targets[selector.next() if selector else 0]
            if inst.kind in (CfiKind.CALL, CfiKind.ICALL):
                self.stack.append(fall)
        elif inst.kind in (CfiKind.RET, CfiKind.POP_PUSH):
            if not self.stack:
                raise ProgramError(f"{self.program.name}: return with an empty stack")
            taken = True
            target = self.stack.pop()
            if inst.kind == CfiKind.POP_PUSH:
                self.stack.append(fall)
        self.max_depth = max(self.max_depth, len(self.stack))
        if inst.label is not None and inst.kind == CfiKind.COND:
            self.history[inst.label] = taken
        next_pc = target if taken else fall
        self.pc = next_pc
        return DynInst(inst.pc, inst.size, inst.kind, taken, target if taken else 0, next_pc, inst.stall)


class TruePath:
    """The true path as a list, extended on demand and trimmed behind commits."""

    def __init__(self, program, seed):
        self.executor = Executor(program, seed)
        self.base = 0
        self.insts = []

    def __getitem__(self, position):
        if position < self.base:
            raise IndexError(f"true-path position {position} was trimmed")
        while position - self.base >= len(self.insts):
            self.insts.append(self.executor.step())
        return self.insts[position - self.base]

    def trim(self, position):
        if position > self.base:
            del self.insts[: position - self.base]
            self.base = position


# Random programs

ALIAS_FLIP = (1 << 30) | (1 << 14)


class ProgramWriter:
    def __init__(self, seed, size, alias):
        self.rng = random.Random(seed)
        self.size = size
        self.alias = alias
        self.main = []
        self.regions = []
        self.serial = 0

    def label(self, stem):
        self.serial += 1
        return f"{stem}{self.serial}"

    def straight(self, lines, low=1, high=5):
        for _ in range(self.rng.randint(low, high)):
            lines.append("c.alu" if self.rng.random() < 0.5 else "alu")

    def branch_op(self):
        return "c.br" if self.rng.random() < 0.4 else "br"

    def direction(self):
        choice = self.rng.random()
        if choice < 0.3:
            return f"bias={self.rng.choice([0.05, 0.1, 0.9, 0.95, 0.98])}"
        if choice < 0.55:
            length = self.rng.randint(2, 9)
            return "period=" + "".join(self.rng.choice("TN") for _ in range(length))
        if choice < 0.7:
            return self.rng.choice(["T", "N"])
        if choice < 0.8:
            return "random"
        return f"bias={self.rng.choice([0.3, 0.5, 0.7])}"

    def construct(self, lines, depth):
        choice = self.rng.random()
        if choice < 0.18:
            self.straight(lines)
        elif choice < 0.36:
            skip = self.label("skip")
            lines.append(f"{self.branch_op()} {skip} {self.direction()}")
            self.straight(lines)
            lines.append(f"{skip}:")
        elif choice < 0.44:
            other = self.label("else")
            join = self.label("join")
            lines.append(f"{self.branch_op()} {other} {self.direction()}")
            self.straight(lines)
            lines.append(f"{self.rng.choice(['j', 'c.j'])} {join}")
            lines.append(f"{other}:")
            self.straight(lines)
            lines.append(f"{join}:")
        elif choice < 0.58 and depth < 2:
            head = self.label("loop")
            lines.append(f"{head}:")
            self.straight(lines, 1, 3)
            if self.rng.random() < 0.5:
                self.construct(lines, depth + 1)
            lines.append(f"{self.branch_op()} {head} loop={self.rng.randint(2, 12)}")
        elif choice < 0.66:
            names = [self.label("corr") for _ in range(3)]
            ends = [self.label("cend") for _ in range(3)]
            lines.append(f"{names[0]}: {self.branch_op()} {ends[0]} bias={self.rng.choice([0.3, 0.5, 0.7])}")
            self.straight(lines, 1, 2)
            lines.append(f"{ends[0]}:")
            lines.append(f"{names[1]}: {self.branch_op()} {ends[1]} random")
            self.straight(lines, 1, 2)
            lines.append(f"{ends[1]}:")
            operator = self.rng.choice("^&|")
            lines.append(f"{names[2]}: {self.branch_op()} {ends[2]} corr={names[0]}{operator}{names[1]}")
            self.straight(lines, 1, 2)
            lines.append(f"{ends[2]}:")
        elif choice < 0.76:
            function = self.label("leaf")
            body = [f"{function}:"]
            self.straight(body, 1, 6)
            if self.rng.random() < 0.5:
                skip = self.label("skip")
                body.append(f"{self.branch_op()} {skip} {self.direction()}")
                self.straight(body, 1, 3)
                body.append(f"{skip}:")
            body.append(self.rng.choice(["ret", "c.ret"]))
            self.regions.append(body)
            lines.append(f"call {function}")
        elif choice < 0.81:
            function = self.label("rec")
            base = self.label("base")
            body = [f"{function}:"]
            self.straight(body, 1, 2)
            body.append(f"{self.branch_op()} {base} exit={self.rng.randint(2, 40)}")
            self.straight(body, 0, 2)
            body.append(f"call {function}")
            body.append(f"{base}:")
            body.append(self.rng.choice(["ret", "c.ret"]))
            self.regions.append(body)
            lines.append(f"call {function}")
        elif choice < 0.88:
            join = self.label("sjoin")
            cases = [self.label("case") for _ in range(self.rng.randint(2, 4))]
            selection = self.rng.choice(["cycle", "random", "period=0,0,1,0,2"])
            mnemonic = self.rng.choice(["jr", "c.jr", "callr"])
            if mnemonic == "callr":
                for case in cases:
                    body = [f"{case}:"]
                    self.straight(body, 1, 3)
                    body.append("ret")
                    self.regions.append(body)
                lines.append(f"callr {','.join(cases)} {selection}")
            else:
                lines.append(f"{mnemonic} {','.join(cases)} {selection}")
                for case in cases:
                    lines.append(f"{case}:")
                    self.straight(lines, 1, 3)
                    lines.append(f"j {join}")
                lines.append(f"{join}:")
        elif choice < 0.92:
            routine = self.label("co")
            body = [f"{routine}:"]
            self.straight(body, 1, 3)
            body.append(self.rng.choice(["poppush", "c.poppush"]))
            self.straight(body, 1, 3)
            body.append("ret")
            self.regions.append(body)
            lines.append(f"call {routine}")
            self.straight(lines, 1, 3)
            lines.append(self.rng.choice(["poppush", "c.poppush"]))
        else:
            far = self.label("far")
            back = self.label("back")
            body = [f"{far}:"]
            self.straight(body, 1, 8)
            body.append(f"j {back}")
            self.regions.append(body)
            lines.append(f"j {far}")
            lines.append(f"{back}:")

    def text(self):
        lines = [".org 0x80000000", ".entry main", "main:"]
        body = []
        for _ in range(self.size):
            self.construct(body, 0)
        lines += body
        lines.append("j main")

        # Far code lands on chunks that alias the main loop in the BTB
        address = 0x80000000 + 0x8000
        alias_address = (0x80000000 ^ ALIAS_FLIP) + 0x20 * self.rng.randint(0, 8)
        for region in self.regions:
            span = (4 * len(region) + 0x1F) & ~0x1F
            if self.alias and region[0].startswith("far") and self.rng.random() < 0.7:
                lines.append(f".org {alias_address:#x}")
                alias_address += span + 0x20 * self.rng.randint(0, 2)
            else:
                lines.append(f".org {address:#x}")
                address += span + 0x20 * self.rng.randint(0, 3)
            lines += region
        return "\n".join(lines) + "\n"


def random_program(seed, size=40, alias=True):
    writer = ProgramWriter(seed, size, alias)
    return Program.parse(writer.text(), f"random{seed}")
