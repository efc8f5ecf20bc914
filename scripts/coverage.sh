#!/usr/bin/env bash
# Slushy-QM code coverage

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build_dir=${BUILD_DIR:-$root/build/coverage}
list=${1:-$root/dv/tests/cases/regress.txt}
known=$root/dv/tests/cases/known_failures.txt
exclusions=$root/dv/coverage/exclusions.txt
cover_points=$root/dv/coverage/cover_points.md
jobs=${JOBS:-4}
run_timeout=${RUN_TIMEOUT:-1200}
target=${TARGET:-90}
start=$SECONDS

tb_files=(
  "$root/dv/model/sqm_model_pkg.sv"
  "$root/dv/tb/sqm_tb_pkg.sv"
  "$root/dv/tb/sqm_apb_bfm.sv"
  "$root/dv/tb/sqm_fabric_bfm.sv"
  "$root/dv/tb/sqm_mac_bfm.sv"
  "$root/dv/tb/sqm_bufmgr_bfm.sv"
  "$root/dv/tb/sqm_scoreboard.sv"
)

config_params() {
  case "$1" in
    default) echo "16384 16384 4 4096" ;;
    min) echo "1024 2048 2 1024" ;;
    *) return 1 ;;
  esac
}

# Check the tools and inputs
for tool in verilator verilator_coverage python3; do
  command -v "$tool" >/dev/null || {
    echo "FAIL: $tool is not installed"
    exit 1
  }
done
for file in "$list" "$exclusions" "$cover_points" "$root/rtl/sqm.f"; do
  [ -f "$file" ] || {
    echo "FAIL: $file is missing"
    exit 1
  }
done
rm -rf "$build_dir/data" "$build_dir/annotate"
mkdir -p "$build_dir/data"

# Copy the RTL, so that the report and the annotation read what was built
rm -rf "$build_dir/rtl"
cp -r "$root/rtl" "$build_dir/rtl"

# Build each configuration with coverage, two build jobs each
configs=$(grep -v '^\s*#' "$list" | awk 'NF {print $1}' | sort -u)
build_one() {
  local config=$1 flows cells classes buckets
  read -r flows cells classes buckets <<<"$(config_params "$config")"
  mkdir -p "$build_dir/$config"
  (cd "$root" && verilator --binary --timing --assert -Wall -Wno-fatal -O3 -j 2 \
    --coverage-line --coverage-user \
    --timescale 1ps/1ps --x-assign unique --x-initial unique \
    -Mdir "$build_dir/$config/obj" --top-module tb_top -o tb \
    -GNUM_FLOWS="$flows" -GNUM_CELLS="$cells" -GNUM_DELAY_CLASSES="$classes" \
    -GBUCKETS_PER_ZONE="$buckets" -I"$root/dv/tb" \
    "${tb_files[@]}" -F "$build_dir/rtl/sqm.f" "$root/dv/tb/tb_top.sv" \
    "$root/dv/coverage/sqm_cover_points.sv") \
    >"$build_dir/$config/build.log" 2>&1
}
pids=()
for config in $configs; do
  config_params "$config" >/dev/null || {
    echo "FAIL: unknown configuration $config in $list"
    exit 1
  }
  echo "== build $config with coverage"
  build_one "$config" &
  pids+=($!)
done
index=0
for config in $configs; do
  wait "${pids[$index]}" || {
    echo "FAIL: build of $config, see $build_dir/$config/build.log"
    exit 1
  }
  index=$((index + 1))
done
echo "   built in $((SECONDS - start)) s"

# Run one line of the list with its own coverage file
run_one() {
  local config test seed args log data status verdict
  read -r config test seed args <<<"$1"
  log="$build_dir/$config/logs/$test.$seed.log"
  data="$build_dir/data/$config.$test.$seed.dat"
  mkdir -p "$(dirname "$log")"
  # shellcheck disable=SC2086
  (cd "$build_dir/$config" && timeout "$run_timeout" ./obj/tb +test="$test" +seed="$seed" $args \
    +verilator+coverage+file+"$data") >"$log" 2>&1
  status=$?
  verdict=$(grep -E '^(PASS|FAIL) ' "$log" | tail -1)
  if [ $status -eq 0 ] && [[ "$verdict" == PASS* ]] && [ -s "$data" ]; then
    echo "PASS $config $test $seed"
    return
  fi
  rm -f "$data"
  if grep -qE "^$config $test $seed( |$)" "$known" 2>/dev/null; then
    echo "KNOWN-FAIL $config $test $seed (not merged)"
  else
    echo "FAIL $config $test $seed (exit $status, see $log)"
  fi
}
export -f run_one
export build_dir known run_timeout

echo "== run $(grep -cv '^\s*#\|^\s*$' "$list") tests on $jobs jobs"
results=$build_dir/runs.txt
grep -v '^\s*#' "$list" | awk 'NF' | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} |
  tee "$results"
echo "   runs done after $((SECONDS - start)) s"

# Merge the runs and annotate the sources
echo "== merge $(find "$build_dir/data" -name '*.dat' | wc -l) coverage files"
if ! verilator_coverage --write "$build_dir/merged.dat" "$build_dir"/data/*.dat \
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
rtl = [line.strip() for line in open(os.path.join(build_dir, "rtl/sqm.f"))
       if line.strip() and not line.startswith("#")]
rtl = [os.path.basename(name) for name in rtl]
source = {file: open(os.path.join(build_dir, "rtl", file)).read().splitlines() for file in rtl}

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
                      "points": 0, "all": match[2] == "all"})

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
[ "$failed" -eq 0 ] || echo "FAIL: $failed runs failed and were not merged"
echo "   finished in $((SECONDS - start)) s"
if [ $report -eq 0 ] && [ "$failed" -eq 0 ]; then
  echo "PASS: coverage"
else
  echo "FAIL: coverage"
  exit 1
fi
