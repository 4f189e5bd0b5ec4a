#!/usr/bin/env bash
# Builds the top-level testbench and runs its tests
#
#   dv/tb/run_tests.sh [--config default|min|macro] [--build DIR] [--jobs N]
#                      [--timeout SECONDS] [--rtl FILELIST] [--no-build] [--no-share]
#                      [--plusarg +NAME=VALUE] [--stop-on-fail] [TEST[:SEED] ...]
#
# Without TEST arguments every registered test runs on each of its seeds. BUILD_JOBS and
# RUN_JOBS, when set, give the build threads and the default for --jobs. COVERAGE=1 builds
# with coverage and writes each run's data to DIR/cov. Tests of one fixture and seed share
# one region build unless --no-share is given. With --stop-on-fail (or STOP_ON_FAIL=1) no
# further test starts once one has failed on its own, and the tests left out are reported
# as not run; the mutant runs use it, because one failing test kills a mutant.
# RUN_TIMEOUT, when set, is the default for --timeout (900 s of wall time per test).

set -u

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)
config=default
build=""
jobs=${RUN_JOBS:-2}
timeout=${RUN_TIMEOUT:-900}
rtl_list=""
rebuild=1
share=1
selected=()
plusargs=()
stop_on_fail=${STOP_ON_FAIL:-0}

while [ $# -gt 0 ]; do
  case "$1" in
    --config) config=$2; shift 2 ;;
    --build) build=$2; shift 2 ;;
    --jobs) jobs=$2; shift 2 ;;
    --timeout) timeout=$2; shift 2 ;;
    --rtl) rtl_list=$2; shift 2 ;;
    --no-build) rebuild=0; shift ;;
    --no-share) share=0; shift ;;
    --plusarg) plusargs+=("$2"); shift 2 ;;
    --stop-on-fail) stop_on_fail=1; shift ;;
    -h|--help) sed -n '2,14p' "$0"; exit 0 ;;
    *) selected+=("$1"); shift ;;
  esac
done

