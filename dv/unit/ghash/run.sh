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

verilator --cc --exe --build -j 2 --assert \
  --x-assign unique --x-initial unique \
  -O3 -CFLAGS -O2 -LDFLAGS -lcrypto \
  -Mdir "$build/obj" --top-module sme_ghash_tb \
  "$root/rtl/pkg/sme_pkg.sv" \
  "$root/rtl/if/sme_hpow_if.sv" \
  "$root/rtl/if/sme_ghash_if.sv" \
  "$root/rtl/ghash/sme_ghash_mul.sv" \
  "$root/rtl/common/sme_grant.sv" \
  "$root/rtl/ghash/sme_ghash.sv" \
  "$root/rtl/chk/sme_ghash_chk.sv" \
  "$root/rtl/chk/sme_grant_chk.sv" \
  "$here/sme_ghash_tb.sv" \
  "$here/sme_ghash_tb.cpp"

status=0
for seed in 1 2 3; do
  echo "seed $seed"
  "$build/obj/Vsme_ghash_tb" +seed="$seed" +verilator+rand+reset+2 || status=1
done
exit $status
