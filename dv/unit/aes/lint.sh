#!/bin/sh
# Lint sme_aes and its checker through the testbench wrapper, which sets the interface widths
set -eu

root=$(cd "$(dirname "$0")/../../.." && pwd)
cd "$root"

verilator --lint-only -Wall -fno-dfg --top-module sme_aes_tb dv/unit/aes/sme_aes.vlt -f dv/unit/aes/sme_aes.f
slang --quiet --top sme_aes_tb -f dv/unit/aes/sme_aes.f
