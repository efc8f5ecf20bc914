"""Mutant table, working copies and build check"""

import csv
import re
import shutil
import subprocess
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COLUMNS = ["id", "file", "line", "old", "new", "operator", "kind", "test", "status"]


def read_table(path):
    if not Path(path).exists():
        return []
    with open(path, newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t", quoting=csv.QUOTE_NONE))
    for row in rows:
        if list(row) != COLUMNS:
            raise SystemExit(f"FAIL: {path} does not have the columns {' '.join(COLUMNS)}")
        row["line"] = int(row["line"])
    return rows


def write_table(path, rows):
    Path(path).parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w", newline="") as handle:
        writer = csv.DictWriter(handle, COLUMNS, delimiter="\t", quoting=csv.QUOTE_NONE,
                                lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def source_lines(rtl, file):
    return (Path(rtl) / Path(file).name).read_text().split("\n")


# Copy the working tree, leaving out build products and history
def make_tree(destination):
    shutil.rmtree(destination, ignore_errors=True)
    shutil.copytree(ROOT, destination, symlinks=True,
                    ignore=lambda folder, names: ["build", ".git"] if Path(folder) == ROOT else [])


# Find the line of a row as the occurrence of its old text nearest to its recorded line
def locate(tree, row):
    if not (Path(tree) / row["file"]).exists():
        return None, f"line gone: {row['file']} no longer exists"
    lines = source_lines(Path(tree) / "rtl", row["file"])
    matches = [number for number, text in enumerate(lines, 1) if text.strip() == row["old"]]
    if not matches:
        return None, f"line gone: the old text no longer occurs in {row['file']}"
    return min(matches, key=lambda number: (abs(number - row["line"]), number)), None


# Apply one row to a tree and record the line it was found at
def apply_row(tree, row):
    number, error = locate(tree, row)
    if error:
        return error
    row["line"] = number
    path = Path(tree) / row["file"]
    lines = path.read_text().split("\n")
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


# Elaborate the mutated unit with its packages and whatever it instantiates
def build_check(rtl, file):
    rtl = Path(rtl)
    packages = [rtl / name for name in (rtl / "sqm.f").read_text().split() if name.endswith("_pkg.sv")]
    command = ["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
               "--top-module", Path(file).stem, "-y", str(rtl), *map(str, packages)]
    if rtl / Path(file).name not in packages:
        command.append(str(rtl / Path(file).name))
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode == 0:
        return None
    errors = [line for line in result.stderr.splitlines() if line.startswith("%Error")]
    return re.sub(r"^%Error: \S*/", "", errors[0] if errors else result.stderr.strip()[:200])
