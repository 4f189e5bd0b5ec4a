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
  line land in age order). Requests that meet a fill wait in lists indexed
  by tracker entry and are answered from the fill's copy, one per clock, on
  a second answer channel, so the request port never closes for lack of
  room. Each bank looks up one line per pass, with set
  read, compare and decision in separate stages and its tags in RAM rows.
  A counter line miss starts its fetch at once and searches its ancestors
  one level per pass. A tree walker runs four demand walks and four
  eviction walks (one per bank C write-back entry) under an on-chip top of
  64 versions, and eviction walks that meet on an off-chip ancestor join.
  A join is taken from the holder's claim of a level through its fetch and
  check, kept in a join mask and applied to the checked copy, and a refused
  join waits in the walker until the holder no longer holds the line.
  Metadata tags are checked and written under the internal key.
- Counter-line prefetch in bank C: a stream of pages marks itself in a
  four-entry page table, and the counter lines of the next two pages are
  looked up by passes of their own, fetched and checked like a demand miss
  when an MSHR chain and a walk slot are to spare, and dropped otherwise. A
  failed prefetch that no request waited for leaves no log entry.
- One log entry per failed metadata fetch: a failed MSHR is held until the
  requests on the retry list have met it, and a poisoned MAC fill goes on
  merging MAC writes while held.
- Page re-encryption on minor overflow: the page's requests that have not
  taken a counter are held, every other line is checked and re-encrypted
  under major + 1 with the key ID in its slot, failed lines are rewritten as
  zeros with a zero tag and logged, and the overflowing write then takes
  minor 0. `make test` runs it at the top level in seed 1 of every
  `f_rekey_*` test and of `d_gcm_hammer`, `g_noisy_hammer`, `g_stat_rekey`
  and `r_reenc_owners`, and all of them pass. The other seeds of the
  `f_rekey_*` tests run in `make long`.
- Region build through `SME_REGION_CTRL.BUILD`: every counter line and tree
  node written with its tag, one line per clock, after the cache has been
  drained and dropped.
- Line tracker with 128 entries: same-line ordering, per-ID response order,
  posted writes, controller poison and errors turned into SLVERR with poison.
  A DRAM write error that comes back before its burst's B makes that B
  SLVERR (the interface specification gives the window).
  Four 1R1W line buffers (write data, pads and tweaks, parked ciphertext and
  read returns), so no line takes one buffer port twice.
  Every failed line ends in the error log or in its lost count.
- Key table with 128 key IDs behind a write-only key port, drain-gated
  commits and zeroize under traffic, key expansion and GHASH powers.
- APB4 registers: region bounds and their checks, region build, lockdown,
  a 16-entry error log with three sources and a class of its own for an
  error response to a metadata write, the interrupt and 28 statistics
  counters (three of them for prefetch). The C header is
  `include/sme_regs.h`.
- Two shipped builds, the default and `min` (16 key IDs, 32 tracker entries,
  16 KiB metadata cache), both linted and run by `make test`.
- RAMs over 4,096 bits are built from the platform's register-file macros,
  and the RAM wrapper keeps the last read data in a register of its own, so
  read data holds between reads as in the behavioural array. A third test
  build, `macro` (`dv/tb/run_tests.sh --config macro`), runs the default
  sizes on that branch with our own models of the ASAP7 macros, which drive
  wrong data after a clock without a read. `make lint` lints it, and `make
  test` runs seven tests with back-pressure on it and the `sme_trk_lineq` unit
  testbench on both wrapper branches.
