#!/usr/bin/env bash
# Slushy-QM top-level regression

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build_dir=${BUILD_DIR:-$root/build/verif}
list=${1:-$root/dv/tests/cases/regress.txt}
known=$root/dv/tests/cases/known_failures.txt
jobs=${JOBS:-$(nproc)}
run_timeout=${RUN_TIMEOUT:-1200}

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
    flows_max) echo "16384 2048 4 1024" ;;
    cells_max) echo "1024 16384 2 4096" ;;
    *) return 1 ;;
  esac
}

# Check the reference model alone
echo "== model test"
mkdir -p "$build_dir/model"
if ! verilator --binary --timing -Wall -j 0 -Mdir "$build_dir/model/obj" --top-module sqm_model_test \
  -o sqm_model_test "$root/dv/model/sqm_model_pkg.sv" "$root/dv/model/sqm_model_test.sv" \
  >"$build_dir/model/build.log" 2>&1; then
  echo "FAIL model test build, see $build_dir/model/build.log"
  exit 1
fi
if ! "$build_dir/model/obj/sqm_model_test" >"$build_dir/model/run.log" 2>&1 ||
  ! grep -q '^PASS' "$build_dir/model/run.log"; then
  echo "FAIL model test, see $build_dir/model/run.log"
  exit 1
fi
grep '^PASS' "$build_dir/model/run.log"

# Build each configuration named in the list
if [ ! -f "$root/rtl/sqm.f" ] || [ ! -f "$root/rtl/sqm_top.sv" ]; then
  echo "FAIL rtl/sqm.f or rtl/sqm_top.sv is missing"
  exit 1
fi
configs=$(grep -v '^\s*#' "$list" | awk 'NF {print $1}' | sort -u)
build_one() {
  local config=$1 flows cells classes buckets
  read -r flows cells classes buckets <<<"$(config_params "$config")"
  mkdir -p "$build_dir/$config"
  (cd "$root" && verilator --binary --timing --assert -Wall -Wno-fatal -O3 -j 0 \
    --timescale 1ps/1ps --x-assign unique --x-initial unique \
    -Mdir "$build_dir/$config/obj" --top-module tb_top -o tb \
    -GNUM_FLOWS="$flows" -GNUM_CELLS="$cells" -GNUM_DELAY_CLASSES="$classes" \
    -GBUCKETS_PER_ZONE="$buckets" -I"$root/dv/tb" \
    "${tb_files[@]}" -F "$root/rtl/sqm.f" "$root/dv/tb/tb_top.sv") \
    >"$build_dir/$config/build.log" 2>&1
}
pids=()
for config in $configs; do
  if ! params=$(config_params "$config"); then
    echo "FAIL unknown configuration $config in $list"
    exit 1
  fi
  echo "== build $config (flows, cells, delay classes, buckets: $params)"
  build_one "$config" &
  pids+=($!)
done
build_failed=0
index=0
for config in $configs; do
  if ! wait "${pids[$index]}"; then
    echo "FAIL build of $config, see $build_dir/$config/build.log"
    build_failed=1
  else
    echo "   $config built with $(grep -c '%Warning' "$build_dir/$config/build.log") Verilator warnings"
  fi
  index=$((index + 1))
done
[ $build_failed -eq 0 ] || exit 1

# Run one line of the list
run_one() {
  local line="$1"
  local config test seed args log start status verdict
  read -r config test seed args <<<"$line"
  log="$build_dir/$config/logs/$test.$seed.log"
  mkdir -p "$(dirname "$log")"
  start=$(date +%s)
  # shellcheck disable=SC2086
  (cd "$build_dir/$config" && timeout "$run_timeout" ./obj/tb +test="$test" +seed="$seed" $args) \
    >"$log" 2>&1
  status=$?
  verdict=$(grep -E '^(PASS|FAIL) ' "$log" | tail -1)
  if [ $status -eq 0 ] && [[ "$verdict" == PASS* ]]; then
    echo "PASS $config $test $seed ($(($(date +%s) - start)) s)"
  else
    if [ -z "$verdict" ]; then
      verdict="no verdict (exit $status): $(grep -m1 -E '%Error|%Fatal' "$log"), see $log"
    fi
    if grep -qE "^$config $test $seed( |$)" "$known" 2>/dev/null; then
      echo "KNOWN-FAIL $config $test $seed: $verdict"
    else
      echo "FAIL $config $test $seed: $verdict"
    fi
  fi
}
export -f run_one
export build_dir known run_timeout

echo "== run $(grep -cv '^\s*#\|^\s*$' "$list") tests on $jobs jobs"
results=$(mktemp)
grep -v '^\s*#' "$list" | awk 'NF' | xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} |
  tee "$results"

passed=$(grep -c '^PASS' "$results")
failed=$(grep -c '^FAIL\|^KNOWN-FAIL' "$results")
unexpected=$(grep -c '^FAIL' "$results")
rm -f "$results"
echo "$passed passed, $failed failed ($((failed - unexpected)) known)"
[ "$unexpected" -eq 0 ]
