#!/bin/bash
# Lay out blocks side by side, and fail if any of them fails
# Usage: syn/pnr/run_all.sh <build dir> <block> ...
set -eu

here=$(cd "$(dirname "$0")" && pwd)
build=${1:?build directory}
shift
[ $# -gt 0 ] || {
  echo "pnr: FAIL: no block given" >&2
  exit 1
}
mkdir -p "$build"
build=$(cd "$build" && pwd)

# One layout per NUM_CORES cores and per 10 GB of memory, unless PNR_JOBS says
# otherwise. A block near 40,000 cells peaks at about 9 GB in detailed routing.
cores=${NUM_CORES:-2}
jobs=${PNR_JOBS:-}
if [ -z "$jobs" ]; then
  memory_kb=$(awk '/^MemTotal:/ {print $2}' /proc/meminfo)
  jobs=$((memory_kb / 10000000))
  [ "$jobs" -le $(($(nproc) / cores)) ] || jobs=$(($(nproc) / cores))
  [ "$jobs" -ge 1 ] || jobs=1
fi
echo "pnr: $# blocks, $jobs at once, $cores cores each"

run_block() {
  status=0
  NUM_CORES=$cores "$here/run.sh" "$build" "$1" >"$build/$1.out" 2>&1 || status=$?
  echo "$status" >"$build/$1.status"
}

# Blocks start in the order given
for block in "$@"; do
  rm -f "$build/$block.status"
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do
    wait -n || true
  done
  echo "pnr: start $block"
  run_block "$block" &
done
wait

failed=0
for block in "$@"; do
  if [ "$(cat "$build/$block.status" 2>/dev/null)" = 0 ]; then
    grep -E '^pnr: PASS|cells after synthesis$' "$build/$block.out" | tail -1
  else
    result=$(grep -E '^pnr: FAIL' "$build/$block.out" | tail -1)
    echo "${result:-pnr: FAIL: $block: stopped, see $build/$block.out}"
    failed=$((failed + 1))
  fi
done
if [ "$failed" -gt 0 ]; then
  echo "pnr: FAIL: $failed of $# blocks" >&2
  exit 1
fi
echo "pnr: PASS: $# blocks"
