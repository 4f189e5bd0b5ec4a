#!/usr/bin/env bash
# Build and run the metadata cache and walker unit testbench.
# Usage: run.sh [--stress | --quick] <build folder>
set -euo pipefail

stress=0
quick=0
case "${1:-}" in
  --stress) stress=1; shift ;;
  --quick) quick=1; shift ;;
esac
if [ $# -ne 1 ]; then
  echo "usage: $0 [--stress | --quick] <build folder>" >&2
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

# Requests per seed before the rebuild, and half as many after it. The default run is part of
# make test and runs META_JOBS seeds side by side. The stress run is for use outside CI.
if [ $stress -eq 1 ]; then
  requests=${META_REQUESTS:-40000}
  seeds_16g="1 2 4 5 6 7"
elif [ $quick -eq 1 ]; then
  requests=${META_REQUESTS:-2000}
else
  requests=${META_REQUESTS:-20000}
  seeds_16g="1 2 4"
fi
jobs=${META_JOBS:-2}

# The quick run is short and every mutant row builds it afresh, so its C++ is compiled at
# -O1, which takes about a quarter of the compile time of -O2
copt=-O2
[ $quick -eq 1 ] && copt=-O1

build_one() {
  local name=$1 kb=$2
  # shellcheck disable=SC2086
  verilator --cc --exe --build -j 2 --assert $cov_flags \
    --x-assign unique --x-initial unique \
    -O3 -CFLAGS "$copt -I$root/dv/ref" -LDFLAGS -lcrypto \
    -GMETA_KB="$kb" \
    -Mdir "$build/$name" --top-module sme_meta_tb \
    "$root/rtl/pkg/sme_pkg.sv" \
    "$root/rtl/mcache/sme_meta_pkg.sv" \
    "$root/rtl/mcache/sme_mcache_bankc_pkg.sv" \
    "$root/rtl/if/sme_cfg_if.sv" \
    "$root/rtl/if/sme_run_if.sv" \
    "$root/rtl/if/sme_meta_if.sv" \
    "$root/rtl/if/sme_inval_if.sv" \
    "$root/rtl/if/sme_dram_if.sv" \
    "$root/rtl/if/sme_walk_if.sv" \
    "$root/rtl/if/sme_aes_if.sv" \
    "$root/rtl/if/sme_ghash_if.sv" \
    "$root/rtl/if/sme_hpow_if.sv" \
    "$root/rtl/if/sme_log_if.sv" \
    "$root/rtl/if/sme_stat_if.sv" \
    "$root/rtl/if/sme_keyctl_if.sv" \
    "$root/rtl/common/sme_ram_1r1w.sv" \
    "$root/rtl/common/sme_fifo.sv" \
    "$root/rtl/mcache/sme_mcache_lines.sv" \
    "$root/rtl/mcache/sme_mcache_mshr.sv" \
    "$root/rtl/mcache/sme_mcache_wb.sv" \
    "$root/rtl/mcache/sme_mcache_dram.sv" \
    "$root/rtl/mcache/sme_mcache_wait.sv" \
    "$root/rtl/mcache/sme_mcache_bankc_ans.sv" \
    "$root/rtl/mcache/sme_mcache_bankc_tags.sv" \
    "$root/rtl/mcache/sme_mcache_bankc_lookup.sv" \
    "$root/rtl/mcache/sme_mcache_bankc_decide.sv" \
    "$root/rtl/mcache/sme_mcache_bankc_search.sv" \
    "$root/rtl/mcache/sme_mcache_bankc_pf.sv" \
    "$root/rtl/mcache/sme_mcache_bankc_data.sv" \
    "$root/rtl/mcache/sme_mcache_bankc.sv" \
    "$root/rtl/mcache/sme_mcache_bankm_ans.sv" \
    "$root/rtl/mcache/sme_mcache_bankm.sv" \
    "$root/rtl/mcache/sme_mcache.sv" \
    "$root/rtl/walk/sme_walk_top.sv" \
    "$root/rtl/walk/sme_walk_log.sv" \
    "$root/rtl/walk/sme_walk_demand.sv" \
    "$root/rtl/walk/sme_walk_evict.sv" \
    "$root/rtl/walk/sme_walk.sv" \
    "$root/rtl/ghash/sme_ghash_mul.sv" \
    "$root/rtl/common/sme_grant.sv" \
    "$root/rtl/ghash/sme_ghash.sv" \
    "$root/rtl/chk/sme_mcache_chk.sv" \
    "$root/rtl/chk/sme_mcache_bankm_chk.sv" \
    "$root/rtl/chk/sme_mcache_mshr_chk.sv" \
    "$root/rtl/chk/sme_mcache_wb_chk.sv" \
    "$root/rtl/chk/sme_walk_chk.sv" \
    "$root/rtl/chk/sme_walk_evict_chk.sv" \
    "$root/rtl/chk/sme_mcache_wait_chk.sv" \
    "$root/rtl/chk/sme_mcache_pf_chk.sv" \
    "$root/rtl/chk/sme_mcache_bankc_ans_chk.sv" \
    "$root/rtl/chk/sme_mcache_cov.sv" \
    "$root/rtl/chk/sme_meta_trust_chk.sv" \
    "$here/sme_meta_tb.sv" \
    "$here/sme_meta_tb.cpp" \
    "$root/dv/ref/sme_ref_crypto.cpp" \
    "$root/dv/ref/sme_ref_layout.cpp" \
    "$root/dv/ref/sme_ref_state.cpp" \
    "$root/dv/ref/sme_ref_model.cpp" \
    "$root/dv/ref/sme_ref_stats.cpp" >"$build/$name.build.log" 2>&1 ||
    { tail -30 "$build/$name.build.log"; echo "0 passed, 1 failed"; exit 1; }
}

# The quick run is the mutant table's: the smallest cache and one 16 GiB seed, which has
# the most evictions per request
if [ $quick -eq 1 ]; then
  build_one kb16 16
  echo "16 GiB, 16 KiB cache, seed 1"
  exec "$build/kb16/Vsme_meta_tb" +seed=1 +size=4 +requests="$requests" +verilator+rand+reset+2
fi

# 16 GiB region with the smallest cache, then 1 GiB with the default cache
build_one kb16 16
build_one kb64 64

# Each run writes its own log, and a run also fails when the trust checker saw no verification
# or no install
run_one() {
  local name=$1
  shift
  local log=$build/$name.log
  local status=0
  local TIMEFORMAT="$name: %R s wall, %U s user"
  { time "$@" >"$log" 2>&1 || status=1; } 2>"$build/$name.time"
  if ! grep -Eq "META_TRUST .* [1-9][0-9]* verified lines, [1-9][0-9]* installs" "$log"; then
    echo "FAIL trust checker saw no verified line or no install" >>"$log"
    status=1
  fi
  echo "$status" >"$build/$name.status"
}

runs=()
titles=()
for seed in $seeds_16g; do
  runs+=("kb16_seed$seed")
  titles+=("16 GiB, 16 KiB cache, seed $seed")
done
runs+=(kb64_seed3)
titles+=("1 GiB, 64 KiB cache, seed 3")

running=0
for name in "${runs[@]}"; do
  rm -f "$build/$name.status"
  seed=${name##*seed}
  if [ "${name%%_*}" = kb16 ]; then
    run_one "$name" "$build/kb16/Vsme_meta_tb" +seed="$seed" +size=4 +requests="$requests" \
      +verilator+rand+reset+2 $(cov_file "$name") &
  else
    run_one "$name" "$build/kb64/Vsme_meta_tb" +seed="$seed" +size=0 +requests="$((requests * 2))" \
      +verilator+rand+reset+2 $(cov_file "$name") &
  fi
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n || true
    running=$((running - 1))
  fi
done
wait

status=0
for k in "${!runs[@]}"; do
  echo "${titles[$k]}"
  cat "$build/${runs[$k]}.log" "$build/${runs[$k]}.time"
  [ "$(cat "$build/${runs[$k]}.status" 2>/dev/null)" = 0 ] || status=1
done
exit $status
