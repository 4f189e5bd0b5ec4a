#!/bin/sh
# Synthesize one AES round stage at the ASAP7 slow corner and time it at 600 MHz.
# Usage: syn/round/run.sh <build dir> [round] [blocks]
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${1:?build directory}
mkdir -p "$build"
build=$(cd "$build" && pwd)

: "${FLOW_HOME:?FLOW_HOME must point to the OpenROAD flow scripts}"
libdir=$FLOW_HOME/platforms/asap7/lib/NLDM
export TMPDIR=/tmp
export TERM=${TERM:-xterm}
[ "$TERM" = dumb ] && export TERM=xterm

# Slow-corner RVT libraries, unpacked into the build folder
libs=""
for group in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
  SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123; do
  src=$libdir/asap7sc7p5t_$group.lib
  dst=$build/asap7sc7p5t_$group.lib
  if [ -f "$src.gz" ]; then
    gzip -dc "$src.gz" >"$dst"
  else
    cp "$src" "$dst"
  fi
  libs="$libs $dst"
done

export SME_ROOT=$root
export SME_BUILD=$build
export SME_LIBS=$libs
export SME_ROUND=${2:-1}
export SME_BLOCKS=${3:-4}

yosys -q -l "$build/yosys.log" -c "$here/round_synth.tcl"
sta -no_init -no_splash -exit "$here/round_sta.tcl" >"$build/sta.log"
cat "$build/sta.log"
grep -E "^ +[0-9]+ .* cells$" "$build/cells.txt"

# A missing or negative slack fails the run
slack=$(awk '/^worst slack max/ {print $4}' "$build/sta.log")
[ -n "$slack" ] && awk -v s="$slack" 'BEGIN {exit !(s >= 0)}'
