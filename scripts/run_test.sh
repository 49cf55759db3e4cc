#!/usr/bin/env bash
# Run one test binary and judge it by exit code and closing line
set -u
name=$1
shift
log_dir=${LOG_DIR:-build/logs}
limit=${TEST_TIMEOUT:-1200}
reset_seed=${RESET_SEED:-7}
mkdir -p "$log_dir"
log="$log_dir/${name//\//_}.log"
verdict="$log_dir/${name//\//_}.verdict"
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}' | grep -Fx "$name" || true)
rm -f "$verdict"

# Lines by which the testbenches report a failing check
failure_re='(^|[] ])(ERROR|FAIL)([: ]|$)|^%(Error|Fatal)'

# Run with a time limit
echo "run: $name $*"
start=$SECONDS
first_failure=""
stopped=""
if [ -n "${STOP_AT_FAILURE:-}" ]; then
  # Mutant runs stop at the first failing check, because a broken unit can
  # take minutes to run out every case's own time limit
  timeout "$limit" "$@" +verilator+rand+reset+2 +verilator+seed+"$reset_seed" > "$log" 2>&1 &
  pid=$!
  while kill -0 "$pid" 2> /dev/null; do
    first_failure=$(grep -m1 -E "$failure_re" "$log")
    if [ -n "$first_failure" ]; then
      kill "$pid"
      stopped=1
      break
    fi
    sleep 0.5
  done
  wait "$pid"
  status=$?
else
  timeout "$limit" "$@" +verilator+rand+reset+2 +verilator+seed+"$reset_seed" > "$log" 2>&1
  status=$?
fi
took=$((SECONDS - start))
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)

# Judge the run
if [ $status -eq 0 ] && [ -n "$summary" ] && [[ "$summary" == *" 0 failed"* ]]; then
  echo "pass: $name ($summary, ${took} s)"
  echo "pass" > "$verdict"
  exit 0
fi
tail -20 "$log" | sed -e '$a\'
if [ -n "$stopped" ]; then
  outcome="stopped at the first failing check: $first_failure"
elif [ $status -eq 124 ]; then
  outcome="time-out after $limit s"
else
  outcome="exit $status, ${summary:-no summary line}"
fi
if [ -n "$known" ]; then
  echo "known failure: $name ($outcome); listed in dv/known_failures.txt"
  echo "known" > "$verdict"
  exit 0
fi

# A time-out is reported apart, so that a mutant run never counts it as a kill
if [ $status -eq 124 ] && [ -z "$stopped" ]; then
  echo "TIMEOUT: $name ($outcome)"
else
  echo "FAIL: $name ($outcome)"
fi
echo "fail" > "$verdict"
exit 1