- Checks beside the scoreboard: bound checkers of every unit, a checker of
  trusted metadata (every verified or installed counter line and node equals
  the engine's last DRAM write of it, checked against a trusted parent),
  eleven SymbiYosys proofs (`make formal`) and 46 mutant rows, 44 of them
  active (`make mutants`), all run in CI.

Top-level integrity tests use 1 GiB regions. 16 GiB regions run in the
metadata unit testbench, which `make test` runs, and in `make long`
(`g_size_region`, on the default and the min build), which has not been run
on the current design (`meta_evict_walks` in `dv/known_issues.txt`).

## Status

This is not a release. A release must also pass `make pnr` and meet the
clock in `make synth`, and the block does neither. Every unit of the
features above is in RTL, with both shipped builds, the reference model and
the testbench, and `.ci/run` makes its checks on a clean clone (lint,
elaboration, `make test`, `make formal` and `make mutants`). The tables
below give every measured figure with the make target that measured it.
These targets are missed, and the known issues give the breakdown that
limits each one:

| Target | Required | Best figure | Measured by |
|---|---|---|---|
| Bypass read stream, 100 cycles latency | 1 line per clock | 0.949 | `a_perf_bypass_lat100` |
| GCM sequential 4 KiB streams, cold metadata, lowest placement found | at least 75 % of bypass | reads 63.92 %, writes 69.19 %, 2:1 mix 63.28 % | `d_gcm_perf_placed:1` (reads), `d_gcm_perf` (writes, mix) |
| Fault campaign, 20,000 faults | at least 99.99 % detected | seeds 1 to 13 on the current design: 13,000 of 13,000 detected; seeds 14 to 20 not run on it | `e_attack_campaign` (`make test` seed 1, `make long` all) |
| Whole design at 1667 ps, slow corner | no negative slack | -228.6 ps worst, -550,473.5 ps total, on design `1324937` (-556.5 ps and -6,403,112 ps on `2a0b1ce`) | `make synth` |
| `sme_mcache` alone at 64 KiB | no negative slack, at most 200,000 cells | -151.9 ps, 377,230 cells on design `b03703d`; two later timing changes not synthesized | `make synth_unit UNIT=sme_mcache` |
| Unit outputs from a flop | every output, exemptions in the design document | 207 ports on six units: `sme_trk` 47, `sme_rekey` 41, `sme_mcache` 39, `sme_walk` 37, `sme_axi_out` 26 and `sme_aes` 17 | `make synth` (design `1324937`; `sme_walk` and `sme_axi_out` on `2a0b1ce`) |
| AES round stage layout, slow corner | no negative slack | the old single round stage block routed clean on design `2a0b1ce` (+27.7 ps); the 28 round stage blocks that replace it not laid out | `make pnr PNR_UNITS=sme_aes_data_round_1` |
| Every block of `make pnr` | routed clean, at most 40,000 cells | `sme_csr` and `sme_axi_out` pass on unchanged RTL; `sme_axi_in`, `sme_mcache_port` and `sme_xts` passed before their outputs were registered and have not been laid out since (`sme_xts` stopped in detailed routing for memory); the blocks of the seven larger units not laid out; `sme_rekey_page` 107,752 cells over 40,000, and by estimate the MSHRs and the eviction walkers likely too | `make pnr` |
| CI time on a clean clone, 8 cores | about half an hour | about 85 minutes estimated (`make test` 61.2 minutes on `f28a58c` and `make mutants` 23.2 minutes, both on a shared machine); the last CI run on record, of `60ddd28`, failed after 85 minutes | `.ci/run` |
| Coverage in CI | `make coverage` in CI | not run in CI, 99 minutes alone | `make coverage` |

## Measured results

Against the testbench's controller model, default build (128 key IDs, 128
entries, 64 KiB metadata cache, 1 GiB region). Unless a row names another
command, the figures are printed by `make test` as `MEASURE` lines of the
named test on the current design.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Bypass read stream, 60 cycles latency | 1 line per clock | 1.00 | `a_perf_bypass_lat60` |
| Bypass read stream, 100 cycles latency | 1 line per clock | 0.949 (missed), 96 slots over 101 cycles per read | `a_perf_bypass_lat100` |
| Bypass write stream, 60 and 100 cycles | 1 line per clock | 1.00 | `a_perf_bypass_lat60`, `_lat100` |
| XTS random 2:1 read:write mix, % of bypass, latency 60 | at least 95 % | 97.32 % | `a_perf_xts_mix_lat60` |
| Same, random latency 60 to 100 with reordering | at least 95 % | 96.18 % | `a_perf_xts_mix_lat60_100` |
| XTS read latency over bypass | at most 18 cycles | 18 | `a_perf_xts_latency` |
| GCM read latency over bypass, metadata hit, latency 100 | at most 8 cycles | 6 | `d_gcm_perf` |
| GCM sequential 4 KiB reads, warm metadata, latency 100 | at least 75 % of bypass | 91.6 % | `d_gcm_perf` |
| GCM sequential 4 KiB writes, warm | at least 75 % | 100 % | `d_gcm_perf` |
| GCM sequential 2:1 mix, warm | at least 75 % | 94.72 % | `d_gcm_perf` |
| GCM sequential reads, cold metadata, lowest placement found | at least 75 % | 63.92 % (missed) | `d_gcm_perf_placed:1` |
| GCM sequential writes, cold, lowest placement found | at least 75 % | 69.19 % (missed) | `d_gcm_perf` |
| GCM sequential 2:1 mix, cold, lowest placement found | at least 75 % | 63.28 % (missed) | `d_gcm_perf` |
| GCM cold reads, writes and mix at the placement of `d_gcm_perf` | at least 75 % | 65.08 %, 69.19 %, 63.28 % (missed) | `d_gcm_perf` |
| GCM cold reads, writes and mix at rows 1 to 3 of `d_gcm_perf_placed` | at least 75 % | 63.92 %, 72.47 %, 63.63 % (missed) | `d_gcm_perf_placed:1` to `:3` |
| Fault campaign, seeds 1 to 20 (20,000 faults in six classes) | at least 99.99 % of 20,000 detected | 100 % of the 13,000 faults of seeds 1 to 13; seeds 14 to 20 not run on the current design | `e_attack_campaign` (`dv/tb/run_tests.sh e_attack_campaign:<seed>`; `make test` seed 1, `make long` all seeds) |
| Region build, 1 GiB (299,584 lines) | | 299,730 cycles | `d_gcm_poison` |
| AES round stage (4 blocks with key step), slow corner, 1667 ps, design `76b464d` (one select) | no negative slack | +241 ps, before placement | `make round` |
| Every unit alone from scratch, slow corner, 1667 ps, design `1324937` | no negative slack | `sme_mcache` -228.6 ps (missed), every other unit met (lowest `sme_trk` +90.0 ps) | `make synth SYNTH_JOBS=3` |
| Joined without `sme_mcache`, design `5f368b5` | no negative slack | +61.9 ps | `make synth SYNTH_SKIP=sme_mcache SYNTH_PREBUILT=<folder>` |
| Every unit of the integrated design, alone and in `sme_top`, slow corner, 1667 ps | no negative slack | see the unit table below | `make synth` |
| Re-encryption: hammer stream of writes to one line against a sequential write stream, latency 100 | none given | 0.0171 against 0.600 lines per clock (2.85 %), 594.3 cycles of B gap at each overflow against a median of 50 | `f_rekey_perf` |

Bypass, for the GCM figures, is the same stream under a bypass key ID while
no key ID is in GCM mode: 0.949, 1.000 and 0.968 lines per clock for reads,
writes and the mix (0.9725 for a mix that writes another third of its
pages). While a key ID is in GCM mode, data reads leave 8 of the 96 read
slots to metadata, the bypass read stream runs at 0.859 and the mix at
0.932, and the tests print every GCM figure against those rates as well
(`gcm_<kind>_<phase>_percent_of_bypass_gcm_on_lat100`). The GCM figures are
from `dv/tb/run_tests.sh d_gcm_perf:1 d_gcm_perf_placed:1
d_gcm_perf_placed:2 d_gcm_perf_placed:3` on the default build, and a run
gives exactly the same figures each time.

