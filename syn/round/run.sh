#!/bin/sh
# Synthesize one AES round stage at the ASAP7 slow corner and time it at 600 MHz.
# Usage: syn/round/run.sh <build dir> [round] [blocks]
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${1:?build directory}
mkdir -p "$build"
build=$(cd "$build" && pwd)

fail() {
  echo "round: FAIL: $*" >&2
  exit 1
}

. "$root/syn/synth/libs.sh"

export SME_ROUND=${2:-1}
export SME_BLOCKS=${3:-4}

yosys -q -l "$build/yosys.log" -c "$here/round_synth.tcl"
sta -no_init -no_splash -exit "$here/round_sta.tcl" >"$build/sta.log"
cat "$build/sta.log"
grep -E "^ +[0-9]+ .* cells$" "$build/cells.txt"

# A missing or negative slack fails the run
slack=$(awk '/^worst slack max/ {print $4}' "$build/sta.log")
[ -n "$slack" ] && awk -v s="$slack" 'BEGIN {exit !(s >= 0)}'
