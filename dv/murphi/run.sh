#!/usr/bin/env bash
# Check the metadata protocol models: dv/murphi/run.sh <build dir>
set -u

out=${1:?usage: dv/murphi/run.sh <build dir>}
src=$(cd "$(dirname "$0")" && pwd)
limit=300
threads=${MODEL_THREADS:-1}
failures=0

mkdir -p "$out"
for tool in rumur cc timeout; do
  if ! command -v "$tool" > /dev/null; then
    echo "FAIL: $tool not found"
    exit 1
  fi
done

# run <name> <model> <expect> [CONSTANT=value ...]
# expect is "pass", or the error that a rejected rule must stop on.
run() {
  local name=$1 model=$2 expect=$3
  shift 3
  local spec="$out/$name.m" log="$out/$name.log"
  local setting key value start rc took counts states fired verdict reason

  cp "$src/$model.m" "$spec"
  for setting in "$@"; do
    key=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $key : " "$spec"; then
      echo "FAIL $name: no constant $key in $model.m"
      failures=$((failures + 1))
      return
    fi
    sed -i "s/^  $key : [^;]*;/  $key : $value;/" "$spec"
  done

  if ! rumur --threads "$threads" --output "$out/$name.c" "$spec" > "$out/$name.gen.log" 2>&1 \
    || ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >> "$out/$name.gen.log" 2>&1; then
    echo "FAIL $name: does not build, see $out/$name.gen.log"
    failures=$((failures + 1))
    return
  fi

  start=$(date +%s)
  timeout "$limit" "$out/$name" > "$log" 2>&1
  rc=$?
  took=$(($(date +%s) - start))
  counts=$(grep -o '[0-9]* states, [0-9]* rules fired' "$log" | tail -n 1)
  states=$(echo "$counts" | cut -d ' ' -f 1)
  fired=$(echo "$counts" | cut -d ' ' -f 3)

  # A cover that is never hit counts as an error but leaves the exit code 0.
  verdict=FAIL
  reason=
  if [ "$rc" -eq 124 ]; then
    reason="did not finish in $limit s"
  elif [ "$expect" = pass ]; then
    if [ "$rc" -eq 0 ] && grep -q "No error found" "$log"; then
      verdict=PASS
    else
      reason=$(grep -m 1 -E "failed|violated|deadlock|not hit|undefined|error:" "$log" | sed 's/^[[:space:]]*//')
    fi
  elif grep -qF "$expect" "$log"; then
    verdict=PASS
    reason="rejected rule caught"
  else
    reason="rejected rule not caught"
  fi

  [ "$verdict" = PASS ] || failures=$((failures + 1))
  printf '%-4s %-26s %9s states %10s rules %4d s  %s\n' "$verdict" "$name" "${states:-?}" \
    "${fired:-?}" "$took" "$reason"
}

# Messages
run msg_tree sme_meta_msg pass OVERFLOW=false
run msg_hold sme_meta_msg pass CFG=7 ATTACKS=0 WARM_TREE=true
run msg_evict sme_meta_msg pass CFG=2 FOREIGN_LINE=true ATTACKS=0 OVERFLOW=false
run msg_evict_takeover sme_meta_msg pass CFG=2 FOREIGN_LINE=true ATTACKS=0 OVERFLOW=false \
  EVICT_PARENT_RULE=1
run msg_lockdown sme_meta_msg pass CFG=3 ATTACKS=2 NUM_TRACKERS=1 CHECK_LIVENESS=true
run msg_mac sme_meta_msg pass CFG=4 MAC_CACHE=true NUM_WAYS=3 WARM_TREE=true NUM_TRACKERS=2
run msg_update sme_meta_msg pass CFG=5 KEY_UPDATES=1 ATTACKS=0 WARM_TREE=true
run msg_build sme_meta_msg pass CFG=6 BUILDS=1 ATTACKS=0 OVERFLOW=false

