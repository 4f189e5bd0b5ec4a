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
  line land in age order). Each bank looks up one line per pass, with set
  read, compare and decision in separate stages and its tags in RAM rows.
  A counter line miss starts its fetch at once and searches its ancestors
  one level per pass. A tree walker runs eight demand walks and one
  eviction walk under an on-chip top of 64 versions. Metadata tags are checked and written under the internal key.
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
- Checks beside the scoreboard: bound checkers of every unit, a checker of
  trusted metadata (every verified or installed counter line and node equals
  the engine's last DRAM write of it, checked against a trusted parent),
  eleven SymbiYosys proofs (`make formal`) and 30 mutant rows
  (`make mutants`), all run in CI.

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
| GCM sequential 2:1 mix, warm | at least 75 % | 94.5 % | `d_gcm_perf` |
| GCM sequential reads, cold metadata | at least 75 % | 16.0 % (missed) | `d_gcm_perf` |
| GCM sequential writes, cold | at least 75 % | 33.6 % (missed) | `d_gcm_perf` |
| GCM sequential 2:1 mix, cold | at least 75 % | 23.1 % (missed) | `d_gcm_perf` |
| Fault campaign, seeds 1 to 20 (20,000 faults in six classes) | at least 99.99 % of 20,000 detected | 100 % (0 missed) | `e_attack_campaign` (`make long` for all seeds) |
| Region build, 1 GiB (299,584 lines) | | 299,730 cycles | `d_gcm_poison` |
| AES round stage (4 blocks with key step), slow corner, 1667 ps | no negative slack | +241 ps, before placement | `make round` |
| Whole design without `sme_mcache`, slow corner, 1667 ps, design `b42163f` | no negative slack | -348.7 ps (missed), total -32,340.5 ps, before placement | `make synth SYNTH_SKIP=sme_mcache` |
| Every unit of the integrated design, alone and in `sme_top`, slow corner, 1667 ps | no negative slack | see the unit table below | `make synth` |
| Whole design before integrity mode, slow corner, 1667 ps, earlier design | no negative slack | -729 ps in `sme_trk` (missed), before placement | `make synth` (flat flow) |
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

`make synth` builds the design bottom-up. Every unit of `sme_top` is
synthesized alone at full size, several at once, and `sme_top` itself with
the units as black boxes. One OpenSTA run then times the joined netlists at
1667 ps at the slow corner, before placement, with 333 ps outside every
port. `doc/design.rst` (Synthesis) describes the flow, and the report is
`build/synth/report.txt`.

The flow has not yet run whole. The metadata cache was reworked while it
ran (its single-line lookup takes 44 minutes of Yosys alone, against 2 hours
35 minutes before), so the last run left it out
(`make synth SYNTH_SKIP=sme_mcache`), which fails the run by design. It ran
on design `b42163f` (the RTL of `2168c33`) with three Yosys runs at once on
the shared machine and took 52 minutes. Once a netlist of the cache exists,
`make synth SYNTH_PREBUILT=<folder>` joins it, and the report names it as
prebuilt together with its design version.

| Unit | Cells | Area (um²) | Macros | Yosys time | Worst slack alone | Worst slack in `sme_top` |
|---|---|---|---|---|---|---|
| `sme_aes` | 563,043 | 71,642.9 | 0 | 49:01.04 | +61.9 ps | +61.9 ps |
| `sme_trk` | 448,959 | 68,851 (with macros) | 59 | 31:04 (earlier flow) | +117.0 ps, current RTL (earlier flow) | -348.7 ps (missed), RTL of `2168c33` |
| `sme_ghash` | 77,722 | 9,789.0 | 0 | 9:09.12 | +1066.6 ps | +697.7 ps |
| `sme_walk` | 48,131 | 6,778.6 | 0 | 4:16.96 | +166.8 ps | +166.8 ps |
| `sme_rekey` | 110,798 | 15,276.6 | 8 | 6:12.28 | +438.6 ps | -142.4 ps (missed) |
| `sme_keys` | 21,760 | 3,005.4 | 36 | 3:02.44 | +380.2 ps | +380.2 ps |
| `sme_csr` | 11,386 | 1,509.8 | 0 | 2:49.67 | +779.1 ps | +415.4 ps |
| `sme_axi_in` | 12,994 | 2,010.8 | 0 | 2:57.43 | +832.4 ps | +517.7 ps |
| `sme_axi_out` | 9,411 | 1,415.1 | 0 | 2:18.44 | +1100.2 ps | +280.4 ps |
| `sme_xts` | 3,724 | 426.0 | 24 | 1:48.64 | +1231.3 ps | +722.3 ps |
| `sme_mcache_port` | 352 | 32.5 | 0 | 1:51.72 | +1457.5 ps | none |
| `sme_top` wiring | 1 | 0.0 | 0 | 1:38.49 | none | none |
| `sme_mcache` | 286,237 | 40,015.7 | 72 (19,446.6 um²) | 24:05.46 | -523.4 ps (missed), design `5512fe2` | not joined |

All figures in the table are from `make synth SYNTH_SKIP=sme_mcache` on
design `b42163f`, whose RTL is that of `2168c33`, except those of
`sme_mcache`, which are from `make synth_unit UNIT=sme_mcache` on design
`5512fe2` with the bottom-up flow, and the first five figures of `sme_trk`, which are from
`make synth_unit UNIT=sme_trk` on its current RTL with that earlier flow.
On the RTL of `2168c33` the bottom-up flow gave `sme_trk` 447,206 cells and
-75.0 ps alone. The DRAM port's read slots have changed since `2168c33`, and
no unit has been synthesized with the bottom-up flow in its current form. A unit alone has its ports timed flop to flop, with a
flop's drive on every input and no delay budget beyond it. The slack in
`sme_top` is that of the worst endpoint inside the unit in the joined run.

Without the cache, `sme_top` has -348.7 ps worst setup slack and
-32,340.5 ps in total. No path runs combinationally from an input to an
output port. The worst paths cross units. The tracker's overflow ready flop
(`rekey.ovf_ready`) feeds about 26 gates in `sme_trk`, 10 in `sme_rekey` and
the tracker's counter response logic (`meta.ctr_rsp_valid`) again (-348.7
ps), and reaches the rekey unit's queue tail (-142.4 ps). A flop in `sme_keys`
on the run flag (`run.run`) reaches the tracker's pad buffer read address
(-184.1 ps) and the read addresses of its pad, mask and slot macros
(-144.4 ps). Of 185 worst paths into the units, 41 fail.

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

