#!/usr/bin/env bash
# Protocol model checks
set -u

model_dir=$(cd "$(dirname "$0")" && pwd)
build=${1:-build/model}
limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$build"
build=$(cd "$build" && pwd)
failures=0

# Compile one model and run it, expecting a pass or a named error
check() {
  local name=$1 source=$2 expect=$3
  local log="$build/$name.log"
  echo "== $name"
  if ! rumur --value-type int32_t --pack-state off --scalarset-schedules off \
      --deadlock-detection off --output "$build/$name.c" "$source" > "$log" 2>&1; then
    echo "FAIL: $name does not translate"
    tail -5 "$log"
    failures=$((failures + 1))
    return
  fi
  if ! gcc -std=gnu11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >> "$log" 2>&1; then
    echo "FAIL: $name does not compile"
    failures=$((failures + 1))
    return
  fi
  local start=$SECONDS status
  timeout "$limit" "$build/$name" > "$log" 2>&1
  status=$?
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1)
  if [ "$status" -eq 124 ]; then
    echo "FAIL: $name ran past $limit seconds"
    failures=$((failures + 1))
  elif [ "$expect" = pass ]; then
    if [ "$status" -eq 0 ] && grep -q "No error found" "$log"; then
      echo "pass: $states in $((SECONDS - start)) s"
    else
      echo "FAIL: $name found an error"
      grep -A2 "error trace for the error" "$log" | tail -1
      grep "violated" "$log"
      failures=$((failures + 1))
    fi
  elif [ "$status" -ne 0 ] && grep -q "$expect" "$log"; then
    echo "pass: variant fails as expected ($expect) after $states"
  else
    echo "FAIL: variant $name did not report \"$expect\""
    failures=$((failures + 1))
  fi
}

# Derive a variant by setting constants
variant() {
  local name=$1 source=$2
  shift 2
  local script=()
  for setting in "$@"; do
    script+=(-e "s/^  ${setting%%=*}: .*;/  ${setting%%=*}: ${setting#*=};/")
  done
  sed "${script[@]}" "$source" > "$build/$name.m"
  echo "$build/$name.m"
}

credit="$model_dir/bvx_credit.m"
reorder="$model_dir/bvx_reorder.m"
restart="$model_dir/bvx_restart.m"

# Safety and liveness at one fault
check credit "$credit" pass

# Safety at two faults
sed '/^liveness/,$d' "$(variant credit_faults "$credit" FAULT_BUDGET=2)" > "$build/credit_faults_safety.m"
check credit_faults "$build/credit_faults_safety.m" pass

# Safety with two flows competing for buffer room
sed '/^liveness/,$d' "$(variant credit_two_flows "$credit" FLOWS=2 BUFFER_SLOTS=5 FAULT_BUDGET=0)" \
  > "$build/credit_two_flows_safety.m"
check credit_two_flows "$build/credit_two_flows_safety.m" pass
check credit_two_flows_live \
  "$(variant credit_two_flows_live "$credit" FLOWS=2 BUFFER_SLOTS=5 FAULT_BUDGET=0 DATA_CAPACITY=1)" pass

check reorder "$reorder" pass

# Safety with cells sent while the timers stop
sed '/^liveness/,$d' "$(variant reorder_send_during_hold "$reorder" SEND_DURING_HOLD=1)" \
  > "$build/reorder_send_during_hold_safety.m"
check reorder_send_during_hold "$build/reorder_send_during_hold_safety.m" pass
check restart "$restart" pass

# Each rule variant must break a property
check credit_close_on_arrived "$(variant credit_close_on_arrived "$credit" CLOSE_ON_ARRIVED=1)" \
  "cell arrived unreserved"
check credit_no_echo_limit "$(variant credit_no_echo_limit "$credit" NO_ECHO_LIMIT=1)" \
  "cell arrived unreserved"
check credit_sent_at_start "$(variant credit_sent_at_start "$credit" SENT_AT_START=1)" \
  "cell arrived unreserved"
check credit_no_write_off \
  "$(variant credit_no_write_off "$credit" NO_WRITE_OFF=1 PACKET_BUDGET=1)" "violated"
check credit_no_poll "$(variant credit_no_poll "$credit" NO_POLL=1 PACKET_BUDGET=1)" "violated"
check credit_active_without_aged \
  "$(variant credit_active_without_aged "$credit" ACTIVE_WITHOUT_AGED=1 FAULT_BUDGET=0 DATA_CAPACITY=1)" \
  "violated"
check restart_no_epoch "$(variant restart_no_epoch "$restart" NO_EPOCH=1)" \
  "cell of another epoch accepted"
check reorder_no_bypass "$(variant reorder_no_bypass "$reorder" NO_BYPASS=1)" \
  "waiting cells lie in the window"
check reorder_timeout_at_skew \
  "$(variant reorder_timeout_at_skew "$reorder" SKEW_TIMEOUT=3 SEND_DURING_HOLD=1)" \
  "dropped as late"
check reorder_long_hold \
  "$(variant reorder_long_hold "$reorder" WINDOW=4 SEQ_RANGE=16 SEQ_HALF=8 SEQ_START=12 HOLD_BUDGET=4 \
      SEND_DURING_HOLD=1)" \
  "dropped as late"

if [ "$failures" -ne 0 ]; then
  echo "model: $failures check(s) failed"
  exit 1
fi
echo "model: all checks passed"
