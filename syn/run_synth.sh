#!/usr/bin/env bash
# Synthesis and timing on ASAP7
#
# Usage: run_synth.sh WORK_DIR NAME=VALUE...
set -euo pipefail

work=$(realpath -m "$1")
shift
root=$(cd "$(dirname "$0")/.." && pwd)
top=sqm_top

# Check the flow and its tools
if [[ -z ${FLOW_HOME:-} || ! -f $FLOW_HOME/Makefile ]]; then
  echo "FAIL: FLOW_HOME does not point to the OpenROAD flow"
  exit 1
fi
for tool in yosys openroad sta python3; do
  command -v "$tool" >/dev/null || { echo "FAIL: $tool is not installed"; exit 1; }
done

# Copy the sources, so that edits during the run stay out of it
echo "copying rtl/ and syn/ to $work/src"
rm -rf "$work/src" "$work/results" "$work/logs" "$work/reports" "$work/objects"
mkdir -p "$work/src"
cp -r "$root/rtl" "$root/syn" "$work/src/"

# Turn NAME=VALUE into the flow's parameter list
params=""
for param in "$@"; do
  params+="${param%%=*} ${param#*=} "
done

export TMPDIR=/tmp
export SQM_SRC=$work/src
export SQM_TOP_PARAMS=$params
orfs=(make --no-print-directory -C "$work" -f "$FLOW_HOME/Makefile"
  DESIGN_CONFIG="$work/src/syn/config.mk" WORK_HOME="$work" NUM_CORES="$(nproc)")
results=$work/results/asap7/sqm/base
objects=$work/objects/asap7/sqm/base
reports=$work/reports/asap7/sqm/base
logs=$work/logs/asap7/sqm/base

# Synthesize with the flow's Yosys script
echo "synthesizing $top with $params"
start=$SECONDS
"${orfs[@]}" "$results/1_2_yosys.v"
echo "synthesis took $((SECONDS - start)) s"

# Model the RAM black boxes
python3 "$root/syn/ram_liberty.py" "$objects/ram_blackboxes.v" "$work/ram_blackboxes.lib"

# Time the netlist at the slow corner
libs=$("${orfs[@]}" print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
[[ -n $libs ]] || { echo "FAIL: the flow gave no Liberty files"; exit 1; }
start=$SECONDS
STA_LIBS="$libs $work/ram_blackboxes.lib" STA_NETLIST=$results/1_2_yosys.v STA_TOP=$top \
  STA_SDC=$work/src/syn/constraint.sdc STA_FAILING=$work/failing_endpoints.txt \
  sta -no_init -no_splash -exit "$root/syn/sta.tcl" 2>&1 | tee "$work/sta.log"
echo "timing took $((SECONDS - start)) s"

# Summarize
stat=$reports/synth_stat.txt
failing=$(grep -c '(VIOLATED)' "$work/failing_endpoints.txt" || true)
{
  echo "Synthesis and timing of $top ($params) on ASAP7 at the WC corner"
  echo
  echo "Cells"
  grep -E 'cells$|Chip area' "$stat" || { echo "FAIL: no cell count in $stat"; exit 1; }
  echo
  echo "RAM black boxes"
  grep -E '^\s+[0-9]+\s+.*sqm_ram_' "$stat" || echo "  none listed in $stat"
  echo
  echo "Timing at $(sed -n 's/^set clk_period //p' "$work/src/syn/constraint.sdc") ps"
  grep -E '^(worst slack|tns)' "$work/sta.log" || { echo "FAIL: no slack in $work/sta.log"; exit 1; }
  echo "failing setup endpoints $failing"
  echo
  sed -n '/^== Worst setup endpoints/,/^== Worst setup paths/p' "$work/sta.log" | sed '$d'
  sed -n '/^== Worst setup paths/,/^== Failing setup endpoints/p' "$work/sta.log" | sed '$d'
} >"$work/report.txt"
cat "$work/report.txt"
