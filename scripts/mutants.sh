#!/usr/bin/env bash
# Draw, apply and run one-line RTL mutants
#
# The table dv/mutants/mutants.tsv lists deliberate test bugs. Columns: id,
# unit, file, line, kind, old, new, test. A row runs against the unit test it
# names, of the default build (unit/slice) or of another (off/unit/slice).
# Every row is applied to a copy of the tree, never to the product. The rows
# of one test share one copy, built once, that holds each of them behind a
# run-time select (scripts/mutants_apply.py guard); a row the select cannot
# carry gets a copy and a build of its own.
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
          printf 'M%02d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$next" "$unit" "$file" "$line" "$kind" \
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
# compared only while its guard holds. The register may be a vector: a guard
# of one bit covers all of it, and a guard as wide as the register covers it
# bit by bit. dprove, which merges registers that stay equal by induction, is
# tried first, then pdr.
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

  # Observe the register through its guard in both copies. The replication
  # widens a one-bit guard and, once truncated, leaves a full-width one as it is.
  local script="" side source observe
  observe="  (* keep *) wire [\$bits($register)-1:0] mutant_guard = {\$bits($register){($guard)}};"
  observe+="\n  (* keep *) wire [\$bits($register)-1:0] mutant_observed = mutant_guard \\& $register;"
  for side in gold gate; do
    source=$root/$file
    [ $side = gate ] && source=$dir/$file
    sed "s/^endmodule/$observe\nendmodule/" "$source" > "$proof/$side.v"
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


# Print a field of one row: id, unit, file, line, kind, old, new, test
row_field() {
  awk -F'\t' -v i="$1" -v n="$2" '$1 == i {print $n}' "$table"
}

