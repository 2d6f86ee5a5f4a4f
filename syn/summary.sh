#!/usr/bin/env bash
# Per-unit synthesis figures and worst paths, failing on a missing report section
set -u
build=$1
shift
status=0

# Tabulate cells, area, macros, flops and slack
printf '%-12s %9s %12s %7s %8s %8s %10s %8s\n' unit cells area_um2 macros flops wns_ps tns_ps failing
for unit in "$@"; do
  stat=$build/bvx_$unit.stat
  timing=$build/bvx_$unit.sta
  missing=""
  grep -q "Chip area" "$stat" 2>/dev/null || missing="$missing cell-statistics"
  for section in "== worst paths" "== slack" "== worst path detail"; do
    grep -q "^$section" "$timing" 2>/dev/null || missing="$missing '${section#== }'"
  done
  if [ -n "$missing" ]; then
    echo "synth: $unit is missing$missing"
    status=1
    continue
  fi
  awk -v unit="$unit" '
    { sub(/^\[[0-9.]+\] */, "") }
    FILENAME ~ /stat$/ && $3 == "cells" && cells == "" { cells = $1 }
    FILENAME ~ /stat$/ && $3 ~ /^(fakeram|fakeregfile)/ { macros += $1 }
    FILENAME ~ /stat$/ && $3 ~ /^(DFF|ASYNC_DFF)/ { flops += $1 }
    FILENAME ~ /stat$/ && /Chip area/ { area = $NF }
    FILENAME ~ /sta$/ && $1 == "wns" { wns = $2 }
    FILENAME ~ /sta$/ && $1 == "tns" { tns = $2 }
    FILENAME ~ /sta$/ && $1 == "failing_endpoints" { failing = $2 }
    END { printf "%-12s %9d %12.0f %7d %8d %8s %10s %8s\n", unit, cells, area, macros, flops, wns, tns, failing }
  ' "$stat" "$timing"
done

# List the worst paths of every unit
for unit in "$@"; do
  [ -f "$build/bvx_$unit.sta" ] || continue
  echo "== $unit worst paths (start, end, slack ps, stages, cells)"
  awk '$1 == "path" { print "  " $2, $3, $4, $5, $6 }' "$build/bvx_$unit.sta" | head -n 5
done

if [ "$status" -ne 0 ]; then
  echo "synth: FAIL, report sections missing"
else
  echo "synth: every unit reported"
fi
exit "$status"
