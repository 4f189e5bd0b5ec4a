Test plan
=========

Every test drives the ports of ``sme_top`` only and checks each R beat, each
B, each key-port status, each register read, the error log and the final DRAM
image against the reference model in ``dv/ref``. The model was written from
the interface specification and calls OpenSSL for the cipher modes. Tests run
on fixed seeds from random initial state, with assertions on and a cycle
watchdog, so a hang fails the test.

``make test`` (``dv/run_all.sh``) runs every registered top-level test on
each of its seeds, on the default build and on the min build (16 key IDs,
32 tracker entries, 16 KiB metadata cache), with these exceptions. The
integrity tests, whose names start with ``d_gcm_``, ``f_rekey_``,
``g_noisy_``, ``g_stat_``, ``e_node_``, ``e_mac_``, ``e_fill_``,
``e_evict_``, ``e_rebuild_`` or ``e_reset_mid_`` or are
``e_attack_campaign``, each build a 1 GiB region of about 300,000 cycles
first. They run on the default build only, and on seed 1 only:

* ``d_gcm_perf_placed`` runs its seeds 1 to 3, the lowest cold read, write
  and mix placements found.
* ``e_attack_campaign`` runs seed 1, 1,000 of its 20,000 faults.
* ``e_mac_partial_writeback`` runs 4 of its 24 rounds (``+mac_rounds=4``).
* The eight tests of "Eviction walks that meet" run seed 1 on the min build
  instead.
* ``g_size_region`` does not run.

The min build also runs seed 1 of ``d_gcm_traffic``, ``d_gcm_hammer``,
``e_evict_node_behind_b`` and ``e_fill_cold_pages``, and the macro build
seven tests (see "RAM macro branch"). Tests that build a region without one
of those names, such as ``r_reenc_owners`` and ``e_meta_write_error``, run
on every seed of both builds. Beside the top-level suites ``make test`` runs
the reference model's self-test and five unit testbenches (see below).

``make long`` runs every seed of every integrity test of the default build,
with all 24 rounds of ``e_mac_partial_writeback`` and all three seeds of
``g_size_region``, and on the min build ``g_size_region:3``,
``d_gcm_perf:1`` and every seed of the eight eviction walk tests and of
``e_fill_cold_pages``. Integrity tests that start with the same bench and
build share one region build per seed and build directory, and each of
them goes on in a forked copy of that simulation. "Shared region builds" in
the top-level testbench document lists the tests that build the region for
themselves.

Tests that name key IDs or wait for tracker occupancy take them from the
build's sizes (``SME_TB_NUM_KEYS`` and ``SME_TB_NUM_TRK``). For example,
``r_reenc_owners`` uses key IDs 21 to 23 on the default build and 5 to 7 on
the min build, and ``e_key_hold`` waits for a quarter of the tracker's entries
to read at DRAM.

The performance tests check each target of the specification with
``Tb::target_at_least`` or ``Tb::target_at_most``. A missed target prints a
``TARGET`` line and fails the test only after its other checks have run, and
the test's ``FAIL`` line then lists the missed figures. ``dv/run_all.sh``
counts that failure as a known issue when every missed figure has a line in
``dv/known_issues.txt`` named ``test:figure`` with the value we hold it to,
and the figure still reaches that value. For example, the line
``a_perf_bypass_lat100:bypass_read_lines_per_clock_lat100 0.949`` accepts a
bypass read stream of 0.949 lines per clock or more, but a slower read
stream, a missed write stream or any failing data check still fails ``make
test``. Every other line of that file is a note. A test named there fails
``make test`` like any other test.

Top-level tests in place
------------------------

=============================  ==============================================================
Area                           Tests
=============================  ==============================================================
Burst shapes and strobes       ``a_smoke``, ``a_bypass_shapes``, ``a_xts_shapes``,
                               ``b_xts_shapes``, ``a_strobes``, ``b_xts_addresses``
Random traffic                 ``a_bypass_random``, ``a_xts_random``, ``a_mixed_random``,
                               ``a_soak``, ``a_hammer``, ``b_xts_stress``, ``a_inflight``
XTS read-modify-write          ``b_xts_rmw``, ``b_xts_rmw_fail``
Refusals and their precedence  ``a_refusals``, ``b_refuse_shapes``, ``b_refuse_precedence``
WLAST errors                   ``a_wlast``, ``b_wlast``, ``b_wlast_refused``
Controller faults              ``a_dram_read_faults``, ``a_dram_write_errors``,
                               ``a_write_poison``, ``a_faults_random``, ``a_log_flood``
Write error and the B          ``a_dram_wrerr_before_b``: bypass key ID 1. An error on line 4
                               of an 8-line burst that comes back 200 cycles after its write
                               leaves the B OKAY, because the B was offered first. Then a
                               32-line burst at 0x0005000000 whose line 0 is answered SLVERR
                               one cycle after its W, while the controller takes the other W
                               beats in about 30 % of cycles, must get SLVERR. The test fails
                               unless the error is back at least 4 cycles before BVALID
                               rises. Each error gives one DRAM_WRERR with the
                               burst's key ID, and two bursts beside it end OKAY
Write error and the B, XTS     ``a_dram_wrerr_before_b_xts``: the same with XTS key ID 2
Key port                       ``a_key_commands``, ``b_key_status``, ``b_key_precedence``,
                               ``b_key_random``, ``b_key_unprogrammed``, ``b_key_storm``,
                               ``c_key_staging_zeroize``
Keys under traffic             ``a_key_update_traffic``, ``b_key_commit_traffic``,
                               ``b_key_zeroize_traffic``, ``b_key_mode_switch``,
                               ``b_key_race``, ``a_key_update_reads_pending``,
                               ``b_key_update_reads_pending``, ``c_key_commit_queued``
Registers, log and interrupt   ``b_reg_access``, ``b_reg_region``, ``b_reg_enable_traffic``,
                               ``b_reg_size_values``, ``b_reg_log_irq``,
                               ``b_reg_log_collision``, ``b_reg_log_collision_protocol``,
                               ``b_reg_region_ctrl_strobes``, ``b_reg_log_lost_saturates``,
                               ``e_log_flood``, ``e_log_flood_pops`` and the
                               single-source and two-source floods
Statistics                     ``s_stat_counts`` (counts expected from the stimulus,
                               bypass, XTS and refused bursts, controller faults, clear)
Reset                          ``a_reset_traffic`` (reset in mid-traffic, DRAM and cache
                               models discard their outstanding transfers),
                               ``a_reset_first_cycle`` (an access in the first cycle the
                               engine runs), ``a_reset_busy`` (reset while a COMMIT waits
                               for its reads and while a register access is open)
Build under data reads         ``e_build_data_reads`` (BUILD while bypass reads hold every
                               DRAM read slot, reset in the middle of the build)
Performance                    ``a_perf_bypass_lat60``, ``a_perf_bypass_lat100``,
                               ``a_perf_xts_mix_lat60``, ``a_perf_xts_mix_lat60_100``,
                               ``a_perf_xts_latency``
=============================  ==============================================================

``e_key_hold`` holds one key ID with a COMMIT or ZEROIZE while 64 of its
reads and two 16-line writes wait on DRAM, and queues bursts of two other key
IDs on the same AR and AW channels before and after one more burst of the held
key ID. Besides the model's checks, it checks that no burst of the held key ID
is accepted between the command and its response, that the bursts queued
behind it wait for it, and that other key IDs are accepted during the hold.
``e_log_flood`` leaves the error log unread while about 2,700 lines fail
(controller poison, error responses, failed read-modify-write reads, DRAM
write errors and WLAST errors, all at once) and requires the entries waiting
plus the lost count to equal the model's failures, with LOG_OVERFLOW set.
``e_log_flood_pops`` does the same while software pops a few entries every few
hundred cycles, and counts the popped entries in the sum. ``e_log_flood_reads``,
``e_log_flood_write_errors``, ``e_log_flood_rmw`` and ``e_log_flood_wlast``
run one source alone, and ``e_log_flood_reads_write_errors``,
``e_log_flood_reads_wlast`` and ``e_log_flood_write_errors_wlast`` two at a
time, so a loss points at the units that logged together.

The min build runs all of these on every seed. ``make unit`` runs the unit
testbenches of ``sme_aes`` and ``sme_ghash`` against OpenSSL and that of
``sme_rekey``, and ``make test`` runs those three, the metadata and
``sme_trk_lineq`` unit testbenches (``dv/unit/meta``, ``dv/unit/lineq``) and
the reference model's self-test against OpenSSL known answers.

RAM macro branch
----------------

The RAM wrapper must read the same on its macro branch as on its behavioural
array. Two suites in ``make test`` build the macro branch with the macro models
of ``dv/tb/macros``, which drive wrong data after any clock without a read.

==================================  ==============================================================
Test                                What it checks
==================================  ==============================================================
``sme_trk_lineq`` unit testbench    The DRAM write queue's size (32 entries of 583 bits, 7 in
                                    flops) on both branches, seeds 1 to 3 (``dv/unit/lineq``).
                                    Two lines with the head held for five clocks, a full queue
                                    held, then 20,000 clocks of random pushes and pops with pop
                                    stalls of up to 20 clocks. Every clock the head must equal
                                    the oldest line pushed and the count the lines in the
                                    queue, and a head must show two clocks after its push.
Macro build of the top level        ``a_bypass_random``, ``a_xts_random``, ``a_mixed_random``,
                                    ``a_strobes``, ``b_xts_rmw``, ``d_gcm_traffic`` and
                                    ``d_gcm_hammer`` (two re-encryptions) on seed 1, built with ``dv/tb/run_tests.sh --config macro`` (default
                                    sizes), with RREADY, BREADY, AWREADY, WREADY and ARREADY
                                    stalls and the bound checkers.
==================================  ==============================================================

Integrity-mode tests
--------------------

Each of these tests runs one region build of 1 GiB (about 300,000 line
writes), because a build per phase would take most of the run. Beside the
scoreboard, a monitor on the master port (``dv/tb/sme_tb_gcm.cpp``) checks
every DRAM write as it happens:

* During a build, every write must be a counter line or node with zero
  content and a valid tag under version 0, each line exactly once. BUILT may
  only show once every one of them has its B, and then the whole image is
  compared.
* A GCM data line must carry exactly the ciphertext that the model computes
  with OpenSSL under the key ID and IV the model assigns, and no (key, IV)
  pair may appear twice.
* A counter line or node must carry a valid tag under a version above every
  version that line has used before, so no metadata IV repeats. Counters and
  node versions only move forward, and no counter is ahead of the model.
* Each MAC slot written must hold the tag and key ID of a write its data line
  has had, never an older one than DRAM already holds.

==============================  ==================================================================
Test                            What it checks
==============================  ==================================================================
``d_gcm_build``                 BUILD refused with ENABLE 0, without a fresh internal key, during a
                                build and with a GCM key ID; COMMIT_INTERNAL answering IN_USE during
                                the build; BUILDING and BUILT; bypass traffic beside the build;
                                the built image; clearing ENABLE clears BUILT
``d_gcm_traffic``               INCR and WRAP bursts, unaligned starts and partial strobes on three
                                key IDs; lines never written read as zeros; two key IDs on one
                                line; a sweep of 2,048 pages that pushes metadata out, then a
                                read-back of every line. SME_STAT_PF_USED must not exceed
                                SME_STAT_PF_ISSUED, and the prefetches issued are printed as a
                                share of the metadata reads seen at DRAM
``d_gcm_poison``                DATA_POISON and DRAM_RDERR on a data line; META_POISON on a
                                counter line and on a level-1 node fails the waiting read or
                                write, and a retry succeeds
``d_gcm_rmw_fail``              Partial writes whose read fails its tag, returns poison or an
                                error response: write dropped, SLVERR on B, counter unchanged
``d_gcm_rmw_meta_fail``         Partial writes whose read half fails on a flipped counter line or
                                level-1 node, of a cold page and of a written page whose metadata
                                was pushed back to DRAM: CTR_TAG or NODE_TAG at the metadata line,
                                write dropped, SLVERR on B, counter unchanged (review row R7)
``d_gcm_drop_under_reads``      Full writes of 4 to 12 lines to a cold page whose counter line
                                comes back poisoned, each sent into a stream of 24 reads of 64
                                lines (bypass and XTS in turn) at a fixed 60 cycles of latency,
                                so a read line lands on every clock: SLVERR on B before the
                                stream ends (at least 64 of its beats after the B), one
                                META_POISON at the counter line, zeros on a read-back and a good
                                write afterwards. Six pages
``d_gcm_retry_failed_counter``  A replayed counter line fetched while eight cold pages whose
                                counter fills are held keep every demand walk slot, with as many
                                reads of its page on the retry list as fit in the tracker beside
                                them (30 on the default build, 24 on the min build): every read
                                is accepted before the line's one fetch, every read fails with
                                poison, and exactly one CTR_TAG entry names the line. A late
                                read after every answer fetches the line again, fails, and adds
                                exactly one more entry
``d_gcm_retry_failed_mac``      The same in bank M. One MAC line of a written page is fetched and
                                held 1,200 cycles, and comes back with controller poison while
                                the held counter fills keep the walk slots and most MSHRs busy
                                and 26 reads of the page wait on bank M's retry list. Full writes
                                of four of its slots are sent from 300 to 500 cycles before the
                                fill to 20 cycles after it. The four reads of its other slots fail
                                with poison, the other reads and the writes end OKAY, the line is
                                fetched once, exactly one META_POISON entry names it, and every
                                written line reads back its data. The performance monitor must
                                count reads that waited for an MSHR in bank M and misses that
                                waited for a walk slot in bank C
``d_gcm_ctr_forward``           Counterexample 7: writes of lines 11 and 13 and then line 2 of a cold
                                page, W beats in consecutive clocks, swept from 12 clocks before to
                                48 after the counter line's return; each minor is checked in DRAM
                                after the line is pushed out
``d_gcm_key_update``            COMMIT and ZEROIZE of a GCM key ID with its reads pending
``d_gcm_mode_switch``           A key ID committed from GCM to XTS or bypass and back while one of
                                its 64-beat bursts is half split (design review, row 3). Bursts of
                                it queued behind the command address the region and plain memory,
                                so the new mode refuses one of them. At least one burst must
                                straddle a command and at least one must wait behind one
``d_gcm_lanes``                 XTS tweaks and GCM pads of three key IDs each waiting together
``e_node_evict_under_walk``     One line in each page under 32 level-1 nodes, then a sweep of
                                2,048 fresh pages with a read of those lines every fourth write, so
                                dirty nodes are written back while demand walks beneath them are
                                pending (a corner case of the requirements). A watcher on the
                                master port counts node writes issued while a counter-line read
                                beneath the node is outstanding. Writes within 2,000 cycles of a
                                fetch of the node are an eviction walk's write-through, and the
                                test fails unless it sees at least one of the others
``d_gcm_meta_rderr``            The first fetch of the counter line of page 1234 is answered
                                SLVERR without poison: the read of line 0 gets SLVERR with poison
                                and one DRAM_RDERR names the counter line with key ID 0. Before
                                it, a counter line fetch answered with poison and SLVERR together
                                gives one META_POISON. Each line reads as zeros afterwards
``d_gcm_meta_rderr_node``       The same for the level-1 node of a fresh page: one DRAM_RDERR at
                                the node with key ID 0
``d_gcm_meta_rderr_rekey``      A re-encryption fetches the MAC line of lines 16 to 23 of its page
                                and gets SLVERR without poison: one DRAM_RDERR at the MAC line with
                                key ID 0, those lines rewritten as zeros with a zero tag under key
                                ID 0, and their reads fail with no entry of their own
``d_gcm_hammer``                130 writes to one line: two re-encryptions of its page, neighbours
                                of another key ID keep their data
``r_reenc_owners``              One page with lines of three key IDs, one of them zeroized and one
                                line tampered, overflowed while reads of the page run: REKEY_TAG
                                and REKEY_KEY logged, every line reads back as the model predicts
``d_gcm_perf``                  Sequential 4 KiB reads, writes and a 2:1 mix at 100 cycles of
                                latency, cold and warm, against 75 % of the same stream under a
                                bypass key ID while no key ID is in GCM mode; read latency with
                                a metadata hit against 8 cycles over bypass; a breakdown of each
                                stream's cycles from the ports (see "Cold stream breakdown")
