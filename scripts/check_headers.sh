#!/usr/bin/env bash
# Compare the C register headers with the RTL register map
set -euo pipefail
cd "$(dirname "$0")/.."

defs=rtl/include/bbl_defs.vh
status=0
checked=0

# Read a Verilog define as a number
vh_value() {
  local raw
  raw=$(awk -v name="$1" '$1 == "`define" && $2 == name {print $3}' "$defs")
  [ -n "$raw" ] || { echo "headers: $1 missing from $defs" >&2; return 1; }
  raw=${raw##*\'}
  raw=${raw//_/}
  case $raw in
    h*) echo $((16#${raw#h})) ;;
    d*) echo $((10#${raw#d})) ;;
    *) echo $((raw)) ;;
  esac
}

# Read a C define as a number
h_value() {
  local raw
  raw=$(awk -v name="$2" '$1 == "#define" && $2 == name {print $3}' "$1")
  [ -n "$raw" ] || { echo "headers: $2 missing from $1" >&2; return 1; }
  echo $((${raw%u}))
}

# Compare one pair
check() {
  local header=$1 c_name=$2 v_name=$3 c v
  c=$(h_value "$header" "$c_name") || { status=1; return; }
  v=$(vh_value "$v_name") || { status=1; return; }
  checked=$((checked + 1))
  if [ "$c" != "$v" ]; then
    echo "headers: $c_name is $c in $header, $v_name is $v in $defs"
    status=1
  fi
}

# Global and per-slice register offsets
for name in $(awk '$1 == "`define" && $2 ~ /^BBL_REG_/ {sub("BBL_REG_", "", $2); print $2}' "$defs"); do
  check sw/bbl_llc_regs.h "BBL_LLC_$name" "BBL_REG_$name"
done

# Accelerator cache register offsets
for name in $(awk '$1 == "`define" && $2 ~ /^BBL_ACC_REG_/ {sub("BBL_ACC_REG_", "", $2); print $2}' "$defs"); do
  check sw/bbl_acc_regs.h "BBL_ACC_$name" "BBL_ACC_REG_$name"
done

# Identification and release
check sw/bbl_llc_regs.h BBL_LLC_ID_VALUE BBL_ID_VALUE
check sw/bbl_llc_regs.h BBL_LLC_RELEASE_MAJOR BBL_RELEASE_MAJOR
check sw/bbl_llc_regs.h BBL_LLC_RELEASE_MINOR BBL_RELEASE_MINOR

# Compile both headers as C
for header in sw/*.h; do
  echo "#include \"$header\"" | cc -fsyntax-only -Wall -Werror -x c -I. - \
    || { echo "headers: $header does not compile"; status=1; }
done

echo "headers: $checked values compared, $( [ $status = 0 ] && echo match || echo MISMATCH)"
exit $status
