#!/usr/bin/env bash
# Run a test binary and require a closing "N passed, 0 failed" line
# A test named in dv/known_failures.txt reports its failure without failing the run
set -u
name=$1
shift
known=$(grep -E "^$name[[:space:]]" "$(dirname "$0")/known_failures.txt" 2>/dev/null | head -n 1)
fail() {
  if [ -n "$known" ]; then
    echo "KNOWN FAILURE: $*"
    echo "  listed as: $known"
    exit 0
  fi
  echo "FAIL: $*"
  exit 1
}
log=$(mktemp)
"$@" 2>&1 | tee "$log"
status=${PIPESTATUS[0]}
summary=$(grep -E '^([A-Za-z]+: )?[0-9]+ passed, [0-9]+ failed' "$log" | tail -n 1)
rm -f "$log"
if [ "$status" -ne 0 ]; then
  fail "$name exited with status $status"
fi
if [ -z "$summary" ]; then
  fail "$name printed no result line"
fi
failed=$(echo "$summary" | sed -E 's/.* ([0-9]+) failed.*/\1/')
passed=$(echo "$summary" | sed -E 's/^([A-Za-z]+: )?([0-9]+) passed.*/\2/')
if [ "$failed" -ne 0 ] || [ "$passed" -eq 0 ]; then
  fail "$name reported $summary"
fi
if [ -n "$known" ]; then
  echo "NOTE: $name passes but is listed in dv/known_failures.txt"
fi
