#!/usr/bin/env bash
# Unit timing on ASAP7

set -euo pipefail

if [ -z "${FLOW_HOME:-}" ]; then
  echo "FLOW_HOME must point to the flow directory of OpenROAD-flow-scripts" >&2
  exit 1
fi
if [ $# -lt 1 ]; then
  echo "usage: $0 MODULE [PARAM=VALUE ...]" >&2
  echo "  reads rtl/MODULE.f, or the file list of the block that holds MODULE" >&2
  echo "  TIMING_ONLY=1 times the netlist of an earlier run again" >&2
  exit 1
fi

module=$1
shift
root=$(cd "$(dirname "$0")/.." && pwd)
out=${TIMING_DIR:-$root/build/timing}/$module
period=${CLOCK_PERIOD:-2604}
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
export TMPDIR=/tmp

# Pick the file list and parameters
filelist=rtl/$module.f
if [ ! -f "$root/$filelist" ]; then
  case $module in
    bbl_acc_*) filelist=rtl/bbl_acc_cache.f ;;
    bbl_mesi_tu_*) filelist=rtl/bbl_mesi_tu.f ;;
    *) filelist=rtl/bbl_slice.f ;;
  esac
fi
params=""
for pair in "$@"; do
  params="$params -G $pair"
done

# Collect the slow-corner libraries
cells="AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
  OA_RVT_SS_nldm_211120.lib.gz SIMPLE_RVT_SS_nldm_211120.lib.gz
  SEQ_RVT_SS_nldm_220123.lib"
macros="fakeram7_2048x39 fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64"
libs=""
for name in $cells; do
  libs="$libs $lib_dir/asap7sc7p5t_$name"
done
for name in $macros; do
  libs="$libs $lib_dir/$name.lib"
done
lib_args=""
for lib in $libs; do
  lib_args="$lib_args -liberty $lib"
done
dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF* -dont_use ICG*"

mkdir -p "$out"
cd "$root"
echo "unit_timing: $module from $filelist$params into $out"

# List the ports that meet block ports, for the port budgets of constraint.sdc
export BBL_BLOCK_PORTS=$out/block_ports.tcl
case $module in
  bbl_slice | bbl_acc_cache | bbl_mesi_tu)
    echo "# $module is timed as a whole block" >"$BBL_BLOCK_PORTS"
    ;;
  bbl_acc_*)
    python3 syn/block_ports.py --block bbl_acc_cache --file-list rtl/bbl_acc_cache.f \
      --unit "$module" --out "$BBL_BLOCK_PORTS"
    ;;
  bbl_mesi_tu_*)
    python3 syn/block_ports.py --block bbl_mesi_tu --file-list rtl/bbl_mesi_tu.f \
      --unit "$module" --out "$BBL_BLOCK_PORTS"
    ;;
  *)
    python3 syn/block_ports.py --block bbl_slice --file-list rtl/bbl_slice.f --param SETS=64 \
      --unit "$module" --out "$BBL_BLOCK_PORTS"
    ;;
esac

# Write the synthesis script
echo "set_driving_cell BUFx2_ASAP7_75t_R" >"$out/abc.constr"
echo "set_load 3.898" >>"$out/abc.constr"
cat >"$out/synth.ys" <<EOF
read_slang -D SYNTHESIS -D BBL_ASAP7_MACROS --ignore-assertions --keep-hierarchy --compat=vcs -Irtl/include -f $filelist syn/bbl_macros_bb.v --top $module $params
setattr -unset init
hierarchy -check -top $module
synth -top $module -run :fine
design -save coarse

# Count cells and flops per module
synth -top $module -run fine: -noabc
tee -o $out/stat_modules.txt stat
design -load coarse

# Map to the standard cells
synth -top $module -flatten -run coarse:fine -extra-map $FLOW_HOME/platforms/common/lcu_kogge_stone.v
synth -top $module -run fine: -noabc
rename -wire
opt -purge
dfflibmap -liberty $lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib $dont_use
opt
setundef -zero
abc -script $FLOW_HOME/scripts/abc_speed.script $lib_args $dont_use -constr $out/abc.constr -D $period
splitnets
opt_clean -purge
hilomap -singleton -hicell TIEHIx1_ASAP7_75t_R H -locell TIELOx1_ASAP7_75t_R L
tee -o $out/stat.txt stat $lib_args
write_verilog -noattr -nohex -nodec $out/netlist.v
EOF

# Stop with a message
fail() {
  echo "unit_timing: $module: $*" >&2
  exit 1
}

# Synthesize
if [ "${TIMING_ONLY:-0}" = 1 ]; then
  [ -s "$out/netlist.v" ] || fail "TIMING_ONLY=1 but there is no $out/netlist.v"
  [ -s "$out/stat.txt" ] || fail "TIMING_ONLY=1 but there is no $out/stat.txt"
  echo "unit_timing: reusing $out/netlist.v"
