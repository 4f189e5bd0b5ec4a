#!/usr/bin/env bash
# Build and run the sme_trk_lineq unit testbench on the RAM wrapper's array and macro
# branches. Usage: run.sh <build folder>
set -euo pipefail

if [ $# -ne 1 ]; then
  echo "usage: $0 <build folder>" >&2
  exit 2
fi

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
mkdir -p "$1"
build=$(cd "$1" && pwd)

# COVERAGE=1 builds with coverage counters, and each run writes its data to $build/cov.
# Toggle coverage takes signals up to COVERAGE_TOGGLE_WIDTH bits, and 0 leaves it out.
cov_flags=""
if [ "${COVERAGE:-0}" = 1 ]; then
  cov_flags="--coverage-line --coverage-user"
  toggle_width=${COVERAGE_TOGGLE_WIDTH:-32}
  if [ "$toggle_width" -gt 0 ]; then
    cov_flags="$cov_flags --coverage-toggle --coverage-max-width $toggle_width"
  fi
  cov_flags="$cov_flags $root/dv/tb/sme_tb_cov.vlt"
  mkdir -p "$build/cov"
fi
cov_file() {
  if [ "${COVERAGE:-0}" = 1 ]; then echo "+verilator+coverage+file+$build/cov/$1.dat"; fi
}

# The DRAM write queue's size: 583 bits, 7 of them in flops
build_one() {
  local branch=$1
  shift
  # shellcheck disable=SC2086
  verilator --cc --exe --build -j 2 --assert $cov_flags \
    --x-assign unique --x-initial unique \
    -O3 -CFLAGS -O2 \
    -Mdir "$build/obj_$branch" --top-module sme_trk_lineq \
    -GDEPTH=32 -GWIDTH=583 -GFLOP_W=7 \
    "$@" \
    "$root/rtl/common/sme_ram_1r1w.sv" \
    "$root/rtl/trk/sme_trk_lineq.sv" \
    "$here/sme_trk_lineq_tb.cpp" >"$build/build_$branch.log"
}
build_one array
build_one macro +define+SME_RAM_MACROS "$root"/dv/tb/macros/*.sv

status=0
for branch in array macro; do
  for seed in 1 2 3; do
    echo "$branch branch, seed $seed"
    "$build/obj_$branch/Vsme_trk_lineq" +seed="$seed" +verilator+rand+reset+2 \
      $(cov_file "${branch}_seed$seed") || status=1
  done
done
exit $status