# Make target and binary of a unit test named like unit/slice or off/unit/slice
test_target() {
  local test=$1
  if [[ "$test" == unit/* ]]; then
    echo "unit-build-${test#unit/}"
  else
    echo "opt-unit-build/$test"
  fi
}
test_binary() {
  local test=$1
  echo "build/$test/Vtb_${test##*/}"
}

# Folder of the shared copy of one test's rows
group_dir() {
  echo "$work/group-${1//\//-}"
}

# Build the shared copy of one test's rows and run it once with no row
# selected, which must pass, because every verdict of the group rests on it
build_group() {
  local test=$1 dir ids start
  dir=$(group_dir "$test")
  ids=$(awk -F'\t' -v t="$test" '!/^#/ && NF && $8 == t {print $1}' "$table")
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl dv scripts Makefile "$dir/"
  echo "group: $test, $(wc -w <<< "$ids") rows"
  python3 scripts/mutants_apply.py guard "$dir" $ids > "$dir/apply.log" || {
    echo "group: $test, the rows could not be applied" | tee "$dir/broken"
    return 1
  }
  grep -v '^guard: ' "$dir/apply.log" | sed "s|^|group: $test, |"
  sed -n 's/^guard: //p' "$dir/apply.log" | awk '{for (i = 1; i < NF; i++) print $i}' > "$dir/guarded"

  # Compile the evaluation code of a large group at -O1, because the slice unit
  # test then runs ten times faster, which repays the longer build
  local opt=()
  [ "$(wc -w <<< "$ids")" -gt 20 ] && opt=(OPT_TEST="OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")
  start=$SECONDS
  if [[ "$test" != */unit/* && "$test" != unit/* ]] ||
    ! (cd "$dir" && make -s BUILD=build "${opt[@]}" "$(test_target "$test")" > build.log 2>&1); then
    echo "group: $test, the shared copy did not build" | tee "$dir/broken"
    tail -20 "$dir/build.log" 2> /dev/null
    return 1
  fi
  echo "group: $test built in $((SECONDS - start)) s"
  if ! (cd "$dir" && LOG_DIR=logs TEST_TIMEOUT=$mutant_timeout \
    scripts/run_test.sh "$test" "$(test_binary "$test")" +seed=1 > run.log 2>&1); then
    echo "group: $test, the shared copy fails with no row selected" | tee "$dir/broken"
    tail -5 "$dir/run.log"
    return 1
  fi
  echo "group: $test, $(grep '^pass: ' "$dir/run.log")"
  touch "$dir/ready"
}

# Judge one row, then keep only its verdict and logs, because a copy of its
# own holds a whole testbench build and all of them would fill the disk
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

# Prove one row of dv/mutants/equivalent.tsv in a copy of its own, apart
# from its test run, so that a long proof can start before any testbench is
# built. The row's verdict counts the proof only when its test also passes.
prove_one() {
  local id=$1 file dir proof register guard start=$SECONDS
  dir=$work/proof-$id
  file=$(row_field "$id" 3)
  IFS=$'\t' read -r _ proof register guard < <(awk -F'\t' -v i="$id" '$1 == i' dv/mutants/equivalent.tsv)
  rm -rf "$dir"
  mkdir -p "$dir"
  dir=$(cd "$dir" && pwd)
  [ -n "$proof" ] || { echo "prove: $id is not in dv/mutants/equivalent.tsv"; return 1; }

  # Put the row alone into a copy of the sources
  cp -r rtl formal "$dir/"
  if ! python3 scripts/mutants_apply.py one "$dir" "$id" > "$dir/apply.log"; then
    echo "prove: $id, its line is no longer in $file" | tee "$dir/result"
    return 0
  fi

  # Write the proof's name on success and nothing on failure
  if [[ "$proof" == eqy* ]] && prove_equivalent "$id" "$dir" "$file"; then
    echo eqy > "$dir/proved"
  elif [ "$proof" = "from reset" ] && prove_from_reset "$id" "$dir" "$file" "$register" "$guard"; then
    echo "$proved_by" > "$dir/proved"
  elif [[ "$proof" == sby* ]] && prove_with_sby "$id" "$dir" "${proof#sby }"; then
    echo "sby $(basename "${proof#sby }" .sby)" > "$dir/proved"
  fi
  echo $((SECONDS - start)) > "$dir/took"
  if [ -f "$dir/proved" ]; then
    echo "prove: $id proved by $(cat "$dir/proved") in $((SECONDS - start)) s" | tee "$dir/result"
  else
    echo "prove: $id not proved ($proof), $((SECONDS - start)) s" | tee "$dir/result"
  fi
  return 0
}

# Run one row: in its group's shared copy when the select carries it, else in
# a copy of its own
judge_one() {
  local id=$1 file line test
  file=$(row_field "$id" 3)
  line=$(row_field "$id" 4)
  test=$(row_field "$id" 8)
  local dir=$work/$id group
  group=$(group_dir "$test")
  rm -rf "$dir"
  mkdir -p "$dir"
  dir=$(cd "$dir" && pwd)

  # Put the row alone into a copy of the sources, for a proof or a build
  cp -r rtl formal "$dir/"
  if ! python3 scripts/mutants_apply.py one "$dir" "$id" > "$dir/apply.log"; then
    record "$dir" "$id" gone - - "$file:$line, its line is no longer in the file"
    return
  fi
  line=$(awk '{print $3}' "$dir/apply.log")

  local start=$SECONDS status=0 built
  if grep -qx "$id" "$group/guarded" 2> /dev/null; then
    if [ ! -f "$group/ready" ]; then
      record "$dir" "$id" "no verdict" - - "$file:$line, $(cat "$group/broken" 2> /dev/null || echo "its group was not built")"
      return
    fi
    echo "mutant: $id ($file:$line, $test, shared copy)"
    built=0
    (cd "$group" && BBL_MUTANT=$id LOG_DIR=$dir/logs STOP_AT_FAILURE=1 TEST_TIMEOUT=$mutant_timeout \
      scripts/run_test.sh "$test" "$(test_binary "$test")" +seed=1 > "$dir/mutant.log" 2>&1) || status=1
  else
    echo "mutant: $id ($file:$line, $test, own copy)"
    cp -r dv scripts Makefile "$dir/"
    (cd "$dir" && LOG_DIR=logs STOP_AT_FAILURE=1 TEST_TIMEOUT=$mutant_timeout \
      make -s BUILD=build "$(test_target "$test")" > mutant.log 2>&1 &&
      LOG_DIR=logs STOP_AT_FAILURE=1 TEST_TIMEOUT=$mutant_timeout \
      scripts/run_test.sh "$test" "$(test_binary "$test")" +seed=1 >> mutant.log 2>&1) || status=1
    built=$(sed -n 's/^built: .* in \([0-9]*\) s (.*/\1/p' "$dir/mutant.log" | tail -1)
  fi
  local log=$dir/logs/${test//\//_}.log
  [ -f "$log" ] && cp "$log" "$dir/test.log"
  local took=$((SECONDS - start))
  echo "mutant: $id built in ${built:-?} s, ran $((took - ${built:-0})) s"

  # Judge the run. A kill needs a failing check in the test's own log, so a
  # build error, a crash or a missing log never counts as one.
  local check
  check=$(grep -m1 -E "$failure_re" "$dir/test.log" 2> /dev/null | cut -c1-100)
  if [ -z "$built" ]; then
    record "$dir" "$id" "no build" - "$took" "$file:$line, the testbench did not build, $took s"
  elif [ $status -eq 0 ] && grep -q "^pass: $test " "$dir/mutant.log"; then
    local proved=$work/proof-$id proved_by_name proof_took
    proved_by_name=
    grep -q "^$id"$'\t' dv/mutants/equivalent.tsv && proved_by_name=$(cat "$proved/proved" 2> /dev/null)
    proof_took=$(cat "$proved/took" 2> /dev/null || echo 0)
    [ -f "$proved/proof.log" ] && cp "$proved/proof.log" "$dir/proof.log"
    if [ -n "$proved_by_name" ]; then
      took=$((took + proof_took))
      record "$dir" "$id" equivalent "$proved_by_name" "$took" \
        "$file:$line, proved by $proved_by_name, $took s with the proof's $proof_took s"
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

# Print the ids of the table, or the tests its rows name
list_rows() {
  case $1 in
    tests) awk -F'\t' '!/^#/ && NF {print $8}' "$table" | sort -u ;;
    *) awk -F'\t' '!/^#/ && NF {print $1}' "$table" ;;
  esac
}

# Print one line per row and count the results. A row without a verdict did
# not run, and it fails the run like a build error or a crash.
report_rows() {
  local ids id
  ids=$(list_rows all)
  [ -n "$ids" ] || { echo "mutants: the table has no rows"; return 1; }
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
    printf '%-4s  %-10s  %-11s  %-16s  %6s  %-6s  %s\n' "$id" "$(row_field "$id" 2)" \
      "$verdict" "$by" "$took" "$listed" "${check:--}"
  done
  local other=$((rows - killed - equivalent - survived - timed))
  echo "mutants: $rows rows, $killed killed, $equivalent proved equivalent, $survived survived ($waived waived in dv/mutants/waived.tsv, $known listed in dv/known_failures.txt), $timed timed out ($timed_known listed in dv/known_failures.txt), $other did not build, crashed, are gone or did not run"

  # At most two rows may be waived, and a time-out is never a kill; it passes only when listed
  local status=0
  if [ "$(grep -c '^M' dv/mutants/waived.tsv)" -gt 2 ]; then
    echo "mutants: dv/mutants/waived.tsv waives more than two rows"
    status=1
  fi
  [ "$((survived - waived - known))" -eq 0 ] && [ "$((timed - timed_known))" -eq 0 ] && [ "$other" -eq 0 ] || status=1
  return $status
}

case "${1:-}" in
  draw) shift; draw "$@" ;;
  list) list_rows "${2:-all}" ;;
  group) build_group "$2" ;;
  one) run_one "$2" ;;
  prove) prove_one "$2" ;;
  report) report_rows ;;
  *) echo "usage: $0 draw COUNT FILE[:FIRST-LAST]... | list all|tests | group TEST | one ID | prove ID | report"; exit 2 ;;
esac
