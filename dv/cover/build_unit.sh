#!/usr/bin/env bash
# Coverage build of one unit testbench
set -u
unit=$1
dir=$2
bin=$dir/tb_$unit

# Reuse a binary that is newer than every design and testbench file
if [ -x "$bin" ] && [ -z "$(find rtl dv/unit/$unit -newer "$bin" -type f | head -n 1)" ]; then
  echo "== unit $unit up to date"
  exit 0
fi

# Cache compiled objects in the build folder, so a rebuild after a failure is quick
export OBJCACHE=${OBJCACHE:-ccache}
export CCACHE_DIR=${CCACHE_DIR:-$(dirname "$dir")/ccache}

echo "== build unit $unit with coverage"
start=$(date +%s)
rm -rf "$dir"
mkdir -p "$dir"
verilator -Irtl --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD \
  --x-assign unique --x-initial unique -O2 -j 1 --build-jobs 1 \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1" -LDFLAGS "-lz" \
  --coverage-line --coverage-user \
  -Mdir "$dir" -f rtl/common.f -f dv/unit/$unit/files.f --top-module tb_$unit -o tb_$unit \
  > "$dir.build.log" 2>&1
status=$?
if [ $status -ne 0 ] || [ ! -x "$bin" ]; then
  tail -n 30 "$dir.build.log"
  echo "== unit $unit build failed"
  exit 1
fi
echo "== unit $unit built in $(( $(date +%s) - start )) s"
