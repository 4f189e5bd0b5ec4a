#!/usr/bin/env bash
# Build and run the sme_ghash unit testbench. Usage: run.sh <build folder>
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

# shellcheck disable=SC2086
verilator --cc --exe --build -j 2 --assert $cov_flags \
  --x-assign unique --x-initial unique \
  -O3 -CFLAGS -O2 -LDFLAGS -lcrypto \
  -Mdir "$build/obj" --top-module sme_ghash_tb \
  "$root/rtl/pkg/sme_pkg.sv" \
  "$root/rtl/if/sme_hpow_if.sv" \
  "$root/rtl/if/sme_ghash_if.sv" \
  "$root/rtl/ghash/sme_ghash_mul.sv" \
  "$root/rtl/ghash/sme_ghash.sv" \
  "$root/rtl/chk/sme_ghash_chk.sv" \
  "$here/sme_ghash_tb.sv" \
  "$here/sme_ghash_tb.cpp"

status=0
for seed in 1 2 3; do
  echo "seed $seed"
  "$build/obj/Vsme_ghash_tb" +seed="$seed" +verilator+rand+reset+2 $(cov_file "seed$seed") || status=1
done
exit $status
