#!/bin/sh
# Build the sme_aes unit testbench and run it. Usage: dv/unit/aes/run.sh <build dir>
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../../.." && pwd)
build=${1:?build directory}
mkdir -p "$build"
build=$(cd "$build" && pwd)
cd "$root"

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

# The DFG optimizer takes most of the conversion time on the flattened S-boxes and gains
# little at run time, so we leave it off
# shellcheck disable=SC2086
verilator --cc --exe --build -j 2 $cov_flags \
  --top-module sme_aes_tb -fno-dfg \
  --assert --x-assign unique --x-initial unique \
  -Mdir "$build/obj" \
  -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" \
  -CFLAGS "-std=c++17 -DOPENSSL_SUPPRESS_DEPRECATED" \
  -LDFLAGS "-lcrypto" \
  dv/unit/aes/sme_aes.vlt \
  -f dv/unit/aes/sme_aes.f \
  dv/unit/aes/sme_aes_tb.cpp

"$build/obj/Vsme_aes_tb" +verilator+rand+reset+2 +verilator+seed+1 $(cov_file seed1)
