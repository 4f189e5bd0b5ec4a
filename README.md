# Sangamon-MEE

Sangamon-MEE is an inline memory encryption and integrity engine for one
DDR5-4800 channel. It sits between the last-level cache's memory port and the
DDR5 controller, with 512-bit AXI4 on both sides at one 64-byte line per
clock, and handles each line in the mode of the key ID in AxUSER: bypass,
AES-256-XTS, or AES-256-GCM with 56-bit tags under an 8-ary replay tree.

```
  cache                                                             DDR5 controller
    | AXI4 slave, 512 b, key ID in AxUSER                  AXI4 master, 512 b  ^
    v                                                                          |
  +------------+  line requests  +-------------+  data lines   +-------------+ |
  | sme_axi_in |---------------->|   sme_trk   |-------------->| sme_axi_out |-+
  | split,     |<----------------| 128 entries |<--------------| 96 reads    |
  | checks     |      R, B       +-------------+               +-------------+
  +------------+                   |         |                   ^         ^
                     pads, masks,  |         | tag checks        |         |
                     whitening     v         v                   |         |
  +------------+            +------------+  +-----------+        |         |
  |  sme_keys  |-- keys --->|  sme_aes   |  | sme_ghash |        |         |
  | key port   |            |  5 lanes   |  | 4 clients |        |         |
  +------------+            +------------+  +-----------+        |         |
                              ^     ^             ^              |         |
                   +---------+ |     |   +-------------------+   |         |
                   | sme_xts |-+     +---| sme_mcache        |---+         |
                   +---------+           | sme_walk (tree)   |   metadata  |
                                         | counters and MAC  |             |
                                         | slots for sme_trk |             |
                                         +-------------------+             |
  APB4 --> sme_csr --> irq                       sme_rekey (pages, build) -+
```

## Features

Working and tested at the top level:

- AXI4 slave with 16-bit IDs: INCR bursts of 1 to 64 lines (unaligned starts
  included) and WRAP bursts of 2, 4, 8 and 16 lines, split into lines at one
  read line and one write line per clock. AxREADY comes from the port's own
  input register.
- Refusal with SLVERR, before any DRAM access, of unprogrammed, zeroized and
  out-of-range key IDs, FIXED bursts, AxSIZE other than 64 bytes, exclusive
  accesses, INCR bursts over 4 KiB, illegal WRAP bursts, any access to the
  metadata carve-out, and accesses by the wrong mode to the protected region.
  WLAST errors answer SLVERR on B and are logged.
- Bypass mode, with strobes and poison passed to DRAM.
- AES-256-XTS mode: each line is one data unit whose tweak is its address.
  Partial writes are read-modify-write.
- AES-256-GCM mode: IV from line index, 58-bit major and 6-bit minor counter,
  AAD of address and key ID, 56-bit tags in MAC lines with the writer's key
  ID. Counter-mode pads and the tag mask are made while the DRAM fetch is in
  flight, and no data leaves before its tag checks. Lines never written read
  as zeros. Partial writes are read-modify-write.
- Metadata cache of 64 KiB in two 8-way banks (counter lines and nodes, MAC
  lines), 32 MSHRs, write-back buffer, MAC write-validate (MAC writes of one
  line land in age order), and a tree walker
  with eight demand walks and one eviction walk under an on-chip top of 64
  versions. Metadata tags are checked and written under the internal key.
- Page re-encryption on minor overflow: the page's requests that have not
  taken a counter are held, every other line is checked and re-encrypted
  under major + 1 with the key ID in its slot, failed lines are rewritten as
  zeros with a zero tag and logged, and the overflowing write then takes
  minor 0. It runs at the top level (`d_gcm_hammer`, `f_rekey_two_keys`,
  `f_rekey_reset`, `f_rekey_key_update`, `f_rekey_meta_write_error` and
  `f_rekey_inflight` pass on seeds 1 and 2, and `g_stat_rekey`,
  `f_rekey_read_burst`, `f_rekey_ctr_miss`, `f_rekey_hammer_count`,
  `f_rekey_flipped`, `f_rekey_double` and `f_rekey_mac_poison` on seed 1).
- Region build through `SME_REGION_CTRL.BUILD`: every counter line and tree
  node written with its tag, one line per clock, after the cache has been
  drained and dropped.
