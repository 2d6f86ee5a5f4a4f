#!/usr/bin/env bash
# Fail on any elaboration warning that Yosys records in its log
set -eu
log=$1
if grep -E "^Warning:|Latch inferred|combinatorial loop|multiple conflicting drivers|is used but has no driver" "$log"; then
  echo "FAIL: elaboration warnings in $log"
  exit 1
fi
echo "elab: no latch, loop, undriven or multiply driven net"
