#!/usr/bin/env bash
# Draw, apply and run one-line RTL mutants
#
# The table dv/mutants/mutants.tsv lists deliberate test bugs. Each row is
# applied to a copy of the tree, never to the product, and run against the
# unit test named in the row. Columns: id, unit, file, line, kind, old, new,
# test, sample (ci for the rows that make ci runs, - for the others).
set -u
table=dv/mutants/mutants.tsv
units=dv/mutants/units.tsv
work=${MUTANT_WORK:-build/mutants}
mutant_timeout=${MUTANT_TIMEOUT:-300}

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
  next=$(awk -F'\t' '!/^#/ && NF {n = substr($1, 2) + 0; if (n > last) last = n} END {print last + 1}' "$table")
  for kind in control data; do
    local want=$((count / 2))
    local candidates

    # Skip lines that a row already names, by number or by text, because edits
    # above a drawn line shift it. Skip loop headers too, because a changed
    # step or bound leaves a loop that never ends rather than a fault.
    candidates=$(for spec in "$@"; do
      # A FILE:FIRST-LAST spec draws only from those lines
      local file=${spec%%:*} first=1 last=0
      if [[ "$spec" == *:* ]]; then
        first=${spec#*:}
        last=${first#*-}
        first=${first%-*}
      fi
      awk -v f="$file" -v first="$first" -v last="$last" \
        'NR >= first && (last == 0 || NR <= last) {print f "\t" NR "\t" $0}' "$file"
    done | awk -F'\t' 'NR == FNR {if (!/^#/) {line[$3 "\t" $4] = 1; text[$3 "\t" $6] = 1}; next}
        {t = $3; sub(/^[ \t]+/, "", t)} !(($1 "\t" $2) in line) && !(($1 "\t" t) in text)' "$table" - \
      | grep -vE $'\t''\s*(//|`|module|input|output|inout|parameter|localparam|wire|reg|integer|genvar|for|endmodule|endcase|endfunction|end|begin|\.|\))' \
      | { if [ $kind = control ]; then grep -E "$control_re"; else grep -vE "$control_re"; fi; } \
      | shuf --random-source=<(yes "$seed$kind"))
    while IFS=$'\t' read -r file line text && [ "$want" -gt 0 ]; do
      for op in "${operators[@]}"; do
        local old=${op%%@@*} new=${op#*@@}
        if [[ "$text" == *"$old"* ]]; then
          local unit
          unit=$(awk -F'\t' -v f="$file" '$2 == f {print $1}' "$units")
          local changed=${text/"$old"/"$new"}
          printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\t-\n' "$next" "$unit" "$file" "$line" "$kind" \
            "$(echo "$text" | sed 's/^ *//')" "$(echo "$changed" | sed 's/^ *//')" "unit/$unit" >> "$table"
          echo "draw: M$(printf %02d "$next") $kind at $file:$line"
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
  local id=$1 dir file=$3 top root=$PWD
  dir=$(cd "$2" && pwd)
  top=$(basename "$file" .v)
  local script=""
  for side in gold gate; do
    local source=$root/$file
    [ $side = gate ] && source=$dir/$file
    script+="[$side]"$'\n'"read_verilog -sv -I$root/rtl/include $source"$'\n'
    script+="prep -top $top"$'\n'"flatten"$'\n'"rename -hide w:* i:* %d o:* %d"$'\n\n'
  done
  script+="[strategy sat]"$'\n'"use sat"$'\n'"depth 1"$'\n'
  echo "$script" > "$dir/equivalence.eqy"
  echo "prove: $id with eqy"
  (cd "$dir" && timeout 600 eqy -f equivalence.eqy > eqy.log 2>&1) && grep -q "DONE (PASS" "$dir/eqy.log"
}

# Prove a mutant of a register's reset value equivalent from reset. Both copies
# are reset, state without reset starts equal, and abc pdr must show that every
# like-named signal stays equal, except the register itself, which is compared
# only while its guard holds.
prove_from_reset() {
  local id=$1 dir file=$3 register=$4 guard=$5 top root=$PWD
  dir=$(cd "$2" && pwd)
  top=$(basename "$file" .v)
  local proof=$dir/from_reset
  mkdir -p "$proof"

  # Take the other sources from the shipped file list that holds the file
  local list others
  list=$(grep -lx "$file" rtl/*.f | head -1)
  [ -n "$list" ] || { echo "prove: $id: $file is in no file list"; return 1; }
  others=$(grep -v '^[+-]' "$list" | grep -vx "$file" | sed "s|^|$root/|" | tr '\n' ' ')

  # Observe the register through its guard in both copies
  local script="" side source
  for side in gold gate; do
    source=$root/$file
    [ $side = gate ] && source=$dir/$file
    sed "s/^endmodule/  (* keep *) wire mutant_observed = ($guard) ? $register : 1'b0;\nendmodule/" \
      "$source" > "$proof/$side.v"
    script+="read_verilog -sv -I$root/rtl/include $others $proof/$side.v"$'\n'
    script+="hierarchy -top $top; proc; flatten; memory_map; opt_clean; rename $top $side"$'\n'
    script+="design -stash $side"$'\n'
  done
  echo "$register" > "$proof/blacklist"
  script+="design -copy-from gold -as gold gold; design -copy-from gate -as gate gate"$'\n'
  script+="equiv_make -make_assert -blacklist $proof/blacklist gold gate equiv; hierarchy -top equiv"$'\n'
  script+="async2sync; sim -clock clk -reset rst -n 1 -w equiv; setundef -zero -init; setundef -zero"$'\n'
  script+="miter -assert equiv; techmap; opt -fast; dffunmap; aigmap; setundef -zero; opt_clean"$'\n'
  script+="write_aiger -zinit $proof/equiv.aig"$'\n'
  echo "$script" > "$proof/equiv.ys"

  echo "prove: $id from reset with abc pdr"
  (cd "$proof" && timeout 900 yosys -q -l yosys.log equiv.ys > /dev/null 2>&1) || return 1
  (cd "$proof" && timeout 900 yosys-abc -c "read_aiger equiv.aig; pdr -T 800" > pdr.log 2>&1)
  grep -q "^Property proved" "$proof/pdr.log"
}

# Judge one row, then keep only its verdict and log, because every copy holds
# a whole testbench build and all rows together would fill the disk
run_one() {
  judge_one "$1"
  find "$work/$1" -mindepth 1 -maxdepth 1 ! -name result ! -name mutant.log -exec rm -rf {} +
}

# Apply one row to a copy of the tree and run its test
judge_one() {
  local want=$1 id unit file line kind old new test sample
  IFS=$'\t' read -r id unit file line kind old new test sample < <(awk -F'\t' -v i="$want" '$1 == i' "$table")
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

  # Build and run in the copy; its compiler cache is shared, so only changed files compile
  echo "mutant: $id ($file:$line, $test)"
  local start=$SECONDS
  local status=0
  (cd "$dir" && STOP_AT_FAILURE=1 TEST_TIMEOUT=$mutant_timeout make -s BUILD=build "test-${test//\//-}" > mutant.log 2>&1) || status=1

  # Split the time between the testbench build and the run
  local built took
  built=$(sed -n 's/^built: .* in \([0-9]*\) s$/\1/p' "$dir/mutant.log" | tail -1)
  took=$((SECONDS - start))
  echo "mutant: $id built in ${built:-?} s, ran $((took - ${built:-0})) s"

  if [ $status -eq 0 ]; then
    local proof register guard
    IFS=$'\t' read -r _ proof register guard < <(awk -F'\t' -v i="$id" '$1 == i' dv/mutants/equivalent.tsv)
    if [[ "$proof" == eqy* ]] && prove_equivalent "$id" "$dir" "$file"; then
      echo "equivalent: $id ($file:$line, proved by eqy, $((SECONDS - start)) s)" | tee "$dir/result"
      return
    fi
    if [ "$proof" = "from reset" ] && prove_from_reset "$id" "$dir" "$file" "$register" "$guard"; then
      echo "equivalent: $id ($file:$line, proved from reset by abc pdr, $((SECONDS - start)) s)" | tee "$dir/result"
      return
    fi
    echo "SURVIVED: $id ($file:$line, $test, $((SECONDS - start)) s)" | tee "$dir/result"
  elif grep -q "^FAIL: " "$dir/mutant.log"; then
    echo "killed: $id ($file:$line by $test, $((SECONDS - start)) s)" | tee "$dir/result"
  elif grep -q "^TIMEOUT: " "$dir/mutant.log"; then
    echo "timed out: $id ($file:$line, $test ran past $mutant_timeout s)" | tee "$dir/result"
  else
    echo "no build: $id ($file:$line, $((SECONDS - start)) s)" | tee "$dir/result"
  fi
}

# Print the rows of one run: every row, or the sample marked ci in the table
list_rows() {
  awk -F'\t' -v filter="$1" '!/^#/ && NF && (filter != "ci" || $9 == "ci") {print $1}' "$table"
}

# Count the results of one run; a row without a result did not run
report_rows() {
  local filter=$1 ids id
  ids=$(list_rows "$filter")
  [ -n "$ids" ] || { echo "mutants: no rows for this run"; return 0; }
  local rows=0 killed=0 equivalent=0 survived=0 waived=0 known=0 timed=0 timed_known=0
  for id in $ids; do
    rows=$((rows + 1))
    if [ ! -f "$work/$id/result" ]; then
      echo "mutants: $id has no result"
      continue
    fi
    case $(cat "$work/$id/result") in
      killed*) killed=$((killed + 1)) ;;
      equivalent*) equivalent=$((equivalent + 1)) ;;
      SURVIVED*)
        survived=$((survived + 1))
        grep -q "^$id"$'\t' dv/mutants/waived.tsv && waived=$((waived + 1))
        grep -q "^mutant/$id " dv/known_failures.txt && known=$((known + 1))
        ;;
      "timed out"*)
        timed=$((timed + 1))
        grep -q "^mutant/$id " dv/known_failures.txt && timed_known=$((timed_known + 1))
        ;;
    esac
  done
  local other=$((rows - killed - equivalent - survived - timed))
  echo "mutants: $rows rows, $killed killed, $equivalent proved equivalent, $survived survived ($waived waived in dv/mutants/waived.tsv, $known listed in dv/known_failures.txt), $timed timed out ($timed_known listed in dv/known_failures.txt), $other did not build, are gone or did not run"

  # A time-out is never a kill; it passes only when listed with its reason
  [ "$((survived - waived - known))" -eq 0 ] && [ "$((timed - timed_known))" -eq 0 ] && [ "$other" -eq 0 ]
}

case "${1:-}" in
  draw) shift; draw "$@" ;;
  list) list_rows "${2:-all}" ;;
  one) run_one "$2" ;;
  report) report_rows "${2:-all}" ;;
  *) echo "usage: $0 draw COUNT FILE[:FIRST-LAST]... | list all|ci | one ID | report all|ci"; exit 2 ;;
esac
