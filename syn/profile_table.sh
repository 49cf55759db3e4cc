#!/usr/bin/env bash
# Cells and flops per module instance

set -euo pipefail

if [ $# -lt 1 ]; then
  echo "usage: $0 SYNTH_STAT [MIN_CELLS]" >&2
  echo "  lists every instance whose subtree has at least MIN_CELLS cells (default 300)" >&2
  exit 1
fi
stat=$1
min_cells=${2:-300}
[ -f "$stat" ] || { echo "profile: no $stat" >&2; exit 1; }

# Read each module's own counts from the statistics of a hierarchical
# synthesis. A kept module is named after its instance path (module$path).
awk -v min_cells="$min_cells" '
  /^=== design hierarchy ===/ {current = ""; done = 1; next}
  /^=== .* ===$/ && !done {
    current = $2
    path = current
    sub(/^[^$]*\$/, "", path)
    paths[current] = path
    count++
    next
  }
  current != "" && $NF == "cells" {cells[current] = $1; next}
  current != "" && $NF ~ /^(DFF|SDF|ASYNC_DFF)/ {flops[current] += $1; next}
  current != "" && $NF ~ /^fake/ {macros[current] += $1; next}
  END {
    if (!count) {print "profile: no module statistics in the report"; exit 1}

    # Add up every instance below each one
    for (outer in paths) {
      prefix = paths[outer] "."
      for (inner in paths) {
        if (paths[inner] == paths[outer] || index(paths[inner], prefix) == 1) {
          tree_cells[outer] += cells[inner]
          tree_flops[outer] += flops[inner]
          tree_macros[outer] += macros[inner]
        }
      }
    }

    printf "%-64s %9s %7s %9s %7s %6s\n", "instance", "own cells", "flops", "cells", "flops", "macros"
    fflush()
    for (name in paths) {
      if (tree_cells[name] >= min_cells) {
        printf "%-64s %9d %7d %9d %7d %6d\n", paths[name], cells[name], flops[name] + 0,
          tree_cells[name], tree_flops[name], tree_macros[name] | "sort"
      }
    }
    close("sort")
  }' "$stat"
