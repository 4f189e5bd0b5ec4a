#!/bin/sh
# Synthesize sme_top at the ASAP7 slow corner, time it at 600 MHz and check the report.
# Usage: syn/synth/run.sh <build dir>
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${1:?build directory}
mkdir -p "$build"
build=$(cd "$build" && pwd)

fail() {
  echo "synth: FAIL: $*" >&2
  exit 1
}

. "$here/libs.sh"
export SME_UNITS="sme_axi_in sme_trk sme_keys sme_aes sme_xts sme_ghash sme_mcache sme_walk sme_rekey sme_axi_out sme_csr"

# Units that sme_top does not instantiate are synthesized on their own, inside their unit
# testbench harness, as top:harness:file-list entries (none at present)
standalone=""

# One Yosys run per top, at most two at once and 10 GB between them
synthesize() {
  top=$1
  files=$2
  limit=$3
  rm -f "$build/$top.v" "$build/synth_$top.time"
  (
    ulimit -v "$limit"
    cd "$root"
    SME_TOP=$top SME_FILES=$files /usr/bin/time -v -o "$build/synth_$top.time" \
      yosys -q -l "$build/yosys_$top.log" -c "$here/synth.tcl"
  ) >"$build/yosys_$top.out" 2>&1 || {
    echo "yosys failed on $top, see $build/yosys_$top.log" >"$build/synth_$top.fail"
    return 1
  }
  [ -s "$build/$top.v" ] || {
    echo "no netlist for $top" >"$build/synth_$top.fail"
    return 1
  }
}

rm -f "$build"/synth_*.fail
pids=""
for entry in $standalone; do
  top=$(echo "$entry" | cut -d: -f2)
  files=$(echo "$entry" | cut -d: -f3)
  synthesize "$top" "$files" 2000000 &
  pids="$pids $!"
done
synthesize sme_top rtl/sme.f 8000000 || true
for pid in $pids; do
  wait "$pid" || true
done
if ls "$build"/synth_*.fail >/dev/null 2>&1; then
  fail "$(cat "$build"/synth_*.fail | tr '\n' ' ')"
fi

# Timing, then the report and its checks
units=$(python3 -c '
import json, sys
modules = json.load(open(sys.argv[1]))["modules"]
print(" ".join(name.split("$", 1)[1].split(".", 1)[1] for name in modules
               if "$sme_top." in name and name.lstrip("\\").split("$")[0] in sys.argv[2].split()))
' "$build/stat_sme_top.json" "$SME_UNITS") || fail "cannot read $build/stat_sme_top.json"
export SME_UNIT_INSTANCES=$units
SME_TOP=sme_top sta -no_init -no_splash -exit "$here/sta.tcl" >"$build/sta_sme_top.log" 2>&1 ||
  fail "sta failed on sme_top, see $build/sta_sme_top.log"
for entry in $standalone; do
  top=$(echo "$entry" | cut -d: -f2)
  SME_TOP=$top sta -no_init -no_splash -exit "$here/sta_unit.tcl" >"$build/sta_$top.log" 2>&1 ||
    fail "sta failed on $top, see $build/sta_$top.log"
done
python3 "$here/report.py" "$build" "$libs $macro_libs" "$standalone"