The cold figures depend on where the stream and its sweep lie and on the
traffic before the sweep, which the method in the interface specification
leaves free. The same cold read stream (pages 1000 to 1031, sweep at page
100000) gives 0.6594 lines per clock in `d_gcm_perf`, where it runs first,
and 0.5785 in `d_gcm_perf_placed:1`, after one write stream elsewhere in the
region. Between the two, the DRAM reads per page move little (1.03 and 1.00
counter lines, 0.31 and 0.53 nodes, 8 MAC lines), while the counter
lookups handed back for lack of a demand walk slot rise from 1.5 to 4.1 per
page and the counter wait from 121 to 133 clocks. Once a page misses its
counter prefetch, its demand walk holds a walk slot for about 200 clocks,
the next prefetches are dropped for lack of a slot, and where such a run of
misses falls in the measured middle half of the stream sets the figure. In
the cold mix nearly every page is a demand miss, and its worst cases add
entries held for response order.
`d_gcm_perf_placed` holds twelve placements, each with the streams that ran
before it: the first three are the lowest cold read, write and mix figures
found, and `make test` runs them, while `make long` runs all twelve. On
design `2a0b1ce`, before the units' outputs were registered, the twelve gave
reads of 60.96 % to 62.62 %, writes of 67.55 % to 68.09 % and mixes of
58.18 % to 61.15 % (`dv/tb/run_tests.sh d_gcm_perf_placed:<n>`). On the
current design rows 1 to 3 give 63.92 %, 72.47 % and 63.63 %, and the other
nine have not been run. They are the lowest found in a search of
placements and histories, not a bound that holds for every placement, and a
different history may give less.

The min build (32 tracker entries, 16 KiB cache) gives 90.27 %, 56.14 % and
68.21 % cold and 90.36 %, 64 % and 77.27 % warm for reads, writes and the
mix, against its own bypass streams of 0.2745, 1.000 and 0.4121 lines per
clock, which its 32 entries hold, with a metadata hit adding 4 cycles
(`dv/tb/run_tests.sh --config min d_gcm_perf:1`). The targets apply to the
default build.

`d_gcm_perf` prints a breakdown of every phase (bank passes per page by kind,
hand-backs by cause, entries waiting on DRAM, a counter, a slot and response
order), and the test plan's "Cold stream breakdown" gives it.

The fault campaign detected every one of the 13,000 faults of seeds 1 to
13 on the current design (`dv/tb/run_tests.sh e_attack_campaign:<seed>`, the
script and options behind `make long`), with no fault missed. Seeds 14 to 20
have not been run on it. `make test` runs seed 1, and `make long` every
seed.

### Timing

`make synth` builds the design bottom-up. Every unit of `sme_top` is
synthesized alone at full size, several at once, and `sme_top` itself with
the units as black boxes. One OpenSTA run then times the joined netlists at
1667 ps at the slow corner, before placement, with 333 ps outside every
port. `doc/design.rst` (Synthesis) describes the flow, and the report is
`build/synth/report.txt`. `SYNTH_PREBUILT=<folder>` takes unit netlists
built earlier, and the report names each with its design version.

The whole design misses the clock. The last `make synth` from scratch
(`SYNTH_JOBS=3`, design `1324937`) built every unit alone and joined them
on a machine shared with a CI run. Joined, it gave -228.6 ps worst and
-550,473.5 ps total setup slack over 2,056,398 cells, with the worst path
inside `sme_mcache` and -43.6 ps on paths from `sme_mcache`'s outputs into
the walker, against -556.5 ps and -6,403,112 ps on design `2a0b1ce`. No path
runs combinationally from an input to an output port. Its unit figures are
below, but for
`sme_walk` and `sme_axi_out`, whose registered outputs were taken back after
that run (see below and the known issues), and whose rows are from `make
synth` on design `2a0b1ce`, the same RTL as now. Six units still have outputs
that do not leave from a flop, and
`sme_mcache` misses the clock alone, so `make synth` fails. Since that run, `sme_mcache` has
had two more timing changes (a bump lands in its write-back entry a clock
after bank C's decision, and bank M compares its line with the lines its
previous decision took while the line is still in L) and a narrower
byte-flag register, none of them synthesized yet.

| Unit | Cells | Yosys time | Worst slack alone | Ports not from a flop, not exempt |
|---|---|---|---|---|
| `sme_aes` | 559,676 | 26:57 | +153.1 ps | 17: the request readies of its clients and both key read address channels |
| `sme_trk` | 515,516 | 24:55 | +90.0 ps | 47: the DRAM write channel, the R channel, the requests to the GCM, GHASH, mask and XTS units, and `keyctl.trk_busy` |
| `sme_mcache` | 378,512 | 24:31 | -228.6 ps (missed) | 39: the DRAM channels, the walker's reads, events and flags, the request readies and the statistics |
| `sme_walk` | 280,407 | 10:25 | +9.3 ps | 37: the AES, DRAM and log requests, and the walk interface's bumps, installs, releases, MSHR reads and flags |
| `sme_rekey` | 115,276 | 7:13 | +479.2 ps | 41: the AES, GHASH, DRAM, log, metadata and tracker channels |
| `sme_ghash` | 83,396 | 7:55 | +1136.0 ps | none |
| `sme_keys` | 31,790 | 17:59 | +362.3 ps | none (the two key read ports are exempt) |
| `sme_xts` | 25,632 | 3:29 | +1194.0 ps | none |
| `sme_axi_out` | 9,402 | 1:02 | +1097.3 ps | 26: the AR, AW and W channels to the controller, and the ready and valid of each client |
| `sme_axi_in` | 13,084 | 13:34 | +829.7 ps | none |
| `sme_csr` | 11,702 | 17:02 | +763.3 ps | none |
| `sme_mcache_port` | 3,779 | 1:23 | +1303.4 ps | none |

