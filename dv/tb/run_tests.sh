#!/usr/bin/env bash
# Builds the top-level testbench and runs its tests
#
#   dv/tb/run_tests.sh [--config default|min] [--build DIR] [--jobs N]
#                      [--timeout SECONDS] [--rtl FILELIST] [--no-build] [--plusarg +NAME=VALUE]
#                      [TEST[:SEED] ...]
#
# Without TEST arguments every registered test runs on each of its seeds. BUILD_JOBS and
# RUN_JOBS, when set, give the build threads and the default for --jobs. COVERAGE=1 builds
# with coverage and writes each run's data to DIR/cov.

set -u

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
config=default
build=""
jobs=${RUN_JOBS:-2}
timeout=900
rtl_list=""
rebuild=1
selected=()
plusargs=()

while [ $# -gt 0 ]; do
  case "$1" in
    --config) config=$2; shift 2 ;;
    --build) build=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout=$2; shift 2 ;;
    --rtl) rtl_list=$2; shift 2 ;;
    --no-build) rebuild=0; shift ;;
    --plusarg) plusargs+=("$2"); shift 2 ;;
    -h|--help) sed -n '2,10p' "$0"; exit 0 ;;
    *) selected+=("$1"); shift ;;
  esac
done

case "$config" in
  default) params=(); defines="" ;;
  min) params=(-GNUM_KEYS=16 -GNUM_TRK=32 -GMETA_KB=16); defines="-DSME_TB_NUM_KEYS=16 -DSME_TB_NUM_TRK=32" ;;
  *) echo "unknown config $config"; exit 2 ;;
esac
if [ -z "$build" ]; then
  if [ "$config" = default ]; then build=$root/build/tb; else build=$root/build/tb_$config; fi
fi
mkdir -p "$build/logs"
build=$(cd "$build" && pwd)

# COVERAGE=1 adds line, toggle and cover-property counters, and each run writes its own
# data file to $build/cov. The bound checkers and the testbench stay out of line and toggle.
# Toggle coverage takes signals up to COVERAGE_TOGGLE_WIDTH bits, and 0 leaves it out.
cov_build=()
cov_dir=$build/cov
if [ "${COVERAGE:-0}" = 1 ]; then
  toggle_width=${COVERAGE_TOGGLE_WIDTH:-32}
  cov_build=(--coverage-line --coverage-user)
  if [ "$toggle_width" -gt 0 ]; then
    cov_build+=(--coverage-toggle --coverage-max-width "$toggle_width")
  fi
  cov_build+=("$root/dv/tb/sme_tb_cov.vlt")
  mkdir -p "$cov_dir"
fi

# RTL file lists, or the source tree when the lists are not there yet
rtl_args=()
if [ -n "$rtl_list" ]; then
  rtl_args+=(-f "$rtl_list")
elif [ -f "$root/rtl/sme.f" ]; then
  rtl_args+=(-f "$root/rtl/sme.f")
  [ -f "$root/rtl/chk/sme_chk.f" ] && rtl_args+=(-f "$root/rtl/chk/sme_chk.f")
