#!/usr/bin/env bash
# Draw, apply and run one-line RTL mutants
#
# The table dv/mutants/mutants.tsv lists deliberate test bugs. Each row is
# applied to a copy of the tree, never to the product, and run against the
# unit test named in the row, of the default build (unit/slice) or of
# another (off/unit/slice). Columns: id, unit, file, line, kind, old, new,
# test, sample (ci for the rows that make ci runs, - for the others).
set -u
proved_by=
table=dv/mutants/mutants.tsv
units=dv/mutants/units.tsv
work=${MUTANT_WORK:-build/mutants}
mutant_timeout=${MUTANT_TIMEOUT:-300}

# Lines by which the testbenches report a failing check, as in scripts/run_test.sh
failure_re='(^|[] ])(ERROR|FAIL)([: ]|$)|^%(Error|Fatal)'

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
# are reset, state without reset starts equal, and ABC must show that every
# like-named signal stays equal, except the register and the other names the
# row lists after it (wires that only rename it), and the register itself is
# compared only while its guard holds. dprove, which merges registers that
# stay equal by induction, is tried first, then pdr.
prove_from_reset() {
  local id=$1 dir file=$3 names=$4 guard=$5 top root=$PWD register
  dir=$(cd "$2" && pwd)
  register=${names%% *}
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
  tr ' ' '\n' <<< "$names" > "$proof/blacklist"
  script+="design -copy-from gold -as gold gold; design -copy-from gate -as gate gate"$'\n'
  script+="equiv_make -make_assert -blacklist $proof/blacklist gold gate equiv; hierarchy -top equiv"$'\n'
  script+="async2sync; sim -clock clk -reset rst -n 1 -w equiv; setundef -zero -init; setundef -zero"$'\n'
  script+="miter -assert equiv; techmap; opt -fast; dffunmap; aigmap; setundef -zero; opt_clean"$'\n'
  script+="write_aiger -zinit $proof/equiv.aig"$'\n'
  echo "$script" > "$proof/equiv.ys"

  echo "prove: $id from reset with abc dprove"
  (cd "$proof" && timeout 900 yosys -q -l yosys.log equiv.ys > /dev/null 2>&1) || return 1
  (cd "$proof" && timeout 900 yosys-abc -c "read_aiger equiv.aig; dprove" > dprove.log 2>&1)
  if grep -q "^Networks are equivalent" "$proof/dprove.log"; then
    proved_by="abc dprove"
    return 0
  fi
  echo "prove: $id from reset with abc pdr"
  (cd "$proof" && timeout 900 yosys-abc -c "read_aiger equiv.aig; pdr -T 800" > pdr.log 2>&1)
  grep -q "^Property proved" "$proof/pdr.log" || return 1
  proved_by="abc pdr"
}

