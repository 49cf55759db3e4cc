#!/usr/bin/env bash
# Flatten a synthesized netlist for simulation
#
# Usage: netlist.sh [-k NETLIST]... FLOW_NETLIST TOP MODE OUTPUT [NAME=VALUE ...]
# MODE cells keeps the standard-cell instances for the platform's Verilog
# models. MODE logic replaces each cell by its Liberty function. Each -k
# names the flattened netlist of a module that the flow left as a black box,
# whose instances are kept.
set -euo pipefail

kept=()
while getopts k: option; do
  case $option in
    k) kept+=("$OPTARG") ;;
    *) exit 1 ;;
  esac
done
shift $((OPTIND - 1))

netlist=$1
top=$2
mode=$3
output=$4
shift 4
root=$(cd "$(dirname "$0")/../.." && pwd)
libs=$FLOW_HOME/platforms/asap7/lib/NLDM

test -s "$netlist" || { echo "netlist: $netlist is missing"; exit 1; }
kept_read=""
kept_names=""
for file in "${kept[@]}"; do
  test -s "$file" || { echo "netlist: $file is missing"; exit 1; }
  kept_read="$kept_read read_verilog -lib $file;"
  kept_names="$kept_names $(awk '/^module / {sub(/\(.*/, "", $2); print $2; exit}' "$file")"
done
case $mode in
  cells) liberty="read_liberty -lib" ;;
  logic) liberty="read_liberty -ignore_miss_func" ;;
  *) echo "netlist: unknown mode $mode"; exit 1 ;;
esac
echo "netlist: flattening $top from $netlist ($mode)"

# Pass a kept module only the parameters its netlist declares. The flow
# writes every parameter and local parameter of a black box onto its
# instances, and Yosys and the simulators reject the local ones.
mkdir -p "$(dirname "$output")"
source=$netlist
for file in "${kept[@]}"; do
  name=$(awk '/^module / {sub(/\(.*/, "", $2); print $2; exit}' "$file")
  declared=$(awk '/^  parameter / {printf "%s ", $2}' "$file")
  awk -v name="$name" -v declared="$declared" '
    BEGIN {split(declared, list, " "); for (i in list) keep[list[i]] = 1}
    $0 == "  " name " #(" {inside = 1; count = 0; print; next}
    inside && /^  \) / {
      for (i = 1; i <= count; i++) print line[i] (i < count ? "," : "")
      inside = 0
    }
    inside {
      param = $0
      sub(/^ *\./, "", param)
      sub(/\(.*/, "", param)
      if (param in keep) {sub(/,$/, ""); line[++count] = $0}
      next
    }
    {print}' "$source" > "$output.kept.$name"
  source=$output.kept.$name
done

# Flatten into one module, so that the netlists share no module name. The
# macros and the kept modules are black boxes, and their instances stay.
yosys -q -l "$output.log" -p "
  $liberty $libs/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz \
    $libs/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz \
    $libs/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz \
    $libs/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib \
    $libs/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz
  read_verilog -lib $root/syn/bbl_macros_bb.v
  $kept_read
  read_verilog $source
  hierarchy -check -top $top
  setattr -mod -unset keep_hierarchy *
  flatten
  opt_clean -purge
  write_verilog -noattr $output.flat"

# Declare the parameters the netlist was built with, and stop a testbench
# that asks for other values, because a netlist cannot follow them
awk -v params="$*" -v top="$top" '
  !done && index($0, "module " top "(") == 1 {header = 1}
  {print}
  header && /\);$/ {
    count = split(params, list, " ")
    for (i = 1; i <= count; i++) {
      split(list[i], pair, "=")
      print "  parameter " pair[1] " = " pair[2] ";"
      check = check (check == "" ? "" : " || ") "(" pair[1] " != " pair[2] ")"
    }
    if (check != "") {
      print "  initial if (" check ") $fatal(1, \"netlist " top " is built for " params "\");"
    }
    header = 0
    done = 1
  }' "$output.flat" > "$output"
rm -f "$output.flat" "$output".kept.*
if [ "$(grep -c '^module ' "$output")" -ne 1 ]; then
  echo "netlist: $output keeps more than one module"
  exit 1
fi

# A logic netlist must keep no cell instance
cells=$(grep -c '_ASAP7_75t_R ' "$output" || true)
if [ "$mode" = logic ] && [ "$cells" -ne 0 ]; then
  echo "netlist: $cells cells of $output have no Liberty function"
  exit 1
fi
instances=""
for name in $kept_names; do
  instances="$instances, $(grep -c "^  $name " "$output" || true) instances of $name"
done
echo "netlist: wrote $output ($cells cells, $(grep -c '^ *fake' "$output" || true) macros$instances)"