# macro is the default sizes with the RAM wrapper's macro branch and the macro models
macro_args=()
case "$config" in
  default) params=(); defines="" ;;
  min) params=(-GNUM_KEYS=16 -GNUM_TRK=32 -GMETA_KB=16); defines="-DSME_TB_NUM_KEYS=16 -DSME_TB_NUM_TRK=32" ;;
  macro) params=(); defines=""; macro_args=(+define+SME_RAM_MACROS "$root"/dv/tb/macros/*.sv) ;;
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
    "${cov_build[@]}" "$root/rtl/sme.vlt" "${macro_args[@]}" "${rtl_args[@]}" "${sources[@]}") >"$build/build.log" 2>&1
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

# Verdict of one run from its exit code and log
verdict() {
  local name=$1 seed=$2 rc=$3 log=$4
  local result
  result=$(grep -E '^(PASS|FAIL) ' "$log" 2>/dev/null | tail -1)
  if [ "$rc" -eq 0 ] && [[ "$result" == PASS* ]]; then
    echo "$result"
  elif [ "$rc" -eq 124 ]; then
    echo "FAIL $name seed=$seed: killed after ${timeout} s"
  elif [[ "$result" == FAIL* ]]; then
    echo "$result"
  else
    echo "FAIL $name seed=$seed: exit code $rc without a result ($(tail -1 "$log" 2>/dev/null))"
  fi
  grep '^MEASURE ' "$log" 2>/dev/null
}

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
  verdict "$name" "$seed" $? "$log"
}

# Shared region builds. A fixture server (sme_tb +serve) runs the fixture's constructor once,
# region build included, and then forks the whole simulation for each test that the FIFO names,
# so each test goes on from exactly the state it would have built for itself. The server writes
# each test's time and exit code beside its log, and the build's own time to shared/GROUP.time.
shared=$build/shared
declare -A group_of=()
declare -A fixture_of=()
declare -A members=()
declare -A started=()
if [ $share -eq 1 ]; then
  while read -r name seed fixture; do
    fixture_of["$name $seed"]=$fixture
  done < <("$build/sme_tb" +list_shared)
  # a fixture with one test in this run builds inside that test, as before
  for entry in "${list[@]}"; do
    [ -n "${fixture_of[$entry]:-}" ] || continue
    group="${fixture_of[$entry]}_${entry#* }"
    members[$group]=$((${members[$group]:-0} + 1))
  done
  for entry in "${list[@]}"; do
    [ -n "${fixture_of[$entry]:-}" ] || continue
    group="${fixture_of[$entry]}_${entry#* }"
    [ "${members[$group]}" -gt 1 ] && group_of[$entry]=$group
  done
  if [ ${#group_of[@]} -gt 0 ]; then
    mkdir -p "$shared"
    for group in "${group_of[@]}"; do
      rm -f "$shared/$group".*
    done
  fi
fi

# Starts a group's server and returns once its build has ended, so that it holds a job slot
# while it builds. The group's tests start after that, and fail if the server has died.
start_group() {
  local group=$1 fixture=$2 seed=$3
  local fifo=$shared/$group.fifo
  local bins=()
  [ "${COVERAGE:-0}" = 1 ] && bins=(+bins="$cov_dir/$group.bins")
  mkfifo "$fifo"
  "$build/sme_tb" +serve="$fifo" +fixture="$fixture" +seed="$seed" +group_log="$shared/$group.log" \
    +verilator+rand+reset+2 "${plusargs[@]}" "${bins[@]}" >"$shared/$group.log" 2>&1 &
  local pid=$!
  echo "$pid" >"$shared/$group.pid"
  local waited=0
  while [ ! -e "$fifo.ready" ] && kill -0 "$pid" 2>/dev/null; do
    sleep 1
    waited=$((waited + 1))
    if [ "$waited" -ge "$timeout" ]; then
      kill "$pid"
      break
    fi
  done
  touch "$shared/$group.started"
}

server_alive() {
  local pid
  pid=$(cat "$shared/$1.pid" 2>/dev/null) && kill -0 "$pid" 2>/dev/null
}

# A server outlives the subshell that started it, so a stopped run stops its servers too
stop_servers() {
  local pidfile
  for pidfile in "$shared"/*.pid; do
    [ -e "$pidfile" ] && kill "$(cat "$pidfile")" 2>/dev/null
  done
}
if [ ${#group_of[@]} -gt 0 ]; then
  trap 'stop_servers; exit 143' TERM INT
fi

run_shared() {
  local name=$1 seed=$2 group=$3
  local log=$build/logs/${name}_${seed}.log
  local rc_file=$build/logs/${name}_${seed}.rc
  local cov=- bins=-
  if [ "${COVERAGE:-0}" = 1 ]; then
    cov=$cov_dir/${name}_${seed}.dat
    bins=$cov_dir/${name}_${seed}.bins
  fi
  rm -f "$rc_file" "$log"
  local request="run $name $log $build/logs/${name}_${seed}.time $rc_file $timeout $cov $bins"
  if ! server_alive "$group" ||
    ! timeout 10 bash -c 'echo "$1" >"$2"' _ "$request" "$shared/$group.fifo"; then
    echo "FAIL $name seed=$seed: the server of the shared build $group is not running (log $shared/$group.log)"
    return
  fi
  while [ ! -e "$rc_file" ] && server_alive "$group"; do
    sleep 0.5
  done
  if [ ! -e "$rc_file" ]; then
    echo "FAIL $name seed=$seed: the server of the shared build $group ended during the test (log $shared/$group.log)"
    return
  fi
  verdict "$name" "$seed" "$(cat "$rc_file")" "$log"
}

# A failure of its own, not a wall-clock kill, stops further starts under --stop-on-fail
failed_yet() {
  [ "$stop_on_fail" = 1 ] || return 1
  grep -h '^FAIL ' "$build"/logs/.result_* 2>/dev/null | grep -qv 'killed after'
}

for entry in "${list[@]}"; do
  [ -n "$entry" ] && rm -f "$build/logs/.result_${entry% *}_${entry#* }"
done

# A test of a group runs once its server has built, and a group's server starts the first time
# one of its tests could take a job slot
pending=("${list[@]}")
running=0
while [ ${#pending[@]} -gt 0 ]; do
  if failed_yet; then
    break
  fi
  rest=()
  for entry in "${pending[@]}"; do
    [ -n "$entry" ] || continue
    if [ $running -ge "$jobs" ]; then
      rest+=("$entry")
      continue
    fi
    set -- $entry
    group=${group_of[$entry]:-}
    if [ -z "$group" ]; then
      run_one "$1" "$2" >"$build/logs/.result_${1}_${2}" &
      running=$((running + 1))
    elif [ -e "$shared/$group.started" ]; then
      run_shared "$1" "$2" "$group" >"$build/logs/.result_${1}_${2}" &
      running=$((running + 1))
    else
      if [ -z "${started[$group]:-}" ]; then
        start_group "$group" "${fixture_of[$entry]}" "$2" &
        started[$group]=1
        running=$((running + 1))
      fi
      rest+=("$entry")
    fi
  done
  pending=("${rest[@]}")
  if [ ${#pending[@]} -gt 0 ]; then
    if [ $running -gt 0 ]; then
      wait -n
      running=$((running - 1))
    else
      sleep 1
    fi
  fi
done
wait

# Servers end once their last test has ended
for group in "${!started[@]}"; do
  if server_alive "$group"; then
    timeout 10 bash -c 'echo quit >"$1"' _ "$shared/$group.fifo" || true
    for _ in $(seq 1 50); do
      server_alive "$group" || break
      sleep 0.2
    done
    server_alive "$group" && kill "$(cat "$shared/$group.pid")"
  fi
  rm -f "$shared/$group.fifo"
  echo "SHARED $group: build $(cut -d' ' -f1-2 "$shared/$group.fifo.time" 2>/dev/null || echo none) s (wall, user), log $shared/$group.log"
done

passed=0
failed=0
results=$build/results.txt
: >"$results"

for entry in "${list[@]}"; do
  [ -n "$entry" ] || continue
  set -- $entry
  out=$build/logs/.result_${1}_${2}
  if [ ! -e "$out" ]; then
    echo "SKIP $1 seed=$2: not run, an earlier test failed" | tee -a "$results"
    failed=$((failed + 1))
    continue
  fi
  cat "$out" | tee -a "$results"
  if grep -q '^PASS ' "$out"; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
  rm -f "$out"
done

echo "$passed passed, $failed failed"
[ $failed -eq 0 ] && [ $passed -gt 0 ]
