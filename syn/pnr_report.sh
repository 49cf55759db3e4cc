#!/usr/bin/env bash
# Layout results per unit

set -uo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 PNR_HOME UNIT..." >&2
  exit 1
fi
pnr_home=$1
shift
units=("$@")
missing=()

echo "pnr_report: reading ${#units[@]} units in $pnr_home"

# Read a set of keys from a metrics file, printing "-" for an absent one
metrics() {
  python3 - "$@" <<'PY'
import json, sys
path, keys = sys.argv[1], sys.argv[2:]
try:
    with open(path) as handle:
        data = json.load(handle)
except (OSError, ValueError):
    sys.exit(1)
values = []
for key in keys:
    value = data.get(key, "-")
    if value in ("", "N/A", "ERR", None):
        value = "-"
    values.append(str(value))
print(" ".join(values))
PY
}

# Print a figure rounded, or "-"
number() {
  local value=$1 format=$2
  if [[ "$value" =~ ^-?[0-9.]+([eE][-+]?[0-9]+)?$ ]]; then
    printf "$format" "$value"
  else
    printf '%s' "-"
  fi
}

# Write the results table
printf '\n%-16s %9s %11s %9s %7s %6s %6s %10s %6s %6s %11s %5s %8s\n' \
  unit "WNS WC" "TNS WC" "hold BC" cells flops macros "core um2" "std %" "mac %" \
  "wire um" DRC antenna
