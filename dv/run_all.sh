#!/usr/bin/env bash
# Every self-checking test: model self-test, unit testbenches and the top-level suites
set -u

root=$(cd "$(dirname "${BASH_SOURCE[0]}")/.." && pwd)
build=${1:-$root/build}
mkdir -p "$build"
build=$(cd "$build" && pwd)
jobs=${JOBS:-$(nproc)}
known=$root/dv/known_issues.txt
cd "$root" || exit 2

# With COVERAGE=1 every suite writes coverage data, and the data of an earlier run must go
if [ "${COVERAGE:-0}" = 1 ]; then
  rm -rf "$build"/top_*/cov "$build"/unit_*/cov "$build/coverage"
fi

# Tests (each top-level run, unit testbench and self-test is one) and the checks inside
# the unit testbenches and the self-test
passed=0
failed=0
checks_passed=0
checks_failed=0
known_failed=()
unexpected=()

# Add one suite's counts from its closing line
tally() {
  local name=$1 log=$2 status=$3
  local line
  line=$(grep -E '^[0-9]+ passed, [0-9]+ failed' "$log" |
    awk '{p += $1; f += $3} END {if (NR) printf "%d passed, %d failed\n", p, f}')
  if [ -z "$line" ]; then
    echo "FAIL $name: no result line (exit $status, log $log)"
    failed=$((failed + 1))
    unexpected+=("$name")
    return
  fi
  local suite_pass suite_fail
  suite_pass=$(awk '{print $1}' <<<"$line")
  suite_fail=$(awk '{print $3}' <<<"$line" | tr -d ,)
  checks_passed=$((checks_passed + suite_pass))
  checks_failed=$((checks_failed + suite_fail))
  if [ "$suite_fail" -ne 0 ] || [ "$status" -ne 0 ]; then
    failed=$((failed + 1))
    unexpected+=("$name")
  else
    passed=$((passed + 1))
  fi
  echo "$name: $line"
}

# Model self-test and unit testbenches, side by side with the top-level runs below
side_names=(ref_selftest unit_aes unit_ghash unit_rekey unit_meta)
side_titles=("reference model self-test" "sme_aes unit" "sme_ghash unit" "sme_rekey unit"
  "sme_mcache and sme_walk unit")
(make -s -f dv/ref/ref.mk ref-selftest BUILD="$build" >"$build/ref_selftest.log" 2>&1
  echo $? >"$build/ref_selftest.status") &
for unit in aes ghash rekey meta; do
  (dv/unit/$unit/run.sh "$build/unit_$unit" >"$build/unit_$unit.log" 2>&1
    echo $? >"$build/unit_$unit.status") &
done

# Line queue on the RAM wrapper's macro branch, under a stalled head and back-pressure
side_names+=(unit_lineq)
side_titles+=("sme_trk_lineq unit")
(dv/unit/lineq/run.sh "$build/unit_lineq" >"$build/unit_lineq.log" 2>&1
  echo $? >"$build/unit_lineq.status") &

# Top level, default build and the smallest corner of the range. A run writes its log, and
# tally_top reads its verdicts once it has ended, so that two runs can go side by side.
# The first heavy tests share the cores with the mutants, so the wall-clock limit of a test
# is over six times the CPU time of the longest (e_attack_campaign, about 800 s when shared).
run_top() {
  local config=$1 jobs_here=$2
  shift 2
  local out=$build/top_$config
  local log=$out/run.log
  mkdir -p "$out"
  [ "${1:-}" = --no-build ] && log=$out/run_rest.log
  dv/tb/run_tests.sh --config "$config" --build "$out" --jobs "$jobs_here" --timeout "${TEST_TIMEOUT:-5400}" "$@" >"$log" 2>&1
}

# A failed test is a known issue only when it failed on missed targets alone and every missed
# figure still reaches the value held for it on a known-issue line "TEST:FIGURE VALUE reason".
# Any other failure counts, whatever else the known issues name.
missed_form='^seed=[0-9]+ cycles=[0-9]+ checks=[0-9]+: targets missed: (.+)$'
misses_known() {
  local test=$1 result=$2
  local name value relation held
  [[ "$result" =~ $missed_form ]] || return 1
  while read -r name value relation _; do
    held=$(awk -v key="$test:$name" '$1 == key {print $2; exit}' "$known" 2>/dev/null)
    awk -v value="$value" -v relation="$relation" -v held="$held" 'BEGIN {
      if (held !~ /^[0-9]+(\.[0-9]+)?$/ || value !~ /^-?[0-9.e+-]+$/) exit 1
      if (relation == ">=") exit !(value + 0 >= held + 0)
      if (relation == "<=") exit !(value + 0 <= held + 0)
      exit 1
    }' || return 1
  done < <(sed 's/, /\n/g' <<<"${BASH_REMATCH[1]}")
}

