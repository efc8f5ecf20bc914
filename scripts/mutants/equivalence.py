#!/usr/bin/env python3
"""Mutant equivalence proof with eqy or a SymbiYosys miter"""

import argparse
import os
import re
import subprocess
from pathlib import Path

from mutants import ROOT, apply_row, make_tree, read_table

EQY = """[gold]
read_slang -DSYNTHESIS {gold_files} --top {top} {params}
prep -top {top}
memory_map

[gate]
read_slang -DSYNTHESIS {gate_files} --top {top} {params}
prep -top {top}
memory_map

{match}
[strategy sat]
use sat
depth {depth}
timeout {sat_timeout}

[strategy sby]
use sby
depth {depth}
engine smtbmc yices
"""


SBY = """[options]
mode prove
depth {depth}

[engines]
{engine}

[script]
read_slang -D SYNTHESIS --top {top} {names} {params}
prep -top {top}

[files]
{files}
"""


# Prove the unit and its mutant equal in a miter, renaming the mutated module
def miter_proof(args, row, work, files, params):
    unit = Path(row["file"]).stem
    miter = (ROOT / args.miter).resolve()
    gate = work / f"{unit}_gate.sv"
    text = (work / "gate" / row["file"]).read_text()
    gate.write_text(re.sub(rf"\bmodule\s+{unit}\b", f"module {unit}_gate", text, count=1))
    paths = [ROOT / file for file in files] + [gate, miter]
    (work / "proof.sby").write_text(SBY.format(
        engine=args.engine, depth=args.depth, top=miter.stem, names=" ".join(path.name for path in paths),
        params=params, files="\n".join(str(path) for path in paths)))
    command = ["sby", "-f", "-d", str(work / "sby"), str(work / "proof.sby")]
    return subprocess.run(command, capture_output=True, text=True)


# Elaborate the unit as eqy reads it and write its netlist without source locations
def netlist(files, top, params, output):
    script = (f"read_slang -DSYNTHESIS {' '.join(map(str, files))} --top {top} {params}; "
              f"prep -top {top}; memory_map; attrmap -remove src; attrmap -modattr -remove src; "
              f"write_rtlil {output}")
    return subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)


def main():
    parser = argparse.ArgumentParser(description="Prove a mutant equivalent to the unit it changes")
    parser.add_argument("id")
    parser.add_argument("--param", action="append", default=[], help="NAME=VALUE of the unit")
    parser.add_argument("--nomatch", action="append", default=[],
                        help="signal of the unit to prove inside its partition, such as a recoded state")
    parser.add_argument("--depth", type=int, default=5)
    parser.add_argument("--sat-timeout", type=int, default=60,
                        help="seconds of the sat strategy on a partition before sby takes it over")
    parser.add_argument("--miter", help="SystemVerilog miter of the unit and <unit>_gate, "
                        "proved with SymbiYosys instead of eqy")
    parser.add_argument("--engine", default="smtbmc yices", help="SymbiYosys engine of a miter proof")
    parser.add_argument("--structural", action="store_true",
                        help="pass when the unit and its mutant elaborate to the same netlist")
    parser.add_argument("--build", default=str(ROOT / "build/mutants/equivalence"))
    args = parser.parse_args()

    row = next(row for row in read_table(ROOT / "dv/mutants/mutants.tsv") if row["id"] == args.id)
    work = Path(args.build).resolve() / args.id
    make_tree(work / "gate")
    error = apply_row(work / "gate", row)
    if error:
        raise SystemExit(f"FAIL: {error}")

    # Prove the changed unit alone, reading every RTL file for its submodules
    unit = Path(row["file"])
    files = [f"rtl/{name}" for name in (ROOT / "rtl/sqm.f").read_text().split()]
    params = " ".join(f"-G {param}" for param in args.param)
    if args.miter:
        result = miter_proof(args, row, work, files, params)
        (work / "sby.log").write_text(result.stdout + result.stderr)
        verdict = "PASS" if result.returncode == 0 and "DONE (PASS" in result.stdout else "FAIL"
        print(f"{verdict}: {args.id} {row['file']} miter proof, see {work}/sby.log")
        raise SystemExit(verdict != "PASS")
    if args.structural:
        results = [netlist([tree / file for file in files], unit.stem, params, work / f"{side}.il")
                   for side, tree in (("gold", ROOT), ("gate", work / "gate"))]
        (work / "netlist.log").write_text("".join(r.stdout + r.stderr for r in results))
        same = (all(r.returncode == 0 for r in results)
                and (work / "gold.il").read_text() == (work / "gate.il").read_text())
        verdict = "PASS" if same else "FAIL"
        print(f"{verdict}: {args.id} {row['file']} netlist identity, see {work}/netlist.log")
        raise SystemExit(verdict != "PASS")
    match = ""
    if args.nomatch:
        lines = "".join(f"gold-nomatch {name}\ngate-nomatch {name}\n" for name in args.nomatch)
        match = f"[match {unit.stem}]\n{lines}\n"
    (work / "proof.eqy").write_text(EQY.format(
        gold_files=" ".join(str(ROOT / file) for file in files),
        gate_files=" ".join(str(work / "gate" / file) for file in files),
        top=unit.stem, params=params, depth=args.depth, sat_timeout=args.sat_timeout,
        match=match))
    command = ["eqy", "-j", os.environ.get("JOBS", "2"), "-f", "-d", str(work / "eqy"), str(work / "proof.eqy")]
    result = subprocess.run(command, capture_output=True, text=True)
    (work / "eqy.log").write_text(result.stdout + result.stderr)
    verdict = "PASS" if result.returncode == 0 and "DONE (PASS" in result.stdout else "FAIL"
    print(f"{verdict}: {args.id} {row['file']} equivalence, see {work}/eqy.log")
    raise SystemExit(verdict != "PASS")


if __name__ == "__main__":
    main()