The tracker's miss used to be one endpoint, from the read side's GHASH input
valid to the write side's pad buffer read address. It was -601.7 ps before
every register-file macro got its own address and enable buffers and the
read side's port grant was made from flops, and -4.8 ps before the credit
check compared early terms against the late loads. A version with the read
side's pass queue room check registered gave -87.6 ps, because ABC mapped the
write side's pick and the counter request paths differently, and it was
taken back. With Yosys' generic ABC pass left out before the liberty mapping
(`make synth SYNTH_SKIP=sme_mcache` with the flow of `b42163f`), the unit came out at
-784.9 ps alone, so ABC's mapping of this unit swings by hundreds of
picoseconds with its input, and the pass was kept.

The metadata cache misses by far. Its first run (752,132 cells, 2 hours
35 minutes of Yosys) failed from bank C's lookup, which compared a request's
whole chain against flop tag arrays in one clock. Both banks now look up one
line per pass, with set read, compare and decision in separate stages and the
tags in RAM rows. That run gave 411,610 cells, an area of 70,785 and 44
minutes of Yosys (design `045c13a`, flow before the bottom-up rebuild). Its
worst paths (-1059.8 ps) ended in the MSHR file's pick of seven free MSHRs,
which counted through all 32 in series, and most of its cells were the 512-bit
MSHR and write-back data entries and their read ports.

The pick now ranks the free MSHRs with a prefix count, and the line data is
written and read through AND-OR terms of one-hot selects (`doc/design.rst`,
metadata cache). On design `5512fe2` the unit has 286,237 cells and 72
register file macros, 40,015.7 um² of cells and 19,446.6 um² of macros, and
Yosys takes 24 minutes and 2.0 GB (`make synth_unit UNIT=sme_mcache`). The
worst setup slack is -523.4 ps and the total -2,238,033.5 ps. The aim of
200,000 cells is missed, because the line data
of 32 MSHRs and 8 write-back entries (20,480 bits) stays in flops, with up to
four writers per bit and six 512-bit reads. The walker reads two MSHR lines
and one write-back line in the clock it gives their index, and up to four
MSHR writes land in one clock, so the data cannot move to a 1R1W register
file without a change to the walker's timing.