A unit alone has its ports timed flop to flop, with a flop's drive on every
input and no delay budget beyond it. The Yosys times are wall times with
three runs at once, beside a CI run. `sme_mcache`'s worst paths in that run
start at its `b_look` register and end in the MSHR pick of bank M's answer
engine (-228.6 ps). Alone on design
`b03703d`, with the registered MSHR room and the MSHR bump landing, it gave
-151.9 ps (`make synth_unit UNIT=sme_mcache`), with its worst paths from
bank M's D-stage line register through a line compare into bank M's
decision, which the compare in L now takes out of that clock.

Each unit's timing run lists every output bit that does not leave from one
of the unit's flops (design document, Outputs not from a flop), and
`make synth` and `make synth_unit` fail on any such port that the design
document does not exempt. The key read ports of `sme_keys` are exempt,
because a flop there would add a clock to every AES operation. Registering
the outputs of `sme_xts`, `sme_ghash` and the H-power read of `sme_keys`
took the XTS read to 18 cycles over bypass, the limit, and a GCM read with
a metadata hit to 6. The ports that are still open are listed in the known
issues with what stands in their way. The metadata read share of
`sme_axi_out` follows `cfg.meta_reads` a clock late, which is safe because
a data read granted in that clock is the same as one granted just before
the flag rises.

`sme_walk`'s walkers have flat ports, and `sme_walk` drives every output of
the walk interface once. Every version increment of the walker is split
over two registered stages (low half with its carry, then the high half), a
join's bump lands in the holder's line one clock later, and the chain lines
are registered per level at the walk's start. With four eviction walks it
meets the clock alone with +9.3 ps and 280,407 cells (`make synth`, design
`2a0b1ce`). A version whose requests, events, log entries and MSHR read
indexes all left from registers met the clock alone with +179.7 ps and
297,412 cells in the run on `1324937`, but it failed the walker checker's
`a_refused_waits` in the metadata unit testbench's default run (16 GiB,
seed 4): a walk refused after its holder had asked the level's tag could be
sent to bank C again from the output register while the holder still had
it. It was taken back, so the walker's outputs are as before.

In the tracker, the write side's pick works out both outcomes of the pad
buffer grant (`sme_trk_pick_dual`), and the overflow queue has an output
register in front of `sme_rekey`, so no path runs from the tracker through
the rekey unit and back. The write queue keeps each line's entry index in
flops beside its RAM, off the path through the DRAM port's W grant. ABC's
mapping of the tracker moves by tens of picoseconds between runs.

The metadata cache misses by far, in cells and in time. Its latest figure
alone is -151.9 ps with 377,230 cells (`make synth_unit UNIT=sme_mcache`,
design `b03703d`, 39:39 of Yosys), against no negative slack, 200,000 cells
and 30 minutes of Yosys, and it gave -228.6 ps in the run from scratch
above (design `1324937`). Bank C and bank M look up one line per pass, with set read, compare
and decision in separate stages and the tags in RAM rows, and the lists'
answers leave both banks from registers. The MSHR room of both banks is a
register, and a bump lands in its MSHR or write-back copy a clock after bank
C's decision, from an increment whose byte carries come from a register. The
worst paths in that run start at bank M's D-stage line register and run
through a line compare into bank M's decision. The write-back bump landing,
and bank M's compare with the lines of its previous decision moved from D
into L, came after the run and have not been synthesized.

The 20,480 bits of MSHR and write-back line data stay in flops, which is
most of the excess in cells. A line has five writers (the DRAM fill, bank M's
move, the MAC slot write, the node bump and the minor write), and three of
them write a field while up to four land on different MSHRs in one clock.
The RAM wrapper has no write mask and one write port, so register files would need
one array per writer with a table of which holds the live copy, or every
field write turned into a read-modify-write with forwarding. Bank C's
install read, both answer engines and bank M's read already take their data
a clock after the index, but the walker's two MSHR reads, its write-back
read and its two bump reads would have to give their index a clock earlier.

