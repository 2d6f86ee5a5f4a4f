#!/usr/bin/env bash
# Throughput tests over several seeds
# Usage: dv/perf.sh BINARY LOG_DIR JOBS "SEEDS" TEST...
set -u
binary=$1
logs=$2
jobs=$3
seeds=$4
shift 4
known="$(dirname "$0")/known_failures.txt"
mkdir -p "$logs"

# Run every test with every seed
echo "== perf: $# tests, seeds $seeds, $jobs at a time, logs in $logs"
for test in "$@"; do
  for seed in $seeds; do echo "$test $seed"; done
done | xargs -P "$jobs" -L 1 bash -c '
  log='"$logs"'/$0.$1.log
  start=$(date +%s)
  '"$binary"' +test=$0 +seed=$1 +steady +verilator+rand+reset+2 +verilator+error+limit+10000 > "$log" 2>&1
  status=$?
  result=failed
  if [ $status -eq 0 ] && grep -q "^PASS $0:" "$log" && ! grep -q "%Error" "$log"; then result=passed; fi
  echo "-- $0 seed $1 $result in $(( $(date +%s) - start )) s"'

# Report the lowest figure of each test and fail on an unlisted miss
unknown=0
for test in "$@"; do
  worst=""
  missed=""
  for seed in $seeds; do
    log=$logs/$test.$seed.log
    line=$(grep -h "^make top-test $test:" "$log" 2>/dev/null | tail -n 1)
    figure=$(echo "$line" | sed -nE 's/.*host receive ([0-9.]+) .*host transmit ([0-9.]+) .*/\1 \2/p' |
             awk '{ print ($1 < $2) ? $1 : $2 }')
    if [ -z "$figure" ]; then
      missed="$missed $seed"
      continue
    fi
    if [ -z "$worst" ] || awk -v a="$figure" -v b="$worst" 'BEGIN { exit !(a < b) }'; then worst=$figure; fi
    if ! grep -q "^PASS $test:" "$log" || grep -q "%Error" "$log"; then missed="$missed $seed"; fi
  done
  unit=$(grep -h "^make top-test $test:" "$logs/$test".*.log 2>/dev/null | grep -q "packets per cycle" && echo "packets per cycle" || echo "Gb/s")
  if [ -z "$missed" ]; then
    echo "perf $test: lowest ${worst:-none} $unit, met with every seed"
  elif grep -qE "^$test[[:space:]]" "$known" 2>/dev/null; then
    echo "perf $test: lowest ${worst:-none} $unit, KNOWN FAILURE with seeds$missed"
  else
    echo "perf $test: lowest ${worst:-none} $unit, FAILED with seeds$missed"
    unknown=$((unknown + 1))
  fi
done
echo "perf: $unknown unlisted failures"
[ "$unknown" -eq 0 ]
