"""Copies of the source tree with one mutant applied."""

import shutil
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
SIM_LIST = "dv/sim.f"
IGNORED = shutil.ignore_patterns("build", ".git", "__pycache__", ".pytest_cache", "sim_build", "*.pyc")


class LineGone(Exception):
    """The mutated line is no longer in its file."""


def copy_tree(destination):
    """Copy the working tree, without build output, to destination."""
    destination = Path(destination)
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(ROOT, destination, ignore=IGNORED, symlinks=True)
    return destination


def locate(lines, number, old):
    """Line index of the old text, at its recorded number or unique elsewhere."""
    if 0 < number <= len(lines) and lines[number - 1] == old:
        return number - 1
    matches = [index for index, text in enumerate(lines) if text == old]
    if len(matches) == 1:
        return matches[0]
    raise LineGone(f"line {number} of the table not found once in the file ({len(matches)} matches)")


def apply_mutant(tree, file_name, number, old, new):
    """Replace one line in the copy at tree and return its line number."""
    path = Path(tree) / file_name
    text = path.read_text()
    lines = text.split("\n")
    index = locate(lines, number, old)
    lines[index] = new
    path.write_text("\n".join(lines))
    return index + 1


def list_files(tree, list_name):
    """Source files named by a file list, following nested lists."""
    files = []
    for raw in (Path(tree) / list_name).read_text().splitlines():
        line = raw.split("//")[0].strip()
        if not line:
            continue
        if line.startswith("-f "):
            files += list_files(tree, line[3:].strip())
        elif not line.startswith("-") and not line.startswith("+"):
            files.append(line)
    return files


def check_build(tree, file_name):
    """Elaborate the simulation build as the tests do. Returns (ok, messages)."""
    command = ["verilator", "--lint-only", "--assert", "-Wno-MULTITOP", "-f", SIM_LIST]
    if file_name not in list_files(tree, SIM_LIST):
        command.append(file_name)
    result = subprocess.run(command, cwd=tree, capture_output=True, text=True)
    messages = [line for line in (result.stdout + result.stderr).splitlines() if line.startswith("%")]
    return result.returncode == 0, messages
