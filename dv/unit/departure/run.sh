#!/usr/bin/env bash
# Departure unit test runner

set -u
root=$(cd "$(dirname "$0")/../../.." && pwd)
build=${BUILD_DIR:-$root/build/departure/unit}
cases=$(realpath -m "${1:-$root/dv/tests/cases/departure_unit.txt}")
known=$root/dv/tests/cases/known_failures.txt
jobs=${JOBS:-$(nproc)}
timeout=${RUN_TIMEOUT:-600}
# The whole RTL file list is read, so that a unit split into more files still builds.
# Sources are named relative to the root, so that ccache can reuse the C++ of
# one copy of the tree in another.
sources=(dv/unit/departure/waivers.vlt -F rtl/sqm.f dv/unit/departure/departure_model_pkg.sv
  dv/unit/departure/tb_departure.sv)

command -v verilator >/dev/null || { echo "FAIL: verilator not found"; exit 1; }
[ -r "$cases" ] || { echo "FAIL: $cases not found"; exit 1; }
for source in "$root/rtl/sqm.f" "$root/dv/unit/departure/tb_departure.sv"; do
  [ -r "$source" ] || { echo "FAIL: $source not found"; exit 1; }
done

# Compile through ccache where it is installed
cd "$root" || exit 1
source "$root/scripts/ccache_env.sh"

# Build each configuration once
mkdir -p "$build"
configs=$(grep -v '^#' "$cases" | awk 'NF { print $1 "x" $2 }' | sort -u)
for config in $configs; do
  classes=${config%x*}
  buckets=${config#*x}
  echo "build: $classes classes, $buckets buckets per zone"
  if ! verilator --binary --assert -Wall --x-initial unique --x-assign unique -j "$jobs" \
    -GNUM_CLASSES="$classes" -GBUCKETS_PER_ZONE="$buckets" --top-module tb_departure \
    -Idv/unit/departure --Mdir "$build/$config" -o sim "${sources[@]}" \
    >"$build/$config.build.log" 2>&1; then
    tail -n 30 "$build/$config.build.log"
    echo "FAIL: build of $classes classes, $buckets buckets per zone"
    exit 1
  fi
done

# Run every listed case and seed
passed=0
failed=0
known_failed=0
while read -r classes buckets name seed; do
  case "$classes" in '#'* | '') continue ;; esac
  config=${classes}x${buckets}
  log=$build/$config.$name.$seed.log
  echo "run: $classes classes, $buckets buckets per zone, case $name, seed $seed"
  timeout "$timeout" "$build/$config/sim" +case="$name" +seed="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 >"$log" 2>&1
  status=$?
  grep -E '^case .*: (PASS|FAIL)' "$log"
  if [ $status -eq 0 ] && grep -q "^PASS tb_departure" "$log"; then
    passed=$((passed + 1))
  elif grep -qE "^departure-$config $name $seed( |$)" "$known" 2>/dev/null; then
    echo "KNOWN-FAIL: case $name, seed $seed ($(grep -E "^departure-$config $name $seed( |$)" "$known" | cut -d' ' -f4-))"
    known_failed=$((known_failed + 1))
  else
    grep -m 5 -E '^ERROR|%Error' "$log"
    [ $status -eq 124 ] && echo "timed out after $timeout s"
    echo "FAIL: case $name, seed $seed, see $log"
    failed=$((failed + 1))
  fi
done <"$cases"

echo "departure unit: $passed passed, $failed failed, $known_failed known failures"
if [ $failed -eq 0 ] && [ $passed -gt 0 ]; then
  echo "PASS"
else
  echo "FAIL"
  exit 1
fi
