# Sangamon-MEE

Sangamon-MEE is an inline memory encryption engine for one DDR5-4800 channel.
It sits between the last-level cache's memory port and the DDR5 controller,
with 512-bit AXI4 on both sides at one 64-byte line per clock, and encrypts
each line according to the key ID in AxUSER.

```
     cache                                                           DDR5 controller
       |  AXI4 slave (512 b, 16-bit IDs, key ID in AxUSER)                  ^
       v                                                                    |
  +------------+  lines   +------------------+   one beat per line   +-------------+
  | sme_axi_in |--------->|     sme_trk      |---------------------->| sme_axi_out |
  |  split,    |<---------| 128 entries,     |<----------------------| 96 reads in |
  |  checks    |  R, B    | hazards, order,  |                       |   flight    |
  +------------+          | posted writes    |                       +-------------+
     |    ^               +------------------+
     |    | modes, hold      |          ^
     v    |                  v          |
  +------------+  keys   +---------+  +---------+       +---------+
  |  sme_keys  |-------->| sme_aes |<-| sme_xts |       | sme_csr |<-- APB4, irq
  +------------+         | 5 lanes |  +---------+       +---------+
        ^ key port       +---------+
```

## Features

Working and tested at the top level:

- AXI4 slave with 16-bit IDs: INCR bursts of 1 to 64 lines (unaligned starts
  included) and WRAP bursts of 2, 4, 8 and 16 lines, split into lines at one
  read line and one write line per clock.
- Refusal with SLVERR, before any DRAM access, of unprogrammed, zeroized and
  out-of-range key IDs, FIXED bursts, AxSIZE other than 64 bytes, exclusive
  accesses, INCR bursts over 4 KiB, illegal WRAP bursts, any access to the
  metadata carve-out, and accesses by the wrong mode to the protected region.
  WLAST errors answer SLVERR on B and are logged.
- Bypass mode, with strobes and poison passed to DRAM.
- AES-256-XTS mode: each line is one data unit whose tweak is its address.
  Partial writes are read-modify-write, and a failed read drops the write with
  SLVERR.
- Line tracker with 128 entries: same-line ordering, per-ID response order,
  posted writes with a posted-write table, controller poison and errors
  turned into SLVERR with poison and a log entry.
- Key table with 128 key IDs behind a write-only key port, drain-gated
  commits and zeroize under traffic, key expansion and GHASH powers.
- Five AES-256 pipelines, one round per stage, each stage encrypt or decrypt.
- APB4 registers: region bounds with their checks and lock, region build,
  lockdown, a 16-entry error log and the interrupt. The C header is
  `include/sme_regs.h`.
- GHASH of a line per clock with the 56-bit tag compare, shared by four
  clients.
- Region build: every counter line and tree node written with its tag under
  the internal key, one line per clock (a 1 GiB build takes about 299,700
  cycles in the unit testbench).

Not built yet: the integrity data path (AES-256-GCM lines with the metadata
cache and tree walks), page re-encryption, statistics. The specification
(`doc/interface.rst`) already defines them.

## Measured results

Against the testbench's controller model with fixed read latency, default
build (128 key IDs, 128 entries). All figures are printed by `make test` as
`MEASURE` lines.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Bypass read stream, 60 cycles latency | 1 line per clock | 1.00 | `a_perf_bypass_lat60` |
| Bypass read stream, 100 cycles latency | 1 line per clock | 0.94 (missed) | `a_perf_bypass_lat100` |
| Bypass write stream, 60 and 100 cycles | 1 line per clock | 1.00 | `a_perf_bypass_lat60`, `_lat100` |
| XTS random 2:1 read:write mix, % of bypass, latency 60 | at least 95 % | 96.8 % | `a_perf_xts_mix_lat60` |
| Same, random latency 60 to 100 with reordering | at least 95 % | 96.5 % | `a_perf_xts_mix_lat60_100` |
| XTS read latency over bypass | at most 18 cycles | 16 | `a_perf_xts_latency` |
| Bypass read latency, slave AR to R, latency 60 | | 76 cycles | `a_perf_xts_latency` |
| AES round stage (4 blocks with key step), slow corner, 1667 ps | no negative slack | +241 ps, before placement | `make round` |

The full design has not been synthesized or laid out yet (`make synth` and
`make pnr` do not exist yet).

## Known issues

- `a_perf_bypass_lat100` fails its target: at 100 cycles of DRAM latency a
  bypass read stream reaches 0.94 lines per clock. Data lines may use all 96
  DRAM reads while no metadata read can happen, but a read slot's round trip
  is about 102 cycles, so 96 slots cannot cover one line per clock at that
  latency (96 / 102 = 0.94). It is listed in `dv/known_issues.txt`, so it
  does not fail CI.
- The integrity data path, re-encryption and statistics are not built. A
  region can be built and GCM key IDs committed, but GCM lines are not yet
  carried.
- `make model` (the Murphi models of the metadata protocol, rules in
  `doc/metadata_protocol.rst`) is not part of CI.
- `make synth`, `make pnr`, `make coverage` and `make formal` do not exist yet.
- Mutants: rows 5 and 6 of `dv/mutants.tsv` are waived as equivalent, and
  row 17 survives as a known issue. It is equivalent by reading, but its eqy
  proof did not finish, and the limit of two waivers is already used.

## Using it

```
make lint      # Verilator -Wall and slang on the default, 16-key and 32-entry builds, Verible format check
make elab      # Yosys reads the whole design: no latch, loop, undriven or multiply driven net
make test      # model self-test, unit testbenches, top-level suites (prints their checks, then "N passed, N failed" over tests)
make mutants   # one-line RTL faults from dv/mutants.tsv, each against its test, rows side by side
make round     # one AES round stage synthesized and timed at the ASAP7 slow corner
make model     # Murphi model of the metadata protocol (needs the rumur package)
```

`make test` is the test command. It needs Verilator 5, OpenSSL's libcrypto and
its headers (Debian's `libssl-dev`). The tests are self-checking: every
response and the final DRAM image are compared against the reference model
in `dv/ref`, which calls OpenSSL for AES-256-XTS and AES-256-GCM.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file; `rtl/sme.f` lists the design, `rtl/chk/sme_chk.f` the bound checkers |
| `dv/` | Testbench (`tb`), reference model (`ref`), top-level tests (`tests`), unit testbenches (`unit`), Murphi models (`murphi`), mutant table |
| `doc/` | Interface specification, microarchitecture, design review, metadata protocol |
| `syn/` | Elaboration check and the round-stage timing run |
| `include/` | Register header |
