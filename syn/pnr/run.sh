#!/bin/sh
# Lay out one unit of sme_top at the min build's sizes, or one AES round stage
# Usage: syn/pnr/run.sh <build dir> <unit or sme_aes_round>
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${1:?build directory}
unit=${2:?unit name, for example sme_csr}
mkdir -p "$build/$unit"
build=$(cd "$build/$unit" && pwd)

fail() {
  echo "pnr: FAIL: $unit: $*" >&2
  exit 1
}

. "$root/syn/synth/libs.sh"
command -v openroad >/dev/null || fail "openroad not found"

# Netlist from the project's own synthesis scripts
rm -f "$build/$unit.v"
if [ "$unit" = sme_aes_round ]; then
  SME_ROUND=1 SME_BLOCKS=4 yosys -q -l "$build/yosys.log" -c "$root/syn/round/round_synth.tcl" ||
    fail "yosys failed, see $build/yosys.log"
  cp "$build/cells.txt" "$build/stat_$unit.txt"
else
  printf '%s\n' -GNUM_KEYS=16 -GNUM_TRK=32 -GMETA_KB=16 "-f $root/rtl/sme.f" >"$build/min.f"
  SME_TOP=$unit SME_FILES=$build/min.f SME_UNITS="" \
    yosys -q -l "$build/yosys.log" -c "$root/syn/synth/synth.tcl" || fail "yosys failed, see $build/yosys.log"
fi
[ -s "$build/$unit.v" ] || fail "no netlist"
cells=$(grep -E '^ +[0-9]+ .* cells$' "$build/stat_$unit.txt" | head -1 | awk '{print $1}')
echo "$unit: $cells cells after synthesis"
[ "${PNR_SYNTH_ONLY:-0}" = 1 ] && exit 0

# Floorplan to final routing, both corners, from a clean flow folder
rm -rf "$build/flow"
start=$(date +%s)
status=0
make -C "$build" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" \
  SME_UNIT="$unit" SME_NETLIST="$build/$unit.v" NUM_CORES="${NUM_CORES:-2}" \
  WORK_HOME="$build/flow" >"$build/flow.log" 2>&1 || status=$?
echo "$(($(date +%s) - start))" >"$build/runtime_s"
[ "$status" -eq 0 ] || fail "flow stopped with $status, see $build/flow.log"

# Both corners timed on the final parasitics
rm -f "$build/flow/reports/asap7/$unit/base/sme_corners.rpt"
make -C "$build" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" \
  SME_UNIT="$unit" SME_NETLIST="$build/$unit.v" WORK_HOME="$build/flow" \
  RUN_SCRIPT="$here/corners.tcl" RUN_LOG_NAME_STEM=sme_corners run >"$build/corners.log" 2>&1 ||
  fail "corner timing failed, see $build/corners.log"

python3 "$here/report.py" "$build" "$unit"
