#!/usr/bin/env bash
# Test runner
#
# Usage: run_tests.sh LOG_DIR NAME=COMMAND...
# The last "N passed, N failed" line of each command counts, with the known
# failures that it lists after it ("N known failures"). A command that
# prints no such line counts as one failure, and so does a non-zero exit
# with no failure counted.
set -euo pipefail

log_dir=$1
shift
mkdir -p "$log_dir"
rm -f "$log_dir/summary.txt"

# Run one command, tagging its lines with its name
run_one() {
  local name=$1 command=$2 log=$log_dir/$1.log start=$SECONDS status=0
  bash -c "$command" </dev/null 2>&1 | tee "$log" | sed -u "s/^/[$name] /" || status=${PIPESTATUS[0]}
  echo "$status $((SECONDS - start))" >"$log.status"
}

# Start every command at once, because each leaves cores idle while it builds
pids=()
for test in "$@"; do
  echo "RUN: ${test%%=*}: ${test#*=}"
  run_one "${test%%=*}" "${test#*=}" &
  pids+=($!)
done
for pid in "${pids[@]}"; do
  wait "$pid" || true
done

# Add up the last summary line of each command
total_passed=0
total_failed=0
total_known=0
summary=()
for test in "$@"; do
  name=${test%%=*}
  log=$log_dir/$name.log
  read -r status elapsed <"$log.status"
  line=$(grep -E '^([^:]*: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1 || true)
  if [[ -z $line ]]; then
    summary+=("FAIL: $name printed no summary line (exit $status, ${elapsed} s)")
    total_failed=$((total_failed + 1))
    continue
  fi
  passed=$(sed -E 's/^([^:]*: )?([0-9]+) passed.*/\2/' <<<"$line")
  failed=$(sed -E 's/^([^:]*: )?[0-9]+ passed, ([0-9]+) failed.*/\2/' <<<"$line")
  known=0
  if [[ $line =~ ([0-9]+)\ known\ failures ]]; then
    known=${BASH_REMATCH[1]}
  fi
  if ((status != 0 && failed == 0)); then
    failed=1
  fi
  total_passed=$((total_passed + passed))
  total_failed=$((total_failed + failed))
  total_known=$((total_known + known))
  summary+=("$name: $passed passed, $failed failed, $known known failures (exit $status, ${elapsed} s)")
done

echo "Test summary"
printf '  %s\n' "${summary[@]}"
if ((total_failed == 0 && total_passed > 0)); then
  echo "PASS: test"
else
  echo "FAIL: test"
fi
echo "$total_passed passed, $total_failed failed, $total_known known failures" |
  tee "$log_dir/summary.txt"
((total_failed == 0 && total_passed > 0))
