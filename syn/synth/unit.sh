#!/bin/sh
# Synthesize one unit of sme_top on its own and time it with its ports flop to flop.
# Usage: syn/synth/unit.sh <build dir> <unit>
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${1:?build directory}
unit=${2:?unit name, for example sme_trk}
mkdir -p "$build"
build=$(cd "$build" && pwd)

fail() {
  echo "synth_unit: FAIL: $*" >&2
  exit 1
}

. "$here/libs.sh"
export SME_UNITS=""

rm -f "$build/$unit.v" "$build/sta_$unit.log"
(
  ulimit -v 8000000
  cd "$root"
  SME_TOP=sme_top SME_UNIT=$unit SME_FILES=rtl/sme.f /usr/bin/time -v -o "$build/synth_$unit.time" \
    yosys -q -l "$build/yosys_$unit.log" -c "$here/synth.tcl"
) >"$build/yosys_$unit.out" 2>&1 || fail "yosys failed on $unit, see $build/yosys_$unit.log"
[ -s "$build/$unit.v" ] || fail "no netlist for $unit"

SME_TOP=$unit sta -no_init -no_splash -exit "$here/sta_unit.tcl" >"$build/sta_$unit.log" 2>&1 ||
  fail "sta failed on $unit, see $build/sta_$unit.log"
grep -q '^== end' "$build/sta_$unit.log" || fail "timing report of $unit is incomplete"
sed -n '/^== worst paths/,/^== end/p' "$build/sta_$unit.log"
