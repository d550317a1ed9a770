"""RISC-V programs to instruction streams: compile, run under QEMU user mode, decode."""

import re
import shutil
import subprocess
from array import array
from dataclasses import dataclass
from pathlib import Path

from model.defs import CfiKind

GCC = "riscv64-unknown-elf-gcc"
OBJDUMP = "riscv64-unknown-elf-objdump"
QEMU = "qemu-riscv64"

CFLAGS = [
    "-O2",
    "-march=rv64gc",
    "-mabi=lp64d",
    "-static",
    "-nostdlib",
    "-ffreestanding",
    "-fno-tree-loop-distribute-patterns",
    "-Wall",
    "-Wextra",
    "-Werror",
]

LINK_REGISTERS = (1, 5)

OBJDUMP_LINE = re.compile(r"^\s*([0-9a-f]+):\s+([0-9a-f]{4}|[0-9a-f]{8})\s")


class TraceError(Exception):
    pass


@dataclass
class Stream:
    """A dynamic instruction stream with halfword addresses."""

    name: str
    pc: array
    size: array
    kind: array
    taken: array
    next_pc: array

    def __len__(self):
        return len(self.pc)


def require_tools():
    missing = [tool for tool in (GCC, OBJDUMP, QEMU) if shutil.which(tool) is None]
    if missing:
        raise TraceError(
            f"missing {', '.join(missing)}: install the Debian packages gcc-riscv64-unknown-elf "
            "(with binutils-riscv64-unknown-elf) and qemu-user"
        )


def compile_program(source, support, output):
    """Links a program with the start-up file and runtime helpers."""
    command = [GCC, *CFLAGS, "-o", str(output), *[str(path) for path in support], str(source), "-lgcc"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise TraceError(f"compile of {source.name} failed:\n{result.stderr}")


def jalr_kind(rd, rs1):
    """Kind of a jalr by the return-address hints of the unprivileged ISA.

    A jalr that links and does not pop is an indirect call (ICALL), never a CALL.
    """
    rd_link = rd in LINK_REGISTERS
    rs1_link = rs1 in LINK_REGISTERS
    if rd_link and rs1_link and rd != rs1:
        return CfiKind.POP_PUSH
    if rd_link:
        return CfiKind.ICALL
    if rs1_link:
        return CfiKind.RET
    return CfiKind.IJUMP


def classify(word, size):
    """Kind of one instruction from its encoding."""
    if size == 4:
        opcode = word & 0x7F
        rd = (word >> 7) & 0x1F
        rs1 = (word >> 15) & 0x1F
        if opcode == 0x63:
            return CfiKind.COND
        if opcode == 0x6F:
            return CfiKind.CALL if rd in LINK_REGISTERS else CfiKind.JUMP
        if opcode == 0x67:
            return jalr_kind(rd, rs1)
        return CfiKind.NONE
    quadrant = word & 0x3
    funct3 = word >> 13
    if quadrant == 1 and funct3 == 5:
        return CfiKind.JUMP  # c.j
    if quadrant == 1 and funct3 in (6, 7):
        return CfiKind.COND  # c.beqz, c.bnez
    if quadrant == 2 and funct3 == 4:
        rs1 = (word >> 7) & 0x1F
        rs2 = (word >> 2) & 0x1F
        if rs2 == 0 and rs1 != 0:
            # c.jr writes x0, c.jalr writes x1
            return jalr_kind(1 if (word >> 12) & 1 else 0, rs1)
    return CfiKind.NONE


def decode(elf):
    """Byte address to (size in bytes, kind) for every instruction of the program."""
    result = subprocess.run([OBJDUMP, "-d", "-M", "no-aliases", str(elf)], capture_output=True, text=True)
    if result.returncode != 0:
        raise TraceError(f"objdump of {elf} failed:\n{result.stderr}")
    table = {}
    for line in result.stdout.splitlines():
        match = OBJDUMP_LINE.match(line)
        if not match:
            continue
        address = int(match.group(1), 16)
        text = match.group(2)
        size = len(text) // 2
        table[address] = (size, classify(int(text, 16), size))
    if not table:
        raise TraceError(f"no instructions decoded from {elf}")
    return table


def run_qemu(elf, log):
    """Runs the program with one instruction per translation block and logs every execution."""
    command = [QEMU, "-one-insn-per-tb", "-d", "exec,nochain", "-D", str(log), str(elf)]
    result = subprocess.run(command, capture_output=True, text=True, timeout=600)
    if result.returncode != 0:
        raise TraceError(f"{elf.name} exited with status {result.returncode}, its self-check failed")


def read_log(log, table, name):
    """Instruction stream from the execution log, checked against the static decode."""
    addresses = array("Q")
    with open(log, "r", encoding="ascii", errors="replace") as handle:
        for line in handle:
            if not line.startswith("Trace"):
                continue
            fields = line.split("/", 2)
            addresses.append(int(fields[1], 16))
    if len(addresses) < 2:
        raise TraceError(f"{name}: execution log holds {len(addresses)} instructions")

    count = len(addresses) - 1
    pc = array("q", bytes(8 * count))
    size = array("b", bytes(count))
    kind = array("b", bytes(count))
    taken = array("b", bytes(count))
    next_pc = array("q", bytes(8 * count))
    for position in range(count):
        address = addresses[position]
        following = addresses[position + 1]
        entry = table.get(address)
        if entry is None:
            raise TraceError(f"{name}: executed address {address:#x} is not in the disassembly")
        length, cfi = entry
        fall = address + length
        if cfi == CfiKind.NONE:
            if following != fall:
                raise TraceError(f"{name}: gap in the log after {address:#x} (next {following:#x})")
            went = False
        elif cfi == CfiKind.COND:
            went = following != fall
        else:
            went = True
        pc[position] = address >> 1
        size[position] = length >> 1
        kind[position] = int(cfi)
        taken[position] = went
        next_pc[position] = following >> 1
    return Stream(name, pc, size, kind, taken, next_pc)


def program_stream(source, support, work_dir):
    """Compiles, runs and decodes one C program; the last instruction (the exit call) is dropped."""
    work_dir.mkdir(parents=True, exist_ok=True)
    elf = work_dir / source.stem
    log = work_dir / f"{source.stem}.log"
    compile_program(source, support, elf)
    run_qemu(elf, log)
    stream = read_log(log, decode(elf), source.stem)
    log.unlink()
    return stream


def program_sources(folder):
    folder = Path(folder)
    support = [folder / "start.S", folder / "runtime.c"]
    sources = sorted(path for path in folder.glob("*.c") if path.name != "runtime.c")
    return support, sources