The mutant table (`dv/mutants.tsv`) has 46 rows, and `make mutants` runs
each active row against its test or its proof. Rows 37 to 42 were drawn
across the units and from the wait-list table. Rows 17 and 29 are loop
bounds that run one pass past the end of an array, and eqy proves each
mutated unit equivalent to the original (`dv/formal/mutants`), so `make
mutants` runs those proofs instead of their tests. Rows 5 and 6 are waived
as equivalent, which uses the two waivers allowed. Rows 35 and 36 break two
of the eviction walks' join rules. Rows 43 to 50 are deliberate test bugs
that undo the fixes of the design review's faults E1 to E5, P1, P3 and P4
on one line each, and run on the metadata unit testbench. Rows 48 (P1) and
49 (P3) survive their tests, the top-level ones included, so they are
inactive and listed as known issues. Row 3 (the slave port's B ready) is
killed by its first test, `a_bypass_shapes`, because the slave port's
checker requires the response readies to stay low until the engine runs
(`MUTANT_IDS=3 scripts/mutants.py run build/mutants`, 1.9 minutes). No test
shows that a B lost behind a full B path would be caught. The test plan
describes how rows are settled.

CI runs lint, elaboration and the proofs beside `make test`, and then the
mutants, one row a core. A mutant row's test list stops at its first
failing test, each test has the row's hour of wall time, and rows that build
a region run first. Each row's copy is elaborated by slang before its
build. `.ci/run` ends with a summary of each step and every failing line.

On a clean clone of `f28a58c` with an empty HOME, on the 8-core machine
with other simulations on about four of its cores, lint, elaboration and
`make formal` (11 proofs) passed and `make test` passed in 61.2 minutes
(382 passed and 0 failed, with `d_gcm_perf`, `d_gcm_perf_placed` seeds 1 to 3
and `a_perf_bypass_lat100` failing on their listed figures alone, and
57,153,075 unit and self-test checks passed). Its top-level runs took 208
CPU minutes and `e_attack_campaign` seed 1 took 830 CPU seconds. The next
commit put back the testbench's earlier compiler options, because with
Verilator's DFG passes on a mutant's build found almost nothing in the
compiler cache, and `make test` has not been run whole with them since.
`make mutants` on the current design, from a compiler cache of an earlier
run of the suite, gave 40 killed, 2 proved, 2 waived, 0 failed in 23.2 minutes of wall time and 132.6 CPU
minutes on the same shared machine, so the whole `.ci/run` is estimated at
about 85 minutes there, against the half hour it aims at. The last CI run on
record (design `60ddd28`) failed in the mutants step after 85 minutes, with
one row failed; its output did not name the row, which is why the summary
now comes last.

| Rows run | Result | Time per row | Command |
|---|---|---|---|
| All 44 active (current design, one row a core) | 40 killed, 2 proved, 2 waived, 0 failed | 23.2 minutes of wall time, 132.6 CPU minutes | `make mutants` |
| 48, 49 with top-level tests (copy of the table) | 2 survived | 9.0 and 10.5 minutes | `MUTANT_IDS=48,49 scripts/mutants.py run build/mutants` |
| 17, 29 | 2 proved, 0 failed | about 2 minutes of eqy on one core, after the copy's build check | `MUTANT_IDS=17,29 scripts/mutants.py run build/mutants_proof` |

`make formal` runs eleven SymbiYosys proofs on small units: the
FIFO and the slave port's register slice, the age-bounded grant as the AES
and GHASH units use it, the slave port's burst split, the error log, the
metadata banks' wait-list table (4 entries and 3 lists: no entry on two
lists, nothing lost or duplicated, append order kept), and the rekey
page's split increment of the major against a plain 58-bit increment. All
eleven pass unbounded on the current design, by abc pdr or by k-induction
with k from 4 to 16, and each took under 32 s of wall time on a loaded
machine. Each property is also a concurrent assertion in a bound checker,
so the simulations check it too. The test plan lists the properties, their depths and the deliberate
test bugs that each proof catches.

## Place and route

`make pnr` takes the engine through the OpenROAD flow scripts on ASAP7 in
blocks, at the min build's sizes (`NUM_KEYS=16`, `NUM_TRK=32`, `META_KB=16`),
from one config (`syn/pnr/config.mk`) and one SDC (`syn/pnr/constraint.sdc`).
The engine as a whole is far beyond what routes on this machine, and so are
most of its units, so every unit of `sme_top` is split into blocks of at most
40,000 cells after synthesis. It is not part of CI.

`syn/pnr/blocks.txt` lists the blocks, one a line, in the order they start.
A block is a unit of `sme_top`, an instance inside a unit, or either of these
with some instances cut out. The pins of a cut instance become ports of the
block, so each piece of logic of a unit is in exactly one block, its glue
logic included. For example `sme_trk_rdp` is the tracker's read path with
its two FIFOs and its GCM delay RAM cut out, and each of those three is a
block of its own. Every port of every block gets the same port budgets, so a
path that crosses from one block to another is timed in each block up to
its port, not as a whole.

