#!/usr/bin/env bash
# Run one test binary and judge it by exit code and closing line
set -u
name=$1
shift
log_dir=build/logs
mkdir -p "$log_dir"
log="$log_dir/${name//\//_}.log"
known=$(grep -v '^#' dv/known_failures.txt 2>/dev/null | awk '{print $1}' | grep -Fx "$name" || true)

echo "run: $name $*"
timeout 1200 "$@" +verilator+rand+reset+2 +verilator+seed+7 > "$log" 2>&1
status=$?
summary=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
if [ $status -eq 0 ] && [ -n "$summary" ] && [[ "$summary" == *" 0 failed"* ]]; then
  echo "pass: $name ($summary)"
  exit 0
fi

tail -20 "$log"
if [ -n "$known" ]; then
  echo "known failure: $name (exit $status, ${summary:-no summary line}); listed in dv/known_failures.txt"
  exit 0
fi
echo "FAIL: $name (exit $status, ${summary:-no summary line})"
exit 1
