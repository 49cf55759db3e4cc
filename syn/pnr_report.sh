#!/usr/bin/env bash
# Layout results of one slice

set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=${1:-$root/build/pnr}
flow_dir=asap7/bbl_slice/base
logs=$work/logs/$flow_dir
reports=$work/reports/$flow_dir
results=$work/results/$flow_dir
steps="1_1_yosys_canonicalize 1_2_yosys 1_synth 2_1_floorplan 2_2_floorplan_macro
  2_3_floorplan_tapcell 2_4_floorplan_pdn 3_1_place_gp_skip_io 3_2_place_iop 3_3_place_gp
  3_4_place_resized 3_5_place_dp 4_1_cts 5_1_grt 5_2_route 5_3_fillcell 6_1_fill 6_report
  6_1_merge"
missing=()

echo "pnr_report: reading $work"

# Record a figure that could not be read
miss() {
  missing+=("$1")
  printf '%-22s missing (%s)\n' "$2" "$1"
}

# Print one value of a metrics file
metric() {
  python3 - "$1" "$2" <<'PY'
import json, sys
path, key = sys.argv[1], sys.argv[2]
try:
    with open(path) as handle:
        data = json.load(handle)
except (OSError, ValueError):
    sys.exit(1)
if key not in data or data[key] in ("", "N/A", "ERR"):
    sys.exit(1)
print(data[key])
PY
}

# Print a figure from a metrics file
show_metric() {
  local label=$1 file=$2 key=$3 unit=${4:-}
  local value
  if [ ! -f "$file" ]; then
    miss "$(basename "$file")" "$label"
  elif value=$(metric "$file" "$key"); then
    printf '%-22s %s%s\n' "$label" "$value" "$unit"
  else
    miss "$key in $(basename "$file")" "$label"
  fi
}

# Slack per corner, written by syn/corner_report.tcl
corners=$reports/6_corners.rpt
show_slack() {
  local label=$1 corner=$2 check=$3 field=$4
  local value
  if [ ! -f "$corners" ]; then
    miss "6_corners.rpt" "$label"
    return
  fi
  value=$(awk -v c="$corner" -v k="$check" -v f="$field" \
    '$1 == "corner" && $2 == c && $3 == k {for (i = 4; i < NF; i++) if ($i == f) print $(i + 1)}' \
    "$corners")
  if [[ "$value" =~ ^-?[0-9.]+(e[-+]?[0-9]+)?$ ]]; then
    printf '%-22s %s ps\n' "$label" "$value"
  else
    miss "$corner $check $field in 6_corners.rpt" "$label"
  fi
}

echo "== timing after routing"
show_slack "setup WNS (WC)" WC setup wns
show_slack "setup TNS (WC)" WC setup tns
show_slack "hold WNS (BC)" BC hold wns

# Count cells, flops and macros of the final netlist, which leaves out fill
# and tap cells
echo "== cells"
netlist=$results/6_final.v
if [ -f "$netlist" ]; then
  awk '
    /^[ \t]*(module|endmodule|input|output|inout|wire|assign)([ \t(;]|$)/ {next}
    /^[ \t]*[A-Za-z_][A-Za-z0-9_]*[ \t]+[^ \t(]+[ \t]*\(/ {
      cell = $1
      if (cell ~ /^fake/) macros++
      else {
        cells++
        if (cell ~ /^(DFF|SDF|ASYNC_DFF)/) flops++
      }
    }
    END {
      printf "%-22s %d\n", "cells", cells
      printf "%-22s %d\n", "flops", flops
      printf "%-22s %d\n", "macros", macros
      if (!cells) exit 1
    }' "$netlist" || miss "instances in 6_final.v" "cells"
else
  miss "6_final.v" "cells, flops, macros"
fi

echo "== area and routing"
show_metric "core area" "$logs/6_report.json" finish__design__core__area " um^2"
show_metric "utilization" "$logs/6_report.json" finish__design__instance__utilization
show_metric "routed wirelength" "$logs/5_2_route.json" detailedroute__route__wirelength " um"
show_metric "DRC violations" "$logs/5_2_route.json" detailedroute__route__drc_errors
show_metric "antenna violations" "$logs/5_2_route.json" detailedroute__antenna__violating__nets " nets"

# Time and peak memory of every step, from the GNU time line of its log
echo "== steps"
printf '%-24s %14s %12s\n' step time "peak memory"
for step in $steps; do
  log=$logs/$step.log
  if [ -f "$logs/$step.tmp.log" ]; then
    printf '%-24s %s\n' "$step" "running"
    missing+=("$step.log (step still running)")
    continue
  fi
  if [ ! -f "$log" ]; then
    printf '%-24s %s\n' "$step" "no log"
    missing+=("$step.log")
    continue
  fi
  line=$(grep -h '^Elapsed time: .*Peak memory: [0-9]*KB' "$log" | tail -1)
  if [ -z "$line" ]; then
    printf '%-24s %s\n' "$step" "no time line"
    missing+=("time line in $step.log")
    continue
  fi
  elapsed=$(echo "$line" | sed 's/^Elapsed time: \([0-9:.]*\)\[h:\]min:sec.*/\1/')
  peak_kb=$(echo "$line" | sed 's/.*Peak memory: \([0-9]*\)KB.*/\1/')
  printf '%-24s %14s %9.2f GB\n' "$step" "$elapsed" "$(echo "$peak_kb / 1048576" | bc -l)"
done

if [ ${#missing[@]} -gt 0 ]; then
  echo "pnr_report: FAILED, missing:"
  printf '  %s\n' "${missing[@]}" | awk '!seen[$0]++'
  exit 1
fi
echo "pnr_report: complete"
