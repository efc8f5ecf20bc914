#!/usr/bin/env bash
# Slushy-QM code coverage

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build_dir=$(realpath -m "${BUILD_DIR:-$root/build/verif}")
lists=()
for list in "${@:-$root/dv/tests/cases/regress.txt}"; do
  lists+=("$(realpath -m "$list")")
done
exclusions=$root/dv/coverage/exclusions.txt
cover_points=$root/dv/coverage/cover_points.md
target=${TARGET:-90}
start=$SECONDS
cd "$root" || exit 1

# Check the tools and inputs
for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || {
    echo "FAIL: $tool is not installed"
    exit 1
  }
done
for file in "${lists[@]}" "$exclusions" "$cover_points" rtl/sqm.f; do
  [ -f "$file" ] || {
    echo "FAIL: $file is missing"
    exit 1
  }
done

# Reuse the coverage of the last regression when it ran these lists and no
# source has changed since, otherwise run the regression with coverage here.
# The files that only steer this report do not count as sources.
lists_done=$build_dir/coverage/lists.txt
if [ -f "$lists_done" ] && [ "$(cat "$lists_done")" = "$(printf '%s\n' "${lists[@]}")" ] &&
  [ -z "$(find rtl dv sw -type f -newer "$lists_done" ! -path dv/coverage/exclusions.txt ! -path dv/coverage/cover_points.md \
    ! -path dv/coverage/known_shortfalls.txt ! -name README.md -print -quit)" ]; then
  echo "== reuse the coverage of the regression in $build_dir"
else
  echo "== run the regression with coverage"
  COVERAGE=1 BUILD_DIR=$build_dir dv/run_regress.sh "${lists[@]}"
  [ -f "$lists_done" ] || {
    echo "FAIL: the regression left no coverage data"
    exit 1
  }
fi
results=$build_dir/results.txt
rm -rf "$build_dir/annotate"

