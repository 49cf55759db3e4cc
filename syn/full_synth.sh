#!/usr/bin/env bash
# Full-size synthesis and timing of the LLC
#
# Usage: full_synth.sh WORK_HOME [TOP]
# TOP is bbl_llc unless given, and bbl_slice takes one slice at its full size.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$1
top=${2:-bbl_llc}
: "${FLOW_HOME:?FLOW_HOME must point to the flow directory of OpenROAD-flow-scripts}"
export TMPDIR=/tmp
flow=(make -j1 --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/full_config.mk"
  WORK_HOME="$work" BBL_TOP="$top" NUM_CORES="${NUM_CORES:-2}")
design=asap7/$top/base
logs=$work/logs/$design
reports=$work/reports/$design
mkdir -p "$work"

# Synthesize, keeping the wall time and peak memory of each step
echo "synth: flow synthesis of $top into $work"
start=$SECONDS
"${flow[@]}" synth > "$work/synth.log" 2>&1 || {
  tail -30 "$work/synth.log"
  echo "synth: flow synthesis failed, see $work/synth.log"
  exit 1
}
echo "synth: flow synthesis took $((SECONDS - start)) s"

# Time the netlist at the slow corner
echo "synth: timing the synthesized netlist"
/usr/bin/time -o "$work/timing.time" \
  -f 'Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB.' \
  "${flow[@]}" run RUN_SCRIPT="$root/syn/full_timing.tcl" RUN_LOG_NAME_STEM=1_synth_timing \
  > "$work/timing.log" 2>&1 || {
  tail -30 "$work/timing.log"
  echo "synth: timing failed, see $work/timing.log"
  exit 1
}

# Summarize, failing on any figure that cannot be read
status=0
for step in 1_1_yosys_canonicalize 1_2_yosys 1_synth timing; do
  log=$logs/$step.log
  [ $step = timing ] && log=$work/timing.time
  line=$(grep -h '^Elapsed time' "$log" 2>/dev/null | tail -1)
  if [ -z "$line" ]; then
    echo "synth: no time or memory line in $log"
    status=1
  else
    echo "synth: $step: $line"
  fi
done

# A hierarchical run ends its statistics with the totals of the whole design
awk '/=== design hierarchy ===/ {total = 0; flops = 0; macros = 0}
  /cells$/ && !total {total = $1}
  $NF ~ /^DFF|^SDF|^ASYNC_DFF/ {flops += $1}
  $NF ~ /^fake/ {macros += $1}
  END {
    if (!total) {print "synth: no cell count in synth_stat.txt"; exit 1}
    print "synth: " total " cells, " flops + 0 " flops, " macros + 0 " macros"
  }' "$reports/synth_stat.txt" || status=1
worst=$(grep -h '^full_timing: worst slack' "$work/timing.log" | tail -1)
if [ -z "$worst" ]; then
  echo "synth: no worst slack in $work/timing.log"
  exit 1
fi
for line in "unbuffered netlist worst slack" "repair_design added" "failing endpoints"; do
  found=$(grep -h "^full_timing: .*$line" "$work/timing.log" | tail -1)
  if [ -z "$found" ]; then
    echo "synth: no '$line' line in $work/timing.log"
    status=1
  else
    echo "synth: ${found#full_timing: }"
  fi
done
echo "synth: ${worst#full_timing: }"
echo "synth: paths in $reports/1_synth_paths.rpt"
slack=$(echo "$worst" | awk '{print $4}')
if awk -v slack="$slack" 'BEGIN {exit !(slack < 0)}'; then
  echo "synth: FAIL, negative slack at 2604 ps"
  status=1
fi
exit $status
