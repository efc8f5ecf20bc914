#!/usr/bin/env bash
# Slushy-QM top-level regression

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build_dir=$(mkdir -p "${BUILD_DIR:-$root/build/verif}" && cd "${BUILD_DIR:-$root/build/verif}" && pwd)
known=$root/dv/tests/cases/known_failures.txt
jobs=${JOBS:-$(nproc)}
run_timeout=${RUN_TIMEOUT:-1200}
coverage=${COVERAGE:-0}
stop_on_fail=${STOP_ON_FAIL:-0}
lists=()
for list in "${@:-$root/dv/tests/cases/regress.txt}"; do
  lists+=("$(realpath -m "$list")")
done

# Sources are named relative to the root, so that the generated C++ is the
# same in every copy of the tree and ccache can reuse it across mutant copies.
cd "$root" || exit 1
tb_files=(
  dv/model/sqm_model_pkg.sv
  dv/tb/sqm_tb_pkg.sv
  dv/tb/sqm_apb_bfm.sv
  dv/tb/sqm_fabric_bfm.sv
  dv/tb/sqm_mac_bfm.sv
  dv/tb/sqm_bufmgr_bfm.sv
  dv/tb/sqm_scoreboard.sv
  dv/tb/sqm_regs_dpi.c
)
build_flags=(--binary --timing --assert -Wall -Wno-fatal -O3 --output-split-cfuncs 2000
  --timescale 1ps/1ps --x-assign unique --x-initial unique)
# Compile at -O2 instead of Verilator's -Os, which keeps the wide-vector
# helpers as calls. A coverage build stays at -Os, because its larger code
# missed the instruction cache more often at -O2 and ran slower. A mutant copy
# keeps each module in C++ files of its own, compiled one by one, so that
# ccache serves every module but the changed one, and stays at -Os, because it
# is built far more often than it runs. Such a build draws different random
# stimulus.
cover_files=()
if [ "$coverage" = 1 ]; then
  build_flags+=(--coverage-line --coverage-user)
  cover_files=(dv/coverage/sqm_cover_points.sv)
elif [ "${SEPARATE_MODULES:-0}" = 1 ]; then
  build_flags+=(-fno-inline --output-groups 0)
else
  build_flags+=(-MAKEFLAGS "OPT_FAST=-O2 OPT_GLOBAL=-O2")
fi
source "$root/scripts/ccache_env.sh"

config_params() {
  case "$1" in
    default) echo "16384 16384 4 4096" ;;
    min) echo "1024 2048 2 1024" ;;
    flows_max) echo "16384 2048 4 1024" ;;
    cells_max) echo "1024 16384 2 4096" ;;
    *) return 1 ;;
  esac
}

# Gather the runs of every list
for list in "${lists[@]}"; do
  [ -f "$list" ] || {
    echo "FAIL list $list is missing"
    exit 1
  }
done
runs=$build_dir/runs.list
grep -hv '^\s*#' "${lists[@]}" | awk 'NF' >"$runs"

# Check the reference model alone
echo "== model test"
mkdir -p "$build_dir/model"
if ! verilator --binary --timing -Wall -j 0 -Mdir "$build_dir/model/obj" --top-module sqm_model_test \
  -o sqm_model_test dv/model/sqm_model_pkg.sv dv/model/sqm_model_test.sv \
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

# Build each configuration named in the lists
if [ ! -f rtl/sqm.f ] || [ ! -f rtl/sqm_top.sv ]; then
  echo "FAIL rtl/sqm.f or rtl/sqm_top.sv is missing"
  exit 1
fi
configs=$(awk '{print $1}' "$runs" | sort -u)
build_one() {
  local config=$1 flows cells classes buckets
  read -r flows cells classes buckets <<<"$(config_params "$config")"
  mkdir -p "$build_dir/$config"
  verilator "${build_flags[@]}" -j "$jobs" -Mdir "$build_dir/$config/obj" --top-module tb_top -o tb \
    -GNUM_FLOWS="$flows" -GNUM_CELLS="$cells" -GNUM_DELAY_CLASSES="$classes" \
    -GBUCKETS_PER_ZONE="$buckets" -Idv/tb "${tb_files[@]}" -F rtl/sqm.f dv/tb/tb_top.sv \
    "${cover_files[@]}" >"$build_dir/$config/build.log" 2>&1
}
pids=()
for config in $configs; do
  if ! params=$(config_params "$config"); then
    echo "FAIL unknown configuration $config in ${lists[*]}"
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