tally_top() {
  local config=$1 log=$2
  # min figures carry the same names, and the targets apply to the default build only
  [ "$config" = default ] && grep -E '^MEASURE ' "$log" | sort -u
  while read -r verdict test seed rest; do
    [ -n "$test" ] || continue
    if [ "$verdict" = PASS ]; then
      passed=$((passed + 1))
    elif misses_known "$test" "$seed $rest"; then
      known_failed+=("$config $test $seed $rest")
    else
      failed=$((failed + 1))
      unexpected+=("$config $test $seed $rest")
    fi
  done < <(grep -E '^(PASS|FAIL) ' "$log")
  if ! grep -qE '^(PASS|FAIL) ' "$log"; then
    failed=$((failed + 1))
    unexpected+=("$config: no test ran ($(tail -1 "$log"))")
  fi
}

# Integrity tests build a 1 GiB region first (300,000 cycles) and run for minutes each.
# The suite runs the first HEAVY_SEEDS seeds of each and the first CAMPAIGN_SEEDS of the
# fault campaign's twenty, and starts them first; `make long` runs every seed of them.
heavy='^(d_gcm_|e_attack_campaign|e_node_|e_mac_|e_fill_|e_evict_|e_rebuild_|e_reset_mid_|g_noisy_|g_stat_|f_rekey_)'
# The eviction tests steer lines into the 16 KiB cache's sets and run on the min build only
min_only='^e_evict_(siblings|concurrent|join_gap|join_offsets|wb_bump|grandparent|demand_meets|slots_full)$'
heavy_seeds=${HEAVY_SEEDS:-1}
campaign_seeds=${CAMPAIGN_SEEDS:-1}
run_top default "$jobs" a_smoke
tally_top default "$build/top_default/run.log"
heavy_list=()
light_list=()
while read -r test seed; do
  [ "$test" = a_smoke ] && continue
  # every region size test runs past ten minutes, so they run in make long only
  [ "$test" = g_size_region ] && continue
  [[ "$test" =~ $min_only ]] && continue
  if [ "$test" = e_attack_campaign ]; then
    [ "$seed" -le "$campaign_seeds" ] && heavy_list+=("$test:$seed")
  elif [ "$test" = d_gcm_perf_placed ]; then
    # the lowest cold read, write and mix placements; the other rows run in make long
    [ "$seed" -le 3 ] && heavy_list+=("$test:$seed")
  elif [[ "$test" =~ $heavy ]]; then
    [ "$seed" -le "$heavy_seeds" ] && heavy_list+=("$test:$seed")
  else
    light_list+=("$test:$seed")
  fi
done < <("$build/top_default/sme_tb" +list)
default_list=("${heavy_list[@]}" "${light_list[@]}")

# The min build runs the first seed of a few integrity tests beside the default suite on a
# quarter of the jobs, because the default suite's last heavy tests would otherwise leave most
# cores idle at its end. Its light tests follow the default suite on every job.
min_jobs=$(((jobs + 3) / 4))
run_top min "$min_jobs" e_evict_slots_full:1 e_evict_concurrent:1 e_evict_join_gap:1 e_evict_join_offsets:1 e_evict_wb_bump:1 \
  e_evict_grandparent:1 e_evict_demand_meets:1 e_evict_siblings:1 d_gcm_traffic:1 d_gcm_hammer:1 e_evict_node_behind_b:1 \
  e_fill_cold_pages:1 a_smoke &
min_pid=$!
# The macro build (default sizes, RAM wrapper on the register file macro models) runs the
# random traffic tests with back-pressure beside the others, one GCM test for the pad, mask
# and MAC tag queues, and one with two re-encryptions on the same region build
run_top macro "$min_jobs" d_gcm_traffic:1 d_gcm_hammer:1 a_bypass_random:1 a_xts_random:1 a_mixed_random:1 \
  a_strobes:1 b_xts_rmw:1 &
macro_pid=$!
# e_mac_partial_writeback runs 4 of its 24 rounds here (about 40 CPU minutes for all 24) and
# every round in make long
run_top default "$jobs" --no-build --plusarg +mac_rounds=4 "${default_list[@]}"
tally_top default "$build/top_default/run_rest.log"
until [ -x "$build/top_min/sme_tb" ] || ! kill -0 "$min_pid" 2>/dev/null; do
  sleep 5
done
if [ -x "$build/top_min/sme_tb" ]; then
  run_top min "$jobs" --no-build "${light_list[@]}"
  tally_top min "$build/top_min/run_rest.log"
fi
wait "$min_pid"
tally_top min "$build/top_min/run.log"
wait "$macro_pid"
tally_top macro "$build/top_macro/run.log"

wait
for k in "${!side_names[@]}"; do
  name=${side_names[$k]}
  tally "${side_titles[$k]}" "$build/$name.log" "$(cat "$build/$name.status" 2>/dev/null || echo 1)"
done

for entry in "${known_failed[@]}"; do
  echo "KNOWN ISSUE $entry"
done
for entry in "${unexpected[@]}"; do
  echo "FAILED $entry"
done
echo "checks in the unit testbenches and the model self-test: $checks_passed passed, $checks_failed failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