- Line tracker with 128 entries: same-line ordering, per-ID response order,
  posted writes, controller poison and errors turned into SLVERR with poison.
  Every failed line ends in the error log or in its lost count.
- Key table with 128 key IDs behind a write-only key port, drain-gated
  commits and zeroize under traffic, key expansion and GHASH powers.
- APB4 registers: region bounds and their checks, region build, lockdown,
  a 16-entry error log with three sources, the interrupt and 24 statistics
  counters. The C header is `include/sme_regs.h`.
- Two shipped builds, the default and `min` (16 key IDs, 32 tracker entries,
  16 KiB metadata cache), both linted and run by `make test`.

Top-level integrity tests use 1 GiB regions, and 16 GiB regions run in the
metadata unit testbench and in `make long` (`g_size_region`, on the default
and the min build). Its 2, 4 and 16 GiB cases pass on the default build and
its 16 GiB case on the min build, with the 16 KiB cache under the test's
cycle watchdog (5,632,910 and 5,680,903 cycles for the 16 GiB runs).

## Measured results

Against the testbench's controller model, default build (128 key IDs, 128
entries, 64 KiB metadata cache, 1 GiB region). The figures are printed by
`make test` as `MEASURE` lines of the named test.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Bypass read stream, 60 cycles latency | 1 line per clock | 1.00 | `a_perf_bypass_lat60` |
| Bypass read stream, 100 cycles latency | 1 line per clock | 0.949 (missed), 96 slots over 101 cycles per read | `a_perf_bypass_lat100` |
| Bypass write stream, 60 and 100 cycles | 1 line per clock | 1.00 | `a_perf_bypass_lat60`, `_lat100` |
| XTS random 2:1 read:write mix, % of bypass, latency 60 | at least 95 % | 97.5 % | `a_perf_xts_mix_lat60` |
| Same, random latency 60 to 100 with reordering | at least 95 % | 96.6 % | `a_perf_xts_mix_lat60_100` |
| XTS read latency over bypass | at most 18 cycles | 16 | `a_perf_xts_latency` |
| GCM read latency over bypass, metadata hit, latency 100 | at most 8 cycles | 4 | `d_gcm_perf` |
| GCM sequential 4 KiB reads, warm metadata, latency 100 | at least 75 % of bypass | 100 % | `d_gcm_perf` |
| GCM sequential 4 KiB writes, warm | at least 75 % | 100 % | `d_gcm_perf` |
| GCM sequential 2:1 mix, warm | at least 75 % | 93.9 % | `d_gcm_perf` |
| GCM sequential reads, cold metadata | at least 75 % | 15.8 % (missed) | `d_gcm_perf` |
| GCM sequential writes, cold | at least 75 % | 35.5 % (missed) | `d_gcm_perf` |
| GCM sequential 2:1 mix, cold | at least 75 % | 23.9 % (missed) | `d_gcm_perf` |
| Fault campaign, seeds 1 to 20 (20,000 faults in six classes) | at least 99.99 % of 20,000 detected | 100 % (0 missed) | `e_attack_campaign` (`make long` for all seeds) |
| Region build, 1 GiB (299,584 lines) | | 299,730 cycles | `d_gcm_poison` |
| AES round stage (4 blocks with key step), slow corner, 1667 ps | no negative slack | +241 ps, before placement | `make round` |
| Whole design before integrity mode, slow corner, 1667 ps | no negative slack | -729 ps in `sme_trk` (missed), before placement | `make synth` |
| Every unit of the integrated design alone, slow corner, 1667 ps | no negative slack | see the unit table below | `make synth_unit UNIT=<unit>` |
| Re-encryption: hammer stream of writes to one line against a sequential write stream, latency 100 | none given | 0.020 against 0.674 lines per clock (3.0 %), 434 cycles of B gap at each overflow against 44 | `f_rekey_perf` |

The XTS mix figures were measured after the tracker change that keeps the AES
and GHASH grants off its picks, and the one with random latency again after
read slots were counted from the AR handshake (it was 96.5 % before). The GCM figures are from the current design, in which a
read sends its counter and MAC slot requests together, and from a cold phase
whose metadata sweep now writes every line offset of its pages. The earlier
sweep wrote one offset per page, so it reached one bank M set in eight and
left most MAC lines cached, and under it the cold figures were 39.5 %, 32.5 %
and 46.8 % (44.6 % for reads with the MAC slot request sent once the counter
was known). Seeds 3 to 20 of the fault campaign (18,000 faults, about 3,000
in each of the six classes) ran on the design before the walker's lossless
log and timing changes, seed 1 on a version with the timing change, and seed
2 in an earlier run; `make test` runs seed 1 on the current design.

