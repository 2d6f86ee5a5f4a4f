#!/usr/bin/env bash
# Layout of one unit of the reduced configuration with the OpenROAD flow
set -euo pipefail
cd "$(dirname "$0")/.."
unit=${PNR_UNIT:-hlt}
build=${1:-build/pnr}/$unit
export TMPDIR=/tmp
: "${FLOW_HOME:?FLOW_HOME must point at the OpenROAD flow}"
mkdir -p "$build"
build=$(cd "$build" && pwd)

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
expand rtl/bvx_top_reduced.f > "$build/files.f"

# Name the unit as bvx_top instantiates it, link 0 for the links
if [ "$unit" = lnk ]; then
  module='bvx_lnk$bvx_top.g_link[0].u_lnk'
else
  module="bvx_$unit\$bvx_top.u_$unit"
fi

# Extract the unit
echo "pnr: extracting bvx_$unit from the reduced configuration"
PNR_BUILD=$build PNR_UNIT=$unit PNR_MODULE=$module \
PNR_MACRO_LIBS="$(ls "$FLOW_HOME"/platforms/asap7/lib/NLDM/fakeram7_*.lib "$FLOW_HOME"/platforms/asap7/lib/NLDM/fakeregfile_*.lib | tr '\n' ' ')" \
  yosys -q -l "$build/extract.log" -c syn/pnr_unit.tcl > /dev/null

# Run the flow through to the final report
echo "pnr: running the OpenROAD flow on bvx_$unit in $build"
start=$SECONDS
status=0
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$PWD/syn/config.mk" WORK_HOME="$build" FLOW_HOME="$FLOW_HOME" \
  PNR_UNIT="$unit" PNR_NETLIST="$build/bvx_$unit.v" PNR_SYN="$PWD/syn" > "$build/flow.log" 2>&1 || status=$?
echo "pnr: flow ended with status $status after $((SECONDS - start)) s, log in $build/flow.log"

syn/pnr_report.py "$build" "bvx_$unit"
exit "$status"