else
  rm -f "$out/netlist.v" "$out/stat.txt" "$out/stat_modules.txt" "$out/sta.rpt" "$out/summary.txt"
  echo "unit_timing: synthesizing $module"
  start=$(date +%s)
  yosys -q -l "$out/synth.log" -s "$out/synth.ys" >/dev/null
  echo "unit_timing: synthesis took $(($(date +%s) - start)) s"
fi

# Write the timing script
cat >"$out/sta.tcl" <<EOF
foreach lib {$libs} { read_liberty \$lib }
read_verilog $out/netlist.v
link_design $module
read_sdc syn/constraint.sdc

# Resets are not buffered before placement, so only data pins are timed
if {[llength [get_ports -quiet rst]]} { set_false_path -from [get_ports rst] }

# Report the worst paths, then the worst per path class
report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 -fields {fanout} -digits 0
puts "==== worst endpoints"
report_checks -path_delay max -group_path_count 40 -endpoint_path_count 1 -format end -digits 0
puts "==== reg2reg"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_registers -data_pins] -group_path_count 3 -endpoint_path_count 1 -format end -digits 0
puts "==== in2reg"
report_checks -path_delay max -from [all_inputs] -to [all_registers -data_pins] -group_path_count 3 -endpoint_path_count 1 -format end -digits 0
puts "==== reg2out"
report_checks -path_delay max -from [all_registers -clock_pins] -to [all_outputs] -group_path_count 3 -endpoint_path_count 1 -format end -digits 0
puts "==== in2out"
report_checks -path_delay max -from [all_inputs] -to [all_outputs] -group_path_count 3 -endpoint_path_count 1 -format end -digits 0
puts "==== totals"
report_worst_slack -max -digits 0
report_tns -digits 0
EOF

# Time the netlist
echo "unit_timing: timing $module at $period ps"
rm -f "$out/sta.rpt" "$out/summary.txt"
sta -no_init -exit "$out/sta.tcl" >"$out/sta.rpt" 2>&1 || fail "sta failed, see $out/sta.rpt"

# Check the netlist before trusting the report
[ -s "$out/netlist.v" ] || fail "synthesis wrote no netlist"
[ -s "$out/stat.txt" ] || fail "synthesis wrote no cell count"
unmapped=$(awk '$1 ~ /^[0-9]+$/ && $NF ~ /^\$/ {print $NF}' "$out/stat.txt" | sort -u | tr '\n' ' ')
[ -z "$unmapped" ] || fail "cells left unmapped: $unmapped"
black_boxes=$(grep -c 'not found. Creating black box' "$out/sta.rpt" || true)
[ "$black_boxes" = 0 ] || fail "cells without a library model: $black_boxes, see $out/sta.rpt"

# Summarize
flops=$(awk '$1 ~ /^[0-9]+$/ && $NF ~ /DFF/ {n += $1; found = 1} END {if (found) print n}' "$out/stat.txt")
cells_total=$(awk '$1 ~ /^[0-9]+$/ && $NF == "cells" {n++; count = $1} END {if (n == 1) print count}' "$out/stat.txt")
worst=$(awk '$1 == "worst" && $2 == "slack" {print $NF; exit}' "$out/sta.rpt")
tns=$(awk '$1 == "tns" {print $NF; exit}' "$out/sta.rpt")

# Take the worst of the full paths, which come one path group after another
read -r slack startpoint endpoint < <(awk '
  /^====/ {exit}
  $1 == "Startpoint:" {from = $2}
  $1 == "Endpoint:" {to = $2}
  $2 == "slack" && (best == "" || $1 + 0 < best + 0) {best = $1; best_from = from; best_to = to}
  END {if (best != "") print best, best_from, best_to}' "$out/sta.rpt") || true

# Refuse a figure that was not found or not a number
number='^-?[0-9]+$'
[[ $cells_total =~ $number ]] || fail "no single cell total in $out/stat.txt"
[[ $flops =~ $number ]] || fail "no flops in $out/stat.txt"
[[ $slack =~ $number ]] || fail "no setup slack in $out/sta.rpt"
[[ $worst =~ $number ]] || fail "no worst slack in $out/sta.rpt"
[[ $tns =~ $number ]] || fail "no total negative slack in $out/sta.rpt"
[ "$slack" = "$worst" ] || fail "worst path slack $slack differs from worst slack $worst"
[ -n "$startpoint" ] && [ -n "$endpoint" ] || fail "no worst path in $out/sta.rpt"

{
  echo "module $module"
  echo "cells  $cells_total"
  echo "flops  $flops"
  echo "slack  $slack"
  echo "tns    $tns"
  echo "from   $startpoint"
  echo "to     $endpoint"
} | tee "$out/summary.txt"

# Fail a unit that misses the clock
[ "$slack" -ge 0 ] || fail "setup slack $slack ps is negative"