The run before (design `7e302e0`, 287,479 cells) missed by 619.3 ps, with
-4,099,617.5 ps in total, and most of its failing endpoints were the data bits
of the MSHR file and the write-back buffer behind the bump. The bump's read
used the index that bank C decides late in D, and its 56-bit increment became
a ripple carry. In `5512fe2` the read takes the registered lookup index and
each carry is written as its own AND tree, but ABC folds the trees back into
one chain, so those data bits still fail. The worst paths now run from bank
C's M stage into the write data of its column RAMs (-523.4 ps), through the
forwarding of the last three writes and the 56-bit increment of a node bump
in bank C itself. Decisions in D of both banks fail as well. Every one of
these paths ends in a 56-bit increment or a bank decision, so the next step
is to take the increments out of the clock that uses them.

The walker met the clock only after its eviction walk registered the check
and tag versions of every level (it had -48.1 ps on the mask lane request
data) and a failing demand walk formed its log entry a clock after its
decision (-10.6 ps).

The last flat run of the whole design was made before the integrity units
were wired in: -729 ps in `sme_trk`, 885,172 cells and 113,695 um² of logic
plus 110 register-file macros (20,825 um²), 80 minutes and 3.3 GB of Yosys
(`make synth` at that version). Two flat runs of the integrated design were
stopped after three and a half and four hours.

The mutant table (`dv/mutants.tsv`) has 30 rows, and `make mutants` runs each
against its test. Rows 17 and 29 are loop bounds that run one pass past the
end of an array, and eqy proves each mutated unit equivalent to the original
(`dv/formal/mutants`), so `make mutants` runs those proofs instead of their
tests. Rows 5 and 6 are waived as equivalent, which uses the two waivers
allowed. The test plan describes how rows are settled. Rows 26 and 28 moved
with their jobs when bank C's lookup was rebuilt. In a `.ci/run` on a clean
clone of design `653cd3e`, every row ended: 26 killed, 2 proved (17 and 29)
and 2 waived (5 and 6). That whole run took 42.6 minutes on an idle 8-core
machine, before the integrity tests shared their region builds and the
metadata unit testbench ran ten times deeper. The test plan gives each step's
time and what the two changes cost and saved since.

| Rows run | Result | Time per row | Command |
|---|---|---|---|
| All 30 | 26 killed, 2 proved, 2 waived, 0 failed | 12.4 minutes for the 30 rows, 4 side by side | `make mutants` |
| 17, 29 | 2 proved, 0 failed | about 2 minutes of eqy on one core, after the copy's build check | `MUTANT_IDS=17,29 scripts/mutants.py run build/mutants_proof` |

`make formal` runs eleven SymbiYosys proofs on small units: the
FIFO and the slave port's register slice, the age-bounded grant as the AES
and GHASH units use it, the slave port's burst split, the error log and the
metadata pending table. All eleven pass, in 41 s with two jobs. Each property is
also a concurrent assertion in a bound checker, so the simulations check it
too. The test plan lists the properties, their depths and the deliberate
test bugs that each proof catches.

## Place and route

`make pnr` takes blocks of the engine one at a time through the OpenROAD flow
scripts on ASAP7, from one config (`syn/pnr/config.mk`) and one SDC
(`syn/pnr/constraint.sdc`). The engine as a whole is far beyond what routes on
this machine (about 30,000 cells an hour, and 60,000 cells take about 18 GB),
so `make pnr` lays out reduced sizes: every unit of `sme_top` that stays near
30,000 cells at the min build's sizes (`NUM_KEYS=16`, `NUM_TRK=32`,
`META_KB=16`), and one AES round stage (`sme_aes_round`, round 1, four
blocks) in place of the cipher. It is not part of CI.

