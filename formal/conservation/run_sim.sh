#!/usr/bin/env bash
# Conservation harness assertions in Verilator

set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
build=${BUILD_DIR:-$root/build/formal/conservation_sim}
runs=${RUNS:-$(grep -v "^#" "$root/dv/tests/cases/conservation_seeds.txt")}
cycles=${CYCLES:-20000}
jobs=${JOBS:-$(nproc)}

command -v verilator >/dev/null || { echo "FAIL: verilator not found"; exit 1; }
mkdir -p "$build"

# Compile through ccache where it is installed, with sources named relative to
# the root so that ccache can reuse the C++ of one copy of the tree in another
cd "$root" || exit 1
source "$root/scripts/ccache_env.sh"

# Build the harness with its random stimulus
echo "build: conservation harness, 16 flows, 16 cells, 1 delay class, 64 buckets per zone"
if ! verilator --binary --assert -Wall --x-initial unique --x-assign unique -j "$jobs" \
  --top-module conservation_tb --Mdir "$build/obj" -o sim lint/waivers.vlt \
  -F rtl/sqm.f formal/conservation/conservation_proof.sv \
  formal/conservation/conservation_tb.sv >"$build/build.log" 2>&1; then
  cat "$build/build.log"
  echo "FAIL: build of the conservation harness"
  exit 1
fi

# Run every seed with its reset length in cycles
passed=0
failed=0
for run in $runs; do
  seed=${run%:*}
  reset_cycles=${run#*:}
  log=$build/seed$seed.log
  echo "run: seed $seed, $cycles cycles, resets of $reset_cycles cycles"
  "$build/obj/sim" +seed="$seed" +cycles="$cycles" +reset_cycles="$reset_cycles" \
    +verilator+seed+"$seed" +verilator+rand+reset+2 >"$log" 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^PASS" "$log"; then
    passed=$((passed + 1))
  else
    grep -E "Error|FAIL" "$log" | head -n 3
    echo "seed $seed failed, see $log"
    failed=$((failed + 1))
  fi
done

echo "$passed passed, $failed failed"
if [ $failed -ne 0 ]; then
  echo "FAIL: conservation harness in simulation"
  exit 1
fi
echo "PASS: conservation harness in simulation"
