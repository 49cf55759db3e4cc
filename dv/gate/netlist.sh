#!/usr/bin/env bash
# Flatten a synthesized netlist for simulation
#
# Usage: netlist.sh FLOW_NETLIST TOP MODE OUTPUT [NAME=VALUE ...]
# MODE cells keeps the standard-cell instances for the platform's Verilog
# models. MODE logic replaces each cell by its Liberty function.
set -euo pipefail

netlist=$1
top=$2
mode=$3
output=$4
shift 4
root=$(cd "$(dirname "$0")/../.." && pwd)
libs=$FLOW_HOME/platforms/asap7/lib/NLDM

test -s "$netlist" || { echo "netlist: $netlist is missing"; exit 1; }
case $mode in
  cells) liberty="read_liberty -lib" ;;
  logic) liberty="read_liberty -ignore_miss_func" ;;
  *) echo "netlist: unknown mode $mode"; exit 1 ;;
esac
echo "netlist: flattening $top from $netlist ($mode)"

# Flatten into one module, so that the three netlists share no module name.
# The flow marks the modules it kept, and flatten leaves those alone.
mkdir -p "$(dirname "$output")"
yosys -q -l "$output.log" -p "
  $liberty $libs/asap7sc7p5t_AO_RVT_TT_nldm_211120.lib.gz \
    $libs/asap7sc7p5t_INVBUF_RVT_TT_nldm_220122.lib.gz \
    $libs/asap7sc7p5t_OA_RVT_TT_nldm_211120.lib.gz \
    $libs/asap7sc7p5t_SEQ_RVT_TT_nldm_220123.lib \
    $libs/asap7sc7p5t_SIMPLE_RVT_TT_nldm_211120.lib.gz
  read_verilog -lib $root/syn/bbl_macros_bb.v
  read_verilog $netlist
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
rm -f "$output.flat"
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
echo "netlist: wrote $output ($cells cells, $(grep -c '^ *fake' "$output" || true) macros)"
