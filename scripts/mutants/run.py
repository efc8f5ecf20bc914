#!/usr/bin/env python3
"""Mutant run"""

import argparse
import os
import re
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

from mutants import ROOT, apply_row, build_check, make_tree, read_table, write_table

KNOWN_SURVIVORS = ROOT / "dv/mutants/known_survivors.txt"
VERDICTS = ("equivalent", "waived", "open")
MOST_WAIVED = 2

# Each test prints one of these once its build is done and its first case starts
RUN_STARTED = re.compile(r"^(loss_calib: \d+ delay classes, seed|run: |== run )", re.M)

# A top-level run stopped by the wall-clock limit of run_regress.sh exits with 124 or 137
RUN_TIMED_OUT = re.compile(r"^FAIL .*no verdict \(exit (124|137)\)", re.M)


# Run one test command in a tree and judge it: pass, fail, no-build or timeout
def run_test(tree, command, timeout, log, environment, started=None):
    start = time.time()
    with open(log, "w") as output:
        process = subprocess.Popen(["bash", "-c", command], cwd=tree, stdout=output,
                                   stderr=subprocess.STDOUT, start_new_session=True, env=environment)
        verdict = None
        while verdict is None:
            try:
                process.wait(timeout=2)
                verdict = "pass" if process.returncode == 0 else "fail"
            except subprocess.TimeoutExpired:
                if time.time() - start > timeout:
                    # Stop the whole test, not only its shell
                    os.killpg(process.pid, signal.SIGKILL)
                    process.wait()
                    verdict = "timeout"
            if started and RUN_STARTED.search(Path(log).read_text(errors="replace")):
                started.set()
    if started:
        started.set()
    text = Path(log).read_text(errors="replace")
    if verdict == "fail" and not RUN_STARTED.search(text):
        verdict = "no-build"
    elif verdict == "fail" and RUN_TIMED_OUT.search(text):
        verdict = "timeout"
    return verdict, int(time.time() - start)


# Keep only the logs of a finished test, because each build takes hundreds of megabytes
def prune(tree):
    for path in sorted((Path(tree) / "build").rglob("*"), reverse=True):
        if path.is_dir() and not path.is_symlink():
            if not any(path.iterdir()):
                path.rmdir()
        elif not path.name.endswith(".log"):
            path.unlink()


def baseline(index, command, build, timeout, environment, built, previous, slots):
    previous.wait()
    tree = build / f"baseline{index}"
    with slots:
        make_tree(tree)
        environment = dict(environment, STOP_ON_FAIL="0")
        verdict, seconds = run_test(tree, command, timeout, tree / "test.log", environment, built)
        prune(tree)
    print(f"baseline {verdict:9} {command} ({seconds} s, {tree}/test.log)", flush=True)
    return verdict


def mutant(row, build, timeout, baselines, environment, keep, built, slots):
    built.wait()
    with slots:
        return mutant_run(row, build, timeout, baselines, environment, keep)


def mutant_run(row, build, timeout, baselines, environment, keep):
    tree = build / row["id"]
    make_tree(tree)
    error = apply_row(tree, row)
    if error:
        status, detail = "gone", f"{error}; remove the row with scripts/mutants/draw.py --prune"
    elif build_error := build_check(tree / "rtl", row["file"]):
        status, detail = "no-build", build_error
    else:
        verdict, seconds = run_test(tree, row["test"], timeout, tree / "test.log", environment)
        status = {"pass": "survived", "fail": "killed"}.get(verdict, verdict)
        detail = f"{seconds} s, {tree}/test.log"
        if not keep:
            prune(tree)
        # A kill counts only where the test passes without the mutant
        if status == "killed" and baselines[row["test"]].result() != "pass":
            status, detail = "untested", "the unmutated test does not pass"
    print(f"{row['id']} {status:9} {row['file']} {row['operator']} ({detail})", flush=True)
    return status


