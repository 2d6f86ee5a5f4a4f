#!/usr/bin/env bash
# Run a test binary and require a closing "N passed, 0 failed" line
set -u
log=$(mktemp)
"$@" 2>&1 | tee "$log"
status=${PIPESTATUS[0]}
summary=$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
rm -f "$log"
if [ "$status" -ne 0 ]; then
  echo "FAIL: $1 exited with status $status"
  exit 1
fi
if [ -z "$summary" ]; then
  echo "FAIL: $1 printed no result line"
  exit 1
fi
failed=$(echo "$summary" | sed -E 's/.* ([0-9]+) failed.*/\1/')
passed=$(echo "$summary" | sed -E 's/^([A-Za-z]+: )?([0-9]+) passed.*/\2/')
if [ "$failed" -ne 0 ] || [ "$passed" -eq 0 ]; then
  echo "FAIL: $1 reported $summary"
  exit 1
fi