for unit in "${units[@]}"; do
  work=$pnr_home/$unit
  logs=$work/logs/asap7/$unit/base
  reports=$work/reports/asap7/$unit/base
  results=$work/results/asap7/$unit/base

  # Slack per corner, written by syn/corner_report.tcl
  setup_wns=-
  setup_tns=-
  hold_wns=-
  corners=$reports/6_corners.rpt
  if [ -f "$corners" ]; then
    read -r setup_wns setup_tns hold_wns < <(awk '
      $1 == "corner" && $2 == "WC" && $3 == "setup" {wns = $5; tns = $7}
      $1 == "corner" && $2 == "BC" && $3 == "hold" {hold = $5}
      END {print (wns == "" ? "-" : wns), (tns == "" ? "-" : tns), (hold == "" ? "-" : hold)}' "$corners")
  fi
  for figure in setup_wns setup_tns hold_wns; do
    [[ "${!figure}" =~ ^-?[0-9.]+$ ]] || missing+=("$unit: $figure in 6_corners.rpt")
  done

  # Count cells, flops and macros of the final netlist, without fill and taps
  cells=-
  flops=-
  macros=-
  if [ -f "$results/6_final.v" ]; then
    read -r cells flops macros < <(awk '
      /^[ \t]*(module|endmodule|input|output|inout|wire|assign)([ \t(;]|$)/ {next}
      /^[ \t]*[A-Za-z_][A-Za-z0-9_]*[ \t]+[^ \t(]+[ \t]*\(/ {
        cell = $1
        if (cell ~ /^(TAPCELL|FILLER|FILLERxp5|DECAP)/) next
        if (cell ~ /^fake/) macros++
        else {
          cells++
          if (cell ~ /^(DFF|SDF|ASYNC_DFF)/) flops++
        }
      }
      END {print cells + 0, flops + 0, macros + 0}' "$results/6_final.v")
    [ "$cells" -gt 0 ] || missing+=("$unit: instances in 6_final.v")
  else
    missing+=("$unit: 6_final.v")
  fi

  # Area, utilization, wire and violations
  read -r core std_util macro_area < <(metrics "$logs/6_report.json" \
    finish__design__core__area finish__design__instance__utilization__stdcell \
    finish__design__instance__area__macros || echo "- - -")
  read -r wire drc antenna < <(metrics "$logs/5_2_route.json" \
    detailedroute__route__wirelength detailedroute__route__drc_errors \
    detailedroute__antenna__violating__nets || echo "- - -")
  for figure in core std_util macro_area wire drc antenna; do
    [ "${!figure}" != "-" ] || missing+=("$unit: $figure")
  done
  macro_share=-
  if [ "$core" != "-" ] && [ "$macro_area" != "-" ]; then
    macro_share=$(echo "100 * $macro_area / $core" | bc -l)
  fi
  if [ "$std_util" != "-" ]; then
    std_util=$(echo "100 * $std_util" | bc -l)
  fi

  printf '%-16s %9s %11s %9s %7s %6s %6s %10s %6s %6s %11s %5s %8s\n' "$unit" \
    "$(number "$setup_wns" %.0f)" "$(number "$setup_tns" %.0f)" "$(number "$hold_wns" %.0f)" \
    "$cells" "$flops" "$macros" "$(number "$core" %.0f)" \
    "$(number "$std_util" %.1f)" "$(number "$macro_share" %.1f)" \
    "$(number "$wire" %.0f)" "$drc" "$antenna"
done

# Write the time and peak memory of every stage, from the GNU time line of
# each step's log
stages="synth:1_1_yosys_canonicalize,1_2_yosys,1_synth
floorplan:2_1_floorplan,2_2_floorplan_macro,2_3_floorplan_tapcell,2_4_floorplan_pdn
place:3_1_place_gp_skip_io,3_2_place_iop,3_3_place_gp,3_4_place_resized,3_5_place_dp
cts:4_1_cts
grt:5_1_grt
route:5_2_route
finish:5_3_fillcell,6_1_fill,6_1_merge,6_report"
printf '\n%-16s' "time, peak GB"
for stage in $stages; do
  printf ' %14s' "${stage%%:*}"
done
printf '\n'
for unit in "${units[@]}"; do
  logs=$pnr_home/$unit/logs/asap7/$unit/base
  printf '%-16s' "$unit"
  for stage in $stages; do
    stage_seconds=0
    peak_kb=0
    state=done
    for step in $(echo "${stage#*:}" | tr ',' ' '); do
      log=$logs/$step.log
      if [ -f "$logs/$step.tmp.log" ]; then
        state=running
        missing+=("$unit: $step.log (step still running)")
        break
      fi
      if [ ! -f "$log" ]; then
        state=absent
        missing+=("$unit: $step.log")
        break
      fi
      if grep -q '^Command exited with non-zero status' "$log"; then
        state=failed
        missing+=("$unit: $step.log ends in an error")
        break
      fi
      line=$(grep -h '^Elapsed time: .*Peak memory: [0-9]*KB' "$log" | tail -1)
      if [ -z "$line" ]; then
        state=unread
        missing+=("$unit: time line in $step.log")
        break
      fi
      elapsed=$(echo "$line" | sed 's/^Elapsed time: \([0-9:.]*\)\[h:\]min:sec.*/\1/')
      step_kb=$(echo "$line" | sed 's/.*Peak memory: \([0-9]*\)KB.*/\1/')
      seconds=$(echo "$elapsed" | awk -F: '{s = 0; for (i = 1; i <= NF; i++) s = s * 60 + $i; printf "%d", s}')
      stage_seconds=$((stage_seconds + seconds))
      [ "$step_kb" -gt "$peak_kb" ] && peak_kb=$step_kb
    done
    if [ "$state" = done ]; then
      printf ' %5dm%02ds %4.1f' $((stage_seconds / 60)) $((stage_seconds % 60)) \
        "$(echo "$peak_kb / 1048576" | bc -l)"
    else
      printf ' %14s' "$state"
    fi
  done
  printf '\n'
done

if [ ${#missing[@]} -gt 0 ]; then
  echo
  echo "pnr_report: FAILED, missing:"
  printf '  %s\n' "${missing[@]}" | awk '!seen[$0]++'
  exit 1
fi
echo
echo "pnr_report: complete"