| Unit | Blocks |
|---|---|
| `sme_trk` | its glue (queues, picks, the B queue and the log), the entry table, the hold list, the page write table, both link lists, the read and write paths, the GCM engine, and the FIFOs, RAMs and line queues cut out of those three (19 blocks) |
| `sme_keys` | its glue (the expander, GF multiplier, H-power RAM and the two read ports), and each of the six key RAMs of the two read ports |
| `sme_rekey` | its glue with the writer, and the page engine |
| `sme_ghash` | three blocks of the glue with two of the six multipliers each, so the glue is laid out three times |
| `sme_walk` | its glue, the demand walker, the walk top and each of the four eviction walkers |
| `sme_mcache` | its glue (with the DRAM port and bank C's lookup, decision, search and prefetch), the MSHRs, the write-back buffer, bank M and its answer engine, wait lists and tags, and bank C's answer engine, wait lists and data |
| `sme_aes` | its glue (both schedulers and the lanes' key load), and each of the 14 round stages of the data lanes and of the mask lane |
| `sme_csr`, `sme_mcache_port`, `sme_xts`, `sme_axi_out`, `sme_axi_in` | the unit whole |

Each block's netlist comes from the project's own synthesis scripts, with the
unit's interfaces flattened to ports as in `make synth_unit`. The flow takes
it as `SYNTH_NETLIST_FILES`, places it, builds the clock tree, routes it and
repairs setup and hold. `syn/pnr/corners.tcl` then times the final design at
the slow (WC) and fast (BC) corners on parasitics extracted from the routing,
and `syn/pnr/report.py` fails the block on a missing report or figure,
negative setup or hold slack at either corner, an unrouted net, a router DRC
violation or an antenna violation. A block with more than 40,000 cells after
synthesis fails before the flow. `make pnr` fails if any block fails, and
prints one line for each at the end.

Blocks run side by side, `PNR_JOBS` at once with two cores each
(`NUM_CORES`). By default `PNR_JOBS` is the machine's memory over 10 GB,
at most its cores over `NUM_CORES`, which gives two on this machine.
`PNR_UNITS` picks blocks by name, for example
`make pnr PNR_UNITS="sme_xts sme_trk_ent"`, and `PNR_SYNTH_ONLY=1` stops every
block after synthesis, for its cell count. Each block's log is
`build/pnr/<block>.out`.

| Constraint | Value |
|---|---|
| Clock `clk` | 1667 ps, 20 ps uncertainty |
| Input delay, every input but `clk` (`rst_n` included) | 333.4 ps max, 50.0 ps min, from the clock at a register of the block |
| Input delay of a round stage block (`sme_aes_data_round_1` and the like), every input but `clk` and `rst_n` | 99 ps max (a flop's 59 ps clock-to-output delay and 40 ps of wire), 27 ps min, driven by `DFFHQNx1_ASAP7_75t_R` |
| Output delay, every output | 333.4 ps max, 0 ps min, from the clock at a register of the block |
| Input drive, output load | `BUFx2_ASAP7_75t_R`, 3.898 fF |

Port delays count from the clock as it reaches a register of the block
(`-reference_pin`), because the neighbouring units sit on the same clock tree
and launch their data one insertion delay after the root edge. Counted from
the ideal root edge instead, every port path fails hold by about the clock
insertion delay, more than hold repair can mend within the flow's buffer
limit.

Because `rst_n` reaches every flop as one unbuffered net until placement,
the floorplan step removes the synthesis buffers (`REMOVE_ABC_BUFFERS`)
instead of repairing timing on that net. Placement buffers it.

The register-file macros are placed by `syn/pnr/macros.tcl` in one array at
the middle of the die, with a 12 um channel on the pin side of each column.
Left to the macro placer, the 24 macros of `sme_xts` went to the die edges,
far from each other, and at the fast corner their clock arrived about 50 ps
after that of the flops. With the 50 ps hold time of a macro's write pins
and the 20 ps uncertainty, every write data pin then failed hold by up to
59 ps. In the array they still need hold buffers, about 3,500 for the 1,104
write data pins of `sme_xts`, which is more than the 20 % of the instance
count that hold repair adds by default. `syn/pnr/hold.tcl` lets it add up to
60 % at clock tree synthesis and global routing. Before these two settings
the `sme_xts` layout stopped at clock tree synthesis with the buffer limit
reached.

A block with more than 2,000 port bits is limited by the pin positions on
its die edge, so `run.sh` counts the port bits of its netlist and
`config.mk` gives such a block 15 % utilisation and pins one track apart,
against 40 % for the others. `sme_xts`, `sme_axi_in`, `sme_axi_out`,
`sme_mcache_port` and glue blocks such as `sme_keys_glue` (5,084 port bits)
are among them.

### Results

Figures from `make pnr` runs that finished, on two cores of a machine shared
with other runs, so the flow times are long by an unknown amount. Cells are
standard cells after the flow, clock and hold buffers included. The flow
time runs from floorplan to the final report. The design column gives the
commit whose RTL was laid out, and the flow column the commit of the flow
settings where they differ from the design.

| Block | Design | Cells | Area | Utilisation | WC setup | WC hold | BC setup | BC hold | DRC | Antenna | Flow time | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| `sme_csr` | `aefb75b` | 12,026 | 1,642.2 um² | 41.4 % | +242.1 ps | +43.4 ps | +818.2 ps | +26.9 ps | 0 | 0 | 108 min | pass |
| `sme_mcache_port` | `123d59e` | 1,393 | 81.5 um² | 3.0 % | +581.6 ps | +42.4 ps | +788.4 ps | +36.0 ps | 0 | 0 | 18 min | pass |
| `sme_axi_out` | `aefb75b` | 16,226 | 1,912.2 um² | 20.2 % | +376.1 ps | +67.2 ps | +743.2 ps | +29.4 ps | 0 | 0 | 208 min | pass |
| `sme_axi_in` | `2ea37c8` | 16,204 | 2,250.9 um² | 17.3 % | +419.8 ps | +52.9 ps | +854.1 ps | +13.8 ps | 0 | 0 | 113 min | pass |
| `sme_xts` | `2a0b1ce`, flow `d330411` | 17,646 and 24 macros | 3,660.9 um² | 19.1 % | +663.6 ps | +42.4 ps | +826.3 ps | +12.3 ps | 0 | 0 | 53 min | pass |

Only the `sme_csr` and `sme_axi_out` rows are layouts of the current RTL.
Their netlists after synthesis (`make pnr PNR_SYNTH_ONLY=1`) were the same,
byte for byte, on `2ea37c8` and on `aefb75b`, and their RTL has not changed
since. `make gls
GLS_UNITS=sme_csr` passes on the routed netlist of that row (1,314 cycles
against the RTL, no unknown output after reset). No layout has been changed
by an ECO or a metal change, so the tree holds no such script.

The other three rows were laid out before their units' outputs were
registered, and none has been laid out since. `sme_axi_in` and
`sme_mcache_port` now have 13,084 and 3,779 cells after synthesis (`make
synth`, design `1324937`). `sme_xts` now has 25,632 cells
and 24 macros after synthesis, with 6,085 port bits. Its layout on that RTL
(`make pnr PNR_UNITS=sme_xts`) met setup at global routing with 381 hold
buffers, and was stopped in detailed routing when it passed 15 GB at 20 %
of the first pass, to keep the machine's memory for other runs, so it has
no result. The `sme_xts` row above has 3,550 hold buffers from clock tree
synthesis. `make gls GLS_UNITS=sme_xts` runs on the netlist after synthesis,
not on a routed one, and has not been run since the unit's ports were
registered.

The other blocks have no layout yet. Their cell counts after synthesis,
where measured (`make pnr PNR_SYNTH_ONLY=1 PNR_UNITS=<block>`, design
`2a0b1ce`), are below. The whole units at the min build's sizes are
`sme_trk` 328,455 cells, `sme_mcache` 357,425, `sme_walk` 281,627,
`sme_rekey` 118,888, `sme_keys` 106,703 and `sme_ghash` 77,705, and
`sme_aes` has not been synthesized alone.

| Block | Cells after synthesis |
|---|---|
| `sme_trk_glue` | 34,313 |
| `sme_trk_ent` | 17,287 |
| `sme_trk_hold` | 18,360 |
| `sme_trk_pwt` | 33,025 |
| `sme_trk_link_rd` | 12,580 |
| `sme_trk_rdp` | 30,655 |
| `sme_trk_rdp_cirq` | 9,176 |
| `sme_trk_rdp_girq` | 10,207 |
| `sme_trk_gcm` | 16,421 |
| `sme_keys_glue` | 21,518 |
| `sme_keys_data_data_ram` | 21,011 |
| `sme_ghash_mul01` | 27,213 |
| `sme_walk_glue` | 22,885 |
| `sme_mcache_bankc_ans` | 17,289 |
| `sme_aes_glue` | 6,270 |
| `sme_aes_data_round_1` | 32,136 |
| `sme_rekey_page` | 107,752, over the limit |

Some modules are larger than a block may be and have no instances left to
cut, so their blocks fail until the RTL splits them. `sme_rekey_page` is one
of them, measured above. The other candidates are known only by Yosys's
generic gate count from a hierarchical synthesis of their unit, which has
run from 0.4 to 2.1 times the mapped cell count on the blocks measured. By
that count the MSHRs (`sme_mcache_mshr`, 260,498 gates) and each eviction
walker (`sme_walk_evict`, about 59,800) are likely over 40,000 cells, and
the own logic of `sme_mcache` (about 78,000), bank C's line data
(`sme_mcache_bankc_data`, 54,177), bank M's own logic (46,596) and the
write-back buffer (`sme_mcache_wb`, 39,922) may be.

The round stage blocks replace the single round stage that `make pnr` laid
out before (`sme_aes_round`, round 1 of a data lane, synthesized alone with
an 8-bit side band). On design `2a0b1ce` that stage routed clean in `make
pnr`: 34,120 cells, 42.8 % utilisation, WC setup +27.7 ps and hold
+20.4 ps, BC setup +841.3 ps and hold +13.3 ps, 0 DRC and 0 antenna
violations, 55 minutes. An earlier run of the same stage missed the slow
corner by 7.45 ps at global routing and ran out of memory in detailed
routing (9.3 GB). The round stage blocks have not been laid out.

## Known issues

`dv/known_issues.txt` has one line per item. A missed target is listed
there as `test:figure` with the value we hold it to (the test plan gives the
rule), and every other line is a note.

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
- Cold GCM streams miss 75 % of bypass. The lowest figures found are
  63.92 % for reads (`d_gcm_perf_placed:1`), and 69.19 % for writes and
  63.28 % for the 2:1 mix (`d_gcm_perf`'s own placement). Warm streams
  reach 91.6 %, 100 % and 94.72 %. Registering the units' outputs moved the
  cold figures by several points both ways: at `d_gcm_perf`'s placement
  reads went from 69.48 % to 65.08 %, writes from 74.91 % to 69.19 % and the
  mix from 64.71 % to 63.28 %, while the placed rows rose (row 1 reads from
  60.96 % to 63.92 %, row 2 writes from 67.55 % to 72.47 %, row 3 mix from
  58.18 % to 63.63 %). The
  registered metadata request port adds a clock each way to every metadata
  request, 2 to 5 clocks of entry life in the cold phases. In the middle
  of a stream all 128 tracker entries are taken, so the rate is 128 over
  the entry life, and a cold entry waits 113 to 143 clocks on average for its counter line (`trk_counter_wait_avg` of
  `d_gcm_perf` and of `d_gcm_perf_placed` rows 1 to 3 in `make test`),
  because most counter-line prefetches are dropped for lack of a demand walk
  slot. The figures move by several points with placement and with the
  traffic before the sweep, and the lowest are the lowest found, not a
  bound. Posted metadata writes and the install's reserved write-back entry
  are not built. The design document, "Limits of the cold streams", gives
  the breakdown.
- Timing: `make synth` fails. `sme_mcache` misses 1667 ps alone
  (-228.6 ps in `make synth` on design `1324937`, -151.9 ps in `make
  synth_unit UNIT=sme_mcache` on `b03703d`, with 377,230 cells against
  200,000), and its MSHR and write-back line data are still in flops (see
  Timing above). Every other unit meets the clock alone. `sme_trk` (47
  ports), `sme_rekey` (41), `sme_mcache` (39), `sme_walk` (37),
  `sme_axi_out` (26) and `sme_aes` (17) still have outputs that do not
  leave from a flop, and `unit_outputs` in
  `dv/known_issues.txt` says what stands in the way of each.
- Layout: `make pnr` fails. Only `sme_csr` and `sme_axi_out` have a passing
  layout of their current RTL. The three smaller units whose outputs were
  registered have
  not been laid out since, no block of the seven larger units has a
  finished layout, and `sme_rekey_page` is over the 40,000 cells of a block.
  Place and route above gives the details.
- Bank C is split into its lookup stages (`sme_mcache_bankc_lookup`), its
  stage D decision (`sme_mcache_bankc_decide`) and the bank module that
  joins them. The metadata unit testbench's quick and default runs, the
  wait-list proof, lint, elaboration and the min build's eviction and fill
  tests pass on it, but its eqy proof against the
  unsplit bank did not finish (one SAT problem of 14 million variables,
  stopped after 40 minutes), so the two are equal by those runs and by
  reading, not by proof.
- Wait lists: each bank's answer engine picks the ready list of lowest
  index, so no wait bound is proved. `e_fill_list_fairness` measures the
  wait at the ports, and on seed 1 of the default build (`make test`) the
  reads waiting in bank C are answered 236 cycles after their fill, against
  the test's bound of 308. Its seeds 2 and 3 run only in `make long`, and no
  make target runs it on the min build. A round-robin pick bounds the wait
  but lowers the cold streams, so the design keeps the lowest-index pick.
  The wait-list model leaves out
  stages R, M and W, more than one MSHR, write-back entry or way, and the
  re-encryption after an overflow, and `make model` does not pass whole.
- A failed MSHR is held until bank C's retry list has been sent again up
  to its tail, and bank M holds a poisoned MAC fill the same way.
  `d_gcm_retry_failed_counter` and `d_gcm_retry_failed_mac` pass on seed 1
  of the default build in `make test`, and on seeds 1 to 3 of both builds
  (`dv/tb/run_tests.sh [--config min] d_gcm_retry_failed_counter:<seed>`).
  The counter test sends as many reads of its page as fit in the tracker
  beside the eight held ones (30 on the default build, 24 on the min build),
  so every read has its entry before the line's fetch fails and one entry is
  guaranteed. It then sends one late read, which must fetch the line again
  and add a second entry. The stress run of the metadata unit testbench
  (`dv/unit/meta/run.sh --stress`) has not been run on the current design.
  Its last whole run (design `5062f3a`, before the hold) failed seed 7 on a
  line logged twice. The planted faults of this rule (P1, mutant row 48) and of the
  refused join's level wake (P3, row 49) survive every test run against
  them, so those rows are inactive and the tests do not yet reach the case.
- Four eviction walks run beside four demand walks. The eviction model
  checks their rules at a smaller size (2 eviction walks and 3 walk slots),
  and the slot give-back rule it also allows is not built.
- `make test` runs only seed 1 of most integrity tests, the campaign's
  included (1,000 of its 20,000 faults), because each builds a 1 GiB region
  of about 300,000 cycles first, and it leaves out `g_size_region`. `make
  long` runs every seed of them, and the test plan gives exactly what each
  target runs. The fault campaign's seeds 14 to 20 have not been run on
  the current design (see Measured results). `make model` (the Murphi models of the metadata
  protocol) is not part of CI either.
- CI aims at half an hour and takes longer. The last clean-clone `.ci/run`
  (design `0fe3d79`, with a layout and a whole `make synth` beside it on the
  8-core machine) took 95.0 minutes: `make test` 51.0 minutes and `make
  mutants` 43.9 minutes. It failed on four checks that later commits mend
  (the metadata unit testbench's GHASH latency, `a_soak:3` on the min build,
  mutant row 29's proof and the held cold figures), and no whole `.ci/run`
  has been made since. `make test` is bound by CPU time, with about 208 CPU minutes
  of top-level runs, most of them 1 GiB region builds and the integrity
  tests that follow them.
- `make gls` checks two units against their RTL from unknown flop state:
  `sme_csr` on its routed netlist and `sme_xts`, the unit with register-file
  macros, on its synthesized netlist.
  Neither run checks timing, and the whole synthesized design is not run.
- `make coverage` is not part of CI. Its one whole run (line and branch
  counters, design `5062f3a`) took 99 minutes of wall time and 224 CPU
  minutes, against about 140 CPU minutes for a plain `make test`. Every
  unit reached 90 % of its line and branch points (`sme_rekey` lowest at
  96.5 %), and 130 of 134 bins were hit. Two of the four misses now have
  tests of their own (`d_gcm_drop_under_reads`, `f_rekey_slot_reserved`),
  whose coverage runs hit them, and the other two are unreachable in this
  design (the test plan, Coverage, gives each reason). No whole run has
  been made since those tests came in.
- `e_evict_dirty_at_lookup` sees both outcomes of counterexample 8's race
  at the ports (the counter line written back with its increment in 56 of
  101 rounds of seed 1), but the ports show neither the clock of the
  increment nor that of the fill's lookup, so that a round hit the two-clock
  window of the counterexample is inferred.
- `sme_grant` keeps its wait bound only while its age limit is at least its
  requester count less one. Both instances meet that, and its checker stops
  elaboration for any that does not.

## Using it

```
make lint      # Verilator -Wall and slang on the default and min builds and on the RAM macro branch, Verible format check
make elab      # Yosys reads the whole design: no latch, loop, undriven or multiply driven net
make test      # model self-test, unit testbenches, top-level suites (prints their checks, then "N passed, N failed" over tests)
make coverage  # make test with coverage counters, then line, branch and toggle figures per unit and the functional bins (COVERAGE_TOGGLE_WIDTH=0 leaves toggles out)
make long      # every seed of the integrity tests and g_size_region on the default build (the campaign's 20,000 faults included), and on the min build g_size_region:3, d_gcm_perf:1 and every seed of the eviction tests and e_fill_cold_pages
make unit      # the sme_aes, sme_ghash and sme_rekey unit testbenches (make test also runs the metadata and sme_trk_lineq ones)
make mutants   # one-line RTL faults from dv/mutants.tsv, each against its test or its eqy proof, rows side by side
make formal    # SymbiYosys proofs of FIFOs, grant, slave port split, error log and wait lists, JOBS side by side
make round     # one AES round stage synthesized and timed at the ASAP7 slow corner
make synth     # every unit synthesized alone, then the joined design timed at the ASAP7 slow corner, report in build/synth
make synth_unit UNIT=sme_trk  # named units synthesized alone and timed flop to flop, report in build/synth_unit
make pnr       # layout of every unit in blocks, PNR_JOBS side by side, reports in build/pnr (not in CI)
make gls       # routed sme_csr and synthesized sme_xts netlists against their RTL in Icarus (GLS_UNITS, GLS_SEED)
make model     # Murphi models of the metadata protocol (needs the rumur package)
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