else
  shopt -s nullglob
  rtl_args+=("$root"/rtl/pkg/*.sv "$root"/rtl/*/sme_*_pkg.sv "$root"/rtl/if/*.sv)
  for f in "$root"/rtl/*/sme_*.sv; do
    case "$f" in
      */rtl/pkg/*|*/rtl/if/*|*/rtl/chk/*|*_pkg.sv) ;;
      *) rtl_args+=("$f") ;;
    esac
  done
  shopt -u nullglob
fi

sources=()
for f in "$root"/dv/tb/*.cpp "$root"/dv/ref/*.cpp "$root"/dv/tests/*.cpp; do
  [ -f "$f" ] || continue
  case "$f" in *selftest*) continue ;; esac
  sources+=("$f")
done

# Build; Verilator skips the steps whose inputs did not change. Its C++ files are compiled
# one by one, not grouped, so that a compiler cache can reuse all but the changed ones.
if [ $rebuild -eq 1 ]; then
  echo "building $build"
  (cd "$root" && verilator --cc --exe --build -j "${BUILD_JOBS:-4}" --output-groups 0 --assert --x-assign unique --x-initial unique \
    -O2 -fno-dfg -Wno-fatal --top-module sme_top "${params[@]}" -Mdir "$build/obj" -o "$build/sme_tb" \
    -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1" \
    -CFLAGS "-std=c++17 -O2 -I$root/dv/tb -I$root/dv/ref $defines" -LDFLAGS -lcrypto \
    "${cov_build[@]}" "$root/rtl/sme.vlt" "${rtl_args[@]}" "${sources[@]}") >"$build/build.log" 2>&1
  if [ $? -ne 0 ] || [ ! -x "$build/sme_tb" ]; then
    tail -40 "$build/build.log"
    echo "FAIL build (log in $build/build.log)"
    echo "0 passed, 1 failed"
    exit 1
  fi
fi
if [ ! -x "$build/sme_tb" ]; then
  echo "FAIL no testbench binary in $build"
  echo "0 passed, 1 failed"
  exit 1
fi

# Test list
list=()
if [ ${#selected[@]} -eq 0 ]; then
  mapfile -t list < <("$build/sme_tb" +list)
else
  all=$("$build/sme_tb" +list)
  for sel in "${selected[@]}"; do
    name=${sel%%:*}
    if [ "$name" != "$sel" ]; then
      list+=("$name ${sel#*:}")
    else
      found=$(grep "^$name " <<<"$all")
      if [ -z "$found" ]; then list+=("$name 1"); else mapfile -t -O ${#list[@]} list <<<"$found"; fi
    fi
  done
fi

export SME_REGS_HEADER=$root/include/sme_regs.h

run_one() {
  local name=$1 seed=$2
  local log=$build/logs/${name}_${seed}.log
  local cov_args=()
  if [ "${COVERAGE:-0}" = 1 ]; then
    cov_args=(+verilator+coverage+file+"$cov_dir/${name}_${seed}.dat" +bins="$cov_dir/${name}_${seed}.bins")
  fi
  # Wall, user and system seconds of the run go beside its log
  local TIMEFORMAT='%R %U %S'
  { time timeout "$timeout" "$build/sme_tb" +test="$name" +seed="$seed" +verilator+rand+reset+2 \
    "${plusargs[@]}" "${cov_args[@]}" >"$log" 2>&1; } 2>"$build/logs/${name}_${seed}.time"
  local rc=$?
  local result
  result=$(grep -E '^(PASS|FAIL) ' "$log" | tail -1)
  if [ $rc -eq 0 ] && [[ "$result" == PASS* ]]; then
    echo "$result"
  elif [ $rc -eq 124 ]; then
    echo "FAIL $name seed=$seed: killed after ${timeout} s"
  elif [[ "$result" == FAIL* ]]; then
    echo "$result"
  else
    echo "FAIL $name seed=$seed: exit code $rc without a result ($(tail -1 "$log"))"
  fi
  grep '^MEASURE ' "$log"
}

passed=0
failed=0
results=$build/results.txt
: >"$results"
running=0
for entry in "${list[@]}"; do
  [ -n "$entry" ] || continue
  set -- $entry
  run_one "$1" "$2" >"$build/logs/.result_${1}_${2}" &
  running=$((running + 1))
  if [ $running -ge "$jobs" ]; then
    wait -n
    running=$((running - 1))
  fi
done
wait

for entry in "${list[@]}"; do
  [ -n "$entry" ] || continue
  set -- $entry
  out=$build/logs/.result_${1}_${2}
  cat "$out" | tee -a "$results"
  if grep -q '^PASS ' "$out"; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
  rm -f "$out"
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