### Timing

`make synth` of the whole integrated design does not finish on this machine.
Two runs were stopped, one after three and a half hours in Yosys' second
coarse synthesis step and one after about four hours in the generic ABC
pass, both on a machine shared with the test runs. The last whole-design
figure is from the design before the integrity units were wired in: -729 ps
in `sme_trk`, 885,172 cells and 113,695 um² of logic plus 110 register-file
macros (20,825 um²), of which `sme_aes` had 555,711 cells. Yosys took 80
minutes and 3.3 GB for it.

The same synthesis script therefore runs each unit of `sme_top` on its own
at full size (`make synth_unit UNIT=<unit>`). A unit alone has its ports
timed flop to flop, with a flop's drive on every input and zero delay
budget beyond it, at the slow corner and 1667 ps, before placement.

| Unit | Worst setup slack | Design measured |
|---|---|---|
| `sme_axi_in` | +828.9 ps | current |
| `sme_trk` | +117.0 ps | current |
| `sme_keys` | +419.6 ps | current |
| `sme_aes` | +54.6 ps | current |
| `sme_xts` | +1195.3 ps | current |
| `sme_ghash` | +1065.8 ps | current |
| `sme_mcache` | -1120.5 ps (missed), total -28,142,606 ps | current |
| `sme_mcache_port` | +1457.5 ps | current |
| `sme_walk` | +235.7 ps | current |
| `sme_rekey` | +455.6 ps | current |
| `sme_axi_out` | +1000.5 ps | current |
| `sme_csr` | +765.4 ps | current |

The tracker missed by 3.6 ps on one endpoint, from the read side's GHASH
input valid to the write side's pad buffer read address. The write side's
line pick now runs its second stage for the requests with and without the
pad buffer grant side by side (`sme_trk_pick_dual`), and the grant only
selects at the end. That version gave -21.7 ps worst and total slack, on
one endpoint from the counter pick in `u_gcm` through its index encode and
`inc_q[ctr_pick_idx]` to the MAC read queue, and +13.8 ps on the pad buffer
address. Its run took 45 minutes on the shared machine (41 in Yosys, 1.9 GB)
and gave 453,808 cells and 69,243 um² with the register-file macros. We then
took the MAC read push from the one-hot pick, made every `sme_trk_pick`
encode its index before the take and gate it after, and left the parked-line
block out of the read return buffer's flag for the write side, which the pad
buffer grant already carries. With those changes the tracker meets the clock
with +117.0 ps worst slack and no failing endpoint. Its worst paths run from
the write side's read stage to the read addresses of the pad, mask and slot
register files. The run took 32 minutes (31 in Yosys, 1.9 GB) and gave
448,959 cells and 68,851 um² with the macros.
Earlier, the tracker was at -601.7 ps before every register-file macro got
its own address and enable buffers and the read side's port grant was made
from flops, and at -4.8 ps before the credit check compared early terms
against the late loads. A version with the read side's pass queue room check
registered gave -87.6 ps and was taken back.

The metadata cache misses by far. Its worst paths start at bank C's lookup
input register and run through the tag compare and hit logic to the DRAM
read valid, the walker's release valid and bank M's parked flag, and most of
its endpoints fail (752,132 cells, 2 hours 35 minutes of Yosys at low
priority on the shared machine, 3.3 GB). The lookup needs to be split into
more stages before the cache can run at 600 MHz. No change has been tried on
it yet.

The walker met the clock only after its eviction walk registered the check
and tag versions of every level (it had -48.1 ps on the mask lane request
data) and a failing demand walk formed its log entry a clock after its
decision (-10.6 ps).

The mutant table (`dv/mutants.tsv`) has 30 rows, and `make mutants` runs each
against its test. Rows 17 and 29 are loop bounds that run one pass past the
end of an array, and eqy proves each mutated unit equivalent to the original
(`dv/formal/mutants`), so `make mutants` runs those proofs instead of their
tests. Rows 5 and 6 are waived as equivalent, which uses the two waivers
allowed. The test plan describes how rows are settled. In a `.ci/run` on a
clean clone of the current design, 29 rows had ended when the work stopped:
25 killed, 2 proved (17 and 29) and 2 waived (5 and 6). Row 34 was still
running.

