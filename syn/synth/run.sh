#!/bin/bash
# Synthesize sme_top unit by unit at the ASAP7 slow corner and time it at 600 MHz.
# Usage: syn/synth/run.sh <build dir> [unit ...]
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${1:?build directory}
shift
mkdir -p "$build"
build=$(cd "$build" && pwd)
start=$(date +%s)

fail() {
  echo "synth: FAIL: $*" >&2
  exit 1
}

. "$here/libs.sh"

# Longest first, so that the long runs start early
all_units="sme_mcache sme_aes sme_trk sme_ghash sme_walk sme_rekey sme_keys sme_csr sme_axi_in \
  sme_axi_out sme_xts sme_mcache_port"
export SME_UNITS=$all_units
join=yes
units=$all_units
if [ $# -gt 0 ]; then
  join=no
  units=$*
fi

# Design version, marked when the RTL differs from the commit
version=unknown
if git -C "$root" rev-parse --short=7 HEAD >/dev/null 2>&1; then
  version=$(git -C "$root" rev-parse --short=7 HEAD)
  [ -z "$(git -C "$root" status --porcelain -- rtl)" ] || version="$version+changes"
fi
echo "$version" >"$build/version.txt"

# Parallel runs, one per core and per 4 GB free, unless SYNTH_JOBS says otherwise
jobs=${SYNTH_JOBS:-}
if [ -z "$jobs" ]; then
  free_kb=$(awk '/^MemAvailable:/ {print $2}' /proc/meminfo)
  jobs=$((free_kb / 4000000))
  [ "$jobs" -le "$(nproc)" ] || jobs=$(nproc)
  [ "$jobs" -ge 1 ] || jobs=1
fi
echo "synth: design $version, $jobs runs at once"

# A unit's netlist is taken from SYNTH_PREBUILT where one is found there. It
# must come with the design version it was built from.
prebuilt=${SYNTH_PREBUILT:-}
take_prebuilt() {
  unit=$1
  [ -s "$prebuilt/$unit.version" ] || {
    echo "prebuilt $unit has no $unit.version" >"$build/synth_$unit.fail"
    return 1
  }
  for file in "$unit.v" "$unit.version" "stat_$unit.json" "memories_$unit.txt"; do
    cp "$prebuilt/$file" "$build/$file" || {
      echo "prebuilt $unit has no $file" >"$build/synth_$unit.fail"
      return 1
    }
  done
  [ ! -f "$prebuilt/synth_$unit.time" ] || cp "$prebuilt/synth_$unit.time" "$build/"
  commit=$(cut -d+ -f1 "$build/$unit.version")
  rtl=unknown
  if git -C "$root" cat-file -e "$commit^{commit}" 2>/dev/null &&
    ! grep -q '+' "$build/$unit.version"; then
    if git -C "$root" diff --quiet "$commit" -- rtl; then
      rtl=same
    else
      rtl=differs
    fi
  fi
  echo "prebuilt $(cat "$build/$unit.version") $rtl" >"$build/origin_$unit.txt"
}

synthesize() {
  top=$1
  rm -f "$build/$top.v" "$build/synth_$top.time" "$build/synth_$top.crash"
  for attempt in 1 2; do
    (
      ulimit -v 8000000
      cd "$root"
      SME_TOP=$top /usr/bin/time -v -o "$build/synth_$top.time" \
        yosys -q -l "$build/yosys_$top.log" -c "$here/synth.tcl"
    ) >"$build/yosys_$top.out" 2>&1 && break

    # Yosys has died on a signal part way through a unit (sme_trk, signal 11 in
    # opt_clean) and passed on the same RTL the next time. Such a run goes once
    # more, and the report names it.
    if [ "$attempt" = 1 ] && grep -q "terminated by signal" "$build/synth_$top.time"; then
      { grep -o "signal [0-9]*" "$build/synth_$top.time"; tail -n 3 "$build/yosys_$top.log" 2>/dev/null; } \
        >"$build/synth_$top.crash"
      echo "synth: yosys died on $top ($(head -n 1 "$build/synth_$top.crash")), running it again"
      continue
    fi
    echo "yosys failed on $top, see $build/yosys_$top.log" >"$build/synth_$top.fail"
    return 1
  done
  [ -s "$build/$top.v" ] || {
    echo "no netlist for $top" >"$build/synth_$top.fail"
    return 1
  }
  echo "$version" >"$build/$top.version"
  echo "own $version" >"$build/origin_$top.txt"
}

# A unit alone is timed with its ports flop to flop
time_alone() {
  unit=$1
  SME_TOP=$unit sta -no_init -no_splash -exit "$here/sta.tcl" >"$build/sta_$unit.log" 2>&1 &&
    grep -q '^== end' "$build/sta_$unit.log" || {
    echo "sta failed on $unit, see $build/sta_$unit.log" >"$build/synth_$unit.fail"
    return 1
  }
}

build_unit() {
  unit=$1
  if [ -n "$prebuilt" ] && [ -s "$prebuilt/$unit.v" ]; then
    take_prebuilt "$unit" || return 1
  else
    synthesize "$unit" || return 1
  fi
  time_alone "$unit"
  echo "synth: $unit done"
}

# Units named in SYNTH_SKIP are left out, so that the rest can be joined while
# one is still being built. Such a run fails.
skip=" ${SYNTH_SKIP:-} "
rm -f "$build"/synth_*.fail "$build"/origin_*.txt
netlists=""
for unit in $units; do
  if [ "${skip#* $unit }" != "$skip" ]; then
    rm -f "$build/$unit.v" "$build/stat_$unit.json" "$build/sta_$unit.log"
    echo "skipped" >"$build/origin_$unit.txt"
  else
    netlists="$netlists $build/$unit.v"
  fi
done
export SME_NETLISTS=$netlists

# Units side by side, then the top with the units as black boxes
running=0
for unit in $units; do
  [ "$(cat "$build/origin_$unit.txt" 2>/dev/null)" != skipped ] || continue
  if [ "$running" -ge "$jobs" ]; then
    wait -n || true
    running=$((running - 1))
  fi
  build_unit "$unit" &
  running=$((running + 1))
done
if [ $join = yes ]; then
  [ "$running" -lt "$jobs" ] || wait -n || true
  synthesize sme_top || true
fi
wait
if ls "$build"/synth_*.fail >/dev/null 2>&1; then
  fail "$(cat "$build"/synth_*.fail | tr '\n' ' ')"
fi

# One timing run on the joined netlists
if [ $join = yes ]; then
  SME_TOP=sme_top sta -no_init -no_splash -exit "$here/sta.tcl" >"$build/sta_sme_top.log" 2>&1 ||
    fail "sta failed on sme_top, see $build/sta_sme_top.log"
fi
python3 "$here/report.py" "$build" "$libs $macro_libs" "$join" "$start" $units
