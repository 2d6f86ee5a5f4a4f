#!/usr/bin/env bash
# Random configurations over many seeds
# Usage: dv/regress.sh BINARY LOG_DIR JOBS FIRST_SEED COUNT
set -u
binary=$1
logs=$2
jobs=$3
first=$4
count=$5
known="$(dirname "$0")/known_failures.txt"
mkdir -p "$logs"

# Run one seed after another, several at a time
echo "== regress: random_config with seeds $first to $((first + count - 1)), $jobs at a time, logs in $logs"
seq "$first" $((first + count - 1)) | xargs -P "$jobs" -I{} bash -c '
  log='"$logs"'/random_config.{}.log
  start=$(date +%s)
  '"$binary"' +test=random_config +seed={} +verilator+rand+reset+2 +verilator+error+limit+10000 > "$log" 2>&1
  status=$?
  result=failed
  if [ $status -eq 0 ] && grep -q "^PASS random_config:" "$log" && ! grep -q "%Error" "$log"; then result=passed; fi
  echo "-- random_config seed {} $result in $(( $(date +%s) - start )) s"
  if [ $result = failed ]; then grep -m 3 -E "ERROR|%Error|%Fatal" "$log" | cut -c1-200 | sed "s/^/   /"; fi'

# Count the failures that dv/known_failures.txt does not list
passed=0
failed=0
unknown=0
for seed in $(seq "$first" $((first + count - 1))); do
  log=$logs/random_config.$seed.log
  if grep -q "^PASS random_config:" "$log" && ! grep -q "%Error" "$log"; then
    passed=$((passed + 1))
    continue
  fi
  failed=$((failed + 1))
  if grep -qE "^random_config\.$seed[[:space:]]" "$known" 2>/dev/null; then
    echo "KNOWN FAILURE: random_config.$seed"
  else
    echo "FAILED: random_config.$seed (rerun with +test=random_config +seed=$seed)"
    unknown=$((unknown + 1))
  fi
done
echo "regress: $passed passed, $failed failed, $unknown not listed"
[ "$unknown" -eq 0 ]