# Read the survivors: id, verdict and reason, and the proof arguments of an equivalent one
def read_survivors():
    survivors = {}
    for number, line in enumerate(KNOWN_SURVIVORS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split(None, 2)
        if len(fields) < 3 or fields[1] not in VERDICTS:
            sys.exit(f"FAIL: {KNOWN_SURVIVORS} line {number} is not 'id verdict reason'")
        reason, _, proof = fields[2].partition(" proof: ")
        if fields[1] == "equivalent" and not proof:
            sys.exit(f"FAIL: {KNOWN_SURVIVORS} line {number} names no proof")
        survivors[fields[0]] = {"verdict": fields[1], "reason": reason, "proof": proof.split()}
    return survivors


# Run the eqy proof of a survivor listed as equivalent
def prove(row, survivor, build):
    command = [sys.executable, str(ROOT / "scripts/mutants/equivalence.py"), row["id"],
               "--build", str(build / "equivalence"), *survivor["proof"]]
    result = subprocess.run(command, capture_output=True, text=True)
    print(result.stdout.strip() or result.stderr.strip(), flush=True)
    return "equivalent" if result.returncode == 0 else "survived"


def main():
    parser = argparse.ArgumentParser(description="Apply each mutant to a copy and run its test")
    parser.add_argument("--table", default=str(ROOT / "dv/mutants/mutants.tsv"))
    parser.add_argument("--build", default=str(ROOT / "build/mutants"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2),
                        help="tests at once, baselines included, each using JOBS jobs (default 2)")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per test")
    parser.add_argument("--keep", action="store_true", help="keep the build products of each mutant")
    parser.add_argument("--update", action="store_true", help="write the results into the status column")
    parser.add_argument("ids", nargs="*", help="rows to run (default every row)")
    args = parser.parse_args()

    rows = [row for row in read_table(args.table) if not args.ids or row["id"] in args.ids]
    if not rows:
        sys.exit("FAIL: no mutants to run")
    survivors = read_survivors()
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)

    # Share one compiler cache between the copies, build the top level with separate modules so
    # that a mutant recompiles its own module only, and stop a top-level list at its first failure
    environment = dict(os.environ, STOP_ON_FAIL="1", JOBS=os.environ.get("JOBS", "2"),
                       SEPARATE_MODULES="1",
                       CCACHE_DIR=os.environ.get("CCACHE_DIR", str(ROOT / "build/ccache")))

    # Run the unmodified tests beside the mutants, and the longest tests first. Each baseline
    # starts once the one before it has built, and a mutant once the baseline of its test has
    # built, so that their builds find the C++ of that baseline in ccache.
    commands = sorted({row["test"] for row in rows})
    rows.sort(key=lambda row: "run_regress" not in row["test"])
    built = {command: threading.Event() for command in commands}
    previous = [threading.Event()] + [built[command] for command in commands]
    previous[0].set()
    print(f"mutants: {len(rows)} rows, {len(commands)} tests, {args.jobs} jobs", flush=True)
    slots = threading.Semaphore(args.jobs)
    with ThreadPoolExecutor(args.jobs + len(commands)) as pool:
        baselines = {command: pool.submit(baseline, index, command, build, args.timeout, environment,
                                          built[command], previous[index - 1], slots)
                     for index, command in enumerate(commands, 1)}
        futures = [pool.submit(mutant, row, build, args.timeout, baselines, environment, args.keep,
                               built[row["test"]], slots)
                   for row in rows]
        statuses = [future.result() for future in futures]
        usable = {command: future.result() == "pass" for command, future in baselines.items()}

    # Prove the survivors listed as equivalent, and hold the others to their listing
    for index, (row, status) in enumerate(zip(rows, statuses)):
        if status == "survived" and not usable[row["test"]]:
            statuses[index] = "untested"
        elif status == "survived" and survivors.get(row["id"], {}).get("verdict") == "equivalent":
            statuses[index] = prove(row, survivors[row["id"]], build)

    if args.update:
        table = read_table(args.table)
        results = {row["id"]: (status, row["line"]) for row, status in zip(rows, statuses)}
        for row in table:
            row["status"], row["line"] = results.get(row["id"], (row["status"], row["line"]))
        write_table(args.table, table)

    # Report the listed survivors. A waived one and an open one that the known
    # issues list do not fail the run, and every other survivor does.
    waived = [key for key, survivor in survivors.items() if survivor["verdict"] == "waived"]
    known = 0
    listed_open = 0
    for row, status in zip(rows, statuses):
        survivor = survivors.get(row["id"])
        if status == "survived" and survivor and survivor["verdict"] != "equivalent":
            print(f"KNOWN-SURVIVED {row['id']} ({survivor['verdict']}): {survivor['reason']}")
            known += survivor["verdict"] == "waived"
            listed_open += survivor["verdict"] == "open"
    passed = sum(status in ("killed", "equivalent") for status in statuses)
    failed = len(statuses) - passed - known - listed_open
    if len(waived) > MOST_WAIVED:
        print(f"FAIL: {len(waived)} survivors are waived, at most {MOST_WAIVED} may be")
        failed += 1
    print("summary: " + ", ".join(f"{statuses.count(s)} {s}" for s in sorted(set(statuses))))
    print(f"{'PASS' if failed == 0 else 'FAIL'}: {passed} passed, {failed} failed, {known} waived, "
          f"{listed_open} open and listed as known issues")
    sys.exit(failed != 0)


if __name__ == "__main__":
    main()