# Merge the runs and annotate the sources
echo "== merge $(find "$build_dir/coverage" -name '*.dat' | wc -l) coverage files"
if ! verilator_coverage --write "$build_dir/merged.dat" "$build_dir"/coverage/*.dat \
  >"$build_dir/merge.log" 2>&1; then
  echo "FAIL: verilator_coverage merge, see $build_dir/merge.log"
  exit 1
fi
if ! verilator_coverage --write-info "$build_dir/merged.info" "$build_dir/merged.dat" \
  >>"$build_dir/merge.log" 2>&1 ||
  ! verilator_coverage --annotate "$build_dir/annotate" --annotate-points "$build_dir/merged.dat" \
    >"$build_dir/annotate.log" 2>&1; then
  echo "FAIL: verilator_coverage report, see $build_dir/merge.log and $build_dir/annotate.log"
  exit 1
fi

# Report each RTL file against the target
python3 - "$root" "$build_dir" "$exclusions" "$cover_points" "$target" <<'EOF'
import fnmatch, os, re, sys
from collections import defaultdict

root, build_dir, exclusions_path, cover_points_path, target = sys.argv[1:]
target = float(target)
failures = []

# Read the RTL files of the build
rtl = [line.strip() for line in open(os.path.join(root, "rtl/sqm.f"))
       if line.strip() and not line.startswith("#")]
rtl = [os.path.basename(name) for name in rtl]
source = {file: open(os.path.join(root, "rtl", file)).read().splitlines() for file in rtl}

# Find the sections between `ifndef SYNTHESIS and its `endif
def synthesis_off(lines):
    ranges, stack = [], []
    for number, text in enumerate(lines, 1):
        word = text.split()
        if word and word[0] in ("`ifdef", "`ifndef"):
            stack.append((number, word[0] == "`ifndef" and word[1:2] == ["SYNTHESIS"]))
        elif word and word[0] == "`endif" and stack:
            first, off = stack.pop()
            if off:
                ranges.append((first, number))
    return ranges

# Read the exclusions: file, line or range, reason
rules = []
for number, text in enumerate(open(exclusions_path), 1):
    text = text.strip()
    if not text or text.startswith("#"):
        continue
    match = re.match(r"rtl/(\S+)\s+(\d+|\d+-\d+|all|ifndef-SYNTHESIS)\s+(\S.*)$", text)
    files = [f for f in rtl if match and fnmatch.fnmatch(f, match[1])]
    if not files:
        failures.append(f"exclusions.txt line {number} is not 'rtl/file line[-line] reason'")
        continue
    for file in files:
        if match[2] == "all":
            spans = [(1, len(source[file]))]
        elif match[2] == "ifndef-SYNTHESIS":
            spans = synthesis_off(source[file])
        else:
            first, _, last = match[2].partition("-")
            spans = [(int(first), int(last or first))]
        rules.append({"file": file, "spans": spans, "line": number, "numeric": match[2][0].isdigit(),
                      "points": 0, "all": match[2] == "all",
                      "sections": match[2] == "ifndef-SYNTHESIS"})

# Sum the merged points over module variants and instances
points = defaultdict(int)
for text in open(os.path.join(build_dir, "merged.dat"), encoding="latin-1"):
    if not text.startswith("C '"):
        continue
    body, count = text.rsplit("' ", 1)
    fields = dict(item.split("\x02", 1) for item in body[3:].split("\x01") if "\x02" in item)
    key = (os.path.basename(fields["f"]), int(fields["l"]), fields.get("n", ""), fields.get("t", ""),
           fields.get("o", ""))
    points[key] += int(count)

# Count line and branch points per file
table = defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excluded": 0})
uncovered = []
user = defaultdict(int)
for (file, line, column, kind, name), count in sorted(points.items()):
    if kind == "user":
        user[name] += count
        continue
    if kind not in ("line", "branch") or file not in rtl:
        continue
    rule = next((r for r in rules if r["file"] == file
                 and any(first <= line <= last for first, last in r["spans"])), None)
    if rule and (count == 0 or not rule["numeric"]):
        rule["points"] += 1
        table[file]["excluded"] += 1
        continue
    table[file][kind][1] += 1
    table[file][kind][0] += count > 0
    if count == 0:
        uncovered.append(f"rtl/{file}:{line} {kind} {name}")
for rule in rules:
    if rule["numeric"] and rule["points"] == 0:
        failures.append(f"exclusions.txt line {rule['line']} matches no uncovered point in rtl/{rule['file']}")
    if rule["all"] and rule["points"] != 0:
        failures.append(f"exclusions.txt line {rule['line']} removes {rule['points']} points of rtl/{rule['file']}, "
                        "which it marks as having none")
sections = defaultdict(int)
for rule in rules:
    if rule["sections"]:
        sections[rule["line"]] += rule["points"]
for number, count in sections.items():
    if count == 0:
        failures.append(f"exclusions.txt line {number} matches no point in an `ifndef SYNTHESIS section")

# Print the table
def percent(hit, total):
    return 100.0 * hit / total if total else 100.0

print(f"{'file':28} {'lines':>18} {'branches':>18} {'excluded':>9}  verdict")
totals = {"line": [0, 0], "branch": [0, 0]}
for file in rtl:
    row = table.get(file)
    if row is None or row["line"][1] + row["branch"][1] == 0:
        module = any(re.match(r"\s*module\b", text) for text in source[file])
        waived = any(r["all"] and r["file"] == file for r in rules)
        if module and not waived:
            failures.append(f"rtl/{file} has no coverage points and no exclusion")
        print(f"{file:28} {'no points':>18} {'':18} {row['excluded'] if row else 0:>9}  "
              f"{'FAIL' if module and not waived else '-'}")
        continue
    cells = []
    verdict = "ok"
    for kind in ("line", "branch"):
        hit, total = row[kind]
        totals[kind][0] += hit
        totals[kind][1] += total
        cells.append(f"{hit:5}/{total:<5} {percent(hit, total):5.1f}%")
        if percent(hit, total) < target:
            verdict = "FAIL"
            failures.append(f"rtl/{file} {kind} coverage {percent(hit, total):.1f}% is below {target:g}%")
    print(f"{file:28} {cells[0]:>18} {cells[1]:>18} {row['excluded']:>9}  {verdict}")
cells = [f"{h:5}/{t:<5} {percent(h, t):5.1f}%" for h, t in totals.values()]
print(f"{'total':28} {cells[0]:>18} {cells[1]:>18}")
for kind, (hit, total) in totals.items():
    if percent(hit, total) < target:
        failures.append(f"total {kind} coverage {percent(hit, total):.1f}% is below {target:g}%")
with open(os.path.join(build_dir, "uncovered.txt"), "w") as handle:
    handle.write("".join(f"{text}\n" for text in uncovered))
print(f"uncovered points ({len(uncovered)}, also in {build_dir}/uncovered.txt):")
for text in uncovered:
    print(f"  {text}")

# Check the cover points: a cover property label, or an RTL line whose taken arm was hit
rows = re.findall(r"^\|\s*`(\w+)`\s*\|[^|]*\|([^|]*)\|", open(cover_points_path).read(), re.M)
if not rows:
    failures.append("cover_points.md lists no cover point")
print("cover points:")
seen = 0
for name, evidence in rows:
    where = re.match(r"\s*rtl/(\S+)\s+`(.+)`\s*$", evidence)
    if where:
        file, fragment = where[1], where[2]
        lines = [n for n, text in enumerate(source.get(file, []), 1) if fragment in text]
        if len(lines) != 1:
            failures.append(f"cover point {name}: `{fragment}` is on {len(lines)} lines of rtl/{file}")
            continue
        arms = [count for (f, line, _, kind, arm), count in points.items()
                if f == file and line == lines[0] and kind in ("line", "branch")
                and arm not in ("else", "cond_else")]
        if not arms:
            failures.append(f"cover point {name}: rtl/{file}:{lines[0]} has no coverage point")
            continue
        count, evidence = max(arms), f"rtl/{file}:{lines[0]}"
    elif name in user:
        count, evidence = user[name], "cover property"
    else:
        failures.append(f"cover point {name} has no cover property or RTL line")
        continue
    seen += count > 0
    print(f"  {'seen' if count else 'MISSED':6} {count:>10}  {name} ({evidence})")
    if count == 0:
        failures.append(f"cover point {name} was never hit")
print(f"{seen} of {len(rows)} cover points seen")

# Shortfalls listed as known issues are reported but do not fail the target
known = []
known_path = os.path.join(root, "dv/coverage/known_shortfalls.txt")
if os.path.exists(known_path):
    for line in open(known_path):
        if line.strip() and not line.startswith("#"):
            known.append([part.strip() for part in line.split("|", 1)])
open_failures = []
for failure in failures:
    match = next((reason for key, reason in known if failure.startswith(key)), None)
    if match is None:
        open_failures.append(failure)
        print(f"FAIL: {failure}")
    else:
        print(f"KNOWN: {failure} ({match})")
sys.exit(1 if open_failures else 0)
EOF
report=$?

# Count the runs that failed
failed=$(grep -c '^FAIL' "$results")
[ "$failed" -eq 0 ] || echo "FAIL: $failed runs of the regression failed and were not merged"
echo "   finished in $((SECONDS - start)) s"
if [ $report -eq 0 ] && [ "$failed" -eq 0 ]; then
  echo "PASS: coverage"
else
  echo "FAIL: coverage"
  exit 1
fi
