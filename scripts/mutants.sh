#!/usr/bin/env bash
# Draw, apply and run one-line RTL mutants
#
# The table dv/mutants/mutants.tsv lists deliberate test bugs. Each row is
# applied to a copy of the tree, never to the product, and run against the
# unit test named in the row. Columns: id, unit, file, line, kind, old, new,
# test.
set -u
table=dv/mutants/mutants.tsv
units=dv/mutants/units.tsv
work=build/mutants

# Operators tried in this order on a drawn line; the first that applies is used
operators=(
  '==|!='
  '!=|=='
  '&&|||'
  '|||&&'
  "1'b1|1'b0"
  "1'b0|1'b1"
  ' + | - '
  ' - | + '
  ' & | | '
  ' | | & '
  '~|'
  '!|'
)
control_re='if \(|case|valid|ready|state|count|credit|full|empty|busy|grant|hold|match|_next ='

draw() {
  local count=$1
  shift
  local seed=${MUTANT_SEED:-20261220}
  local next
  next=$(($(grep -cv '^#' "$table" 2>/dev/null || echo 0) + 1))
  for kind in control data; do
    local want=$((count / 2))
    local candidates
    candidates=$(for file in "$@"; do
      awk -v f="$file" '{print f "\t" NR "\t" $0}' "$file"
    done | grep -vE $'\t''\s*(//|`|module|input|output|parameter|localparam|endmodule|end|begin)' \
      | { if [ $kind = control ]; then grep -E "$control_re"; else grep -vE "$control_re"; fi; } \
      | shuf --random-source=<(yes "$seed$kind"))
    while IFS=$'\t' read -r file line text && [ "$want" -gt 0 ]; do
      for op in "${operators[@]}"; do
        local old=${op%%|*} new=${op#*|}
        [[ "$op" == '|||&&' ]] && { old='||'; new='&&'; }
        [[ "$op" == '&&|||' ]] && { old='&&'; new='||'; }
        if [[ "$text" == *"$old"* ]]; then
          local unit
          unit=$(awk -F'\t' -v f="$file" '$2 == f {print $1}' "$units")
          local changed=${text/"$old"/"$new"}
          printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$file" "$line" "$kind" \
            "$(echo "$text" | sed 's/^ *//')" "$(echo "$changed" | sed 's/^ *//')" "unit/$unit" >> "$table"
          next=$((next + 1))
          want=$((want - 1))
          break
        fi
      done
    done <<< "$candidates"
  done
}

# Apply one row to a copy of the tree and run its test
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$6 new=$7 test=$8
  local dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv scripts Makefile "$dir/"
  local current
  current=$(sed -n "${line}p" "$dir/$file" | sed 's/^ *//')
  if [ "$current" != "$old" ]; then
    echo "mutant $id: line $file:$line changed, row is stale"
    return 2
  fi
  python3 - "$dir/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, 'w').write('\n'.join(lines))
PY
  if ! (cd "$dir" && make -s BUILD=build "test-$test" > mutant.log 2>&1); then
    if grep -q "^build: " "$dir/mutant.log" && grep -qE "FAIL|known failure" "$dir/mutant.log"; then
      echo "killed: $id ($file:$line by $test)"
      return 0
    fi
    echo "no build: $id (see $dir/mutant.log)"
    return 3
  fi
  echo "SURVIVED: $id ($file:$line, $test)"
  return 1
}

run_rows() {
  local filter=$1 survivors=0 rows=0
  while IFS=$'\t' read -r id unit file line kind old new test; do
    [[ "$id" == \#* || -z "$id" ]] && continue
    if [ "$filter" = ci ] && ! awk -F'\t' -v u="$unit" '$1 == u && $3 == "yes"' "$units" | grep -q .; then
      continue
    fi
    rows=$((rows + 1))
    run_one "$id" "$unit" "$file" "$line" "$kind" "$old" "$new" "$test" || survivors=$((survivors + 1))
  done < "$table"
  echo "mutants: $rows run, $survivors not killed"
  [ "$survivors" -eq 0 ]
}

case "${1:-}" in
  draw) shift; draw "$@" ;;
  run) run_rows all ;;
  ci) run_rows ci ;;
  *) echo "usage: $0 draw COUNT FILE... | run | ci"; exit 2 ;;
esac