Each block's netlist comes from the project's own synthesis scripts, the
unit made the top of `sme_top` with its interfaces flattened to ports as in
`make synth_unit`, or the round stage as in `make round`. The flow takes it as
`SYNTH_NETLIST_FILES`, places it, builds the clock tree, routes it and repairs
setup and hold. `syn/pnr/corners.tcl` then times the final design at the slow
(WC) and fast (BC) corners on parasitics extracted from the routing, and
`syn/pnr/report.py` fails the block on a missing report or figure, negative
setup or hold slack at either corner, an unrouted net, a router DRC violation
or an antenna violation. Register-file macros come in through
`ADDITIONAL_LEFS` and `ADDITIONAL_LIBS`.

| Constraint | Value |
|---|---|
| Clock `clk` | 1667 ps, 20 ps uncertainty |
| Input delay, every input but `clk` (`rst_n` included) | 333.4 ps max, 50.0 ps min |
| Output delay, every output | 333.4 ps max, 0 ps min |
| Input drive, output load | `BUFx2_ASAP7_75t_R`, 3.898 fF |

Because `rst_n` reaches every flop as one unbuffered net until placement,
the floorplan step removes the synthesis buffers (`REMOVE_ABC_BUFFERS`)
instead of repairing timing on that net. Placement buffers it.

### Results

Figures from `make pnr` runs that finished, on two cores of the shared
machine. Cells are standard cells after the flow, clock and hold buffers
included. The flow time runs from floorplan to the final report.

| Block | Size | Cells | Area | Utilisation | WC setup | WC hold | BC setup | BC hold | DRC | Antenna | Flow time | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `sme_csr` | no size parameter | 12,874 | 1,641.3 um² | 43.6 % | +254.6 ps | +59.2 ps | +763.4 ps | +25.3 ps | 0 | 0 | 57 min | pass |
| `sme_mcache_port` | no size parameter | 1,102 | 72.4 um² | 6.8 % | +570.6 ps | +42.5 ps | +787.6 ps | +36.0 ps | 0 | 0 | 10 min | pass |

`sme_mcache_port` is 350 cells after synthesis behind 2,446 port bits, so
its die is sized by the pins on its edge (3 % utilisation asked for). The
same holds less strongly for `sme_xts`, `sme_axi_in` and `sme_axi_out`,
which get 15 % and pins one track apart. The other blocks in the list of
`make pnr` have no finished run yet. Their cell counts come from its
synthesis step (`make pnr PNR_SYNTH_ONLY=1`).

| Block | Cells after synthesis | Run |
|---|---|---|
| `sme_xts` | 3,748 and 24 `fakeregfile_32x46` macros | stopped in macro placement after 11 minutes |
| `sme_axi_out` | 9,444 | not finished |
| `sme_axi_in` | 12,243 | not run |
| `sme_aes_round` | 30,668 | not run |

### Blocks not laid out here

The units below are not laid out by `make pnr`. The cell counts are from
the synthesis step of `make pnr PNR_SYNTH_ONLY=1 PNR_UNITS=<unit>` at the min
build's sizes, and the slack is the full-size figure of the unit table above
(`make synth_unit UNIT=<unit>`).

| Unit | Cells at min sizes | Worst setup slack alone, full size |
|---|---|---|
| `sme_trk` | 286,217 | -3.6 ps (missed) |
| `sme_rekey` | 114,108 | +455.6 ps |
| `sme_keys` | 104,111 | +419.6 ps |
| `sme_ghash` | 77,711 | +1065.8 ps |
| `sme_walk` | 48,184 | +235.7 ps |
| `sme_aes` | not synthesized alone at min sizes, 555,711 cells in the last whole-design `make synth` | +54.6 ps |
| `sme_mcache` | not synthesized at 16 KiB, 752,132 cells at 64 KiB (`make synth_unit UNIT=sme_mcache`) | -1120.5 ps (missed) |

When `sme_walk` is made the top, Yosys warns of conflicting drivers on the
walk interface bits that both of its walkers connect to (`walk_done`,
`rd0_idx`, `mshr_verify` and more), so its count may not match the unit as
it sits in `sme_top`.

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
- Cold GCM streams miss 75 % (reads 16.0 %, writes 33.6 %, mix 23.1 %,
  `d_gcm_perf`). Cold streams wait for metadata fills and for dirty-line
  evictions, which run one eviction walk at a time, and a cold read also
  fetches the MAC lines of lines never written, because it asks for its MAC
  slot together with its counter. Two attempts at the read figure were made.
