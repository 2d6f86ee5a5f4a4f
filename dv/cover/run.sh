#!/usr/bin/env bash
# Coverage run of the unit and top-level tests
set -u
out=$1
top_bin=$2
jobs=$3
shift 3
tests=("$@")
export TMPDIR=${TMPDIR:-/tmp}

data=$out/data
logs=$out/logs
rm -rf "$data" "$logs" "$out/report"
mkdir -p "$data" "$logs" "$out/report"
problems=0
start=$(date +%s)

# Build the unit testbenches, each with one job
units=${COVER_UNITS:-$(ls dv/unit)}
echo "== coverage: build $(echo $units | wc -w) unit testbenches, $jobs at a time"
printf '%s\n' $units | xargs -P "$jobs" -I{} dv/cover/build_unit.sh {} "$out/unit/{}" || true
for unit in $units; do
  if [ ! -x "$out/unit/$unit/tb_$unit" ]; then
    echo "MISSING: unit $unit did not build"
    problems=$((problems + 1))
  fi
done

# Run the unit tests, each writing its own data file
echo "== coverage: unit tests"
printf '%s\n' $units | xargs -P "$jobs" -I{} bash -c '
  unit={}; out='"$out"'; data='"$data"'; logs='"$logs"'
  [ -x $out/unit/$unit/tb_$unit ] || exit 0
  begin=$(date +%s)
  if dv/check_result.sh unit-$unit $out/unit/$unit/tb_$unit +verilator+rand+reset+2 \
       +verilator+coverage+file+$data/unit-$unit.dat > $logs/unit-$unit.log 2>&1; then
    if grep -q "^KNOWN FAILURE" $logs/unit-$unit.log; then result="known failure"; else result=passed; fi
  else
    result=failed
  fi
  echo "$result" > $logs/unit-$unit.result
  echo "-- unit $unit $result in $(( $(date +%s) - begin )) s"'

# Run the top-level tests two at a time, as in make top-test
echo "== coverage: ${#tests[@]} top-level tests"
printf '%s\n' "${tests[@]}" | xargs -P "$jobs" -I{} bash -c '
  run={}; data='"$data"'; logs='"$logs"'; bin='"$top_bin"'
  test=${run%%.*}; seed=1
  case $run in *.*) seed=${run#*.};; esac
  begin=$(date +%s)
  $bin +test=$test +seed=$seed +verilator+rand+reset+2 +verilator+error+limit+10000 \
    +verilator+coverage+file+$data/top-$run.dat > $logs/top-$run.log 2>&1
  status=$?
  if [ $status -eq 0 ] && grep -q "^PASS $test:" $logs/top-$run.log && ! grep -q "%Error" $logs/top-$run.log; then
    result=passed
  elif grep -qE "^$run[[:space:]]" dv/known_failures.txt; then
    result="known failure"
  else
    result=failed
  fi
  echo "$result" > $logs/top-$run.result
  echo "-- top $run $result in $(( $(date +%s) - begin )) s"'

# Take the data of every run that passed; a run that failed or wrote nothing stops the target
merge=()
runs=()
for unit in $units; do runs+=("unit-$unit"); done
for run in "${tests[@]}"; do runs+=("top-$run"); done
for run in "${runs[@]}"; do
  result=$(cat "$logs/$run.result" 2>/dev/null || echo "not run")
  case $result in
    passed)
      if [ -s "$data/$run.dat" ]; then
        merge+=("$data/$run.dat")
      else
        echo "MISSING: $run passed but wrote no coverage data"
        problems=$((problems + 1))
      fi
      ;;
    "known failure")
      echo "KNOWN FAILURE: $run, its data is left out"
      ;;
    *)
      echo "FAILED: $run $result, see $logs/$run.log"
      problems=$((problems + 1))
      ;;
  esac
done
if [ ${#merge[@]} -eq 0 ]; then
  echo "coverage: no data to merge"
  exit 1
fi

echo "== coverage: merge ${#merge[@]} data files"
verilator_coverage --write "$out/merged.dat" "${merge[@]}" > "$logs/merge.log" 2>&1 || {
  cat "$logs/merge.log"
  echo "coverage: merge failed"
  exit 1
}
verilator_coverage --annotate "$out/annotated" --annotate-min 1 "$out/merged.dat" > "$logs/annotate.log" 2>&1 || {
  cat "$logs/annotate.log"
  echo "coverage: annotation failed"
  exit 1
}

echo "== coverage: summary (annotated sources in $out/annotated)"
dv/cover/report.py "$out/merged.dat" --out "$out/report" | tee "$out/report/summary.txt"
report_status=${PIPESTATUS[0]}
[ "$report_status" -eq 0 ] || problems=$((problems + 1))

echo "== coverage: done in $(( $(date +%s) - start )) s"
if [ $problems -ne 0 ]; then
  echo "coverage: $problems problems, see above"
  exit 1
fi
