#!/bin/sh
# Run the sme_csr harness on the RTL (Verilator) and on a netlist (Icarus), then compare
# Usage: dv/gls/run.sh <build dir> <netlist>
set -eu

here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
build=${1:?build directory}
netlist=${2:?netlist of sme_csr, for example 6_final.v of its layout}
mkdir -p "$build"
build=$(cd "$build" && pwd)

fail() {
  echo "gls: FAIL: $*" >&2
  exit 1
}

[ -n "${FLOW_HOME:-}" ] || fail "FLOW_HOME must point to the OpenROAD flow scripts"
[ -s "$netlist" ] || fail "no netlist at $netlist"
for tool in verilator iverilog vvp; do
  command -v $tool >/dev/null || fail "$tool not found"
done
cells=$FLOW_HOME/platforms/asap7/verilog/stdcell
harness=$here/sme_csr_gls_tb.sv

# RTL
cd "$root"
verilator --binary --timing -Wno-fatal -Wno-lint -Wno-style --top-module sme_csr_gls_tb \
  -Mdir "$build/rtl" -f rtl/sme.f "$harness" -j 2 >"$build/rtl_build.log" 2>&1 ||
  fail "Verilator build failed, see $build/rtl_build.log"
"$build/rtl/Vsme_csr_gls_tb" +trace="$build/rtl.trace" >"$build/rtl.log" 2>&1 ||
  fail "RTL run failed, see $build/rtl.log"

# Netlist with the cell models, every flop starting at X. Icarus ignores the timing
# checks of the models, so the run is zero delay.
iverilog -g2012 -DSME_GLS -o "$build/gls.vvp" -s sme_csr_gls_tb \
  "$cells"/*RVT*.v "$cells/empty.v" "$netlist" "$harness" >"$build/gls_build.log" 2>&1 ||
  fail "Icarus build failed, see $build/gls_build.log"
vvp -n "$build/gls.vvp" +trace="$build/gls.trace" >"$build/gls.log" 2>&1 ||
  fail "netlist run failed, see $build/gls.log"

# Same length, no unknown output after reset, and the same trace clock by clock
rtl_summary=$(grep '^cycles ' "$build/rtl.log") || fail "no summary in $build/rtl.log"
gls_summary=$(grep '^cycles ' "$build/gls.log") || fail "no summary in $build/gls.log"
echo "rtl: $rtl_summary"
echo "gls: $gls_summary"
set -- $gls_summary
cycles=$2
[ "$cycles" -gt 0 ] || fail "empty trace"
[ "$4" -eq 0 ] || fail "netlist outputs unknown in $4 traced cycles"
[ "$6" -eq 1 ] || fail "netlist flops did not start unknown"
[ "$(wc -l <"$build/gls.trace")" -eq "$cycles" ] || fail "netlist trace is not $cycles lines"
[ "$(wc -l <"$build/rtl.trace")" -eq "$cycles" ] || fail "RTL trace is not $cycles lines"
if ! cmp -s "$build/rtl.trace" "$build/gls.trace"; then
  diff "$build/rtl.trace" "$build/gls.trace" | head -20
  fail "netlist and RTL traces differ"
fi
echo "gls: PASS: $cycles cycles of sme_csr match the RTL"