| Rows run | Result | Time per row | Command |
|---|---|---|---|
| Every row but 34 | 25 killed, 2 proved, 2 waived, 0 failed | 32 minutes for the 29 rows, 4 side by side | `make mutants` |
| 17, 29 | 2 proved, 0 failed | about 2 minutes of eqy on one core, after the copy's build check | `MUTANT_IDS=17,29 scripts/mutants.py run build/mutants_proof` |

## Known issues

The list with one line per item is `dv/known_issues.txt`. Tests named there
still run in `make test`, and their failures are reported but do not fail it.

- `a_perf_bypass_lat100`: a read holds its slot for 101 cycles (100 from
  AR to R in the controller model, and the slot is taken again by the AR in
  the clock after the R). 96 slots over 101 cycles give 0.950, and the test
  measures 0.949 lines per clock with 95.05 reads outstanding on average.
  The last cycle could only go with a path from RVALID to ARVALID, which AXI
  forbids. Slots counted from the grant gave 0.94 (102 cycles). While
  metadata reads can happen, data reads are still counted from their grant
  for the 88 that data may hold, so a data stream then gets 88 slots over
  102 cycles (0.863). `d_gcm_perf` measures its bypass read stream at 0.859
  lines per clock.
- Cold GCM streams miss 75 % (reads 15.8 %, writes 35.5 %, mix 23.9 %,
  `d_gcm_perf`). Cold streams wait for metadata fills and for dirty-line
  evictions, which run one eviction walk at a time, and a cold read also
  fetches the MAC lines of lines never written, because it asks for its MAC
  slot together with its counter. Two attempts at the read figure were made.
- Timing: `make synth` of the integrated design does not finish here, so it
  has no whole-design figure (the last is -729 ps in `sme_trk`, on the design
  before integrity mode). Of the units synthesized alone, only `sme_mcache`
  misses, by 1120.5 ps (`make synth_unit UNIT=sme_mcache`), on its first run, with
  no attempt at its paths yet.
- One eviction walk runs at a time.
- The `g_noisy` tests do not settle writes in flight at an overflow from
  their DRAM writes as the other integrity tests do, so a test among them
  that wrote another line of a page right behind an overflowing write could
  fail falsely (found by reading, none does so today).
- `make test` runs the first seed of each integrity test, the campaign's
  included (1,000 of its 20,000 faults), because each builds a 1 GiB region
  (300,000 cycles) and the simulation runs at about 1,500 cycles per second. `make long` runs
  every seed. `make model` (the Murphi models of the metadata protocol) is
  not part of CI either.
- `make pnr`, `make coverage` and `make formal` do not exist yet.

## Using it

```
make lint      # Verilator -Wall and slang on the default and min builds, Verible format check
make elab      # Yosys reads the whole design: no latch, loop, undriven or multiply driven net
make test      # model self-test, unit testbenches, top-level suites (prints their checks, then "N passed, N failed" over tests)
make long      # every seed of the integrity tests, the fault campaign's 20,000 faults included
make mutants   # one-line RTL faults from dv/mutants.tsv, each against its test or its eqy proof, rows side by side
make round     # one AES round stage synthesized and timed at the ASAP7 slow corner
make synth     # whole design synthesized and timed at the ASAP7 slow corner, report in build/synth
make synth_unit UNIT=sme_trk  # one unit synthesized alone and timed flop to flop, report in build/synth_unit
make model     # Murphi model of the metadata protocol (needs the rumur package)
```

`make test` is the test command. It needs Verilator 5, OpenSSL's libcrypto and
its headers (Debian's `libssl-dev`). The tests are self-checking: every
response and the DRAM image are compared against the reference model in
`dv/ref`, which calls OpenSSL for AES-256-XTS and AES-256-GCM.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file; `rtl/sme.f` lists the design, `rtl/chk/sme_chk.f` the bound checkers |
| `dv/` | Testbench (`tb`), reference model (`ref`), top-level tests (`tests`), unit testbenches (`unit`), Murphi models (`murphi`), mutant table and the eqy proofs of its equivalent rows (`formal/mutants`) |
| `doc/` | Interface specification, microarchitecture, design review, metadata protocol, test plan |
| `syn/` | Elaboration check, the round-stage timing run and the whole-design synthesis |
| `include/` | Register header |
