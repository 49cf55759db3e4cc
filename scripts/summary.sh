#!/usr/bin/env bash
# Count test results from the run logs
set -u
passed=0
failed=0
known=0
for log in build/logs/*.log; do
  [ -f "$log" ] || continue
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" | tail -1)
  if [[ "$line" == *" 0 failed"* ]]; then
    passed=$((passed + 1))
  else
    name=$(basename "$log" .log)
    if grep -v '^#' dv/known_failures.txt | awk '{print $1}' | tr '/' '_' | grep -Fxq "$name"; then
      known=$((known + 1))
    else
      failed=$((failed + 1))
    fi
  fi
done
echo "known failures: $known (listed in dv/known_failures.txt)"
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
