#!/usr/bin/env bash
# Calendar unit test runner

set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/calendar/unit}
cases=$(realpath -m "${1:-$root/dv/tests/cases/calendar_unit.txt}")
jobs=${JOBS:-$(nproc)}
# Sources are named relative to the root, so that ccache can reuse the C++ of
# one copy of the tree in another.
sources=(dv/unit/calendar/waivers.vlt rtl/sqm_pkg.sv rtl/sqm_calendar_mux.sv rtl/sqm_first_set.sv
  rtl/sqm_calendar_plane.sv rtl/sqm_calendar_search.sv rtl/sqm_calendar.sv
  dv/unit/calendar/tb_calendar.sv)

command -v verilator >/dev/null || { echo "FAIL: verilator not found"; exit 1; }
[ -r "$cases" ] || { echo "FAIL: $cases not found"; exit 1; }

# Compile through ccache where it is installed
cd "$root" || exit 1
source "$root/scripts/ccache_env.sh"

# Build each configuration once
mkdir -p "$build"
configs=$(grep -v '^#' "$cases" | awk 'NF { print $1 "_" $2 }' | sort -u)
for config in $configs; do
  classes=${config%_*}
  buckets=${config#*_}
  echo "build: $classes classes, $buckets buckets per zone"
  if ! verilator --binary --assert -Wall --x-initial unique --x-assign unique -j "$jobs" \
    -GNUM_CLASSES="$classes" -GBUCKETS_PER_ZONE="$buckets" --top-module tb_calendar \
    --Mdir "$build/c${classes}_b${buckets}" -o sim "${sources[@]}" >"$build.c${classes}_b${buckets}.log" 2>&1; then
    cat "$build.c${classes}_b${buckets}.log"
    echo "FAIL: build of $classes classes, $buckets buckets per zone"
    exit 1
  fi
done

# Run every listed seed
passed=0
failed=0
while read -r classes buckets seed cycles; do
  case "$classes" in '#'* | '') continue ;; esac
  log=$build/c${classes}_b${buckets}_s${seed}.log
  echo "run: $classes classes, $buckets buckets per zone, seed $seed, $cycles cycles"
  "$build/c${classes}_b${buckets}/sim" +cycles="$cycles" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 >"$log" 2>&1
  status=$?
  grep -E 'passed, [0-9]+ failed$' "$log" | tail -n 1
  if [ $status -eq 0 ] && grep -q '^PASS$' "$log" && grep -q ' 0 failed$' "$log"; then
    passed=$((passed + 1))
  else
    grep -m 5 -E 'ERROR|%Error' "$log"
    echo "FAIL: seed $seed, see $log"
    failed=$((failed + 1))
  fi
done <"$cases"

echo "calendar unit: $passed passed, $failed failed"
if [ $failed -eq 0 ] && [ $passed -gt 0 ]; then
  echo "PASS"
else
  echo "FAIL"
  exit 1
fi
