#!/usr/bin/env bash
# Synthesis and timing on ASAP7
#
# Usage: run_synth.sh WORK_DIR TOP [NAME=VALUE...]
set -euo pipefail

# The body is a function, so that bash reads all of it before the run starts
# and an edit or a checkout during a long run cannot change the run.
main() {
  local work top root syn time_limit
  work=$(realpath -m "$1")
  top=$2
  shift 2
  root=$(cd "$(dirname "$0")/.." && pwd)
  syn=$work/src/syn
  time_limit=${SYNTH_TIME_LIMIT:-7200}

  # Check the flow and its tools
  if [[ -z ${FLOW_HOME:-} || ! -f $FLOW_HOME/Makefile ]]; then
    echo "FAIL: FLOW_HOME does not point to the OpenROAD flow"
    exit 1
  fi
  for tool in yosys sta python3 timeout; do
    command -v "$tool" >/dev/null || { echo "FAIL: $tool is not installed"; exit 1; }
  done

  # Copy the sources, so that edits during the run stay out of it
  echo "copying rtl/ and syn/ to $work/src"
  rm -rf "$work"
  mkdir -p "$work/src"
  cp -r "$root/rtl" "$root/syn" "$work/src/"

  # Turn NAME=VALUE into the flow's parameter list
  local overrides="$*" params="" param
  for param in "$@"; do
    params+="${param%%=*} ${param#*=} "
  done

  export TMPDIR=/tmp
  export SQM_SRC=$work/src
  export SQM_TOP=$top
  export SQM_TOP_PARAMS=$params
  local orfs=(make --no-print-directory -C "$work" -f "$FLOW_HOME/Makefile"
    DESIGN_CONFIG="$syn/config.mk" WORK_HOME="$work" NUM_CORES=2)
  local results=$work/results/asap7/sqm/base
  local objects=$work/objects/asap7/sqm/base
  local reports=$work/reports/asap7/sqm/base
  local logs=$work/logs/asap7/sqm/base

  # Synthesize with the flow's Yosys scripts
  echo "synthesizing $top ${overrides:-with its default parameters}, log in $logs"
  local start=$SECONDS status=0
  timeout "$time_limit" "${orfs[@]}" "$results/1_2_yosys.v" >"$work/flow.log" 2>&1 || status=$?
  if ((status == 124)); then
    echo "FAIL: synthesis did not finish within $time_limit s"
    exit 1
  elif ((status != 0)); then
    tail -n 20 "$work/flow.log"
    echo "FAIL: synthesis stopped, see $work/flow.log"
    exit 1
  fi
  local synth_time=$((SECONDS - start)) synth_cpu
  synth_cpu=$(awk '/^Elapsed time: .* CPU time: user/ { cpu += $7 + $9; runs++ }
    END { if (runs == 2) printf "%.0f", cpu }' \
    "$logs/1_1_yosys_canonicalize.log" "$logs/1_2_yosys.log")
  [[ -n $synth_cpu ]] || { echo "FAIL: no CPU time in the Yosys logs in $logs"; exit 1; }
  echo "synthesis took $synth_time s ($synth_cpu s of CPU time)"

  # Model the RAM black boxes
  local libs
  libs=$("${orfs[@]}" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
  [[ -n $libs ]] || { echo "FAIL: the flow gave no Liberty files"; exit 1; }
  if grep -q '^module sqm_ram_' "$objects/ram_blackboxes.v"; then
    python3 "$syn/ram_liberty.py" "$objects/ram_blackboxes.v" "$work/ram_blackboxes.lib"
    libs+=" $work/ram_blackboxes.lib"
  else
    echo "no RAM black box in $top"
  fi

  # Count cells and area per unit
  local units=$work/units.txt
  python3 "$syn/unit_stat.py" "$reports/synth_stat.txt" "$results/1_2_yosys.v" "$top" "$units"

  # Time the netlist at the slow corner
  echo "timing $top at the slow corner"
  start=$SECONDS
  local timing=$work/timing.txt report=$work/report.txt
  STA_LIBS=$libs STA_NETLIST=$results/1_2_yosys.v STA_TOP=$top STA_UNITS=$units \
    STA_SDC=$syn/constraint.sdc STA_REPORT=$timing \
    timeout "$time_limit" sta -no_init -no_splash -exit "$syn/sta.tcl" >"$work/sta.log" 2>&1 \
    || { tail -n 20 "$work/sta.log"; echo "FAIL: timing stopped, see $work/sta.log"; exit 1; }
  local sta_time=$((SECONDS - start))
  echo "timing took $sta_time s"

  # Check that every section of the report is there
  local section
  for section in Summary Units "Worst paths per unit" "Worst setup paths" "Constraint checks" "Worst path in full"; do
    grep -qx "== $section" "$timing" || { echo "FAIL: $timing has no section $section"; exit 1; }
  done

  # Check the cell count against the flow's own statistics
  # The last count of the statistics is the one that includes the submodules.
  local stat_cells sta_cells
  stat_cells=$(awk '/ cells$/ { cells = $1 } END { print cells }' "$reports/synth_stat.txt")
  sta_cells=$(awk '$1 == "cells" { cells = $2 } $1 == "RAM" { rams = $4 }
    END { print cells + rams }' "$timing")
  if [[ -z $stat_cells || $stat_cells != "$sta_cells" ]]; then
    echo "FAIL: the flow counts ${stat_cells:-no} cells and the timing netlist $sta_cells"
    exit 1
  fi

  # Write the report and print its summary
  {
    echo "Synthesis and timing of $top${overrides:+ ($overrides)} on ASAP7 at the WC corner"
    echo "synthesis $synth_time s ($synth_cpu s of CPU time), timing $sta_time s"
    echo
    cat "$timing"
  } >"$report"
  sed -n '/^== Units/,/^$/p' "$report"
  sed -n '/^== Summary/,/^$/p' "$report"
  echo "report in $report"

  # Fail on negative setup slack or constraint problems
  local slack
  slack=$(awk '$1 == "worst" && $2 == "setup" { print $4 }' "$report")
  [[ $slack =~ ^-?[0-9]+\.[0-9]$ ]] || { echo "FAIL: no worst setup slack in $report"; exit 1; }
  if ! sed -n '/^== Constraint checks/{n;p}' "$report" | grep -qx none; then
    echo "FAIL: $top has constraint problems, see $report"
    exit 1
  fi
  if [[ $slack == -* ]]; then
    echo "FAIL: $top misses timing by $slack ps"
    exit 1
  fi
  echo "PASS: $top meets timing with $slack ps to spare"
}

main "$@"