- Timing: `make synth` has not yet run whole, because the metadata cache was
  being reworked while it ran. Without it, `sme_top` has -348.7 ps worst and
  -32,340.5 ps total setup slack, on paths that cross units
  (`make synth SYNTH_SKIP=sme_mcache`, RTL of `2168c33`). `sme_mcache` alone
  misses by 523.4 ps with 286,237 cells (`make synth_unit UNIT=sme_mcache`,
  design `5512fe2`), against an aim of 200,000 cells, on bank C's M stage and
  on the decisions of both banks.
  `sme_trk` alone meets the clock with +117.0 ps on its current RTL, with the
  flow before the bottom-up rebuild.
- One eviction walk runs at a time.
- `make test` runs the first seed of each integrity test, the campaign's
  included (1,000 of its 20,000 faults), because each builds a 1 GiB region
  (300,000 cycles) and the simulation runs at about 1,500 cycles per second. `make long` runs
  every seed. `make model` (the Murphi models of the metadata protocol) is
  not part of CI either.
- `make pnr` has run to the end on `sme_csr` and `sme_mcache_port` only.
  The run of `sme_xts` was stopped in macro placement after 11 minutes on
  the loaded machine, and `sme_axi_out`, `sme_axi_in` and the AES round stage
  have no finished run. `sme_trk`, `sme_keys`, `sme_rekey`, `sme_walk`,
  `sme_ghash`, `sme_aes` and `sme_mcache` are too large to lay out here.
- `make gls` checks one unit (`sme_csr`) and not the whole synthesized
  design, which does not finish synthesis here.
- `make coverage` has not run to the end. Its partial figures (the unit
  testbenches and 98 of the default build's 173 runs) and their shortfalls
  are in the test plan, and it is not part of CI, because its build costs
  two to four times the CPU time of a plain run.
- `e_evict_dirty_at_lookup` passes, but no run has reached counterexample 8
  of the metadata protocol model at the ports.
- `sme_grant` keeps its wait bound only while its age limit is at least its
  requester count less one. Both instances meet that, and its checker stops
  elaboration for any that does not.

## Using it

```
make lint      # Verilator -Wall and slang on the default and min builds, Verible format check
make elab      # Yosys reads the whole design: no latch, loop, undriven or multiply driven net
make test      # model self-test, unit testbenches, top-level suites (prints their checks, then "N passed, N failed" over tests)
make coverage  # make test with coverage counters, then line, branch and toggle figures per unit and the functional bins
make long      # every seed of the integrity tests, the fault campaign's 20,000 faults included
make mutants   # one-line RTL faults from dv/mutants.tsv, each against its test or its eqy proof, rows side by side
make formal    # SymbiYosys proofs of FIFOs, grant, slave port split, error log and pending table, JOBS side by side
make round     # one AES round stage synthesized and timed at the ASAP7 slow corner
make synth     # every unit synthesized alone, then the joined design timed at the ASAP7 slow corner, report in build/synth
make synth_unit UNIT=sme_trk  # named units synthesized alone and timed flop to flop, report in build/synth_unit
make pnr       # layout of the reduced sizes, one block at a time, reports in build/pnr (not in CI)
make gls       # the routed sme_csr netlist against its RTL in Icarus, from unknown flop state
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
| `dv/` | Testbench (`tb`), reference model (`ref`), top-level tests (`tests`), unit testbenches (`unit`), the gate-level check (`gls`), Murphi models (`murphi`), mutant table and the eqy proofs of its equivalent rows (`formal/mutants`), SymbiYosys proofs (`formal/proofs`), the planted walk bug of the trusted metadata checker (`planted`) |
| `doc/` | Interface specification, microarchitecture, design review, metadata protocol, test plan |
| `syn/` | Elaboration check, the round-stage timing run, the whole-design synthesis and the layout of the reduced sizes (`pnr`) |
| `include/` | Register header |