# Mask the figures of a verdict, so that a listed miss matches at any value
verdict_shape() {
  sed -E 's/[0-9]+(\.[0-9]+)?/#/g' <<<"$1"
}

# Run one line of the lists, with its own coverage file in a coverage build
run_one() {
  local line="$1"
  local config test seed args log data start status verdict listed expected
  read -r config test seed args <<<"$line"
  log="$build_dir/$config/logs/$test.$seed.log"
  data="$build_dir/coverage/$config.$test.$seed.dat"
  mkdir -p "$(dirname "$log")"
  [ "$coverage" = 1 ] && args="$args +verilator+coverage+file+$data"
  start=$(date +%s)
  # shellcheck disable=SC2086
  (cd "$build_dir/$config" && timeout "$run_timeout" ./obj/tb +test="$test" +seed="$seed" $args) \
    >"$log" 2>&1
  status=$?
  verdict=$(grep -E '^(PASS|FAIL) ' "$log" | tail -1)

  # Take the expected verdict of a listed line, between its first and last " | "
  listed=$(awk -v c="$config" -v t="$test" -v s="$seed" \
    '$1 == c && $2 == t && $3 == s { print; exit }' "$known" 2>/dev/null)
  expected=""
  if [ -n "$listed" ]; then
    expected=${listed#* | }
    expected=${expected% | *}
    [[ "$listed" == *" | "*" | "* ]] || expected="(none, the line of known_failures.txt gives no verdict)"
  fi

  if [ $status -eq 0 ] && [[ "$verdict" == PASS* ]]; then
    if [ -z "$listed" ]; then
      echo "PASS $config $test $seed ($(($(date +%s) - start)) s)"
      return 0
    fi
    echo "LISTED-PASS $config $test $seed: passed, but known_failures.txt lists it, remove its line"
    [ "$stop_on_fail" = 1 ] && exit 255
    return 0
  fi
  # Keep coverage of passing runs only
  rm -f "$data"
  if [ -z "$verdict" ]; then
    verdict="no verdict (exit $status): $(grep -m1 -E '%Error|%Fatal' "$log"), see $log"
  fi

  # A listed line is a known failure only with the verdict that the list expects
  if [ -n "$listed" ] && [[ "$verdict" == "FAIL $test seed=$seed "* ]] &&
    [ "$(verdict_shape "${verdict#FAIL "$test" seed="$seed" }")" = "$(verdict_shape "$expected")" ]; then
    echo "KNOWN-FAIL $config $test $seed: $verdict"
    return 0
  fi
  echo "FAIL $config $test $seed: $verdict"
  [ -n "$listed" ] && echo "   listed in known_failures.txt with the verdict: $expected"
  # Exit status 255 makes xargs start no further run
  [ "$stop_on_fail" = 1 ] && exit 255
  return 0
}
export -f run_one verdict_shape
export build_dir known run_timeout coverage stop_on_fail

rm -rf "$build_dir/coverage"
mkdir -p "$build_dir/coverage"
echo "== run $(wc -l <"$runs") tests on $jobs jobs"
results=$build_dir/results.txt
xargs -P "$jobs" -I{} bash -c 'run_one "$@"' _ {} <"$runs" | tee "$results"

passed=$(grep -c '^PASS' "$results")
known_failed=$(grep -c '^KNOWN-FAIL' "$results")
listed_passed=$(grep -c '^LISTED-PASS' "$results")
unexpected=$(($(grep -c '^FAIL' "$results") + listed_passed))
missing=$(($(wc -l <"$runs") - passed - known_failed - unexpected))
if [ "$missing" -gt 0 ]; then
  echo "FAIL $missing runs not started after the first failure"
  unexpected=$((unexpected + missing))
fi
[ "$coverage" = 1 ] && printf '%s\n' "${lists[@]}" >"$build_dir/coverage/lists.txt"
summary="$passed passed, $unexpected failed, $known_failed known failures"
[ "$listed_passed" -gt 0 ] &&
  summary="$summary ($listed_passed of the failed passed but are listed in known_failures.txt)"
echo "$summary"
[ "$unexpected" -eq 0 ]
