#!/usr/bin/env python3
"""Mutant run"""

import argparse
import os
import re
import signal
import subprocess
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from mutants import ROOT, apply_row, build_check, make_tree, read_table, write_table

KNOWN_SURVIVORS = ROOT / "dv/mutants/known_survivors.txt"

# Each test prints one of these once its build is done and its first case starts
RUN_STARTED = re.compile(r"^(loss_calib: \d+ delay classes, seed|run: |== run )", re.M)


# Run one test command in a tree and judge it: pass, fail, no-build or timeout
def run_test(tree, command, timeout, log):
    start = time.time()
    process = subprocess.Popen(["bash", "-c", command], cwd=tree, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output = process.communicate(timeout=timeout)[0]
        verdict = "pass" if process.returncode == 0 else "fail"
    except subprocess.TimeoutExpired:
        # Stop the whole test, not only its shell
        os.killpg(process.pid, signal.SIGKILL)
        output, verdict = process.communicate()[0], "timeout"
    Path(log).write_text(output)
    if verdict == "fail" and not RUN_STARTED.search(output):
        verdict = "no-build"
    return verdict, int(time.time() - start)


def baseline(index, command, build, timeout):
    tree = build / f"baseline{index}"
    make_tree(tree)
    verdict, seconds = run_test(tree, command, timeout, tree / "test.log")
    prune(tree)
    print(f"baseline {verdict:9} {command} ({seconds} s, {tree}/test.log)", flush=True)
    return verdict


# Keep only the logs of a finished test, because each build takes hundreds of megabytes
def prune(tree):
    for path in sorted((Path(tree) / "build").rglob("*"), reverse=True):
        if path.is_dir() and not path.is_symlink():
            if not any(path.iterdir()):
                path.rmdir()
        elif not path.name.endswith(".log"):
            path.unlink()


def mutant(row, build, timeout, usable, keep):
    tree = build / row["id"]
    make_tree(tree)
    error = apply_row(tree, row)
    if error:
        status, detail = "stale", error
    elif not usable[row["test"]]:
        status, detail = "untested", "the unmutated test does not pass"
    elif build_error := build_check(tree / "rtl", row["file"]):
        status, detail = "no-build", build_error
    else:
        verdict, seconds = run_test(tree, row["test"], timeout, tree / "test.log")
        status = {"pass": "survived", "fail": "killed"}.get(verdict, verdict)
        detail = f"{seconds} s, {tree}/test.log"
        if not keep:
            prune(tree)
    print(f"{row['id']} {status:9} {row['file']}:{row['line']} {row['operator']} ({detail})", flush=True)
    return status


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy and run its test")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--build", default=str(ROOT / "build/mutants"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per test")
    parser.add_argument("--keep", action="store_true", help="keep the build products of each mutant")
    parser.add_argument("--update", action="store_true", help="write the results into the status column")
    parser.add_argument("ids", nargs="*", help="rows to run (default every row)")
    args = parser.parse_args()

    rows = [row for row in read_table(args.table) if not args.ids or row["id"] in args.ids]
    if not rows:
        raise SystemExit("FAIL: no mutants to run")
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # Check every named test passes on unmutated copies first
    commands = sorted({row["test"] for row in rows})
    print(f"mutants: {len(rows)} rows, {len(commands)} tests, {args.jobs} jobs", flush=True)
    with ThreadPoolExecutor(args.jobs) as pool:
        verdicts = pool.map(lambda pair: baseline(*pair, build, args.timeout), enumerate(commands, 1))
        usable = {command: verdict == "pass" for command, verdict in zip(commands, verdicts)}
        statuses = list(pool.map(lambda row: mutant(row, build, args.timeout, usable, args.keep), rows))

    if args.update:
        table = read_table(args.table)
        results = {row["id"]: status for row, status in zip(rows, statuses)}
        for row in table:
            row["status"] = results.get(row["id"], row["status"])
        write_table(args.table, table)

    # Survivors listed as known issues are reported but do not fail the run
    known = {}
    if KNOWN_SURVIVORS.exists():
        for line in KNOWN_SURVIVORS.read_text().splitlines():
            if line.strip() and not line.startswith("#"):
                known[line.split()[0]] = line.split(None, 1)[1] if " " in line.strip() else ""
    for row, status in zip(rows, statuses):
        if status == "survived" and row["id"] in known:
            print(f"KNOWN-SURVIVED {row['id']}: {known[row['id']]}")
    killed = statuses.count("killed")
    listed = sum(1 for row, status in zip(rows, statuses) if status == "survived" and row["id"] in known)
    failed = len(statuses) - killed - listed
    print(f"{'PASS' if failed == 0 else 'FAIL'}: {killed} passed, {failed} failed, {listed} known")
    raise SystemExit(failed != 0)


if __name__ == "__main__":
    main()