# Rejected message rules
run msg_hold_until_sent sme_meta_msg "re-encryption check failed without an attack" HOLD_RULE=1
run msg_hold_until_counter sme_meta_msg "read failed without an attack" HOLD_RULE=2
run msg_build_no_drain sme_meta_msg "write-back entry freed with a DRAM response owed" \
  CFG=6 BUILDS=1 ATTACKS=0 BUILD_RULE=1
run msg_build_keep_cache sme_meta_msg "trusted counter lines hold the committed value" \
  CFG=6 BUILDS=1 ATTACKS=0 BUILD_RULE=2
run msg_evict_drop_dirty sme_meta_msg "trusted counter lines hold the committed value" \
  CFG=3 ATTACKS=2 NUM_TRACKERS=1 EVICT_FAIL_RULE=1

# Eviction walks
run evict sme_meta_evict pass
run evict_chain sme_meta_evict pass TREE=3
run evict_one_level sme_meta_evict pass TREE=1 NUM_WAYS=2 NUM_EVICT=3 NUM_SLOTS=5

# Rejected eviction rules
run evict_join_after_hash sme_meta_evict "no version bump lost" TREE=1 NUM_WAYS=2 NUM_EVICT=3 \
  NUM_SLOTS=5 JOIN_RULE=1
run evict_bump_hashed_entry sme_meta_evict "no version bump lost" WB_BUMP_RULE=1
run evict_second_copy sme_meta_evict "one on-chip copy" EVICT_COPY_RULE=1
run evict_demand_fetch sme_meta_evict "one on-chip copy" DEMAND_RULE=1
run evict_demand_all_slots sme_meta_evict "deadlock" SLOT_RULE=1
run evict_one_spare_slot sme_meta_evict "deadlock" TREE=3 SLOT_RULE=2

# Pipeline
run pipe sme_meta_pipe pass PINS=false
run pipe_forward_write_only sme_meta_pipe "increment read an old counter" FWD_RULE=1
run pipe_dirty_at_write sme_meta_pipe "a clean way is current in DRAM" DIRTY_RULE=1
run pipe_fill_no_forward sme_meta_pipe "write-back entries are current" FILL_RULE=1

# Wait lists
run wait_c sme_meta_wait pass
run wait_m sme_meta_wait pass BANK=1 STUCK=0
run wait_prefetch sme_meta_wait pass PREFETCHES=1 BUILDS=1 STUCK=0 NUM_TRACKERS=2 REQUESTS=3

# Rejected wait-list rules
run wait_free_under_lookup sme_meta_wait "lookup met an MSHR that no longer holds its line" \
  FREE_RULE=1
run wait_victim_unseen sme_meta_wait "way hit on a line that has left the way" VICTIM_RULE=1
run wait_mac_write_listed sme_meta_wait "every listed entry waits" \
  BANK=1 STUCK=0 MAC_WRITE_RULE=1
run wait_retry_on_walk sme_meta_wait "deadlock" BANK=1 STUCK=0 RETRY_RULE=1
run wait_retry_per_release sme_meta_wait "deadlock" BANK=1 STUCK=0 RETRY_RULE=2
run wait_stuck_keeps_list sme_meta_wait "deadlock" STUCK_RULE=1
run wait_append_unseen sme_meta_wait "an append reached an MSHR that was freed" APPEND_RULE=1
run wait_failed_freed sme_meta_wait "logged twice" HOLD_RULE=1
run wait_held_on_credit sme_meta_wait "deadlock" HOLD_RULE=2
run wait_held_mac_dropped sme_meta_wait "a line off chip is current in DRAM" \
  BANK=1 STUCK=0 HOLD_RULE=3
run wait_posted_unseen sme_meta_wait "fill brought an old value" POSTED_RULE=1
run wait_prefetch_over_build sme_meta_wait "checked after it" \
  PREFETCHES=1 BUILDS=1 STUCK=0 NUM_TRACKERS=2 REQUESTS=3 PREFETCH_RULE=1

if [ "$failures" -ne 0 ]; then
  echo "$failures model run(s) failed"
  exit 1
fi
echo "all model runs passed"
