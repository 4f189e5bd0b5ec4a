#!/bin/sh
# Run a unit's harness on the RTL (Verilator) and on its netlist (Icarus), then compare
# Usage: dv/gls/run.sh <build dir> <unit> <netlist>
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${1:?build directory}
unit=${2:?unit, sme_csr or sme_xts}
netlist=${3:?netlist of the unit, for example 6_final.v of its layout}
seed=${GLS_SEED:-1}
mkdir -p "$build/$unit"
build=$(cd "$build/$unit" && pwd)

fail() {
  echo "gls: FAIL: $unit: $*" >&2
  exit 1
}

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME must point to the OpenROAD flow scripts"
[ -s "$netlist" ] || fail "no netlist at $netlist"
for tool in verilator iverilog vvp; do
  command -v $tool >/dev/null || fail "$tool not found"
done
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
harness=$here/${unit}_gls_tb.sv
top=${unit}_gls_tb
[ -f "$harness" ] || fail "no harness $harness"
cd "$root"

# Expected XTS results from OpenSSL, through the reference model
args="+trace=$build/rtl.trace"
gls_args="+trace=$build/gls.trace"
if [ "$unit" = sme_xts ]; then
  make -s -f dv/ref/ref.mk "$build/ref/libsme_ref.a" REF_OUT="$build/ref" >"$build/cases_build.log" 2>&1 &&
    g++ -std=c++17 -O2 -Wall -Wextra -Idv/ref -o "$build/cases" "$here/sme_xts_gls_cases.cpp" \
      "$build/ref/libsme_ref.a" -lcrypto >>"$build/cases_build.log" 2>&1 ||
    fail "case generator build failed, see $build/cases_build.log"
  "$build/cases" "$seed" "$build/cases.hex" || fail "case generator failed"
  args="$args +cases=$build/cases.hex +seed=$seed"
  gls_args="$gls_args +cases=$build/cases.hex +seed=$seed"
fi

# RTL
verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --top-module "$top" \
  -Mdir "$build/rtl" -f rtl/sme.f "$harness" -j 2 >"$build/rtl_build.log" 2>&1 ||
  fail "Verilator build failed, see $build/rtl_build.log"
# shellcheck disable=SC2086
"$build/rtl/V$top" $args >"$build/rtl.log" 2>&1 || fail "RTL run failed, see $build/rtl.log"

# Netlist with the cell models, every flop starting at X. Icarus ignores the timing
# checks of the models, so the run is zero delay. The register file macros take our own
# model, because the platform's Verilog for them does not compile and ORs the write data
# into the row.
# shellcheck disable=SC2086
iverilog -g2012 -DSME_GLS -o "$build/gls.vvp" -s "$top" \
  "$cells"/*RVT*.v "$cells/empty.v" "$here"/fakeregfile_*.v "$netlist" "$harness" \
  >"$build/gls_build.log" 2>&1 || fail "Icarus build failed, see $build/gls_build.log"
# shellcheck disable=SC2086
vvp -n "$build/gls.vvp" $gls_args >"$build/gls.log" 2>&1 || fail "netlist run failed, see $build/gls.log"

# Same length, no unknown output after reset, every check of the harness clean in both
# runs, and the same trace clock by clock
rtl_summary=$(grep '^cycles ' "$build/rtl.log") || fail "no summary in $build/rtl.log"
gls_summary=$(grep '^cycles ' "$build/gls.log") || fail "no summary in $build/gls.log"
echo "rtl: $rtl_summary"
echo "gls: $gls_summary"

field() {
  echo "$1" | awk -v name="$2" '{ for (i = 1; i < NF; i++) if ($i == name) print $(i + 1) }'
}

cycles=$(field "$gls_summary" cycles)
[ "$cycles" -gt 0 ] || fail "empty trace"
[ "$(field "$gls_summary" unknown_samples)" -eq 0 ] || fail "netlist outputs unknown in traced cycles"
[ "$(field "$gls_summary" started_unknown)" -eq 1 ] || fail "netlist flops did not start unknown"
for summary in "$rtl_summary" "$gls_summary"; do
  errors=$(field "$summary" errors)
  if [ "$unit" = sme_xts ]; then
    [ -n "$errors" ] || fail "no error count in a summary"
    echo "$summary" | grep -q 'checked_' || fail "no checked counts in a summary"
  fi
  [ -z "$errors" ] || [ "$errors" -eq 0 ] || fail "$errors errors against the expected results"
  for name in $(echo "$summary" | tr ' ' '\n' | grep '^checked_' || true); do
    [ "$(field "$summary" "$name")" -gt 0 ] || fail "nothing checked for $name"
  done
done
[ "$(wc -l <"$build/gls.trace")" -eq "$cycles" ] || fail "netlist trace is not $cycles lines"
[ "$(wc -l <"$build/rtl.trace")" -eq "$cycles" ] || fail "RTL trace is not $cycles lines"
if ! cmp -s "$build/rtl.trace" "$build/gls.trace"; then
  diff "$build/rtl.trace" "$build/gls.trace" | head -20
  fail "netlist and RTL traces differ"
fi
checked=$(echo "$gls_summary" | grep -o 'checked_.*' | sed 's/ errors.*//' || true)
echo "gls: PASS: $cycles cycles of $unit match the RTL${checked:+, $checked}"
