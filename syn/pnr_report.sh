#!/usr/bin/env bash
# Layout checks and results per unit

set -uo pipefail

if [ $# -lt 2 ]; then
  echo "usage: $0 PNR_HOME UNIT..." >&2
  exit 1
fi
pnr_home=$1
shift
units=("$@")
missing=()
failing=()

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

# Write the sign-off checks and the size of each unit
slack_keys="WC_setup_WNS WC_setup_TNS BC_setup_WNS BC_setup_TNS WC_hold_WNS WC_hold_TNS \
BC_hold_WNS BC_hold_TNS"
declare -A figure
declare -A count_name=([unrouted]="unrouted nets" [drc]="DRC violations" [antenna]="antenna violations")
check_row='%-22s %8s %8s %8s %8s %8s %8s %8s %8s %9s %5s %8s\n'
size_row='%-22s %7s %6s %6s %10s %6s %6s %11s\n'
checks=$(printf '%-22s %17s %17s %17s %17s' "" "setup WC" "setup BC" "hold WC" "hold BC")
checks+=$(printf "\n$check_row" unit WNS TNS WNS TNS WNS TNS WNS TNS unrouted DRC antenna)
sizes=$(printf "$size_row" unit cells flops macros "core um2" "std %" "mac %" "wire um")
for unit in "${units[@]}"; do
  work=$pnr_home/$unit
  logs=$work/logs/asap7/$unit/base
  reports=$work/reports/asap7/$unit/base
  results=$work/results/asap7/$unit/base

  # Read slack per corner and unrouted nets, written by syn/corner_report.tcl
  figure=()
  corners=$reports/6_corners.rpt
  if [ -f "$corners" ]; then
    while read -r key value; do
      figure[$key]=$value
    done < <(awk '
      $1 == "corner" && $4 == "wns" && $6 == "tns" {print $2 "_" $3 "_WNS", $5; print $2 "_" $3 "_TNS", $7}
      $1 == "nets" && $2 == "unrouted" {print "unrouted", $3}' "$corners")
  else
    missing+=("$unit: 6_corners.rpt")
  fi

  # Read wire, DRC and antenna violations of detailed routing
  read -r wire drc antenna < <(metrics "$logs/5_2_route.json" \
    detailedroute__route__wirelength detailedroute__route__drc_errors \
    detailedroute__antenna__violating__nets || echo "- - -")
  figure[drc]=$drc
  figure[antenna]=$antenna

  # Check slack at both corners. A slack printed as -0.0 was negative before
  # rounding, so any leading minus fails.
  row=("$unit")
  for key in $slack_keys; do
    value=${figure[$key]:--}
    if ! [[ "$value" =~ ^-?[0-9]+(\.[0-9]+)?$ ]]; then
      [ -f "$corners" ] && missing+=("$unit: ${key//_/ } in 6_corners.rpt")
      value=-
    elif [[ "$value" == -* ]]; then
      failing+=("$unit: ${key//_/ } $value ps")
    fi
    row+=("$(number "$value" %.0f)")
  done

  # Check unrouted nets and routing violations
  for key in unrouted drc antenna; do
    value=${figure[$key]:--}
    if ! [[ "$value" =~ ^[0-9]+$ ]]; then
      if [ "$key" != unrouted ]; then
        missing+=("$unit: ${count_name[$key]} in 5_2_route.json")
      elif [ -f "$corners" ]; then
        missing+=("$unit: ${count_name[$key]} in 6_corners.rpt")
      fi
      value=-
    elif [ "$value" -gt 0 ]; then
      failing+=("$unit: ${count_name[$key]} $value")
    fi
    row+=("$value")
  done
  checks+=$(printf "\n$check_row" "${row[@]}")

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

  # Read area and utilization
  read -r core std_util macro_area < <(metrics "$logs/6_report.json" \
    finish__design__core__area finish__design__instance__utilization__stdcell \
    finish__design__instance__area__macros || echo "- - -")
  for name in core std_util macro_area wire; do
    [ "${!name}" != "-" ] || missing+=("$unit: $name")
  done
  macro_share=-
  if [ "$core" != "-" ] && [ "$macro_area" != "-" ]; then
    macro_share=$(echo "100 * $macro_area / $core" | bc -l)
  fi
  if [ "$std_util" != "-" ]; then
    std_util=$(echo "100 * $std_util" | bc -l)
  fi
  sizes+=$(printf "\n$size_row" "$unit" "$cells" "$flops" "$macros" "$(number "$core" %.0f)" \
    "$(number "$std_util" %.1f)" "$(number "$macro_share" %.1f)" "$(number "$wire" %.0f)")
done
printf '\n%s\n\n%s\n' "$checks" "$sizes"

# Write the time and peak memory of every stage, from the GNU time line of
# each step's log
stages="synth:1_1_yosys_canonicalize,1_2_yosys,1_synth
floorplan:2_1_floorplan,2_2_floorplan_macro,2_3_floorplan_tapcell,2_4_floorplan_pdn
place:3_1_place_gp_skip_io,3_2_place_iop,3_3_place_gp,3_4_place_resized,3_5_place_dp
cts:4_1_cts
grt:5_1_grt
route:5_2_route
finish:5_3_fillcell,6_1_fill,6_1_merge,6_report"
printf '\n%-22s' "time, peak GB"
for stage in $stages; do
  printf ' %14s' "${stage%%:*}"
done
printf '\n'
for unit in "${units[@]}"; do
  logs=$pnr_home/$unit/logs/asap7/$unit/base
  printf '%-22s' "$unit"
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

# List what is missing and what fails
if [ ${#missing[@]} -gt 0 ]; then
  echo
  echo "pnr_report: missing:"
  printf '  %s\n' "${missing[@]}" | awk '!seen[$0]++'
fi
if [ ${#failing[@]} -gt 0 ]; then
  echo
  echo "pnr_report: failing:"
  printf '  %s\n' "${failing[@]}"
fi
echo
if [ ${#missing[@]} -gt 0 ] || [ ${#failing[@]} -gt 0 ]; then
  echo "pnr_report: FAILED"
  exit 1
fi
echo "pnr_report: complete, every unit passes"
