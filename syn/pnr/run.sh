#!/bin/sh
# Lay out one block of syn/pnr/blocks.txt at the min build's sizes
# Usage: syn/pnr/run.sh <build dir> <block>
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${1:?build directory}
block=${2:?block name, for example sme_csr}
mkdir -p "$build/$block"
build=$(cd "$build/$block" && pwd)

fail() {
  echo "pnr: FAIL: $block: $*" >&2
  exit 1
}

. "$root/syn/synth/libs.sh"
command -v openroad >/dev/null || fail "openroad not found"

# The block's row: its unit, the instance inside the unit (- for the unit
# itself) and the instances cut out of it
row=$(awk -v block="$block" '$1 == block' "$here/blocks.txt")
[ -n "$row" ] || fail "no row in $here/blocks.txt"
[ "$(printf '%s\n' "$row" | wc -l)" -eq 1 ] || fail "more than one row in $here/blocks.txt"
set -- $row
[ $# -ge 4 ] || fail "short row in $here/blocks.txt: $row"
top=$2
part=$3
[ "$part" != - ] || part=
shift 3
cut=$*
[ "$cut" != - ] || cut=

# Netlist from the project's own synthesis scripts
rm -f "$build/$block.v"
printf '%s\n' -GNUM_KEYS=16 -GNUM_TRK=32 -GMETA_KB=16 "-f $root/rtl/sme.f" >"$build/min.f"
SME_TOP=$top SME_BLOCK=$block SME_PART=$part SME_CUT=$cut SME_FILES=$build/min.f SME_UNITS="" \
  yosys -q -l "$build/yosys.log" -c "$root/syn/synth/synth.tcl" || fail "yosys failed, see $build/yosys.log"
[ -s "$build/$block.v" ] || fail "no netlist"
cells=$(python3 -c 'import json, sys; print(json.load(open(sys.argv[1]))["design"]["num_cells"])' \
  "$build/stat_$block.json") || fail "no cell count in $build/stat_$block.json"
echo "$block: $cells cells after synthesis"

# Past 40,000 cells a block does not route on the machines we have, and the
# units are split until every block is below that
[ "$cells" -le 40000 ] || fail "$cells cells after synthesis, more than the 40,000 of a block"
[ "${PNR_SYNTH_ONLY:-0}" = 1 ] && exit 0

# Port bits of the block, which set its die size in config.mk
pins=$(python3 - "$build/$block.v" "$block" <<'COUNT'
import re, sys
text = open(sys.argv[1]).read()
body = re.search(r"^module %s\b.*?^endmodule" % re.escape(sys.argv[2]), text, re.S | re.M).group(0)
bits = 0
for width, names in re.findall(r"^\s*(?:input|output)\s*(\[\d+:\d+\])?\s*([^;]+);", body, re.M):
    size = 1
    if width:
        high, low = map(int, width[1:-1].split(":"))
        size = abs(high - low) + 1
    bits += size * len(names.split(","))
print(bits)
COUNT
) || fail "no port count in $build/$block.v"
echo "$block: $pins port bits"

# Floorplan to final routing, both corners, from a clean flow folder
rm -rf "$build/flow"
start=$(date +%s)
status=0
make -C "$build" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" \
  SME_UNIT="$block" SME_PINS="$pins" SME_NETLIST="$build/$block.v" NUM_CORES="${NUM_CORES:-2}" \
  WORK_HOME="$build/flow" >"$build/flow.log" 2>&1 || status=$?
echo "$(($(date +%s) - start))" >"$build/runtime_s"
[ "$status" -eq 0 ] || fail "flow stopped with $status, see $build/flow.log"

# Both corners timed on the final parasitics
rm -f "$build/flow/reports/asap7/$block/base/sme_corners.rpt"
make -C "$build" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$here/config.mk" \
  SME_UNIT="$block" SME_PINS="$pins" SME_NETLIST="$build/$block.v" WORK_HOME="$build/flow" \
  RUN_SCRIPT="$here/corners.tcl" RUN_LOG_NAME_STEM=sme_corners run >"$build/corners.log" 2>&1 ||
  fail "corner timing failed, see $build/corners.log"

python3 "$here/report.py" "$build" "$block"
