#!/usr/bin/env bash
# Full-size synthesis and timing of the LLC
#
# Usage: full_synth.sh WORK_HOME [TOP]
# TOP is bbl_llc unless given. The LLC is synthesized with its slices as black
# boxes, the slice once on its own, and both netlists are timed together.
# Another TOP, such as bbl_slice, is synthesized and timed alone.
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=$1
top=${2:-bbl_llc}
: "${FLOW_HOME:?FLOW_HOME must point to the flow directory of OpenROAD-flow-scripts}"
export TMPDIR=/tmp
flow=(make -j1 --no-print-directory -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/full_config.mk"
  WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}")
mkdir -p "$work"

# Pick the runs and the flow arguments of each
if [ "$top" = bbl_llc ]; then
  runs=(bbl_llc bbl_slice)
else
  runs=("$top")
fi
declare -A args results logs reports
for run in "${runs[@]}"; do
  args[$run]="BBL_TOP=$run"
  [ "$run" = bbl_llc ] && args[$run]+=" BBL_BOXES=bbl_slice"
done

# Ask the flow for the folders of one run
folder() {
  "${flow[@]}" ${args[$1]} "print-$2" 2>/dev/null | sed -n "s/^$2: //p"
}

# Synthesize each run from scratch, keeping the wall time and peak memory of each step
for run in "${runs[@]}"; do
  results[$run]=$(folder "$run" RESULTS_DIR)
  logs[$run]=$(folder "$run" LOG_DIR)
  reports[$run]=$(folder "$run" REPORTS_DIR)
  objects=$(folder "$run" OBJECTS_DIR)
  if [ -z "${results[$run]}" ] || [ -z "${logs[$run]}" ] || [ -z "${reports[$run]}" ] || [ -z "$objects" ]; then
    echo "synth: the flow gave no folders for $run"
    exit 1
  fi
  rm -rf "${results[$run]}" "${logs[$run]}" "${reports[$run]}" "$objects"

  echo "synth: flow synthesis of $run${BBL_SETS:+ at SETS=$BBL_SETS} into ${results[$run]}"
  start=$SECONDS
  "${flow[@]}" ${args[$run]} "${results[$run]}/1_2_yosys.v" > "$work/synth_$run.log" 2>&1 || {
    tail -30 "$work/synth_$run.log"
    echo "synth: flow synthesis of $run failed, see $work/synth_$run.log"
    exit 1
  }
  echo "synth: flow synthesis of $run took $((SECONDS - start)) s"
done

# Time the netlists together at the slow corner
slice_netlist=
[ "$top" = bbl_llc ] && slice_netlist=${results[bbl_slice]}/1_2_yosys.v
echo "synth: timing the synthesized netlist${slice_netlist:+s}"
BBL_SLICE_NETLIST=$slice_netlist /usr/bin/time -o "$work/timing.time" \
  -f 'Elapsed time: %E[h:]min:sec. CPU time: user %U sys %S (%P). Peak memory: %MKB.' \
  "${flow[@]}" ${args[$top]} run RUN_SCRIPT="$root/syn/full_timing.tcl" RUN_LOG_NAME_STEM=1_synth_timing \
  > "$work/timing.log" 2>&1
if [ $? -ne 0 ] || grep -q '^Error:' "$work/timing.log"; then
  grep -h '^full_timing:\|^Error:\|ERROR' "$work/timing.log" | tail -30
  echo "synth: timing failed, see $work/timing.log"
  exit 1
fi

# Summarize, failing on any figure that cannot be read
status=0
for run in "${runs[@]}"; do
  for step in 1_1_yosys_canonicalize 1_2_yosys; do
    line=$(grep -h '^Elapsed time' "${logs[$run]}/$step.log" 2>/dev/null | tail -1)
    if [ -z "$line" ]; then
      echo "synth: no time or memory line in ${logs[$run]}/$step.log"
      status=1
    else
      echo "synth: $run $step: $line"
    fi
  done
done
line=$(grep -h '^Elapsed time' "$work/timing.time" 2>/dev/null | tail -1)
if [ -z "$line" ]; then
  echo "synth: no time or memory line in $work/timing.time"
  status=1
else
  echo "synth: timing: $line"
fi

# Read cells, flops, macros and slice boxes from the totals of a hierarchical run
stat_figures() {
  awk '/=== design hierarchy ===/ {total = 0; flops = 0; macros = 0; boxes = 0}
    /cells$/ && !total {total = $1}
    $NF ~ /^DFF|^SDF|^ASYNC_DFF/ {flops += $1}
    $NF ~ /^fake/ {macros += $1}
    $NF == "bbl_slice" && $2 == "-" {boxes = $1}
    END {
      if (!total) exit 1
      print total, flops + 0, macros + 0, boxes + 0
    }' "$1"
}

# Count each slice once per box in the LLC
declare -A figures
for run in "${runs[@]}"; do
  figures[$run]=$(stat_figures "${reports[$run]}/synth_stat.txt") || {
    echo "synth: no cell count in ${reports[$run]}/synth_stat.txt"
    exit 1
  }
done
read -r cells flops macros boxes <<< "${figures[$top]}"
if [ "$top" = bbl_llc ]; then
  read -r slice_cells slice_flops slice_macros _ <<< "${figures[bbl_slice]}"
  if [ "$boxes" -eq 0 ]; then
    echo "synth: the LLC netlist holds no bbl_slice box"
    exit 1
  fi
  echo "synth: bbl_slice: $slice_cells cells, $slice_flops flops, $slice_macros macros"
  echo "synth: top of bbl_llc: $((cells - boxes)) cells, $flops flops, $macros macros, $boxes slices"
  cells=$((cells - boxes + boxes * slice_cells))
  flops=$((flops + boxes * slice_flops))
  macros=$((macros + boxes * slice_macros))
fi
echo "synth: $top: $cells cells, $flops flops, $macros macros"

# Check the sum against the netlist that was timed
linked=$(grep -h '^full_timing: linked netlist' "$work/timing.log" | tail -1)
if [ -z "$linked" ]; then
  echo "synth: no linked netlist count in $work/timing.log"
  status=1
elif [ "$linked" != "full_timing: linked netlist $cells cells, $flops flops, $macros macros" ]; then
  echo "synth: FAIL, the timed netlist differs from the synthesis reports (${linked#full_timing: })"
  status=1
fi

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
echo "synth: paths in ${reports[$top]}/1_synth_paths.rpt"
slack=$(echo "$worst" | awk '{print $4}')
if awk -v slack="$slack" 'BEGIN {exit !(slack < 0)}'; then
  echo "synth: FAIL, negative slack at 2604 ps"
  status=1
fi
exit $status
