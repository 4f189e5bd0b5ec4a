#!/usr/bin/env bash
# Run top-level tests against a copy of the design with one planted bug.
# Usage: run.sh [--without-trust-checker] <patch> <build folder> TEST[:SEED] ...
set -euo pipefail

drop_checker=0
if [ "${1:-}" = --without-trust-checker ]; then
  drop_checker=1
  shift
fi
if [ $# -lt 3 ]; then
  echo "usage: $0 [--without-trust-checker] <patch> <build folder> TEST[:SEED] ..." >&2
  exit 2
fi

root=$(cd "$(dirname "$0")/../.." && pwd)
patch_file=$(cd "$(dirname "$1")" && pwd)/$(basename "$1")
mkdir -p "$2"
build=$(cd "$2" && pwd)
shift 2

name=$(basename "$patch_file" .patch)
if [ $drop_checker -eq 1 ]; then name=${name}_without_trust_checker; fi
copy=$build/$name

# Fresh copy of the sources, then the plant
rm -rf "$copy"
mkdir -p "$copy"
for folder in rtl dv include; do cp -r "$root/$folder" "$copy/"; done
cp "$root/Makefile" "$copy/"
(cd "$copy" && patch -p1 --forward --quiet <"$patch_file") ||
  { echo "FAIL plant $name does not apply"; exit 1; }

# The existing monitors alone: the copy's checker list without the trust checker
if [ $drop_checker -eq 1 ]; then
  grep -v sme_meta_trust_chk "$copy/rtl/chk/sme_chk.f" >"$copy/rtl/chk/sme_chk.f.new"
  mv "$copy/rtl/chk/sme_chk.f.new" "$copy/rtl/chk/sme_chk.f"
fi

# The copy shares the project's compiler cache, so only the changed units compile again
export OBJCACHE=${OBJCACHE:-$(command -v ccache || true)}
export CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
export CCACHE_BASEDIR=$copy
export CCACHE_NOHASHDIR=1

cd "$copy"
output=$(dv/tb/run_tests.sh --build "$copy/build/tb" --jobs "${RUN_JOBS:-1}" --timeout 7200 "$@" 2>&1) || true
echo "$output"
grep -h "Assertion failed\|META_TRUST\|^MISS " "$copy"/build/tb/logs/*.log | head -20 || true

# A failing check or the cycle watchdog catches the plant; a build error or time-out does not
if grep -q "^FAIL build" <<<"$output"; then
  echo "PLANT $name: ERROR testbench build failed"
  exit 1
elif grep "^FAIL " <<<"$output" | grep -qv "killed after"; then
  echo "PLANT $name: caught"
elif grep -q "^FAIL " <<<"$output"; then
  echo "PLANT $name: ERROR wall-clock time-out"
  exit 1
else
  echo "PLANT $name: not caught"
fi
