#!/usr/bin/env bash
# Synthesis and slow-corner timing, unit by unit
set -euo pipefail
cd "$(dirname "$0")/.."
build=${1:-build/synth}
jobs=${SYN_JOBS:-2}
limit=${SYN_TIMEOUT:-5400}
units=${SYN_UNITS:-"ibm eoq ero ecs eps dsp vca hrx lnk msg_merge hlt reg"}
export TMPDIR=/tmp
mkdir -p "$build"
build=$(cd "$build" && pwd)

# Slow-corner RVT cells and the RAM macros
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
lib_dir=$FLOW_HOME/platforms/asap7/lib/NLDM
std_libs=""
for group in AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
             SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz; do
  std_libs="$std_libs $lib_dir/asap7sc7p5t_$group"
done
macro_libs=$(ls "$lib_dir"/fakeram7_*.lib "$lib_dir"/fakeregfile_*.lib | tr '\n' ' ')
export SYN_BUILD=$build SYN_STD_LIBS=$std_libs SYN_MACRO_LIBS=$macro_libs

# Swap the RAM wrappers for their macro versions in the file list
expand() {
  while read -r line; do
    case $line in
      -f\ *) expand "${line#-f }" ;;
      rtl/common/bvx_ram_1p.sv) echo syn/rtl/bvx_ram_1p.sv; echo syn/rtl/bvx_ram_macro.sv ;;
      rtl/common/bvx_regfile_1r1w.sv) echo syn/rtl/bvx_regfile_1r1w.sv ;;
      *) echo "$line" ;;
    esac
  done < "$1"
}
expand "${SYN_FILES:-rtl/bvx_top.f}" > "$build/files.f"
grep -q syn/rtl/bvx_ram_1p.sv "$build/files.f" || { echo "synth: bvx_ram_1p.sv not in the file list"; exit 1; }
grep -q syn/rtl/bvx_regfile_1r1w.sv "$build/files.f" || { echo "synth: bvx_regfile_1r1w.sv not in the file list"; exit 1; }

# Elaborate the design once for every unit, under the time limit
echo "synth: elaborating bvx_top"
if ! timeout "$limit" yosys -t -q -l "$build/elaborate.log" -c syn/elaborate.tcl > /dev/null 2>&1; then
  echo "synth: elaboration failed, see $build/elaborate.log"
  exit 1
fi

# Synthesize and time one unit, under the time limit so that a stuck run is reported
run_unit() {
  local unit=$1 module usage
  if [ "$unit" = lnk ]; then
    module='bvx_lnk$bvx_top.g_link[0].u_lnk'
  else
    module="bvx_$unit\$bvx_top.u_$unit"
  fi
  rm -f "$SYN_BUILD/bvx_$unit.stat" "$SYN_BUILD/bvx_$unit.v" "$SYN_BUILD/bvx_$unit.sta"
  echo "synth: $unit started"
  local start=$SECONDS status=0
  SYN_UNIT=bvx_$unit SYN_MODULE=$module /usr/bin/time -f "%e %M" -o "$SYN_BUILD/bvx_$unit.usage" \
    timeout "$SYN_LIMIT" yosys -t -q -l "$SYN_BUILD/bvx_$unit.yosys.log" -c syn/synth_unit.tcl \
    > /dev/null 2>&1 || status=$?
  usage=$(tail -n 1 "$SYN_BUILD/bvx_$unit.usage" | awk '{ printf "%d s, %.1f GB", $1, $2 / 1048576 }')
  if [ "$status" -eq 124 ]; then
    echo "synth: $unit synthesis timed out after $SYN_LIMIT s, see $SYN_BUILD/bvx_$unit.yosys.log"
    return 1
  elif [ "$status" -ne 0 ]; then
    echo "synth: $unit synthesis failed with status $status ($usage, 137 means killed, often for memory), see $SYN_BUILD/bvx_$unit.yosys.log"
    return 1
  fi
  echo "synth: $unit synthesized ($usage)"
  if ! SYN_UNIT=bvx_$unit sta -no_splash -exit syn/timing.tcl > "$SYN_BUILD/bvx_$unit.sta" 2>&1; then
    echo "synth: $unit timing failed, see $SYN_BUILD/bvx_$unit.sta"
    return 1
  fi
  echo "synth: $unit done in $((SECONDS - start)) s"
}
export -f run_unit
export SYN_LIMIT=$limit
printf '%s\n' $units | xargs -P "$jobs" -I{} bash -c 'run_unit {}' || true

syn/summary.sh "$build" $units