``d_gcm_perf_placed``           The same 75 % targets for one cold stream and its warm repeat at
                                the placement of row n of the test's table (seed n), after the
                                phases that the row runs before it in the same region. Rows 1
                                to 3 are the lowest cold read, write and mix found and run in
                                ``make test``, and ``make long`` runs all 12 (see "Placed cold
                                streams")
==============================  ==================================================================

A metadata failure in a directed test is predicted by the test, not the
model, because only the test knows that the line cannot be cached yet (the
page or subtree was not touched since the build). The error log entry of a
metadata failure names the metadata line, with key ID 0.

In ``make test`` every test of the table passes on seed 1 of the default
build apart from the performance targets below, ``e_node_evict_under_walk``
in 465,117 cycles with 10 write-backs of cached dirty nodes over a pending
walk. ``d_gcm_traffic``, ``d_gcm_hammer`` and ``r_reenc_owners`` also pass
on the min build, and ``d_gcm_traffic`` and ``d_gcm_hammer`` on the macro
build. ``d_gcm_perf`` misses its targets for the cold reads, writes and 2:1
mix (65.08 %, 69.19 % and 63.28 % of bypass), and ``d_gcm_perf_placed``
misses the target of its cold stream on rows 1 to 3 (see "Placed cold
streams"). ``dv/known_issues.txt`` holds the missed figures.

Held failed fills and counter prefetch
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The review of the held failed MSHR and of counter prefetch gave five cases,
P1 to P5: a failed fill held with its only release on the retry list (P1),
appends still on their way to a list when an install frees its MSHR (P2), a
refused join whose answer reaches the walker after the holder's B (P3), a
prefetch fill that returns after a rebuild (P4) and installs refused for
write-back room in cold streams (P5). The table gives each case's test, the
command that runs it from the top of the tree, and what seed 1 gives in
``make test`` on the current design.

.. list-table::
   :header-rows: 1
   :widths: 5 25 38 32

   * - Case
     - Test
     - Command
     - Seed 1
   * - P1
     - ``d_gcm_retry_failed_counter``
     - ``dv/tb/run_tests.sh d_gcm_retry_failed_counter:1``
     - pass, 475,931 cycles
   * - P1
     - ``d_gcm_retry_failed_mac``
     - ``dv/tb/run_tests.sh d_gcm_retry_failed_mac:1``
     - pass, 389,281 cycles, with 83 bank M read misses put on the retry
       list. Of the four writes one had its B 408 cycles before the poisoned
       fill and three 16, 45 and 65 cycles after it
   * - P2
     - none at the top level. The metadata protocol model finds the freed
       list (counterexample 22), and no unit testbench case sweeps the
       appends around an install yet
     - ``make model``
     - not run by ``make test``
   * - P3
     - ``e_evict_join_offsets`` (min build)
     - ``dv/tb/run_tests.sh --config min e_evict_join_offsets:1``
     - pass, 707,124 cycles
   * - P4
     - ``d_gcm_prefetch_rebuild``
     - ``dv/tb/run_tests.sh d_gcm_prefetch_rebuild:1``
     - pass, 685,413 cycles
   * - P5
     - ``d_gcm_perf``
     - ``dv/tb/run_tests.sh d_gcm_perf:1``
     - fail on three targets only (633,687 cycles), cold reads at 65.08 %,
       writes at 69.19 % and the mix at 63.28 % of bypass against 75 %. The
       missed figures are held in ``dv/known_issues.txt``

``d_gcm_traffic`` prints how many DRAM reads counter prefetch added. In
``make test`` prefetch issued 7 fetches against 3,699 metadata reads
(0.19 %) on seed 1 of the default build, and 6 against 4,844 (0.12 %) on
seed 1 of the min build. Its pages lie up to 600 pages apart,
so few lookups follow one of the page before, which is what starts a
prefetch.

Cold stream breakdown
~~~~~~~~~~~~~~~~~~~~~

Beside its throughput figures, ``d_gcm_perf`` prints for every cold and warm
phase where the stream's cycles went, as the testbench sees them at the two
AXI ports between the phase's first request and its drain. Metadata accesses
on the master port are sorted into counter lines, nodes and MAC lines by the
carve-out layout of the interface specification and divided by the stream's
32 pages. Eviction-walk traffic is the master-port traffic of ID class 2, and
write-backs are all metadata writes. The host read latency runs from a
burst's AR handshake to its first R beat, so it includes the wait behind the
24 bursts that the stream keeps in flight. The DRAM reads outstanding are
averaged over the phase's cycles, against the 96 read slots. The last rows
count the cycles in which the stream had reads (or writes) pending and no R
(or W) beat was taken. Each figure is a ``MEASURE`` line of the test, named
``gcm_<stream>_<phase>_<figure>``, printed with four significant digits.

A few figures come from inside the engine. ``sme_perf_mon`` is bound into
``sme_top`` and hands the testbench, every clock out of reset, the number of
tracker entries waiting on DRAM (state ``DRAM``), on a counter (asked for or
not yet answered), on a MAC slot read and on response order (ready to answer
behind an older read of the same ID), and whether each metadata bank took a
pass (a request, install, search or bump entering its pipeline). The test
prints the passes of bank C and bank M per page and the average number of
entries in each waiting state over the phase.

The targets use the share of the bypass stream of the same kind, run while
no key ID is in GCM mode so that data reads may use all 96 read slots
(``gcm_<stream>_<phase>_percent_of_bypass_lat100``, with the bypass rate in
``bypass_<stream>_lines_per_clock_lat100``). The test runs these baselines at
its end, after committing the GCM key ID to bypass, so the GCM streams see
the same history whatever baselines it needs. While a key ID is in GCM mode
data reads keep 8 of the 96 slots for metadata, so every throughput is also
printed against the bypass stream run just before its phase with the GCM key
ID committed (``gcm_<stream>_<phase>_percent_of_bypass_gcm_on_lat100`` and
``bypass_<stream>_gcm_on_lines_per_clock_lat100``).

The monitor also counts, from the banks' own decision signals, the requests
that are handed back or put on a retry list, by cause, and bank C's passes by
kind. Each is printed per page as ``gcm_<stream>_<phase>_<count>_per_page``:

==================================  ================================================================
Count                               Event
==================================  ================================================================
``bankc_lookups``                   a tracker or rekey counter request decided in bank C's D stage
``bankc_again_stale``               handed back because the previous decision moved its line
``bankc_again_pick_stale``          handed back because the MSHR picks predate the last allocation
``bankc_again_roll``                any other hand-back at D (a roll that meets or starts a fill)
``bankc_retry_no_walk_slot``        a first miss put on the retry list, every demand walk slot busy
``bankc_retry_no_chain``            a first miss put on the retry list, too few MSHRs for its chain
``bankc_list_again_retry``          a retry list answer (again)
``bankc_list_again_overflow``       an again behind an overflow
``bankc_list_again_wb``             an again from a write-back entry's list
``bankm_retry_read_no_mshr``        a slot read miss put on the retry list, no MSHR
``bankm_retry_partial_no_mshr``     a read of a partly valid line put on the retry list, no MSHR
``bankm_retry_write_no_wb``         a slot write put on the retry list, no write-back room
``bankm_list_again_retry``          a retry list answer of bank M (again)
``bankm_list_again_wb``             an again from a bank M write-back entry's list
``bankc_passes_<kind>``             bank C passes of kind tracker, prefetch, install, bump, search
                                    or unpin
``bankc_idle_<kind>``               bank C passes of that kind that did nothing: a tracker lookup
                                    handed back or put on the retry list, a prefetch found on chip
                                    or dropped, a nacked install, a bump looked at again, answered
                                    wait or refused its join, a search sent again, held or started
                                    over, an unpin that found nothing (``all`` sums them)
``bankc_bump_<result>``             bump answers: ``again``, ``wait``, ``join_offer``, ``claim``
``walk_join_refused``, ``_taken``   join offers the walker refused or took
``bankm_passes_<kind>``             bank M passes of kind read, write or install
``bankm_idle_<kind>``               bank M reads and writes put on the retry list, installs not made
``pf_drop_<reason>``                prefetches dropped in D: gate closed, no spare demand walk slot,
                                    MSHR room (the room flag, the chain or the clock after an
                                    allocation), stale MSHR pick, in that order of blame
``pf_issued_seen``, ``pf_on_chip``  prefetches issued, and prefetch passes that found their line
==================================  ================================================================

The monitor also sums, over the phase's clocks, the bank C and bank M
write-back entries that are not free (printed as averages, ``wb_counter_busy_avg_of_4``
and ``wb_mac_busy_avg_of_4``, with bank C's split by state) and the tracker
entries in use. Divided by the entries taken these give the average lives
``wb_counter_life_avg``, ``wb_mac_life_avg`` and ``trk_life_avg``, and the
clocks that a bank C entry spends in ``WALKING`` per eviction walk give
``eviction_walk_life_avg``. ``trk_counter_wait_avg`` and ``trk_slot_wait_avg``
are the clocks per tracker entry spent waiting on a counter and on a MAC slot.
The test fails if the prefetches issued or dropped at the probe differ from the
statistics registers over the phase.

The table gives the cold phases of seed 1 on the default build as the test
printed them in ``make test`` on design ``2a0b1ce``, before the units'
outputs were registered. On the current design the cold percentages of
bypass are 65.08, 69.19 and 63.28, and the other rows were not collected. ``make long`` also runs ``d_gcm_perf:1`` on
the min build, where the targets are not checked, and the README gives its
figures.

=========================================  =======  =======  =======
Cold phase, default build                  Read     Write    Mix
=========================================  =======  =======  =======
Lines per clock                            0.6594   0.7491   0.6263
Percent of bypass                          69.48    74.91    64.71
Percent of bypass with GCM on              76.75    74.91    67.22
Cycles                                     3,522    3,204    3,488
Counter line reads per page                1.031    1        1.031
Node reads per page                        0.3125   0.9375   0.4688
MAC line reads per page                    8        0        5.5
Counter line writes per page               1.344    1.094    1.312
Node writes per page                       0        0.7812   0.1875
MAC line writes per page                   8        8        8
Eviction-walk reads per page               0        0.7188   0.1875
Eviction-walk writes per page              0        0.7188   0.1875
DRAM reads outstanding (of 96)             69.26    1.937    48.36
Host read latency, average (cycles)        398.6             490.3
Host read latency, maximum (cycles)        599               742
Cycles with reads pending and no R beat    1,410             1,882
Cycles with writes pending and no W beat            926      1,487
Bank C passes per page                     79.97    82.34    77.81
Bank M passes per page                     73.28    64       69.69
Bank C lookups per page                    65.81    67.5     64.5
Bank C hand-backs at D per page            0.3125   0.1875   0.5
Bank C retry list appends per page         1.5      3.312    0
Bank M retry list appends per page         1.281    0        0.1875
Entries waiting on DRAM (average)          64.05    0        44.22
Entries waiting on a counter (average)     70.27    76.44    77.39
Entries waiting on a MAC slot (average)    66.19    0        46.75
Entries waiting on order (average)         16.96    0        6.316
=========================================  =======  =======  =======

Bank C's passes per page split by kind as follows:

==============  =======  =======  =======
Pass kind       Read     Write    Mix
==============  =======  =======  =======
Tracker         65.81    67.5     64.5
Prefetch        1.938    1.938    0.75
Install         9.562    9.625    9.656
Bump            1.344    2.062    1.5
Search          1.312    1.219    1.406
Unpin           0        0        0
==============  =======  =======  =======

Read the figures this way. Requests handed back are few. Cold writes put 3.3
counter requests per page on the retry list (every demand walk slot busy) and
hand back 0.19 at D, so bank C decides 67.5 lookups per page. Most of the
other passes are installs, about 9.6 per page in every stream for 1.2 to 1.3
lines installed. An install is nacked while its MSHR's list still holds
requests, and the walker then sends it again, which gives the 8.2 to 8.4
nacked installs per page (``bankc_idle_install``). The pass counts are
averages over the whole phase. For the write stream that is 2,635 passes in
3,204 cycles, or 0.82 per clock. At the middle-half rate of 0.749 lines per
clock the same 82.34 passes per 64 lines need 0.96 passes per clock, so bank C
is busy in nearly every clock there, and the tracker is what holds the cold
writes (design document, "Limits of the cold streams").

A cold read line's data lands before its counter and pads are in, so it
parks, and its ciphertext waits in the tracker's park buffer. What holds cold
reads is the entry life of 202 clocks, 121 of them waiting for the counter
(``trk_life_avg`` and ``trk_counter_wait_avg``), because only 0.34 counter
prefetches per page are issued and the other pages wait for a whole fetch and
check. The stage-by-stage budget and the caps of the other resources are in
the design document ("Cold page budget"), and why the prefetches are dropped
is in "Limits of the cold streams" there.

The waits on order are within one burst. A 64-line burst must leave in
order, so a line that has been checked waits while older lines of its burst
wait for their counter answers (16.96 entries on average in the cold read
phase). The test gives burst n the ID n mod 16 and keeps 24 bursts in flight,
but a 64-line burst takes half of the 128 tracker entries, so two bursts of
one ID are never in the tracker together, and the ID pattern adds nothing.

The 8 MAC line writes and about 1.3 counter line writes per page of the read
stream are write-backs of the lines that the sweep before the cold phase left
dirty. Each MAC install of the stream evicts one of them. In a trace of the
read stream (design document, "Cold page budget") all 256 MAC lines written
back belong to the swept pages.

Placed cold streams
~~~~~~~~~~~~~~~~~~~

The cold figures move by several points with the placement of the stream and
its sweep and with the traffic that the region saw before the sweep, and no
geometric rule predicts them (design document, "Limits of the cold
streams"). ``d_gcm_perf_placed`` therefore runs the lowest placements found,
one row of the table ``placements()`` in ``dv/tests/d_gcm_perf.cpp`` per seed.
Each row starts from its own region build and runs the phases listed for it,
each with its bypass stream, the writes that make its pages written once, its
sweep and its cold and warm streams, and then the measured phase. Only the
measured phase's targets are checked, and the test prints the figures of
every phase, those before it named ``gcm_before<n>_<stream>_<phase>_...``.
Rows 1 to 3 are the lowest cold read, write and mix found and run in
``make test``, and ``make long`` runs all 12. They are the lowest found, not a
bound for every placement.

The table gives every row from ``dv/tb/run_tests.sh d_gcm_perf_placed:<n>``
on the default build of design ``2a0b1ce``, before the units' outputs were
registered, with pages as page numbers of the region. Every row failed on its
cold target only. On the current design ``make test`` gives 63.92 % for the
cold reads of row 1, 72.47 % for the cold writes of row 2 and 63.63 % for the
cold mix of row 3, and rows 4 to 12 have not been run. A mix that writes the first or second third of
its bursts has a bypass baseline of 0.9725 lines per clock, against 0.968 for
the last third.

.. list-table::
   :header-rows: 1
   :widths: 6 38 16 14 12 12

   * - Seed
     - Measured stream (first page, sweep's first page)
     - Phases before it
     - Cold, lines per clock
     - Cold, % of bypass
     - Warm, % of bypass
   * - 1
     - read 1,000, 100,000
     - 1 write
     - 0.5785
     - 60.96
     - 90.52
   * - 2
     - write 28,672, 163,840
     - 1 write
     - 0.6755
     - 67.55
     - 100
   * - 3
     - mix 79,534, 37,170, writes n mod 3 = 1
     - 7 mixes
     - 0.5657
     - 58.18
     - 92.37
   * - 4
     - read 23,768, 141,215
     - 8 reads
     - 0.5916
     - 62.33
     - 90.52
   * - 5
     - read 61,472, 180,312
     - 2 reads
     - 0.5926
     - 62.44
     - 90.52
   * - 6
     - read 84,890, 248,477
     - none
     - 0.5943
     - 62.62
     - 90.52
   * - 7
     - write 20,480, 155,648
     - 2 writes
     - 0.6809
     - 68.09
     - 100
   * - 8
     - write 28,672, 163,840
     - 2 writes
     - 0.6764
     - 67.64
     - 100
   * - 9
     - mix 36,864, 172,032, writes n mod 3 = 0
     - 1 write
     - 0.5947
     - 61.15
     - 92.37
   * - 10
     - mix 69,632, 69,664, writes n mod 3 = 0
     - 5 mixes
     - 0.5858
     - 60.24
     - 92.05
   * - 11
     - mix 118,588, 226,949, writes n mod 3 = 0
     - none
     - 0.5895
     - 60.62
     - 92.78
   * - 12
     - mix 12,288, 73,728, writes n mod 3 = 1
     - none
     - 0.5947
     - 61.15
     - 90.62

Rows 2 and 8 measure the same write placement after different writes and gave
67.55 % and 67.64 %, and row 1 is the read placement of ``d_gcm_perf``, which
gave 69.48 % there, all on design ``2a0b1ce``.

Trusted metadata checker
------------------------

The third invariant, that every cached metadata line has a verified ancestor
chain, cannot be seen at the ports, so ``sme_meta_trust_chk`` checks it from
inside. It is bound into ``sme_top`` by ``rtl/chk/sme_chk.f``, so it runs in
every top-level test, and the metadata unit testbench instantiates it in its
harness. It keeps an image of the last content the engine wrote to each
counter line and tree node, taken from the AW and W handshakes of the master
port, the build's writes included. The invalidation before a build empties
the image, because the build rewrites the whole tree. The unit testbench has
no build and no master port, so it feeds the writes of both DRAM ports and,
at the first read of a line never written, that line's build image (zeros
under a version-0 tag).

Every line the bus attacker changed differs from the image, so it must never
be verified. We check at these events:

=============================  ============================================================
Event                          What must hold
=============================  ============================================================
An MSHR is verified            Its content equals the image bit for bit, tag included. The
                               walk's GHASH check of that level answered with a match, and
                               hashed this line with exactly this content. Its J0 holds the
                               line and the version that the parent held: the walk's next
                               MSHR (verified in the same decision or before), the anchor
                               MSHR (verified), the anchor way (the checker's copy), or the
                               on-chip top.
Every clock                    A verified MSHR holds its content at verification plus the
                               bumps of eviction walks since. A bump into an MSHR that is
                               not verified is an error.
A walk starts on a way         The anchor line has been installed since the last build or
                               reset, and the start version is its slot in the checker's
                               copy.
An install is acknowledged     The MSHR was verified by the rules above, holds its verified
                               content plus its bumps, is dirty exactly when it was bumped,
                               and its parent is installed, a verified MSHR or the on-chip
                               top.
An eviction bump answers OK    The checker's copy of the parent, if installed, takes the new
                               version.
=============================  ============================================================

So "equal" means the last engine write at verification, and that content
with one added to each bumped 56-bit version at install. Lines in bank C are
not compared after their install, because counter increments and
re-encryption rolls change them in place, and their newer content reaches
DRAM only when they are written back. That write-back then becomes the image
for the next fetch.

The checker reads the MSHR file, the install and bump handshakes of the
walker interface, the walker's mask lane and GHASH requests, and the on-chip
top. It does not look into bank C's lookup stages, so it needs these signals
only:

=============================================  ==========================================
Signal in ``sme_top``                          Use
=============================================  ==========================================
``m_axi_aw*``, ``m_axi_w*``                    image of engine writes
``cfg_bus.cfg``, ``inval_bus.done``            carve-out geometry, invalidation
``u_mcache.u_mshr.state``, ``line``, ``mac``,  MSHR contents and state
``data``, ``dirty``
``u_mcache.u_mshr.c_bump``, ``c_bump_idx``,    bumps into a verified MSHR copy
``c_bump_slot``
``walk_bus`` (``start_*``, ``mshr_verify``,    walk starts, verifications, installs and
``mshr_fail``, ``install_*``, ``bump_*``)      eviction bumps
``aes_meta_bus.req_*``                         J0 of each demand check
``ghash_meta_bus.req_*``, ``rsp_*``            content and result of each demand check
``u_walk.u_top.top``                           on-chip top versions
=============================================  ==========================================

It has three limits. It does not see bank C's clean evictions, so an anchor
way counts as cached when it was installed since the last build or reset,
even if it has been replaced since. It takes the victim page of each bump
answer from the answer (``bump_rsp_page``), because several eviction walks
can have bumps in bank C one after another. And it
takes the GHASH compare as correct, which the GHASH unit testbench checks
against OpenSSL.

Each run prints one ``META_TRUST`` line with its event counts, so a run that
gave the checker nothing to do shows up.

The runs below are seed 1 in ``make test``. Image writes count the build's
299,584 lines and every later counter line and node write. In every run
each verified line was also installed.

==============================  =======  ======  =======  ========  ================  =====  ========================
Test                            Build    Result  Image    Verified  Installs (dirty)  Bumps  Anchors (way, MSHR, top)
                                                 writes   lines                       into
                                                                                      MSHRs
==============================  =======  ======  =======  ========  ================  =====  ========================
``d_gcm_traffic``               default  pass    302,377  2,482     2,482 (2,058)     0      1,725, 352, 12
``e_node_evict_under_walk``     default  pass    304,245  3,679     3,679 (2,307)     4      2,425, 333, 80
``f_rekey_inflight``            default  pass    299,584  8         8 (2)             0      1, 0, 1
``d_gcm_hammer``                default  pass    299,584  5         5 (1)             0      0, 0, 1
``e_evict_parent_poison_once``  default  pass    311,402  8,401     8,401 (3,073)     0      2,792, 485, 37
``d_gcm_traffic``               min      pass    303,547  2,604     2,604 (2,082)     11     1,755, 335, 30
==============================  =======  ======  =======  ========  ================  =====  ========================

The metadata unit testbench's default run (``dv/unit/meta/run.sh``, part of
``make test``) has four cases: 16 GiB seeds 1, 2 and 4 with a 16 KiB cache
and 30,000 requests each (20,000, then 10,000 after an invalidate and a
rebuild), and the 1 GiB seed 3 with a 64 KiB cache and 60,000. Two cases
run at a time (``META_JOBS``). Each case fails when its ``META_TRUST`` line
shows no verified line or no install. Its DRAM model replays 20 counter
lines in each case and tampers with counter lines and nodes in its directed
faults, so lines that differ from the image were fetched and had to fail.
Its image writes include the build images the bench supplies. In ``make
test`` the four cases give:

=============================  ======  ========  ========  ================  =====  =======================
Case                           Result  Image     Verified  Installs (dirty)  Bumps  Anchors (way, MSHR, top)
                                       writes    lines                       into
                                                                             MSHRs
=============================  ======  ========  ========  ================  =====  =======================
16 GiB, 16 KiB cache, seed 1   pass    108,326   118,594   118,594 (15,226)  1,194  12,184, 1,313, 7,249
16 GiB, 16 KiB cache, seed 2   pass    106,988   118,558   118,558 (15,108)  1,135  12,137, 1,300, 7,310
16 GiB, 16 KiB cache, seed 4   pass    109,360   120,819   120,819 (15,250)  1,229  12,207, 1,207, 7,437
1 GiB, 64 KiB cache, seed 3    pass    112,516   117,233   117,233 (21,032)  387    21,455, 417, 8,695
=============================  ======  ========  ========  ================  =====  =======================

The bench enters a MAC write into its slot model at its handshake. A write
that meets its line in bank M's write-back buffer waits for that
write-back's B (rule 2 of the metadata protocol), so the line may go out
once more with the slot's old value a few clocks after the write was taken.
The bench accepts the old value only while the new one has been seen
neither in a write-back nor in a read of the slot, so a lost write still
fails the next read or write-back of its slot.

Metadata cache write checks
---------------------------

The MSHR file and the write-back buffer write their line data as AND-OR terms
of one-hot selects, so two writers that meet in one entry in one clock would
OR their values instead of one of them winning. The design keeps them apart
by state, and three bound checkers assert what the logic around the two
files must keep: ``sme_mcache_mshr_chk``, ``sme_mcache_wb_chk`` and
``sme_mcache_bankm_chk``, which also checks bank M's wait lists. They are
listed in ``rtl/chk/sme_chk.f`` and in ``dv/unit/meta/run.sh``, so they run
in every top-level test and in the metadata unit testbench. They read only the
ports of the file they are bound into, apart from ``sme_mcache_bankm_chk``,
which reads bank M's decision stage and its list pop.


=========================  ==================================================================
Assertion                  What must hold
=========================  ==================================================================
``a_mshr_one_writer``      A fill and a move never meet in one MSHR, and a bump never meets
                           a fill, a move or a slot write. A slot write may meet a fill or a
                           move of its own MSHR, because it overrides them in its slot.
``a_mshr_alloc_free``      Every allocation of either bank takes a free MSHR, and no MSHR
                           is allocated twice in one clock.
``a_mshr_bump_target``     A bump goes to the MSHR that bank C's lookup of the clock before
                           hit. That MSHR holds the looked-up line, is verified and is not a
                           MAC line.
``a_mshr_write_target``    A slot write goes to an MSHR that holds the MAC line bank M
                           looked up and is not free (the lookup's hit, or the MSHR that
                           bank M took in the clock before).
``a_wb_c_half``            Bank C allocates, fills, bumps, walks, tags and marks stuck only
                           entries 0 to 3.
``a_wb_m_half``            Bank M allocates and fills only entries 4 to 7.
``a_wb_one_writer``        At most one of a fill, a bump and a new tag writes an entry in
                           one clock.
``a_wb_alloc_free``        A victim takes a free entry, and the two banks never take the
                           same one.
``a_wb_bump_target``       A bump goes to the entry that bank C's lookup hit, which holds
                           that line and waits for its eviction walk with its content in
                           place.
``a_lost_no_fetch``        A re-encryption read of a slot lost to a poisoned MAC fill never
                           allocates an MSHR (for a fetch or a move) until the slot has been
                           answered or written. The checker keeps its own record for all
                           eight MAC lines of the page.
``a_write_no_mshr_list``   A MAC write never waits on an MSHR's list.
``a_write_list_sent``      A MAC write waits on a write-back entry's list only once that
                           entry has been sent.
``a_wb_write_unsent``      A MAC write merges into a write-back entry only before it is sent.
``a_install_clear``        Bank M frees an MSHR only with its list empty and no lookup of
                           its line in T or L.
``a_mshr_hit_live``        An MSHR that bank M's lookup found is still busy in D.
``a_wb_no_walk``           Bank M's write-back entries never need, run or fail an eviction
                           walk, so a request on their lists always gets the B.
``a_append_once``,         A client entry is on at most one of bank M's lists, and only a
``a_pop_waiting``          waiting entry is popped.
=========================  ==================================================================

The metadata unit testbench has a re-encryption phase for the record. It
sends reads with the top entry bit set (the rekey client) for slot 0 of two
MAC lines of one page, and DRAM poisons both fills. Once both have failed,
DRAM is clean again and the other 14 slots of both lines are read. Every
read must fail, and DRAM must see no further MAC line fetch. On the design,
all 14 late reads failed with no fetch.

A MAC phase follows it. The bench reads slot 0 of a cold MAC line, writes
slot 1 in the next clock (the write merges into the MSHR that the read has
just taken) and reads slots 2, 1 and 3, first with a clean fill and then with
a poisoned one. With poison, the reads of slots 0, 2 and 3 must fail and the
read of slot 1 must return the written tag, and after the poison is gone a
read of slot 1 (from the installed way) and of slot 4 (which moves the partly
valid line out for a fetch) must return their values. Then it reads 48 cold
MAC lines at once, more than the MSHRs outside the walks' share, and every
read must be answered. The bench models the tracker's side of the MAC
channels: it keeps a write's entry until the write is answered, takes answers
from ``mac_rsp`` and ``mac_ans`` in one clock, and sends a request handed back
with again once more with its own fields. A run fails if no MAC read was
answered from a list. In the default run of ``make test`` the three 16 GiB
seeds (16 KiB cache) answered 38,514, 39,425 and 45,434 MAC reads from
lists and handed back 36,166, 37,040 and 43,100 MAC requests, and the 1 GiB
seed 3 (64 KiB cache) answered 7,884 and handed back 2,783. In the cold
phase 30 or 31 requests were handed back.

Each assertion was shown to fire with a one-line fault in a copy of the RTL.
Each fault was selected by a plusarg in the copy only, one per run, and run
with ``dv/unit/meta/run.sh --quick`` on that copy (16 GiB, 16 KiB cache, seed
1, 2,000 requests, and 200 for the two record faults).

=====  =====================================================================  ==========================
Fault  Change in the copy                                                     First assertion to fire
=====  =====================================================================  ==========================
1      A DRAM fill in the clock of an MSHR bump lands in the bumped MSHR      ``a_mshr_one_writer``
       (``sme_mcache``, ``r_idx``)
2      Bank C takes its registered picks without checking that they are       ``a_mshr_alloc_free``
       still free (``c_pick_fresh`` tied high)
3      Bank C bumps the MSHR named by its pass instead of its lookup hit      ``a_mshr_bump_target``
4      Bank M writes a slot into its free pick instead of its lookup hit      ``a_mshr_write_target``
5      Bank C's new write-back entry is chosen from all eight                 ``a_wb_c_half``
6      Bank M's new write-back entry is chosen from all eight                 ``a_wb_m_half``
7      A new tag in the clock of a bank C fill lands in the filled entry      ``a_wb_one_writer``
       (``sme_mcache``, ``tag_idx``)
8      Bank C's new write-back entry ignores whether it is free               ``a_wb_alloc_free``
9      Bank C bumps the free write-back entry instead of its lookup hit       ``a_wb_bump_target``
10     Bank M ignores its lost-slot record                                    ``a_lost_no_fetch``
11     The first failure of a MAC line clears the rows of the other MAC       ``a_lost_no_fetch``
       lines, which is the one-line record the design had before
=====  =====================================================================  ==========================

With fault 10 in a copy, ``f_rekey_mac_poison`` passed on seeds 1 and 2 in
exactly as many cycles as without it (design ``fe37f16``). So that test never sends a
re-encryption read to a lost slot. ``f_rekey_mac_poison_twice`` does: on the
one-line record it failed on seeds 1 to 4, each time with a lost MAC line
fetched again and a line under it rewritten with ciphertext, and with the
page-wide record it passes seeds 1 and 2 (``dv/tb/run_tests.sh
f_rekey_mac_poison_twice:<seed>``).

The checkers are in every build of ``make test``, and these runs of it
pass with them:

=========================================  =======  ============  ==========  ============
Run                                        Build    Result        Cycles      Checks
=========================================  =======  ============  ==========  ============
Unit, 16 GiB, 16 KiB cache, seed 1         unit     pass          2,341,262   11,221,761
Unit, 16 GiB, 16 KiB cache, seed 2         unit     pass          2,300,284   11,049,535
Unit, 16 GiB, 16 KiB cache, seed 4         unit     pass          2,346,899   11,272,929
Unit, 1 GiB, 64 KiB cache, seed 3          unit     pass          2,890,529   13,791,747
``d_gcm_traffic``, seed 1                  default  pass          395,851     1,775,050
``d_gcm_rmw_meta_fail``, seed 1            default  pass          308,823     1,500,418
``f_rekey_mac_poison``, seed 1             default  pass          384,528     1,746,197
``e_evict_siblings``, seed 1               min      pass          342,358     1,508,443
=========================================  =======  ============  ==========  ============

The stress run (``dv/unit/meta/run.sh --stress``) takes the same cases twice
as deep and adds three 16 GiB seeds: seeds 1, 2 and 4 to 7 with 60,000
requests each (40,000, then 20,000 after the rebuild) and the 1 GiB seed 3
with 120,000, 480,000 requests in all. Its seven cases take almost five
times the default run, so it stays out of ``make test`` and is run by hand.
It has not been run on the current design, and its last whole run (design
``5062f3a``) failed seed 7 on a faulty line logged twice
(``meta_unit_stress`` in ``dv/known_issues.txt``).


Integrity tests with the bus attacker
-------------------------------------

These tests run a 1 GiB region at ``0x40000000`` with its carve-out at
``0x80000000``. Each builds the region and commits one GCM key ID first. Those that fail or
have not run to the end are listed in ``dv/known_issues.txt`` with what was
seen. Reads are checked against the last
plaintext the test wrote to each line. A failed read must carry SLVERR,
poison and zero data, and a read with OKAY and any other data is a leak. The
attacker (see the top-level testbench document) changes the DRAM image
directly and records every injection with its seed, class, address and cycle.

The specification leaves some outcomes open, and the tests accept each of
these readings:

* a counter, node or metadata-poison failure may be logged with the data
  line's address or with the address of the metadata line on its path, and a
  walk that fails several waiting lines may log one entry or more;
* a flipped node may be reported as NODE_TAG or, when the bit sits in the
  version of the counter line below, as CTR_TAG;
* a replay is CTR_TAG when the old counter line is read back, or DATA_TAG
  when the current one is still cached;
* the first failed parent fetch of an eviction walk may log one entry of its
  class or none, and only the second failure logs EVICT_FAIL;
* the nodes of the top level are stored in the carve-out like the others, with
  their versions on chip, so they can be attacked too.

To make the engine read a metadata line back from DRAM, a test reads written
lines in 2,048 pages of the upper half of the region, which is four times
bank M and far more than bank C holds. A fault counts as read back only when
the DRAM model saw a read of the faulted line after the injection.

====================================  ==============================================================
Test                                  Checks
====================================  ==============================================================
``e_attack_campaign``                 1,000 faults on each of twenty seeds, the six classes in turn:
                                      flips in data, MAC, counter and tree lines (levels 1 to 4),
                                      splices of a data line and its MAC slot, and replays of a
                                      data line with its MAC and counter lines. Each victim is
                                      written, metadata is flushed out, the fault injected, the cache
                                      flushed again and the victim read (up to two more flushes if the
                                      faulted line was not read back). A fault is detected when the
                                      read fails with poison and the log holds a matching entry. Every
                                      miss is printed with its seed, and the ``MEASURE`` lines give
                                      faults, detected, missed and the percentage per seed. Target
                                      at least 99.99 %, so no miss on a seed. The 1 GiB build
                                      alone takes 300,000 cycles of each run, which is why the
                                      faults are spread over twenty runs.
``e_attack_layout``                   The attacker's metadata layout against the reference model's for
                                      1 to 16 GiB regions (node levels, a top level of at most 64
                                      nodes, about 14.3 % overhead, every MAC line, node line and slot),
                                      and each attack changing exactly what it names, with ``repair``
                                      undoing it. It needs no integrity RTL.
``e_node_poison``                     Controller poison on a node of each level: every read waiting
                                      on the walk fails, META_POISON is logged, no lockdown with
                                      LOCKDOWN_EN set, and the lines read back once the poison is gone.
``e_mac_partial_writeback``           A MAC line made partly valid by one write is pushed out while a
                                      sibling's read needs another slot; the sibling reads its data.
                                      Odd rounds issue the read at the MAC line's write-back AW and
                                      hold that write's B for 200 to 300 cycles, and at least one of
                                      them must see the read taken before the B and the MAC line
                                      fetched after it. 24 rounds (about 4 million cycles);
                                      ``make test`` runs 4 of them (``+mac_rounds=4``) and
                                      ``make long`` all 24.
``e_mac_read_behind_write``           A GCM write, then reads of its line and of the seven lines that
                                      share its MAC line, 0 to 20 cycles after the write's W beat,
                                      while dirty MAC lines and B responses of 40 to 300 cycles keep
                                      bank M short of write-back room. Gaps, B latencies and read
                                      shapes (single lines, INCR, WRAP) are crossed in 189 rounds,
                                      and every read must return the new data with OKAY.
``e_mac_wait_merge``                  A read starts the fetch of a cold MAC line whose counter line is
                                      on chip, and a full write of another line under that MAC line
                                      follows 0 to 124 cycles later, so its MAC write merges into the
                                      MSHR before, during or after the fill. Both lines read back, and
                                      after the metadata is pushed out every written line reads back.
``e_mac_wait_cold_slots``             Sixteen pages with their counter lines on chip and their MAC
                                      lines in DRAM, and 1,024 random single-line reads with up to 64
                                      in flight, so MAC misses exceed the MSHRs outside the walks'
                                      share and reads wait for room. Every read must be answered.
``e_evict_parent_poison_once``,       A dirty counter line whose eviction walk finds its parent
``e_evict_parent_tamper_once``        poisoned or flipped once: the walk is retried, nothing locks
                                      down, and the line reads back (counterexample 5).
``e_evict_parent_fail_twice``         The same parent failing twice: EVICT_FAIL, lockdown, and GCM
                                      bursts refused.
``e_evict_stuck_wait``                A flipped parent under a dirty counter line, so its eviction
                                      walk fails twice, with a read of the victim's page issued at the
                                      walk's first parent fetch. The waiting read must end with SLVERR
                                      and poison within 50,000 cycles, EVICT_FAIL and lockdown follow,
                                      and a later read of the page ends with SLVERR.
``e_fill_mac_retry``                  Every line of 256 pages written and each counter line cached,
                                      then 4,000 random reads with up to 112 in flight, so that MAC
                                      misses alone run out of MSHRs, and a COMMIT of the key ID a
                                      quarter of the way in. No counter line may be fetched, at least
                                      18 MAC fetches must be out at once, and the COMMIT and every
                                      read must end correct.
``e_fill_mac_merge``                  Full writes of one to three slots of a MAC line that is being
                                      fetched for a read of another slot, 0 to 40 cycles after the
                                      fetch's AR, then reads of the whole group, and again after the
                                      MAC lines are swept out. At least half of the writes must reach
                                      the engine before the fill returns.
``e_fill_mac_poison``                 Controller poison on such a MAC fill while reads of one to four
                                      slots wait on it and a full write of another slot meets it. The
                                      reads fail with SLVERR and poison, exactly one META_POISON entry
                                      names the MAC line, and the written line and the rest of the
                                      group read back correctly then and after a sweep.
``e_fill_cold_pages``                 50 cold pages, each with 16 to 40 reads and writes issued back
                                      to back and as many again 0 to 60 cycles after its counter line
                                      returns from DRAM. Every written line is read back with its
                                      counter line cached and again after a sweep, and every counter
                                      line write-back is checked in DRAM.
``e_fill_retry_relookup``             Counterexample 20 at the ports. With the counter lines of 84
                                      written pages on chip, 18 reads of cold MAC lines hold every MSHR
                                      that MAC misses may take, and reads B and B' of one more cold MAC
                                      line go on bank M's retry list. The controller holds the 18 fills
                                      and lets the first go at a set clock. A full write of a third
                                      line under B's MAC line is issued from 90 cycles before to 20
                                      after that clock, one of 24 steps per slot of the window. B' must
                                      return within 404 cycles of the first fill's R while the other
                                      fills are still held (one DRAM round trip, one 64-clock wake of
                                      the list and four passes of 60 cycles), and every read and write
                                      must end OKAY with the model's data. The performance monitor must
                                      count two answers from the retry list in some step, and in some
                                      step the write's DRAM write must go out before the MAC line's
                                      fetch, which puts its MAC write ahead of B's re-lookup. On seed
                                      1 of the default build in ``make test`` this held in 14 of the
                                      24 steps, 3 cycles ahead at the closest, and B' returned at most
                                      141 cycles after the first fill's R.
``e_fill_list_fairness``              A waiting list against a streaming one. In bank C four reads of
                                      page W wait on its counter line's MSHR while the counter line of
                                      page S, on a lower MSHR, returns four clocks earlier and 3,072
                                      reads of S arrive back to back. In bank M four reads of one cold
                                      MAC line take the higher MSHR, and 1,600 reads of another MAC
                                      line's group pile up on the lower one until both fills return four
                                      clock apart. The last waiting read must return within 128 cycles
                                      for the check, one answer per tracker entry, four for its own
                                      list and 48 for the answer and R beat, all counted from its own
                                      fill's R (308 cycles on the default build, 212 on the min build).
                                      On seed 1 of the default build in ``make test`` the reads
                                      waiting in bank C returned 236 cycles after their fill, behind
                                      65 beats of the stream. In bank M they returned 43 cycles after
                                      their fill, but the 1,600 reads there took about 18,400 cycles,
                                      so no beat of that stream came between, and bank M's lists are
                                      barely put against each other.
``e_rebuild_write_back_in_flight``    A second build while an eviction write-back is stalled in
                                      the controller (counterexample 3).
``e_rebuild_dirty_cache``             A second build over a dirty counter line (counterexample 4).
                                      After either rebuild the line reads as zeros, and its next
                                      write is checked in DRAM against OpenSSL GCM under major 0,
                                      minor 1, with its MAC slot.
``e_evict_node_behind_b``             Counter lines and their node evicted dirty with the write
                                      latency swept from 2 to 150 cycles (counterexample 6).
``e_meta_write_error``                A dirty counter line's write-back answered with SLVERR by the
                                      controller: exactly one META_WRERR entry at the counter line
                                      with key ID 0 and SME_STAT_ERR_12 at 1, then the next read of
                                      the page returns SLVERR with poison and logs exactly one
                                      CTR_TAG entry at the same line.
``e_evict_under_demand_walk``         Review row R4. A dirty counter line is forced out by writes in
                                      its set while a sibling's demand walk holds their parent, whose
                                      fetch the controller answers 3,000 cycles late. The victim must
                                      be written back after the parent returns, with no fetch of the
                                      parent by an eviction walk, then read back through the bumped
                                      version, and a replay of its old image must fail with CTR_TAG.
                                      A round counts only if at least eight writes in the victim's set
                                      had their B while the parent was out, and two must count.
``e_evict_dirty_at_lookup``           Counterexample 8: a counter line installed clean by a read and
                                      made the oldest of a full set, and the first write of its page
                                      sent 0 to 100 clocks after the fetch of another line into the
                                      set is due, one clock apart from round to round. Both outcomes
                                      must occur (the line written back with the increment, or
                                      dropped clean and fetched again), and every increment is checked
                                      in DRAM.
``e_evict_victim_forward``            Counterexample 9: a written counter line made the oldest of a
                                      full set, and a write of its page swept across a fill into the
                                      set. The line must be written back in at least one round, and
                                      every increment is checked in DRAM.
``e_reset_mid_walk``,                 Reset while walks fetch metadata, or during a build, with a
``e_reset_mid_build``                 read and a write of the former GCM key ID in the first cycle
                                      (both refused), then plain traffic, and after the build case a
                                      new build that finishes.
====================================  ==============================================================

Campaign runs
~~~~~~~~~~~~~

Seeds 1 to 13 have been run on the current design with
``dv/tb/run_tests.sh --timeout 7200 e_attack_campaign:<seed>``, the script and
options behind ``make long``, and seeds 14 to 20 have not. Every seed run
detected all of its 1,000 faults with SLVERR and a matching log entry,
printed no ``MISS`` line, and passed its final read-back, leak and
lost-log checks. ``make test`` runs seed 1.

====  ======  ========  =======  =========  =======
Seed  Result  Detected  Missed   Cycles     Checks
====  ======  ========  =======  =========  =======
1     pass    1,000     0        1,617,248  138,903
2     pass    1,000     0        1,868,480  164,081
3     pass    1,000     0        1,864,364  179,072
4     pass    1,000     0        1,872,227  161,240
5     pass    1,000     0        1,871,747  160,290
6     pass    1,000     0        1,869,131  159,943
7     pass    1,000     0        1,620,611  131,889
8     pass    1,000     0        1,618,175  131,618
9     pass    1,000     0        1,873,091  162,367
10    pass    1,000     0        1,871,690  163,562
11    pass    1,000     0        1,780,730  162,097
12    pass    1,000     0        1,868,099  164,961
13    pass    1,000     0        1,782,806  151,451
====  ======  ========  =======  =========  =======

Bank C placement
----------------

``e_evict_under_demand_walk``, ``d_gcm_ctr_forward``,
``e_evict_dirty_at_lookup``, ``e_evict_victim_forward`` and
``d_gcm_rmw_meta_fail`` steer counter lines and nodes into chosen bank C sets.
The specification does not give a line's set, so these tests take it from the
low bits of the line address. Lines that agree modulo 64 lines then share a
set in both builds, and lines that differ modulo 16 are apart in both. To push
a line out, a test reads never-written lines of 24 fresh pages in its set,
which installs clean lines only. A wrong guess shows as a failed check (a line
that the push did not write back, or a fetch that did not happen), never as a
pass.

The ports do not show when a victim leaves its way, which way a fill takes or
where an update is in the bank C pipeline. These tests therefore sweep their
requests around the one event the ports do show, the DRAM return of a counter
line or node, and check the outcome: every response, every metadata write
through the integrity monitor, and each counter line in DRAM after a push. The
tests accept a victim's write-back in any ID class.

The runs below are seed 1 of the default build in ``make test``. Each
builds its region first (299,730 cycles). The other seeds run in ``make
long``.

=============================  ========  ==========
Test                           Result    Cycles
=============================  ========  ==========
``e_evict_under_demand_walk``  pass      313,619
``d_gcm_rmw_meta_fail``        pass      308,823
``f_rekey_taken_counter``      pass      329,148
``d_gcm_ctr_forward``          pass      344,172
``e_evict_dirty_at_lookup``    pass      566,182
``e_evict_victim_forward``     pass      375,289
=============================  ========  ==========

In both counted rounds of ``e_evict_under_demand_walk`` all 24 writes in the
victim's set had their B, and all 24 of their counter lines were back,
while the parent was held, and the victim was written back 71 cycles after
the parent returned, with no second fetch of the parent.
``e_evict_victim_forward`` saw line A written back in all 29 of its rounds.
``e_evict_dirty_at_lookup`` installs a clean A by a read, because A
installed by a write right before B's fill was never evicted by it. A was
written back in 56 of its 101 rounds: in every round up to a gap of 51
clocks, at 53, 54, 56 and 57 clocks, and in none later. The rounds from 52
to 57 were mixed, so there the write's increment and B's fill came close
enough for either to go first. The ports do not show either clock, so we infer from this change of
outcome that some rounds hit the two-clock window of counterexample 8, but it
has not been seen directly. ``d_gcm_ctr_forward`` had its three W beats in consecutive
clocks in all 31 rounds.

Eviction walks that meet
------------------------

``sme_walk`` runs up to four eviction walks side by side with four demand
walks. Two walks can meet on a shared ancestor, a walk can meet a parent that
waits in the write-back buffer, and a demand walk can meet a line that an
eviction walk holds. The tests below drive exactly those meetings. Concurrency
changes only the order of events, not the end state, so their data and DRAM
checks must pass whatever the order. Two of them also check that the walks do
run side by side. ``e_evict_concurrent`` needs parent
fetches of different eviction walks out together and a victim joining another
walk, and ``e_evict_slots_full`` needs demand walks to keep to their 4 of the 8
walk slots. Both tests make these checks last, after the audit and the
read-back, so that a walker without concurrency still shows that it lost
nothing. They run on the
min build (bank C has 16 sets of 8 ways) with the 1 GiB region of the
``d_gcm_*`` tests, at a fixed read latency of 80 cycles.

The tests steer lines into sets by the rule of "Bank C placement" above. A
victim is made the oldest line of its set by eight clean fills, then its own
install, then seven more installs, so the next fill in that set evicts it.
Before the burial the test counts the demand and prefetch fetches of counter
lines and nodes in the victim's set since the victim's own fetch, because each
of them is an install that it did not ask for, and it fills only the rest.
Pages of one level-1 node are written from the highest down, so that no
lookup finds the page below its own in bank C's page table and starts a
prefetch. A prefetch can fetch the next node, which lands in a set that the
test does not steer and may be installed beside the victim in either order.
That fill comes from a trigger, a read of a never-written line in a fresh page
of the victim's set whose nodes were warmed by a read of a sibling page, so the
trigger fetches only its counter line and the fill follows the read by a
fixed time. Two triggers issued a set number of clocks apart then evict two
victims that far apart, and each test prints the gap between the two fills
that it saw on the master port. Ancestors are pushed off chip while still
clean, by 24 fills in their set, and later fills never use pages beneath them.
A round fails if a victim was not written back after its trigger. An eviction
walk that checks and tags four levels can keep the ports quiet for longer than
the 64 clocks that end a drain, so the test waits up to 4,000 more clocks for
the victims' writes before it decides.

A watch on the master port checks the one-copy rule from outside. No counter
line or node may be fetched while an earlier fetch of it is still out, or
between an eviction walk's fetch of it (ID class 2) and the B of the write
that puts it back.

Every test ends the same way. It reads never-written lines of 512 fresh
pages, eight for each counter-line residue modulo 64, which replaces every
way of bank C several times over on the min build. It then audits the tree in
DRAM through the testbench's DRAM model. Every counter line and node on the
path of a written page, below the top level, must carry a tag that is valid
under the version its parent holds in DRAM, and every such counter line must
hold the model's major and minors. A bump still on chip climbs one level per
flush, so the flush is repeated until the audit holds, six times at most, and
a mismatch that is left after that is a lost update. The top level's versions
are on chip, so the read-back checks them: every written line is read through
the engine and must return its data with OKAY, and the error log must hold
nothing that the model does not expect. The integrity monitor checks every
metadata write on the way, so a repeated metadata IV fails at once.

========================  ======  ====================================================================
Test                      Fault   Stimulus
========================  ======  ====================================================================
``e_evict_siblings``              All eight pages under a level-1 node written (two lines each), the
                                  node pushed off chip (and its level-2 parent in odd rounds), then
                                  64 reads in the eight siblings' sets at once, so the eight dirty
                                  counter lines are evicted together. Four rounds
``e_evict_concurrent``            Six rounds of four dirty counter lines under different off-chip
                                  level-1 nodes in different level-3 subtrees, their triggers issued
                                  back to back. Every round must have at least two of the four parent
                                  fetches out at DRAM at once. Then 48 rounds of three dirty siblings
                                  under one off-chip node, the second and third triggered from 88
                                  clocks before to 120 clocks after the first walk's fetch of the
                                  node (steps of 4 before it, of 2 up to 40 after it). At least one
                                  round must serve two or more of them with one fetch and one write
                                  of the node
``e_evict_join_gap``      E1      Two dirty siblings under one off-chip node, their fills 0 to 40
                                  clocks apart in steps of 2, then 60 to 200 in steps of 35
``e_evict_join_offsets``          Two dirty siblings under one off-chip node with its whole chain
                                  pushed off chip, the higher page written first so that no
                                  prefetch starts. A first round with the fills 1,500 clocks apart
                                  measures the first walk's node fetch, node write, node B and last
                                  B after its fill, and later rounds put the second walk's bump at
                                  every clock from 10 before to 10 after its tag request (24 clocks
                                  before the write), the node's B and the last B. Each round needs
                                  every chain line written back, one write of the node per eviction
                                  fetch of it, and the audited tree whole in DRAM
``e_evict_wb_bump``       E2      A level-1 node made dirty by one child's eviction, and another dirty
                                  child of it, evicted -40 to +40 clocks apart in steps of 4 (of 1
                                  from -16 to 0) while the controller stalls AW (60 %) and W (30 %)
                                  and answers writes 40 to 150 cycles late. Every other round pushes
                                  the level-2 node off chip first
``e_evict_grandparent``   E3      Two dirty counter lines under different off-chip level-1 nodes that
                                  share an off-chip level-2 node, their fills 0 to 40 clocks apart in
                                  steps of 4, then 60 to 200 in steps of 35
``e_evict_demand_meets``  E4      A dirty counter line under an off-chip node evicted, and 0 to 240
                                  clocks after its eviction walk fetches the node (steps of 8), a
                                  read of a never-written sibling page and a read of the victim's own
                                  line. Every eighth round the victim's old image is then put back
                                  and its next read must fail with CTR_TAG
``e_evict_slots_full``    E5      256 fresh pages written so bank C fills with dirty counter lines,
                                  then eight rounds of twelve cold reads in different level-3
                                  subtrees interleaved with twelve writes to fresh pages, 0 to 3
                                  clocks apart, at 100 cycles of latency, with AW stalled 70 % and
                                  writes answered 50 to 200 cycles late in half the rounds. Shallow
                                  rounds must have four demand-walk counter-line fetches out at
                                  once and no round more than four, and an eviction-walk fetch must
                                  be out while four are. The cycle watchdog and the hang limit of
                                  20,000 quiet cycles catch a hang
========================  ======  ====================================================================

The faults of the concurrent eviction walks (E1 to E5) and of the stream,
join and timing change (P1 to P5) map to the tests as follows. Each fault
that has a fix in the RTL is also planted as one row of ``dv/mutants.tsv``,
which undoes the fix on one line of a copy of the design (see "Mutants").
These rows run the metadata unit testbench's quick run
(``dv/unit/meta/run.sh --quick``), because it reaches every planted case that
a top-level test would, at a fraction of the cost.

=====  ===========================================  ================================  ===  ==========
Fault  Case                                         Test                              Row  Result
=====  ===========================================  ================================  ===  ==========
E1     A victim joins a walk after the shared       ``e_evict_join_gap``              43   killed
       line was hashed
E2     A bump into a write-back entry after its     ``e_evict_wb_bump``               44   killed
       hash
E3     An ancestor in another walk's buffer         ``e_evict_grandparent``           45   killed
       fetched again
E4     A demand walk meets a line in an eviction    ``e_evict_demand_meets``          46   killed
       walk's buffer
E5     Every walk slot held by demand walks         ``e_evict_slots_full``            47   killed
P1     A failed counter line met by reads on the    ``d_gcm_retry_failed_counter``    48   survived
       retry list                                   and the unit retry case
P2     An install frees its MSHR while an append    unit testbench, wait-list proof        not built
       is in flight to the list table
P3     A join refused just before the holder's B    ``e_evict_join_offsets``          49   survived
P4     Prefetches in flight across a build or an    ``d_gcm_prefetch_rebuild`` and    50   killed
       internal-key commit                          the unit stream case
P5     Installs refused for write-back room         ``d_gcm_perf``                         not built
=====  ===========================================  ================================  ===  ==========

Each row was run alone (``MUTANT_IDS=<row> MUTANT_JOBS=1 MUTANT_ROW_JOBS=2
scripts/mutants.py run build/mutants``). On the unmodified design the quick
run took 3:31 of wall time and 4:56 of CPU time with its build, and the rows
took 3.3 to 6.5 minutes of wall time each on the loaded machine, all on the
bench with its retry and stream cases. Here is how each row ended:

* Row 43 drops ``!ev_asked[j]`` from a holder's join window, so a level takes
  joiners after its tag request. The run stopped on ``a_join_before_tag`` in
  ``sme_walk_chk``.
* Row 44 lets a node's write-back entry take bumps after its walk has hashed
  it. ``a_wb_bump_target`` in ``sme_mcache_wb_chk`` fired.
* Row 45 passes a line held in another walk's eviction buffer as off chip, so
  a second walk claims and fetches it. A log entry named an intact line
  (cycle 477,953), and on the bench before the new cases the watchdog stopped
  the run at cycle 108,133.
* Row 46 lets a demand walk's search look past a line held in an eviction
  buffer, so it fetches the old image. Intact chains were answered with fail
  from cycle 110,073 on.
* Row 47 lets demand walks take all eight walk slots. The engine does not hang
  with it, since every eviction walk has its own logic in ``sme_walk``, so
  what stops it is the bench's limit of four counter-line fetches out at once
  on the MSHR port, the limit that ``e_evict_slots_full`` checks at the top
  level. It failed at cycle 61,667, in the burst case.
* Row 48 ends the retry list's flush at its first pop instead of the
  recorded tail. It survived the bench's retry case, which fetched and logged
  each failed line once with it, so that case does not show reads still on
  the retry list when the line fails. It also survives
  ``d_gcm_retry_failed_counter:1`` and ``d_gcm_retry_failed_mac:1`` as its
  tests, the counter test's late read included, in exactly the cycles of the
  design (``mutant_p1_survives`` in ``dv/known_issues.txt``).
* Row 49 wakes a refused join only on its holder's release at the last B. It
  survived the quick run and a run of the same build with 20,000 requests
  (``META_REQUESTS=20000``, 2,298,283 cycles). ``e_evict_join_offsets``, the
  top-level test of that window, passes on the unmodified design, and the row
  survives it too (``mutant_p3_survives`` in ``dv/known_issues.txt``).
* Row 50 drops the pending build and commit from the prefetch gate
  (``pf_allow`` in ``sme_mcache``). ``a_pf_no_build`` in
  ``sme_mcache_pf_chk`` fired in the bench's stream case, with a prefetch
  issued while the stop was pending. ``d_gcm_prefetch_rebuild`` checks the
  port-level outcome of P4 and passes on the unmodified design, but it was
  not run against the row, so the kill is shown by that checker only.

Rows 48 and 49 stay in the table with active=no, and ``dv/known_issues.txt``
lists them (``mutant_p1_survives``, ``mutant_p3_survives``). P2 (an install
that counts the appends still in flight to the list table) and P5 (posted
metadata writes) are fixes that are not built yet, so no row can undo them.
Their tests are the ones the review names, and ``meta_posted_writes`` in
``dv/known_issues.txt`` gives what is missing for P5.

The bench's default run (``dv/unit/meta/run.sh``), with the retry and
stream cases and the fetch limit, passes in ``make test``, each case with at
most four counter-line fetches out at once.

The runs below are seed 1 of each test on the min build in ``make test``.
Each run builds its region first (299,730 cycles).

========================  ======  ==========
Test                      Result  Cycles
========================  ======  ==========
``e_evict_siblings``      pass    342,358
``e_evict_concurrent``    pass    619,325
``e_evict_join_gap``      pass    424,146
``e_evict_join_offsets``  pass    707,124
``e_evict_wb_bump``       pass    481,197
``e_evict_grandparent``   pass    421,273
``e_evict_demand_meets``  pass    425,147
``e_evict_slots_full``    pass    382,407
========================  ======  ==========

Here is what the runs showed on the master port. In ``e_evict_concurrent``
all six rounds had the parent fetches of all four victims out at DRAM at
once, and all 48 join rounds served two or more siblings with one fetch and
one write of their node. In ``e_evict_join_gap`` the shared node was
fetched once in 23 of the 26 rounds (twice at gaps of 130 clocks and more),
and in ``e_evict_grandparent`` the shared level-2 node once in 13 of 16. In
``e_evict_siblings`` the eight siblings took 4, 7, 5 and 5 fetches of their
node in the four rounds. In ``e_evict_slots_full`` every round reached four
demand-walk counter-line fetches out at once and none more, and an
eviction-walk fetch was out in 879 clocks while four were. With the single
eviction walk of design ``9cb8d20``, ``e_evict_concurrent`` and
``e_evict_slots_full`` failed these last checks while every data and DRAM
check passed, so the checks can fail.

The ports show neither when a walk hashes a line nor when a victim takes a
write-back entry, so which gaps fall inside each fault's window is not known.
Mutant rows 35 (a join after the hash) and 36 (a bump into a write-back entry
whose walk has asked for its tag) apply two of the faults to a copy of the
design, and ``make mutants`` runs the eviction tests against them. Rows 43
to 47 plant E1 to E5 as the review gives them and run the metadata unit
testbench (see the table above). The
grandparent case runs on 1 GiB rather than 16 GiB, because it needs only two
off-chip levels and a 16 GiB build alone is about 4.8 million cycles.

Bad input, statistics and region sizes
--------------------------------------

These tests check the statistics counters against the reference model at the
end of each run. The line counts per mode, POISON, SLVERR, REKEYS and every
SME_STAT_ERR_n must match it exactly. Of the metadata counters, META_HIT plus
META_MISS must equal the lookups the model expects (a counter request and a MAC slot
read per GCM read line, one counter request per full GCM write line and one
more when its minor overflows, and for a partial GCM write the two lookups of
its read half plus the request that takes its minor). WALKS may not exceed META_MISS, and WALKS,
META_MISS and EVICTIONS must be nonzero where the test forced fetches or
evictions and zero while no GCM line has run. Every ``g_noisy_*`` test builds a
1 GiB region at 1 GiB with its carve-out at 2 GiB and runs bypass, XTS and GCM
traffic side by side with backpressure on every channel.

=========================  ==================================================================
Test                       What it checks
=========================  ==================================================================
``g_regs_header``          ``include/sme_regs.h`` against the register table of the
                           specification, typed into the test: every register named with its
                           offset, every offset the header names mapped, fields as one run of
                           bits matching the specified field, the log classes and limits.
                           Through APB: reset values, RO, RW, RW1C and WO behaviour, all ones
                           written and read back as exactly the specified bits, CFG_LOCK, and
                           PSLVERR on every other word offset
``g_noisy_refusals``       Every refused kind (key ID off, zeroized or above NUM_KEYS, FIXED
                           and reserved bursts, AxSIZE, AxLOCK, INCR over 4 KiB, bad WRAP,
                           carve-out, region and lockdown) and WLAST errors mixed into legal
                           traffic of all three modes, then a DATA_TAG with LOCKDOWN_EN and
                           the same mix with GCM bursts refused
``g_noisy_poison``         Controller poison and error responses on data lines of all three
                           modes, lines written with WUSER poison, META_POISON on a counter
                           line and a level-1 node (a read and a write waiting on them), and
                           CTR_TAG, NODE_TAG and DATA_TAG from flipped tag and data bits, each
                           logged in its own class
``g_noisy_hammer``         One GCM line written 200 times beside traffic of all three modes:
                           three page re-encryptions, counted in REKEYS
``g_noisy_reset_walk``     Reset while demand walks fetch metadata, with bursts presented in
                           the first cycle the engine runs, then statistics and log from zero,
                           GCM COMMIT answering NOT_BUILT, and plain traffic with failures
``g_noisy_reset_rekey``    The same with the reset while a page is re-encrypted (after the
                           first re-encryption read on the master port)
``g_stat_rekey``           One line written to overflow seven times on quiet ports, with
                           META_HIT + META_MISS compared after every step: one line or all
                           lines of the page written, partial writes, the page read right
                           behind the overflowing write, writes of the same line queued
                           across it, and full and partial writes of other lines behind it
``g_stat_zero``            GCM reads and partial writes of lines never written since the
                           build, beside a full write, a read and a partial write of a
                           written line, on quiet ports with META_HIT + META_MISS compared
                           after every step
``g_size_region``          A 2 GiB (seed 1), 4 GiB (seed 2) or 16 GiB (seed 3, or
                           ``+region_gib=N``) region build, then two GCM key IDs on 2,048
                           pages spread over the whole region: one write per page to push
                           dirty counter lines out, random bursts and a read of every page,
                           checked by the model and the integrity monitor
=========================  ==================================================================

Like the re-encryption tests, the ``g_noisy_*`` and ``g_stat_rekey`` benches
hand every DRAM write of a data line to the model first, so a write in flight
at an overflow may fall on either side of it.

``make test`` runs the first seed of each ``g_noisy_*`` and ``g_stat_*``
test. ``make long`` runs every seed of them and all three seeds of
``g_size_region``, and then the 16 GiB seed again on the min build. That run
is the top-level stress of the eviction deadlock case (design review, row 1).
With a 16 KiB cache, the write to each of the 2,048 pages pushes out dirty
counter lines whose parents are mostly not cached, and the test's cycle
watchdog (twice the build's line count plus 3 million cycles) turns a deadlock
into a failure. No region size runs in ``make test``, because a 16 GiB build
alone is about 4.8 million cycles.

No ``g_size_region`` case has been run on the current design. The table
gives the last run of each, made with ``dv/tb/run_tests.sh``, the script
behind ``make long``, on designs before the wait lists: seeds 1 and 2 and
the min build's seed 3 as recorded with commit ``e5d13c6``, and the default
build's seed 3 with commit ``7a0c1c5``. Write-backs are the counter lines
and nodes that the integrity monitor saw written to DRAM.

====  =======  ======  ======  =========  ==========================
Seed  Build    Region  Result  Cycles     Write-backs
====  =======  ======  ======  =========  ==========================
1     default  2 GiB   pass    1,325,416  2,781 counter, 11,726 node
2     default  4 GiB   pass    1,972,260  2,809 counter, 12,452 node
3     min      16 GiB  pass    5,680,903  2,797 counter, 14,753 node
3     default  16 GiB  pass    5,632,910  2,804 counter, 14,780 node
====  =======  ======  ======  =========  ==========================

The min build's 16 GiB case (``dv/tb/run_tests.sh --config min
g_size_region:3``) also passed, in 5,227,471 cycles with 24,624,265 checks,
on a version of commit ``5062f3a`` (the tracker's park buffer) without that
commit's tweak hand-off fix.

Re-encryption tests
-------------------

These tests build the same 1 GiB region as the ``d_gcm_*`` tests and force
minor overflows. A line that has taken its minor 63 overflows on its next
write, so hammering a line from a fresh build re-encrypts its page on the
64th write and every 64 writes after that. Beside the integrity monitor, each
test hands every DRAM write of a data line to the model first. A write to
another line of the page that is in flight at an overflow may take its counter
before the hand-over or be held until the release (see "Ordering and
collisions" in the interface specification), and the first DRAM write of that
line tells the model which of the two happened. Both orders leave the same
plaintext, so reads are checked the same way in either case.
``SME_STAT_REKEYS`` is read after each drain and compared with the number of
overflows the test caused, and every statistics counter that does not depend
on timing is compared with the model at the end.

==============================  ==================================================================
Test                            What it checks
==============================  ==================================================================
``f_rekey_hammer_count``        Three blocks of 64 writes to one line (every seventh partial) and
                                five more, with neighbours of two key IDs and never-written lines
                                on the page: SME_STAT_REKEYS and the line's counter after each
                                block, the page's counter line and MAC slots in DRAM after a
                                metadata sweep, one data write per line of the page per
                                re-encryption, and a fresh (key, IV) pair for every data write
``f_rekey_inflight``            Counterexample 1 (a full write one clock ahead of the overflowing
                                one, with the controller's write channels stalled), a read whose
                                fetch is out at the overflow, then random reads and full and
                                partial writes of two key IDs on the page around three overflows,
                                with backpressure and gaps on every port
``f_rekey_read_burst``          Same-ID read bursts across the page, one of them waiting on an
                                older write to one of its lines, while another line overflows,
                                with RREADY low half of the time (review row 4)
``f_rekey_ctr_miss``            Counterexample 2: after a metadata sweep, a read ahead of an
                                overflow of its page, a partial write ahead of one, and both, at
                                100 cycles of latency; the case is tried on fresh pages if a
                                counter line was not fetched again (review row 6)
``f_rekey_two_keys``            Two key IDs on one page. The second overflows a line the first
                                wrote last after its partial write to that line failed, and the
                                first overflows a line of its own. Each key ID reads its lines and
                                gets SLVERR with DATA_TAG on the other's (review rows 5 and R2)
``f_rekey_flipped``             A flipped line found by the re-encryption: REKEY_TAG without
                                lockdown although LOCKDOWN_EN is set, zeros and a zero tag in DRAM,
                                then reads that fail after the attacker complements the stored tag,
                                writes other data and replays the line's last valid ciphertext
                                and tag, until a full write restores it (review row R1)
``f_rekey_double``              Two lines of one page at minor 63 written back to back with the
                                controller's write channels stalled: one re-encryption in
                                SME_STAT_REKEYS and the second write at minor 1. Two other lines
                                come back from the re-encryption's fetch with poison and an error
                                response, and the log and the page's metadata are checked
``f_rekey_slot_reserved``       The reserved bit set by the attacker in the DRAM slot of one
                                line of the page, with its MAC line out of the cache: the
                                re-encryption fetches the slot and logs REKEY_TAG for that line
                                without lockdown, and the line reads as a failure with zeros, a
                                zero tag and a clear reserved bit in DRAM until a full write
``f_rekey_mac_poison_twice``    Two MAC lines of one page poisoned on their re-encryption fetch,
                                answered in either order 0 to 48 cycles apart, in every fourth
                                round with the page's other MAC lines answered 600 cycles late.
                                One META_POISON per MAC line, and every line under either one is
                                rewritten as zeros with a zero tag under key ID 0 and fails its
                                read. Twelve pages per seed (rule 10 of the metadata protocol)
``f_rekey_reset``               Reset once the re-encryption has rewritten part of the page, with a
                                GCM read and write, LOAD_DATA and a SME_STATUS read in the first
                                cycle after it, statistics zero, then a new build and another
                                overflow of the page
``f_rekey_key_update``          COMMIT of the overflowing key ID right after the overflowing W
                                beat: the page is re-encrypted under the old key, whose lines then
                                fail under the new one. ZEROIZE of the overflowing key ID the same
                                way, then an overflow by the other key ID that rewrites the zeroized
                                key ID's lines with REKEY_KEY and no lockdown
``f_rekey_write_error``         SLVERR from the controller on three line writes of a
                                re-encryption (a line of the writer's key ID, one of another key
                                ID, a never-written line) beside two flipped lines: REKEY_TAG
                                entries in line order, then one DRAM_WRERR per failed write, and
                                every read of those lines fails with DATA_TAG until the line is
                                written again
``f_rekey_meta_write_error``    SLVERR on the write-back of a re-encrypted page's counter line,
                                and on a second page of a MAC line: one META_WRERR at the
                                metadata line with key ID 0, then each read of the lines under it
                                returns its data or fails with a log entry, since the outcome is
                                not specified
``f_rekey_taken_counter``       Review row R3: a full write and an overflowing write of one page
                                with their W beats accepted in consecutive clocks (the test fails
                                otherwise), both orders, and with the controller's write channels
                                stalled, on two pages. No log entry, SME_STAT_REKEYS per overflow
``f_rekey_rmw_read_out``        Eight pages 16 MiB apart, each with one line at minor 63 and its
                                counter and MAC lines pushed out of the cache by cold writes of
                                another key ID. Then back to back the overflowing writes and, per
                                page, a 16-line read and a partial write of line 55 by its last
                                writer, whose read half is out while the page is held (the test
                                fails if no page shows that order on the master port). Every
                                partial write answers OKAY, and line 55 reads back as the merge
                                and opens with OpenSSL under major + 1. Seed 2 adds partial writes
                                of the other key ID to its own lines in the same phase
``f_rekey_perf``                At 100 cycles of latency, write throughput of a hammer stream of
                                ten overflows against a warm sequential stream, and the B gap at
                                each overflow against the median gap, printed as ``MEASURE`` lines.
                                No target is specified for it, and data is still checked.
==============================  ==================================================================

Each test runs on the seeds it lists (``dv/tb/run_tests.sh f_rekey_inflight``
runs all three).

Mutants
-------

``dv/mutants.tsv`` holds the one-line RTL faults, one row each: the file and
line, the operator, the old and new text, the test that should catch the
fault, and a note. ``make mutants`` (``scripts/mutants.py run``) applies
each active row to its own copy of the RTL, checks that the copy still
builds, and then runs the row's test. The row is killed when that test
reports a failing check or a bound checker's assertion fires. A time-out,
a testbench that does not build or an exit code without a failing check is
an error, never a kill.

A survivor that cannot change behaviour is settled in one of two ways, and
its note says which:

* ``proved: eqy <config>``. The runner skips the test and runs eqy with
  that config on the unit that holds the line, reading the project as gold
  and the mutated copy as gate. Only a finished proof in which every
  partition passed counts. A failed partition, a time-out, a missing tool
  or output the runner does not recognise is a failure.
* ``waived:`` with the reason. At most two rows may be waived.

The closing line counts the rows killed, proved, waived and failed, and
``make mutants`` fails when any row failed. ``MUTANT_IDS=17,29`` runs only
the listed rows.

The proofs live in ``dv/formal/mutants``. Each config turns every flop into a
matched pair of ports (``expose -evert-dff``), so the check is
combinational, and merges the partitions into one miter, because eqy would
otherwise start the solver once per bit. ``sme_ghash`` is read through the
flat-port harness of its unit testbench (``sme_ghash_tb``), since its ports
are interfaces, and its six multipliers are boxed. Their file is never
mutated, and their XOR trees would dominate the run.

==========  =============================  ====================================================
Row         Unit and line                  Settled by
==========  =============================  ====================================================
5           ``sme_keys``, settle count     waived, equal drain cycle as built, because the
                                           tracker holds ``trk_busy`` two cycles after a hold
                                           change
6           ``sme_keys``, reset value of   waived, every accepted command overwrites it before
            ``cmd_commit``                 the done state reads it
17          ``sme_ghash``, stage 1 loop    ``dv/formal/mutants/sme_ghash.eqy``
29          ``sme_mcache_wb``, eviction    ``dv/formal/mutants/sme_mcache_wb.eqy``
            buffer loop
==========  =============================  ====================================================

The table's history was read back to its first commit. Rows 14, 15 and 23
left it when their lines were gone, and none of the three was a survivor
then, so no survivor was dropped. Row 25 was drawn and left out in the commit that drew
it, with no reason recorded. Its line (a loop bound in ``sme_rekey``) no
longer exists, so the row was not added back. Row 1's old text was rewritten
once to follow its line when the slave port's address register changed. No
row was redrawn.

Rows 5 and 6 depend on the tracker or on the order of commands, so a proof
on ``sme_keys`` alone, with its registers matched one to one, cannot settle
them. They have not been tried with eqy.

Both proofs pass in under two minutes of eqy each on one core
(``MUTANT_IDS=17,29 scripts/mutants.py run build/mutants_proof``). To show
that they can fail, each config was also run by hand against a copy with a
fault that changes behaviour. With row 16's inverted reset in ``sme_ghash``,
and with the ``sme_mcache_wb`` loop of row 29 started at 0 instead of 1, eqy
ended in FAIL both times.

Rows 37 to 42 come from a second draw, made once every unit had rows of its
own. ``scripts/mutants.py draw all 4 - --exclude FILES`` draws across the unit
folders (``rtl/common`` included) with the same shuf stream and operator list,
half in control logic, and skips lines already in the table. Files that were
being rewritten at the time were left out: bank C and bank M,
``sme_mcache.sv``, the pending table and ``sme_trk_gcm.sv``. The wait-list
table was new and had no rows, so ``draw all 2 - --only
rtl/mcache/sme_mcache_wait.sv`` drew two lines from it alone. The tests were
chosen after the draw and committed with the rows before the first run. The
wait-list rows run its proof, which prints a line starting with ``FAIL`` on a
counterexample, so the runner counts it as a failing check.

===  ==============================================  ====================================  ======
Row  Unit and line                                   Test                                  Result
===  ==============================================  ====================================  ======
37   ``sme_csr``, BUILT cleared only when a build    ``d_gcm_build``                       killed
     starts and ENABLE is cleared together
38   ``sme_rekey``, build AES requests outside the   ``dv/unit/rekey/run.sh``              killed
     line state
39   ``sme_mcache_mshr``, bank M's lookup never      ``d_gcm_traffic:1``                   killed
     finds an MSHR
40   ``sme_axi_in_decode``, carve-out compare with   ``a_refusals``, ``b_reg_region``      killed
     OR instead of XOR
41   ``sme_mcache_wait``, ``nonempty`` not cleared   ``sme_mcache_wait`` proof             killed
     at reset
42   ``sme_mcache_wait``, a pop hands the head to    ``sme_mcache_wait`` proof             killed
     an append to its list even when the list
     does not empty
===  ==============================================  ====================================  ======

Row 39 survived its first test, the metadata unit testbench's quick run,
twice. Reading bank M, with ``m_look_hit`` held low it no longer sees the
MSHR that is fetching a MAC line, so a read of another slot of that line
takes a second MSHR, and a write of a slot validates a second copy in a way.
The row now runs ``d_gcm_traffic:1``, whose cold pages send many slot reads
of one MAC line into bank M while it is fetched. With the mutant that test
stops at cycle 300,449 on ``a_one_copy_mshr`` in ``sme_mcache_chk`` (two busy
MSHRs hold one line), and the unmodified design passes it.

Rows 43 to 50 plant review faults E1 to E5, P1, P3 and P4, one line each,
and "Eviction walks that meet" gives their results: six killed, and rows 48
and 49 survive and are inactive. Row 3 (the slave port's B ready, ``&&`` to
``||`` on line 477 of ``sme_axi_in.sv``) is killed by its first test,
``a_bypass_shapes`` seed 1 (``MUTANT_IDS=3 scripts/mutants.py run
build/mutants``). There an assertion of the slave port's checker
(``sme_axi_in_chk``), which requires both response readies to stay low until
the engine runs, fires in the first cycles after reset, so the row does not
show whether a test would catch a B lost behind a full B path. Rows 37 to 42 were run one or two at a time
(``MUTANT_IDS=37,38,39,40 MUTANT_JOBS=2 MUTANT_ROW_JOBS=1 scripts/mutants.py
run build/mutants``, then rows 39, 41 and 42 again).

Formal proofs
-------------

Some of what simulation misses most easily lives in small units: a queue
that is full and drains in the same clock, every requester of a grant
turning urgent at once, or a wait list that is appended to and popped in the
same clock. We prove these units with SymbiYosys. Each proof in
``dv/formal/proofs`` is a harness module that wraps one unit at small sizes,
drives its inputs freely within a few assumptions and keeps shadow state
beside it, such as an occupancy count, one tracked entry or a wait counter.
Yosys takes only immediate assertions, so the harnesses are written with
those.

Every property is also written as concurrent SVA in a checker in
``rtl/chk`` that is bound into every instance of the unit, so each Verilator
run with ``--assert`` checks it inside the whole design. The harness
assumptions become assertions in the twin. For example, the wait-list
harness assumes that a bank appends only an entry that is on no list, and
``a_wait_append_free`` checks in simulation that banks C and M really do so.

Order is shown with a tracked entry. The harness marks one accepted entry,
chosen by a free input, and records its data and the number of entries
ahead of it, which it counts down on every pop. The pop that finds that
number at zero must carry the recorded data, and until then the entry must
still be inside. The solver may mark any entry, so every entry leaves in
order, exactly once and unchanged. The simulation twins keep a queue of the
entries inside instead.

``make formal`` runs every proof, ``JOBS`` at a time (two by default), and
prints one line per proof with its mode, engine, depth, result and time.
Every proof runs in mode prove, and every pass holds at any depth. With abc
pdr the engine finds its own invariant. With smtbmc and yices it is a
k-induction of the length in the table, whose base case also checks that
many cycles after reset. The strengthening invariant is written into each
harness under "Induction helpers": the write pointer of ``sme_fifo`` is the
read pointer plus the count and the tracked entry sits in memory at its
place, the log's pointers differ by its count, and so on. ``make formal``
prints such a pass as ``unbounded (k=16)``. In the run for this table,
``sme_fifo_d32`` (k = 4), ``sme_axi_in_split`` (16) and ``sme_csr_log`` (8)
each ended in "successful proof by k-induction", so none of them is a bounded
proof. The target fails on any result but PASS, so a counterexample, an
undecided induction (UNKNOWN), an error or a proof that runs past its limit
of 300 s fails it.

.. list-table::
   :header-rows: 1
   :widths: 28 18 14 18 22

   * - Property
     - Unit and sizes
     - Proof
     - Mode and depth
     - SVA twin (checker)
   * - No overflow or underflow, count equals entries inside, order kept,
       nothing lost or duplicated
     - ``sme_fifo``, 4-bit entries, depths 2, 3 and 4, and 32 as in
       ``sme_walk``
     - ``sme_fifo_d2``, ``sme_fifo_d3``, ``sme_fifo_d4``, ``sme_fifo_d32``
     - prove, abc pdr, unbounded (depth 32: smtbmc yices, k = 4, unbounded)
     - ``a_fifo_no_overflow``, ``a_fifo_no_underflow`` (``sme_fifo_chk``),
       ``a_order`` (``sme_order_chk`` inside it)
   * - The same for the two-entry slice, and a stalled output holds its entry
     - ``sme_axi_in_skid``, 4-bit entries
     - ``sme_axi_in_skid``
     - prove, abc pdr, unbounded
     - ``a_skid_no_overflow``, ``a_skid_no_underflow``,
       ``a_skid_stall_hold`` (``sme_axi_in_skid_chk``), ``a_order``
       (``sme_order_chk`` inside it)
   * - No request waits more than AGE_LIMIT + REQUESTERS - 1 cycles without
       a grant, at most one grant, only to a requester
     - ``sme_grant`` with 5 requesters and AGE_LIMIT 48 (data group of
       ``sme_aes``) and with 4 and 48 (mask lane of ``sme_aes``)
     - ``sme_grant_aes``, ``sme_grant_mask``
     - prove, abc pdr, unbounded
     - ``a_grant_age_bound``, ``a_grant_age_served``, ``a_grant_one``
       (``sme_grant_chk``)
   * - A burst gives exactly AxLEN + 1 lines, first and last marked, the next
       burst loads only with the last line, INCR lines count up and WRAP
       lines stay in their aligned window, other fields unchanged
     - ``sme_axi_in_split``, full size
     - ``sme_axi_in_split``
     - prove, smtbmc yices, k = 16, unbounded
     - ``a_split_line_count``, ``a_split_line_address``, assumptions
       ``a_split_burst_shape``, ``a_split_advance_valid``
       (``sme_axi_in_split_chk``)
   * - Entries waiting plus entries popped plus the lost count equal the
       pushes until the lost count saturates, which it never does early, a
       push is lost only when the log fills, and entries leave in arrival
       order with the sources of one cycle in source order (slave port,
       tracker, metadata)
     - ``sme_csr_log``, full size (16 entries, 16-bit lost count)
     - ``sme_csr_log``
     - prove, smtbmc yices, k = 8, unbounded
     - ``a_log_accounted``, ``a_log_saturated``, ``a_log_lost_full``,
       ``a_log_no_overflow``, ``a_log_order`` (``sme_csr_log_chk``)
   * - No entry is on two lists, every appended entry is popped exactly
       once with its info, each list pops in append order, and
       ``nonempty`` follows the entries waiting
     - ``sme_mcache_wait``, 4 entries, 3 lists, 2-bit info
     - ``sme_mcache_wait``
     - prove, smtbmc yices, k = 6, unbounded
     - ``a_wait_one_list``, ``a_wait_order``, ``a_wait_nonempty``,
       assumptions ``a_wait_append_free``, ``a_wait_pop_held``
       (``sme_mcache_wait_chk``)
   * - Two clocks after a load, the split increment equals the loaded value
       plus one, for every 58-bit value (the low half all ones included),
       and the value holds until the next load
     - ``sme_inc_split`` at 58 bits, as ``sme_rekey_page`` forms a page's
       new major
     - ``sme_inc_split``
     - prove, abc pdr, unbounded
     - ``a_page_iv_major``, ``a_page_iv_mask`` (``sme_rekey_chk``)

The wait bound of ``sme_grant`` holds only while AGE_LIMIT is at least
REQUESTERS - 1. Below that, a requester that was served while urgent can
turn urgent again and go ahead of a higher-numbered one for a second time.
The grant harness, run by hand with 4 requesters, gives a counterexample at
AGE_LIMIT 1 and 2 and a proof at 3. Both instances in the design are far
above the limit. For any instance below it, ``sme_grant_chk`` raises an
elaboration error, which fails ``make lint`` (slang stops, and Verilator
reports USERERROR).

Where a property is about state without a port, the harness reads it by
hierarchical reference. The wait-list proof reads the table's heads, tails
and links this way.

The wait-list harness keeps each list as a shadow queue of entries in append
order. The banks may append only an entry that is on no list, or the one
that leaves its list by the pop of the same clock, and may pop only a list
that holds something. The table's own heads, tails and links are then
checked against the queues: a list's head is its first entry, its tail its
last, and the link of every entry but the last names the entry behind it.
Together with the rule that an entry sits in at most one place of all the
queues, this is the induction invariant, and it also means that no chain of
links reaches an entry of another list. A shadow rank per entry instead
would need a counting argument in the invariant (distinct ranks below the
count fill every place), and at 8 entries and 3 lists neither yices nor abc
pdr finishes that in 300 s. With the queues the proof closes at 4 entries
and 3 lists, while 8 entries still time out. Four
entries already cover lists of every length from one to full, a pop and an
append of one list in the same clock at each length and the re-append of an
entry that leaves, and nothing in the table depends on the entry count but
its index width. At k = 6 the base case finds a counterexample for the
test bug below, which needs three entries on one list and a pop. At k = 2
the induction closes as well, but the bug then ends in UNKNOWN, not in a
counterexample.

In the bound checker the same properties are read at the ports, since the
banks may add a registered head read, and an entry that turned up on two
lists would come out of a list it was never appended to
(``a_wait_one_list``). Both banks instantiate the table, so the checker runs
in every top-level and metadata unit testbench run.

What the proofs leave out:

* Progress within a bound is not proved for the wait lists. The table pops
  only when its bank asks, and which list a bank pops is decided by its
  answer engine, which no proof covers. The wait-list model and the cycle
  watchdogs of the tests cover it instead.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

To show that each proof can fail, ``dv/formal/proofs/run.py --faults``
applies one deliberate test bug per row of ``dv/formal/proofs/faults.tsv``
to a copy of ``rtl/`` and runs the proof on it. Only a counterexample
(FAIL) counts as caught, never an error, an undecided proof or a time-out.
These faults are test bugs made on purpose and never enter the product.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Proof
     - Fault (file, old text, new text)
     - Result
   * - ``sme_fifo_d2``
     - ``sme_fifo.sv``: ``mem[wr_ptr] <= in_data`` becomes
       ``mem[rd_ptr] <= in_data``
     - FAIL (caught)
   * - ``sme_fifo_d3``
     - ``sme_fifo.sv``: the write pointer wraps at ``DEPTH - 2`` instead of
       ``DEPTH - 1``
     - FAIL (caught)
   * - ``sme_fifo_d4``
     - ``sme_fifo.sv``: ``in_ready`` tied to ``1'b1``
     - FAIL (caught)
   * - ``sme_fifo_d32``
     - ``sme_fifo.sv``: ``mem[wr_ptr] <= in_data`` becomes
       ``mem[rd_ptr] <= in_data``
     - FAIL (caught)
   * - ``sme_axi_in_skid``
     - ``sme_axi_in_skid.sv``: the output register always loads ``in_data``,
       never the spare entry
     - FAIL (caught)
   * - ``sme_grant_aes``
     - ``sme_grant.sv``: ``candidates = req_valid``, so urgent requesters no
       longer go first
     - FAIL (caught)
   * - ``sme_grant_mask``
     - ``sme_grant.sv``: ``age[i] <= age[i]``, so no requester turns urgent
     - FAIL (caught)
   * - ``sme_axi_in_split``
     - ``sme_axi_in_pkg.sv``: the WRAP next-line function swaps the mask and
       its complement
     - FAIL (caught)
   * - ``sme_axi_in_split``
     - ``sme_axi_in_split.sv``: ``cur_last`` when ``cur.len == 8'd1``
     - FAIL (caught)
   * - ``sme_csr_log``
     - ``sme_csr_log.sv``: a source writes while ``written <= space``
       instead of ``<``
     - FAIL (caught)
   * - ``sme_csr_log``
     - ``sme_csr_log.sv``: every source of a cycle writes at position 0
     - FAIL (caught)
   * - ``sme_mcache_wait``
     - ``sme_mcache_wait.sv``: an append links its entry behind the head of
       its list instead of the tail
     - FAIL (caught)
   * - ``sme_inc_split``
     - ``sme_inc_split.sv``: the low carry is taken from one bit fewer
     - FAIL (caught)
   * - ``sme_inc_split``
     - ``sme_inc_split.sv``: the high half never takes the carry
     - FAIL (caught)

Coverage
--------

``make coverage`` is ``make test`` with ``COVERAGE=1``. Every testbench build
(both top-level builds and the four unit testbenches) then carries Verilator's
line, branch, toggle and cover-property counters, and every run writes its own
data file into ``cov`` of its suite's build folder, with the functional bins of
the top-level harness beside it. ``scripts/coverage.py`` merges the data files
with ``verilator_coverage``, counts the points of each unit and reads the bins
back. CI does not run it yet (see below).

A unit is its ``rtl/<unit>`` folder and the modules of ``rtl/common`` that it
instantiates. Verilator gives a point to every statement block (type line) and
to every arm of an ``if`` and every ``case`` item (type branch), and we count
both kinds together as the unit's line figure. Each unit must reach 90 % of
it. Toggle points are reported for every unit, with no target, and
``COVERAGE_TOGGLE_WIDTH=0`` leaves them out of every build. Verilator merges
the instances of one module into a single point, so a line of ``sme_fifo``
(used by ``sme_axi_out``, ``sme_trk`` and ``sme_walk``) counts as covered in
all three once any instance has run it. The top level, the interfaces and
the packages are reported together as ``other``, with no target.

The target fails on a missing suite, a data file line that does not parse, a
unit under 90 % that ``dv/known_issues.txt`` does not list (a line starting
``coverage_<unit>``), or a bin that was never hit and is not in the table of
uncovered bins below. ``build/coverage/uncovered_lines.txt`` lists every
line and branch point that no run reached, and ``build/coverage/annotated``
holds the sources with their counts.

Exclusions
~~~~~~~~~~

===============================  ==================================  ==========================================
What                             How                                 Why
===============================  ==================================  ==========================================
Bound checkers (``rtl/chk``)     ``coverage_off`` in                 Not design. Their cover properties are
                                 ``dv/tb/sme_tb_cov.vlt``            still read, as functional bins.
Testbench modules (``dv``)       ``coverage_off``, same file         Not design
``sme_aes_round``                ``coverage_off``, same file         Its toggle points, unrolled per block
                                                                     and column, were 177,000 of the
                                                                     336,000 points in every run's file.
                                                                     It has no branch but the last-round
                                                                     choice and the reset, and the
                                                                     ``sme_aes`` unit testbench checks every
                                                                     round result against OpenSSL.
Toggles of signals wider than    ``--coverage-max-width 32``         Toggle counters on every signal up to
32 bits                          (``COVERAGE_TOGGLE_WIDTH``)         256 bits made the runs three to five
                                                                     times slower (see the cost below).
                                                                     Data, keys, pads, tags and addresses
                                                                     are left out, and control state,
                                                                     counts, indices and IDs stay in.
===============================  ==================================  ==========================================

Functional bins
~~~~~~~~~~~~~~~

The top-level harness counts bins in ``dv/tb/sme_tb_cov.cpp`` when a run is
given ``+bins=FILE``. Bins that need state inside the engine are cover
properties of three bound modules (``sme_mcache_cov`` on bank C,
``sme_rekey_cov`` and ``sme_rekey_page_cov``), read from the coverage data
under the name ``cover.<module>.<label>``. The cover properties that the
checkers already had are read the same way.

==============================  ==========================================================
Bins                            Counted when
==============================  ==========================================================
``mode.<m>.<dir>.<kind>``       a burst of a bypass, XTS or GCM key ID ends, as ``full``,
                                ``partial`` (unaligned start, or a write with any strobe
                                off) or ``refused``, and ``mode.off.<dir>.refused``
``refusal.<reason>.<dir>``      the reference model refuses a burst at its handshake, by
                                key ID, shape, area or lockdown
``burst.<dir>.<shape>``         INCR of 1, 2 to 4, 5 to 16 and 17 to 64 lines, unaligned,
                                over 4 KiB, WRAP of 2, 4, 8 and 16 lines, bad WRAP length
                                or alignment, FIXED, narrow and locked
``id.<dir>.reorder``            a burst ends before an older one of another ID
``id.<dir>.same_id_queued``     a burst is accepted behind an open one of the same ID
``id.read.interleave``          R beats of two IDs interleave inside a burst
``log.<class>``                 software reads an error log entry of that class
``key.update_under_traffic.*``  COMMIT or ZEROIZE of a key ID in that mode is accepted
                                while bursts of the same key ID are open
``reset.<case>``                a reset is asserted at power-on, idle, or with slave
                                reads or writes, master reads or writes, a key command or
                                an APB access open
``cover.sme_mcache_cov.*``      way hit, MSHR hit, write-back hit, walk start, walk merged
                                onto another walk's MSHR, anchor in a way, an MSHR or the
                                on-chip top, anchor above level 1 to 6, dirty victim of
                                level 0 to 5, eviction parent bump in a way, MSHR,
                                write-back entry or the top and its retry, counter line
                                pinned and released, reset during a demand or eviction walk
``cover.sme_rekey_page_cov.*``  a line of each kind enters a re-encryption: re-encrypted,
                                fresh, failed tag, failed counter line, foreign key,
                                poisoned, read error, slot lost, and a tag mismatch of a
                                re-encrypted line and the overflowing line itself
``cover.sme_rekey_cov.*``       reset during a region build and during a re-encryption
==============================  ==========================================================

Cost
~~~~

CPU seconds of one run on the shared machine (user time, plain build against
the coverage build). The full-toggle column is the build with toggles up to
Verilator's default of 256 bits, and the last column the build that
``make coverage`` now makes (toggles up to 32 bits). A coverage run also
spends about 1.2 s writing its data file.

======================  =======  ===========  ==============
Test                    Plain    Full toggle  Toggle to 32
======================  =======  ===========  ==============
``a_smoke:1``           0.17     2.53         1.38
``a_bypass_shapes:1``   4.06     13.55        10.39
``a_xts_shapes:1``      6.32     19.45        15.31
``a_strobes:1``         1.76     9.74         6.25
``a_bypass_random:1``   2.82     10.15        6.28
``a_xts_random:1``      3.81     15.37        9.07
``a_mixed_random:1``    3.73     not run      8.84
``d_gcm_traffic:1``     160.9    not run      not recorded
======================  =======  ===========  ==============

So the top-level runs take 2.2 to 3.6 times their plain CPU time even with
toggles cut to 32 bits. On the ``sme_ghash`` unit testbench, line coverage
alone and toggles to 32 bits cost nothing measurable (0.96 s plain, 0.84 s and
0.88 s). The metadata unit testbench was not measured plain (its coverage runs
took 33.7 s and 39.8 s for the second 16 GiB seed and the 1 GiB seed).

Line coverage alone (``COVERAGE_TOGGLE_WIDTH=0``) was measured at the top
level on design ``9cb8d20``. We built the default configuration three ways
and ran the same two tests on each build in turn, twice over, so that all
three saw the same load on the shared machine. The table gives the mean user
time of the two runs in seconds, data file included. Cycle and check counts
were the same in every build.

======================  =======  ==========  ==============
Test                    Plain    Line only   Toggle to 32
======================  =======  ==========  ==============
``a_xts_shapes:1``      5.52     9.69        15.26
``a_strobes:1``         1.77     3.42        5.28
======================  =======  ==========  ==============

Line coverage alone costs 1.8 to 1.9 times the plain run, against 2.8 to 3.0
times with toggles to 32 bits, and its data file is 0.36 MB against 3.35 MB.
The requirements set no toggle target, so the last run below left toggles
out. Its estimate for CI is given with it.

Last run
~~~~~~~~

``make coverage COVERAGE_TOGGLE_WIDTH=0 JOBS=8 TEST_TIMEOUT=7200`` ran to the
end once, on design ``5062f3a`` (before the rekey page's new major was split
over two clocks) under
``/usr/bin/time -v``, so its builds carried line, branch and cover-property
counters and no toggle counters. The machine was idle for its first 45
minutes. By then the unit testbenches, the model self-test and all 194 runs
of the default build had ended (the default suite ended 40 minutes after the
start). The min build's 148 runs went on at two jobs, as ``dv/run_all.sh``
then gave them, and for the last 55 minutes other builds and simulations
shared the machine (load average 12 to 15 on the 8 cores).

==========================  =================================================
Figure                      Value
==========================  =================================================
Wall time                   99 minutes 40 seconds, of which 40 for the
                            default build's runs
CPU time                    224.1 minutes user, 2.4 minutes system
Top-level runs              187.0 CPU minutes for the default build's 194,
                            90.9 for the min build's 148, shared region
                            builds included
Unit testbenches            the metadata one's four runs took 13.4 CPU
                            minutes
Peak memory of one process  1.05 GB
Tests                       344 passed, 0 failed, and the known issues
                            ``d_gcm_perf``, ``e_fill_list_fairness`` and
                            ``a_perf_bypass_lat100`` failed as listed
Unit and self-test checks   55,843,991 passed, 0 failed
Result                      fail, on three bins that no run hit (below)
==========================  =================================================

===========  ====================
Unit         Line and branch
===========  ====================
sme_axi_in   96 of 96 (100 %)
sme_trk      606 of 611 (99.2 %)
sme_keys     157 of 157 (100 %)
sme_aes      64 of 64 (100 %)
sme_xts      16 of 16 (100 %)
sme_ghash    65 of 65 (100 %)
sme_mcache   735 of 748 (98.3 %)
sme_walk     329 of 331 (99.4 %)
sme_rekey    327 of 339 (96.5 %)
sme_axi_out  54 of 55 (98.2 %)
sme_csr      124 of 124 (100 %)
Bins         130 of 134
===========  ====================

Every unit is over 90 %, and ``build/coverage/uncovered_lines.txt`` lists
the 33 points that no run reached. The four bins not hit are
``id.write.reorder`` (listed below), ``cover.sme_trk_chk.c_drop_forced`` and
two line kinds of a re-encryption, ``cover.sme_rekey_page_cov.c_bad_tag``
and ``c_bad_counter``. ``make test`` runs seed 1 of each ``f_rekey_*`` test,
and the runs that fail a line's tag or its counter line during a
re-encryption were not among them in this run.

``dv/run_all.sh`` now runs the min build's light tests after the default
suite on every job, so a second run would not leave six cores idle at the
end. Line coverage still does not fit CI. The whole run took 224 CPU
minutes, against about 140 for a plain ``make test``, and CI also runs the
mutants, so even with every core busy a CI run with coverage would take
about 50 minutes against the half hour it aims at.

Tests for the missed bins
~~~~~~~~~~~~~~~~~~~~~~~~~

A whole ``make coverage COVERAGE_TOGGLE_WIDTH=0 JOBS=8 TEST_TIMEOUT=7200`` on
design ``5062f3a`` missed four bins: ``id.write.reorder`` (see the table
below) and three cover properties. Two of them now have a test of their own,
and the third cannot be reached.

=======================================  ==============================================  ==========================
Bin                                      Stimulus                                        Test
=======================================  ==============================================  ==========================
``cover.sme_trk_chk.c_drop_forced``      GCM writes dropped on a poisoned counter line   ``d_gcm_drop_under_reads``
                                         while a bypass or XTS read line lands on every
                                         clock
``cover.sme_rekey_page_cov.c_bad_tag``   a MAC slot with its reserved bit set, fetched   ``f_rekey_slot_reserved``
                                         by the re-encryption of its page
=======================================  ==============================================  ==========================

A dropped write takes the read return buffer's write event in a clock with no
other buffer write, and in every earlier run such a clock came before the
write had waited 16 cycles. ``d_gcm_drop_under_reads`` keeps a read line
landing on every clock while the counter line fails, so each dropped line
turns urgent and is forced. On the XTS rounds the urgent write also waits for
the decryptions already in flight, which reaches the waiting arm of the
urgency counter (``sme_trk_rdp.sv`` line 565). The min build's 32 tracker
entries hold fewer reads than one line per clock needs at 60 cycles of
latency, so we expect only the default build to reach the bin. Its run below
was made without counters.

The earlier re-encryption tests flip data lines or poison MAC lines, and
none sets a reserved bit. A flipped line enters the re-encryption as a good
line and fails only at its tag check (``c_mismatch``), while a reserved bit
fails the line as it enters (``sme_rekey_page.sv`` line 542).
The reference model learns of the attack through ``tamper_slot``, which
changes the slot that it keeps with the stored line.

The coverage runs below were made on a coverage testbench of design
``07ed449`` (``COVERAGE=1 COVERAGE_TOGGLE_WIDTH=0 dv/tb/run_tests.sh --build
build/cov_tb --jobs 2 TEST:SEED``) and read with ``scripts/coverage.py build
--suites cov_tb``, which gives the bin counts. The plain runs on that
design had the same cycle and check counts. The last rows are the current
design in ``make test``, without counters.

=================================  ========  ======  =======  =========  =========
Run                                Build     Result  Cycles   Checks     Bin count
=================================  ========  ======  =======  =========  =========
``d_gcm_drop_under_reads:1``       coverage  pass    313,396  1,509,731  26
``f_rekey_slot_reserved:1``        coverage  pass    403,281  1,749,384  1
``d_gcm_drop_under_reads:1``       default   pass    313,403  1,509,731
``f_rekey_slot_reserved:1``        default   pass    387,873  1,747,006
=================================  ========  ======  =======  =========  =========

In ``make test`` ``d_gcm_drop_under_reads:1`` dropped 44 lines, 23 in its
bypass rounds and 21 in its XTS rounds. In the bypass rounds each B came
153 to 228 cycles after its counter line returned, and in the XTS rounds
95 to 106 cycles after, as the test's notes give them. In the coverage run
26 of the dropped lines were forced.

We also read copies of the whole run's data files together with those of
the two coverage runs (``scripts/coverage.py`` with ``--suites`` naming the
six suites and ``cov_tb``). Against the whole run alone, that raises the bins
hit from 130 to 132 of 134 (the two below), ``sme_trk`` from 606 to 608 of
611 points and ``sme_rekey`` from 327 to 328 of 339, and the report passes.
The points gained are both arms of the dropped write's wait count
(``sme_trk_rdp.sv`` line 565) and the reserved-bit branch of
``sme_rekey_page.sv`` (line 542). Every unit was above 90 % in the whole run
already, the lowest being ``sme_rekey`` at 96.5 %.

Uncovered bins
~~~~~~~~~~~~~~

A bin that a complete ``make coverage`` never hits gets a row here, with its
reason, or a new test.

============================================  =============================================================
Bin                                           Reason
============================================  =============================================================
``id.write.reorder``                          The tracker's B queue (``sme_trk_bq``) answers write bursts
                                              in the order their AW was accepted, whatever their IDs, so
                                              no burst can end before an older one. The interface leaves
                                              the order of different IDs free, and this design never uses
                                              that freedom. No run hit it, the random traffic tests
                                              included.
``cover.sme_rekey_page_cov.c_bad_counter``    Unreachable, because bank C pins a page's counter line from
                                              its overflow answer until the page is released, so the
                                              re-encryption's counter read always finds the verified line
                                              and never comes back failed.
============================================  =============================================================

Results
~~~~~~~

``make formal`` on the current design, with two jobs on a loaded machine,
gives the table below. Every proof finished well inside its 300 s limit.

=========================  ==============  ===========  ======
Proof                      Engine          Depth        Result
=========================  ==============  ===========  ======
``sme_axi_in_skid``        abc pdr         unbounded    PASS
``sme_axi_in_split``       smtbmc yices    k = 16       PASS
``sme_csr_log``            smtbmc yices    k = 8        PASS
``sme_fifo_d2``            abc pdr         unbounded    PASS
``sme_fifo_d3``            abc pdr         unbounded    PASS
``sme_fifo_d4``            abc pdr         unbounded    PASS
``sme_fifo_d32``           smtbmc yices    k = 4        PASS
``sme_grant_aes``          abc pdr         unbounded    PASS
``sme_grant_mask``         abc pdr         unbounded    PASS
``sme_inc_split``          abc pdr         unbounded    PASS
``sme_mcache_wait``        smtbmc yices    k = 6        PASS
=========================  ==============  ===========  ======

``sme_grant_mask`` took the place of the GHASH configuration (4 and 32) once
``sme_ghash`` stopped using the grant module, and it and ``sme_grant_aes``
were run alone on design ``d9697e2`` (``dv/formal/proofs/run.py --jobs 1
build/formal sme_grant_aes sme_grant_mask``, 25.1 s and 13.6 s). The
k-induction passes are unbounded, as described above. The whole fault
run (``dv/formal/proofs/run.py build/formal_faults --faults``) has not been
made on the current set of 14 test bugs. Its last whole run, on the proofs
before the wait lists, caught 13 of 13, two of them on the pending-table
proofs that the wait-list proof replaced. The wait-list bug has been caught
on its own (its counterexample at k = 6 is described with the wait-list
proof).

The twins are in every top-level build (``rtl/chk/sme_chk.f``), and the
``sme_aes`` unit testbench compiles ``sme_grant_chk``,
so every run of ``make test`` checks them with ``--assert``. In the AES
unit testbench's saturated case the longest wait is 52 cycles, exactly the
bound of 48 + 5 - 1.

A twin can fail in simulation as well. With the test bug of
``sme_grant_aes`` applied to a copy, ``dv/unit/aes/run.sh`` on that copy
ended with 34 failed checks, and ``a_grant_age_bound`` and
``a_grant_age_served`` fired beside the unit checker's ``a_served_in_time``.
With the WRAP test bug of ``sme_axi_in_split`` in a copy, seed 1 of
``a_bypass_shapes`` stopped at cycle 4207 on ``a_split_line_address`` in the
write side's split. The other twins were not run against their test bugs.

``dv/unit/meta/run.sh`` lists its checkers by name. It compiles the wait-list
twin (``sme_mcache_wait_chk``) but not ``sme_fifo_chk``, so the walker's
FIFOs are checked by their twin only at the top level.

Layout checks
-------------

``make pnr`` is the layout check, and it runs outside CI. Each block is
synthesized at the min build's sizes and taken through the OpenROAD flow on
ASAP7, and ``syn/pnr/report.py`` fails it on a missing report, negative setup
or hold slack at the WC or BC corner, an unrouted net, a router DRC violation
or an antenna violation, and a block of more than 40,000 cells after
synthesis fails before the flow. The README lists the blocks and their
figures.

Gate-level check
----------------

``make gls`` runs a harness on two versions of a unit, the RTL in Verilator
and a netlist in Icarus with the flow's ASAP7 cell models, and compares the
two runs clock by clock. ``GLS_UNITS`` picks the units, and each has its own
netlist and harness in ``dv/gls``:

=========  ======================================================  ============================
Unit       Netlist                                                 Harness
=========  ======================================================  ============================
sme_csr    routed, ``build/pnr/sme_csr/.../6_final.v``             ``sme_csr_gls_tb.sv``
sme_xts    synthesized, ``build/pnr/sme_xts/sme_xts.v``            ``sme_xts_gls_tb.sv``
=========  ======================================================  ============================

The ``sme_xts`` check runs on the netlist of the synthesis step
(``make pnr PNR_UNITS=sme_xts PNR_SYNTH_ONLY=1``), not on a laid-out one. It covers
the mapping and the register file macros but not what placement, clock tree
synthesis and routing change.

Both harnesses start the netlist with every flop at X and check this 1 ns
into the run, before the first clock edge. Reset is then held for eight
clocks, and from its third clock on every output is written to a trace once
per clock, at the falling edge, while the inputs are steady. The check fails
when the netlist has an unknown traced output, when it did not start
unknown, when either trace is empty or the two differ in any line, or when a
harness reports an error of its own. Icarus ignores the timing checks of the
cell models, so the netlist runs without delays and the check says nothing
about timing, which the layout's own timing reports cover.

sme_csr
~~~~~~~

We picked ``sme_csr`` because its outputs are few and every one of them is
registered state or a decode of it, so a trace of its ports shows most of
what the netlist does. The traced outputs are PREADY, PRDATA, PSLVERR, the
interrupt, the 30-bit region configuration and both build start strobes. The
stimulus is directed:

* an APB read held in its access phase until the engine runs, then a read of
  every offset up to 0x0FC,
* region set-up with writes that are refused (a carve-out inside the region)
  and accepted, a BUILD with and without a fresh internal key, and the build's
  done pulse,
* three log sources and every statistics input driven from an LFSR for about
  300 clocks, under reads of the log head, pops and interrupt clears,
* draining the log, clearing the statistics, writes refused under GCM mode
  and after the lock, unmapped and unaligned offsets,
* a second reset in the middle of traffic, followed by a read of every offset.

The expected values are the RTL's own. To see that the compare can fail, one
AND2 cell of the routed netlist was changed to an OR2 by hand, and the traces
then differed in 906 of the 1,314 traced clocks.

sme_xts
~~~~~~~

``sme_xts`` is the one unit with RAM macros that ``make pnr`` lays out whole. Its two tweak
delay lines (16 rows of 512 bits) are each mapped by ``sme_ram_1r1w`` to twelve
``fakeregfile_32x46`` macros, so the synthesized netlist holds 24 macros,
4 flops (the delay pointer), 2,056 XOR2 cells and 288 buffers in front of
the macro address and enable pins, 3,748 cells in all. The macros run on
``dv/gls/fakeregfile_32x46.v``, whose pins, widths and clocking follow the
platform's Liberty and LEF. A write takes the rising ``wclk`` edge under
``wen_in`` and the per-bit ``wmask_in``, and a read is registered on the
rising ``rclk`` edge under ``ren_in``, one cycle of latency. As in the
platform's own Verilog, read data after a cycle without a read is unknown,
and an unknown write enable makes every row unknown. An unknown write
address does so only while the enable is high, where the platform's model
also does it with the enable low. We could not use that Verilog as it is,
because Icarus rejects it and its write ORs the data into the row.

The AES lanes are models in the harness. Their results come from a table
that ``dv/gls/sme_xts_gls_cases.cpp`` writes before the runs with the
reference model's OpenSSL XTS. Each of its 128 rows holds a key ID, a line
address, the four tweaks, a plaintext line and its AES-256-XTS ciphertext.
The generator builds the tweaks from AES-ECB of the address, and it stops
unless ECB of the whitened plaintext under those tweaks gives OpenSSL's
ciphertext in every block. The first rows take line 0 and the highest line
(2^34 - 1) under key IDs 0 and 127.

Each tracker port sends the rows in turn, with the row number as its entry,
and moves to the next row on a grant. When a lane grants a request, its
model checks the key ID, key select, internal flag, tag and data against the
row and returns the row's AES result 16 clocks later. A request that differs
from its row comes back with the difference folded into the result. The
harness then checks every response on the tracker side, the tweaks, the
decrypted plaintext and the ciphertext, against OpenSSL. This check runs in
both simulators, so the netlist and the RTL cannot pass by agreeing on a
wrong answer. The traffic is seeded (``GLS_SEED``, 1 by default) and runs
in these phases:

* 1,200 clocks of random valids and lane readies, about one request in two
  on each port and three readies in four,
* 200 clocks with every port and lane busy, so every delay row is written and
  read each clock,
* a reset with grants in flight, then another 1,200 random clocks and a
  drain.

Fields the ports do not use in a cycle carry random values, and the read and
write results are traced only under their valid, because the delay lines of
the netlist hold unknown rows until a grant writes them.

Results
~~~~~~~

========================  ======  ================  =========================================
Run                       Seed    Clocks compared   Result
========================  ======  ================  =========================================
sme_csr, routed           none    1,314             pass
sme_xts, synthesized      1       2,640             pass, 1,081 tweak, 1,117 read and 1,046
                                                    write responses match OpenSSL
sme_xts, synthesized      2       2,640             pass, 1,088 tweak, 1,082 read and 1,136
                                                    write responses match OpenSSL
========================  ======  ================  =========================================

Two test bugs were planted by hand in copies of the ``sme_xts`` netlist,
and the check failed on both:

=====================================================  ======================================
Test bug                                               Failure with seed 1
=====================================================  ======================================
Write tweak bits 138 and 139 swapped at the data pins  514 write responses differ from
of one write delay macro                               OpenSSL, traces differ in 514 clocks
Carry into bit 1 of T*a (tweak bit 127) stuck at 0     454 tweak responses differ from
at one XOR2                                            OpenSSL, traces differ in 1,216 clocks
=====================================================  ======================================

Planted bugs
------------

These are deliberate test bugs. They show that a checker can fail, and they
never enter the design: each is a patch in ``dv/planted``, and
``dv/planted/run.sh`` applies it to a fresh copy of the sources under the
given build folder, builds the copy's testbench and runs the named tests on
it. With ``--without-trust-checker`` the copy's checker list leaves out
``sme_meta_trust_chk``, so the same run shows what the other monitors and the
scoreboard see alone. The script ends with ``caught`` when a test fails on a
check, an assertion or the cycle watchdog, and a build error or wall-clock
time-out is an error, never a catch.

The plant in ``walk_counter_unchecked.patch`` changes one line of
``sme_walk_demand``, so that a counter line (level 0) counts as passed
whatever its tag compare returned. A tampered counter line is then verified
and installed. Two tests attack counter lines on the bus. ``g_noisy_poison``
flips a tag bit of a cold counter line soon after its build and expects
CTR_TAG, and ``e_attack_campaign`` flips a counter line bit in one fault out
of six.

=============================  ===========================  ==========================================
Run                            Test and seed                Result
=============================  ===========================  ==========================================
With the trust checker         ``g_noisy_poison`` 1         caught at cycle 318,569, where counter line
                                                            0x881f8800 was verified with content
                                                            other than its last DRAM write
Monitors and scoreboard alone  ``g_noisy_poison`` 1         caught at cycle 318,604 by the scoreboard,
                                                            since the test predicted CTR_TAG on that
                                                            read and it returned OKAY
With the trust checker         ``e_attack_campaign`` 1      caught at cycle 1,550,057 by the same
                                                            assertion, on counter line 0x8830d180
=============================  ===========================  ==========================================

To reproduce::

    dv/planted/run.sh dv/planted/walk_counter_unchecked.patch build/planted g_noisy_poison:1
    dv/planted/run.sh --without-trust-checker dv/planted/walk_counter_unchecked.patch build/planted g_noisy_poison:1
    dv/planted/run.sh dv/planted/walk_counter_unchecked.patch build/planted e_attack_campaign:1

So the scoreboard catches this plant where a test predicts the failure, 35
cycles after the checker, whose assertion names the line and the broken rule.
The campaign with this plant was not run without the trust checker, because
one seed runs for over an hour on the shared machine. By reasoning alone, a
flipped minor of the victim's own line still fails its data tag and counts as
detected. A flipped tag bit leaves the line's content intact, so the only
trace is the campaign's count of missed faults at the end of the run. A
lowered minor of another line would make that line's next write reuse an IV,
which the integrity monitor reports.

Continuous integration
----------------------

``.ci/run`` installs its Debian packages, checks that every tool it calls is
there, and starts ``make lint``, ``make elab`` and ``make formal`` beside
``make test``. Once ``make test`` has ended, ``make mutants`` runs one row a
core, so that the rows find the suite's objects in the compiler cache and do
not slow the suite's long tests. A row gets an hour of wall time and passes
it to each of its tests, and a hang is caught first by the testbench's cycle
watchdog. CI fails when any of the five steps fails, and its output ends
with a summary of each step and every failing line.

``make test`` is bound by CPU time. On a clean clone of ``f28a58c`` with an
empty HOME, on the 8-core machine with other simulations on about four of
its cores, it passed in 61.2 minutes, and its top-level runs took 208 CPU
minutes (153 on the default build, 55 on the min build). The eviction tests
of the min build and the performance tests of a seed share one region build,
as the integrity tests of one fixture do (see "Shared region builds" in the
top-level testbench document). ``make mutants`` on the current design, from
a compiler cache of an earlier run of the suite, gave 40 killed, 2 proved, 2 waived, 0 failed in 23.2
minutes of wall time and 132.6 CPU minutes on the same machine. A row of the
metadata unit testbench compiles its quick run at -O1, and a top-level row
finds most of the model in the compiler cache, because the testbench is
built with Verilator's DFG passes off.

Tests still to write
--------------------

These cover parts that are not built or not yet tested. Each comes from a
requirement, a review finding (design review) or the metadata protocol model.

* The IV monitor beside the retried eviction walk of ``e_evict_parent_*``.
