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

# Reference model self-test
make -s -f dv/ref/ref.mk ref-selftest BUILD="$build" >"$build/ref_selftest.log" 2>&1
tally "reference model self-test" "$build/ref_selftest.log" $?

# Unit testbenches
dv/unit/aes/run.sh "$build/unit_aes" >"$build/unit_aes.log" 2>&1
tally "sme_aes unit" "$build/unit_aes.log" $?
dv/unit/ghash/run.sh "$build/unit_ghash" >"$build/unit_ghash.log" 2>&1
tally "sme_ghash unit" "$build/unit_ghash.log" $?
dv/unit/rekey/run.sh "$build/unit_rekey" >"$build/unit_rekey.log" 2>&1
tally "sme_rekey unit" "$build/unit_rekey.log" $?
dv/unit/meta/run.sh "$build/unit_meta" >"$build/unit_meta.log" 2>&1
tally "sme_mcache and sme_walk unit" "$build/unit_meta.log" $?

# Top level, default build and the range corners
run_top() {
  local config=$1
  shift
  local out=$build/top_$config
  mkdir -p "$out"
  dv/tb/run_tests.sh --config "$config" --build "$out" --jobs "$jobs" "$@" >"$out/run.log" 2>&1
  grep -E '^MEASURE ' "$out/run.log" | sort -u
  while read -r verdict test seed rest; do
    [ -n "$test" ] || continue
    if [ "$verdict" = PASS ]; then
      passed=$((passed + 1))
    elif grep -q "^$test " "$known" 2>/dev/null; then
      known_failed+=("$config $test $seed $rest")
    else
      failed=$((failed + 1))
      unexpected+=("$config $test $seed $rest")
    fi
  done < <(grep -E '^(PASS|FAIL) ' "$out/run.log")
  if ! grep -qE '^(PASS|FAIL) ' "$out/run.log"; then
    failed=$((failed + 1))
    unexpected+=("$config: no test ran ($(tail -1 "$out/run.log"))")
  fi
}

run_top default
run_top keys16 a_bypass_random a_xts_random b_key_status b_key_unprogrammed b_key_commit_traffic
run_top trk32 a_bypass_random a_xts_random a_mixed_random a_inflight a_reset_traffic

for entry in "${known_failed[@]}"; do
  echo "KNOWN ISSUE $entry"
done
for entry in "${unexpected[@]}"; do
  echo "FAILED $entry"
done
echo "checks in the unit testbenches and the model self-test: $checks_passed passed, $checks_failed failed"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
