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
  '==@@!='
  '!=@@=='
  '&&@@||'
  '||@@&&'
  "1'b1@@1'b0"
  "1'b0@@1'b1"
  ' + @@ - '
  ' - @@ + '
  ' & @@ | '
  ' | @@ & '
  ' < @@ <= '
  ' > @@ >= '
  '~@@'
  '!@@'
)
control_re='if \(|case|valid|ready|state|count|credit|full|empty|busy|grant|hold|match|_next ='

draw() {
  local count=$1
  shift
  local seed=${MUTANT_SEED:-20261220}
  local next
  next=$(($(grep -v '^#' "$table" | grep -c .) + 1))
  for kind in control data; do
    local want=$((count / 2))
    local candidates
    candidates=$(for file in "$@"; do
      awk -v f="$file" '{print f "\t" NR "\t" $0}' "$file"
    done | grep -vE $'\t''\s*(//|`|module|input|output|inout|parameter|localparam|wire|reg|integer|genvar|endmodule|endcase|endfunction|end|begin|\.|\))' \
      | { if [ $kind = control ]; then grep -E "$control_re"; else grep -vE "$control_re"; fi; } \
      | shuf --random-source=<(yes "$seed$kind"))
    while IFS=$'\t' read -r file line text && [ "$want" -gt 0 ]; do
      for op in "${operators[@]}"; do
        local old=${op%%@@*} new=${op#*@@}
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

# Prove a combinational mutant equivalent at the module ports with eqy
prove_equivalent() {
  local dir=$1 file=$2 top
  top=$(basename "$file" .v)
  local script=""
  for side in gold gate; do
    local source=$PWD/$file
    [ $side = gate ] && source=$PWD/$dir/$file
    script+="[$side]"$'\n'"read_verilog -sv -I$PWD/rtl/include $source"$'\n'
    script+="prep -top $top"$'\n'"flatten"$'\n'"rename -hide w:* i:* %d o:* %d"$'\n\n'
  done
  script+="[strategy sat]"$'\n'"use sat"$'\n'"depth 1"$'\n'
  echo "$script" > "$dir/equivalence.eqy"
  (cd "$dir" && timeout 600 eqy -f equivalence.eqy > eqy.log 2>&1) && grep -q "DONE (PASS" "$dir/eqy.log"
}

# Apply one row to a copy of the tree and run its test
run_one() {
  local want=$1 id unit file line kind old new test
  IFS=$'\t' read -r id unit file line kind old new test < <(awk -F'\t' -v i="$want" '$1 == i' "$table")
  local dir=$work/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv scripts Makefile "$dir/"

  # Find the drawn line: its text nearest to its drawn number, since edits above shift it
  local target
  target=$(awk -v n="$line" -v t="$old" '{s = $0; sub(/^[ \t]+/, "", s)}
    s == t {d = NR - n; if (d < 0) d = -d; if (best == "" || d < best) {best = d; hit = NR}}
    END {if (hit != "") print hit}' "$dir/$file")
  [ -n "$target" ] || { echo "gone: $id ($file:$line)" | tee "$dir/result"; return; }
  line=$target
  python3 - "$dir/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, 'w').write('\n'.join(lines))
PY
  if (cd "$dir" && make -s BUILD=build JOBS=2 "test-${test//\//-}" > mutant.log 2>&1); then
    if grep -q "^$id"$'\t' dv/mutants/equivalent.tsv && prove_equivalent "$dir" "$file"; then
      echo "equivalent: $id ($file:$line, proved by eqy)" | tee "$dir/result"
      return
    fi
    echo "SURVIVED: $id ($file:$line, $test)" | tee "$dir/result"
  elif grep -q "^FAIL: " "$dir/mutant.log"; then
    echo "killed: $id ($file:$line by $test)" | tee "$dir/result"
  else
    echo "no build: $id ($file:$line)" | tee "$dir/result"
  fi
}

run_rows() {
  local filter=$1
  local ids
  ids=$(while IFS=$'\t' read -r id unit rest; do
    [[ "$id" == \#* || -z "$id" ]] && continue
    if [ "$filter" = ci ] && ! awk -F'\t' -v u="$unit" '$1 == u && $3 == "yes"' "$units" | grep -q .; then
      continue
    fi
    echo "$id"
  done < "$table")
  [ -n "$ids" ] || { echo "mutants: no rows for this run"; return 0; }
  echo "$ids" | xargs -P "${MUTANT_JOBS:-4}" -I{} "$0" one {}
  local rows killed survived waived known
  rows=$(echo "$ids" | grep -c .)
  killed=$(for id in $ids; do cat "$work/$id/result"; done | grep -c '^killed')
  survived=$(for id in $ids; do cat "$work/$id/result"; done | grep -c '^SURVIVED')
  local equivalent
  equivalent=$(for id in $ids; do cat "$work/$id/result"; done | grep -c '^equivalent')
  waived=$(for id in $ids; do grep -q '^SURVIVED' "$work/$id/result" && grep -q "^$id"$'\t' dv/mutants/waived.tsv && echo "$id"; done | grep -c .)
  known=$(for id in $ids; do grep -q '^SURVIVED' "$work/$id/result" && grep -q "^mutant/$id " dv/known_failures.txt && echo "$id"; done | grep -c .)
  echo "mutants: $rows run, $killed killed, $equivalent proved equivalent, $survived survived ($waived waived in dv/mutants/waived.tsv, $known listed in dv/known_failures.txt), $((rows - killed - equivalent - survived)) did not build or are gone"
  [ "$((survived - waived - known))" -eq 0 ] && [ "$((killed + equivalent + survived))" -eq "$rows" ]
}

case "${1:-}" in
  draw) shift; draw "$@" ;;
  run) run_rows all ;;
  ci) run_rows ci ;;
  one) run_one "$2" ;;
  *) echo "usage: $0 draw COUNT FILE... | run | ci | one ID"; exit 2 ;;
esac