# Prove a mutant equivalent with a SymbiYosys proof from formal/mutants. The
# proof folder is copied to the same place in the mutant's copy, so the proof
# reads the mutated RTL, and every task of it must pass.
prove_with_sby() {
  local id=$1 dir sby=$3 status=0
  dir=$(cd "$2" && pwd)
  [ -f "$sby" ] || { echo "prove: $id: $sby is missing"; return 1; }
  mkdir -p "$dir/$(dirname "$sby")"
  cp "$(dirname "$sby")"/* "$dir/$(dirname "$sby")/"

  echo "prove: $id with $sby"
  (cd "$dir/$(dirname "$sby")" && timeout 1800 sby -f "$(basename "$sby")" > "$dir/proof.log" 2>&1) || status=1
  grep "DONE (" "$dir/proof.log"
  [ $status -eq 0 ] && grep -q "DONE (PASS" "$dir/proof.log"
}

# Judge one row, then keep only its verdict and log, because every copy holds
# a whole testbench build and all rows together would fill the disk
run_one() {
  judge_one "$1"
  find "$work/$1" -mindepth 1 -maxdepth 1 ! -name result ! -name verdict ! -name mutant.log \
    ! -name test.log ! -name check ! -name proof.log -exec rm -rf {} +
}

# Write one row's verdict: a line for the reader and the fields for the report
record() {
  local dir=$1 id=$2 verdict=$3 by=$4 took=$5 note=$6
  echo "$verdict: $id ($note)" | tee "$dir/result"
  printf '%s\t%s\t%s\t%s\n' "$id" "$verdict" "$by" "$took" > "$dir/verdict"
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
  if [ -z "$target" ]; then
    record "$dir" "$id" gone - - "$file:$line, its line is no longer in the file"
    return
  fi
  line=$target
  python3 - "$dir/$file" "$line" "$old" "$new" <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split('\n')
lines[line - 1] = lines[line - 1].replace(old, new, 1)
open(path, 'w').write('\n'.join(lines))
PY

  # Run a test of another build, named like off/unit/slice, through opt-unit
  local target=test-${test//\//-}
  [[ "$test" == */unit/* ]] && target=opt-unit/${test%%/unit/*}/${test##*/unit/}

  # Build and run in the copy; its compiler cache is shared, so only changed files compile
  echo "mutant: $id ($file:$line, $test)"
  local start=$SECONDS
  local status=0
  (cd "$dir" && LOG_DIR=build/logs STOP_AT_FAILURE=1 TEST_TIMEOUT=$mutant_timeout \
    make -s BUILD=build "$target" > mutant.log 2>&1) || status=1
  local log=$dir/build/logs/${test//\//_}.log
  [ -f "$log" ] && cp "$log" "$dir/test.log"

  # Split the time between the testbench build and the run
  local built took
  built=$(sed -n 's/^built: .* in \([0-9]*\) s$/\1/p' "$dir/mutant.log" | tail -1)
  took=$((SECONDS - start))
  echo "mutant: $id built in ${built:-?} s, ran $((took - ${built:-0})) s"

  # Judge the run. A kill needs a failing check in the test's own log, so a
  # build error, a crash or a missing log never counts as one.
  local check
  check=$(grep -m1 -E "$failure_re" "$dir/test.log" 2> /dev/null | cut -c1-100)
  if [ -z "$built" ]; then
    record "$dir" "$id" "no build" - "$took" "$file:$line, the testbench did not build, $took s"
  elif [ $status -eq 0 ] && grep -q "^pass: $test " "$dir/mutant.log"; then
    local proof register guard
    IFS=$'\t' read -r _ proof register guard < <(awk -F'\t' -v i="$id" '$1 == i' dv/mutants/equivalent.tsv)
    if [[ "$proof" == eqy* ]] && prove_equivalent "$id" "$dir" "$file"; then
      record "$dir" "$id" equivalent eqy $((SECONDS - start)) "$file:$line, proved by eqy, $((SECONDS - start)) s"
    elif [ "$proof" = "from reset" ] && prove_from_reset "$id" "$dir" "$file" "$register" "$guard"; then
      record "$dir" "$id" equivalent "$proved_by" $((SECONDS - start)) \
        "$file:$line, proved from reset by $proved_by, $((SECONDS - start)) s"
    elif [[ "$proof" == sby* ]] && prove_with_sby "$id" "$dir" "${proof#sby }"; then
      record "$dir" "$id" equivalent "sby $(basename "${proof#sby }" .sby)" $((SECONDS - start)) \
        "$file:$line, proved by ${proof#sby }, $((SECONDS - start)) s"
    else
      record "$dir" "$id" SURVIVED "$test" $((SECONDS - start)) "$file:$line, $test, $((SECONDS - start)) s"
    fi
  elif grep -q "^FAIL: " "$dir/mutant.log" && [ -n "$check" ]; then
    record "$dir" "$id" killed "$test" "$took" "$file:$line by $test, $took s: $check"
    printf '%s\n' "$check" > "$dir/check"
  elif grep -q "^TIMEOUT: " "$dir/mutant.log"; then
    record "$dir" "$id" "timed out" "$test" "$took" "$file:$line, $test ran past $mutant_timeout s"
  else
    record "$dir" "$id" "no verdict" "$test" "$took" "$file:$line, $test ended without a pass or a failing check, $took s"
  fi
}

# Print the rows of one run: every row, or the sample marked ci in the table
list_rows() {
  awk -F'\t' -v filter="$1" '!/^#/ && NF && (filter != "ci" || $9 == "ci") {print $1}' "$table"
}

# Print one line per row and count the results of one run. A row without a
# verdict did not run, and it fails the run like a build error or a crash.
report_rows() {
  local filter=$1 ids id
  ids=$(list_rows "$filter")
  [ -n "$ids" ] || { echo "mutants: no rows for this run"; return 0; }
  local rows=0 killed=0 equivalent=0 survived=0 waived=0 known=0 timed=0 timed_known=0
  local verdict by took listed check
  printf '%-4s  %-10s  %-11s  %-16s  %6s  %-6s  %s\n' row unit verdict by time listed check
  for id in $ids; do
    rows=$((rows + 1))
    verdict="did not run" by=- took=- listed=-
    if [ -f "$work/$id/verdict" ]; then
      IFS=$'\t' read -r _ verdict by took < "$work/$id/verdict"
    fi
    grep -q "^$id"$'\t' dv/mutants/waived.tsv && listed=waived
    grep -q "^mutant/$id " dv/known_failures.txt && listed=known
    case $verdict in
      killed) killed=$((killed + 1)) ;;
      equivalent) equivalent=$((equivalent + 1)) ;;
      SURVIVED)
        survived=$((survived + 1))
        [ "$listed" = waived ] && waived=$((waived + 1))
        [ "$listed" = known ] && known=$((known + 1))
        ;;
      "timed out")
        timed=$((timed + 1))
        [ "$listed" = known ] && timed_known=$((timed_known + 1))
        ;;
    esac
    [ "$took" = - ] || took="$took s"
    check=$(cut -c1-60 "$work/$id/check" 2> /dev/null)
    printf '%-4s  %-10s  %-11s  %-16s  %6s  %-6s  %s\n' "$id" "$(awk -F'\t' -v i="$id" '$1 == i {print $2}' "$table")" \
      "$verdict" "$by" "$took" "$listed" "${check:--}"
  done
  local other=$((rows - killed - equivalent - survived - timed))
  echo "mutants: $rows rows, $killed killed, $equivalent proved equivalent, $survived survived ($waived waived in dv/mutants/waived.tsv, $known listed in dv/known_failures.txt), $timed timed out ($timed_known listed in dv/known_failures.txt), $other did not build, crashed, are gone or did not run"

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
