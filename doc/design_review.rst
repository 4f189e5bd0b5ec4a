Design review
=============

The architecture was reviewed before design work by working concrete cases
through it, and a second reading added cases R1 to R6. Each row below gives the failing case,
its severity, the fix now in the specification, and the test or run that
covers it. A top-level test named in a row runs seed 1 in ``make test``, on
the default build except for the eviction tests of rows E1 to E5, which run
on the min build only. Other seeds and builds run only where ``make long``
lists them, and the other runs that a row gives were made by hand.
Rows R7 and C7 to C9 were added with their directed tests. R7 is a corner
case of the requirements, and C7 to C9 are counterexamples 7 to 9 of the
pipeline model in "Integrity metadata protocol", section "Counterexamples".
Rows E1 to E5 come from a reading of the change that lets several eviction
walks run beside the demand walks, and rows W1 to W6 from a reading of the
change that keeps waiting metadata requests in lists and answers them from
the fill. Counterexamples 16 to 21 of the wait-list model, in "Integrity
metadata protocol", are named in the W rows that they belong to.

.. list-table::
   :header-rows: 1
   :widths: 4 40 7 30 19

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Eight cold 16 GiB demand walks fill all 32 MSHRs with verified nodes
       that wait for victim ways, while the dirty victims wait for those same
       nodes as parents. Deadlock.
     - high
     - Evictions never allocate. The victim moves to the write-back buffer at
       once and its eviction walk bumps the parent's version wherever the
       parent is, or writes uncached ancestors straight through. Demand walks
       get their whole chain of MSHRs at once, and 7 MSHRs are kept for walks.
     - Metadata protocol model (``make model``). The metadata unit
       testbench runs a 16 GiB region with a 16 KiB cache under a cycle
       watchdog (``dv/unit/meta``, in ``make test``). At the top level,
       ``g_size_region`` seed 3 runs a 16 GiB region on the min build under
       a cycle watchdog (``make long``).
   * - 2
     - A partly valid MAC line in the write-back buffer is read for a slot it
       never held.
     - high
     - Partly valid MAC lines are written back with strobes on their valid
       slots, and a miss that finds its line in the write-back buffer waits
       for the DRAM B and fetches it.
     - Metadata unit testbench (partly valid lines evicted and refetched).
       The top-level test ``e_mac_partial_writeback`` writes two lines of
       one MAC line, pushes it out, writes the first line again and pushes it
       out once more, and the sibling's read must return its data. Odd rounds
       issue that read at the MAC line's write-back AW with the write's B held
       for 200 to 300 cycles, and the test fails unless at least one of them
       sees the read taken before the B and the MAC line fetched after it.
       ``make test`` runs 4 of its 24 rounds and ``make long`` all of them.
       With 4 rounds it passes on seed 1 in ``make test`` (1,088,499
       cycles). In both odd rounds the read was taken one cycle after the
       AW, the B came 262 and 287 cycles after the AW, and the MAC line was
       fetched 13 cycles after the B. The 24 rounds of ``make long`` have
       not been run on the current design.
   * - 3
     - A key ID changes mode while one of its bursts is half split, so the
       burst runs under two states.
     - high
     - Mode, key and region are checked once per burst. A key update lets a
       begun burst finish and stalls that key ID's next burst at the slave
       port until the update is applied.
     - ``b_key_mode_switch`` and ``b_key_commit_traffic`` commit and switch
       key IDs while their bursts are in flight, and the reference model
       checks every burst under the state it had at its address handshake.
       ``d_gcm_mode_switch`` commits a key ID from GCM to XTS or bypass and
       back in the middle of its 64-beat bursts and fails unless one burst
       straddles the COMMIT (passes on seed 1).
   * - 4
     - A same-ID read burst spans a page, and the page's overflow waits for
       lines that wait for their AXI turn. Deadlock.
     - high
     - A line counts as finished once its result is in the line buffer. The
       AXI response can come later.
     - ``f_rekey_read_burst`` sends same-ID read bursts across a page, under
       RREADY backpressure, while one of the page's lines overflows and
       another waits on an older write. A deadlock stops it at the cycle
       watchdog. ``d_gcm_hammer`` also reads 16 lines of its page with one ID
       after every 16 writes of the line that overflows (passes).
   * - 5
     - One key ID re-encrypting a page fails every line that another key ID
       wrote.
     - high
     - Each MAC slot records its writer's key ID, and re-encryption uses it.
       A line that cannot be re-encrypted is logged in its own class, which
       does not trigger lockdown.
     - ``r_reenc_owners`` (three key IDs on one page, one of them zeroized)
       and ``d_gcm_hammer`` pass.
   * - 6
     - A read's DRAM fetch goes out before its page overflows and is then
       checked against the new major.
     - high
     - The page hold covers requests not yet sent to DRAM. Those already sent
       finish under the current counters first.
     - ``d_gcm_hammer`` and ``r_reenc_owners`` overflow a page with its reads
       in flight (pass). ``f_rekey_inflight`` overflows a page while a read
       of another of its lines has its DRAM fetch out, and ``f_rekey_ctr_miss``
       sends a read whose counter line misses right ahead of an overflow of
       its page (passes).
   * - 7
     - A dirty counter line whose parent walk fails is dropped and later
       refetched with an older minor, so a line replays and an IV repeats.
     - high
     - A dirty line is never dropped. Its eviction is retried once, and a
       second failure locks integrity mode down.
     - Metadata protocol model (``make model``). ``e_evict_parent_fail_twice``
       passes, and so do ``e_evict_parent_poison_once`` and
       ``e_evict_parent_tamper_once`` (seed 1).
   * - 8
     - One shared line buffer needs two writes and two reads per line, which
       caps XTS at 75 % and GCM at 50 %.
     - high
     - Three 1R1W buffers (write data, pads and tweaks, read returns), and
       write ciphertext goes straight to the DRAM queue. A read whose data
       came back before its pads or counter still took the read return
       buffer twice, so cold GCM reads stopped near half a line per clock.
       Such ciphertext now waits in a fourth 1R1W array, the park buffer,
       and every line takes each port of the read return buffer once.
     - ``a_perf_xts_mix_lat60`` and ``a_perf_xts_mix_lat60_100`` require
       95 % of bypass for an XTS 2:1 mix. ``d_gcm_perf`` requires 75 % of
       bypass for cold and warm GCM streams. Its cold reads reach 69.48 %
       in ``make test`` and the lowest placement found gives 60.96 %
       (``d_gcm_perf_placed:1``), so both fail (known issues ``d_gcm_perf``
       and ``d_gcm_perf_placed``).
   * - 9
     - Cold integrity writes hold entries for a walk and a DRAM round trip,
       about 170 entries at 75 % against 128.
     - high
     - Writes are posted. The entry is freed when the ciphertext reaches the
       master port, and a posted-write table keeps same-line order until the
       DRAM B.
     - The testbench's DRAM model fails a test whenever the engine sends a
       write or a read of a line whose earlier write has no B yet, so every
       write test checks the posted-write order. ``d_gcm_perf`` measures cold
       GCM write streams against 75 % of bypass and fails at 74.91 %, and
       the lowest placement found gives 67.55 % (``d_gcm_perf_placed:2``,
       both in ``make test``, known issues ``d_gcm_perf`` and
       ``d_gcm_perf_placed``).
   * - 10
     - A round stage that selects encrypt or decrypt, with its key step, may
       not fit 1.67 ns at the slow corner.
     - high
     - The round stage is synthesized and timed alone before the lanes are
       replicated.
     - ``make round`` synthesizes the round stage alone and fails on a
       missing or negative slack, and ``make pnr PNR_UNITS=sme_aes_data_round_1``
       lays it out. Neither is part of ``make test``.
   * - 11
     - Hammering one line overflowed every 63 writes.
     - medium
     - The overflowing write's data becomes its line's minor-0 content.
     - ``d_gcm_hammer`` sees two overflows and 259 GCM data writes in 130
       writes to one line (passes).
   * - 12
     - A region build per test would overrun CI.
     - medium
     - Tests share one build across phases, and the 16 GiB build runs only in
       the size-range tests.
     - Each integrity test builds one 1 GiB region (about 300,000 cycles),
       and tests of one fixture and seed share that build. ``make test`` runs
       seed 1 of most of them and ``make long`` all seeds (the test plan
       gives exactly which). The size-range
       test ``g_size_region`` builds 2, 4 and 16 GiB on seeds 1 to 3 and runs
       only in ``make long``, with seed 3 on the min build as well.
   * - R1
     - A line that failed re-encryption was rewritten with the complement of
       its valid tag. A bus attacker complements the slot back and the line
       passes.
     - high
     - A failed line is rewritten as zero ciphertext with an all-zero tag, so
       no value derived from a valid tag ever leaves the chip.
     - ``r_reenc_owners`` tampers a line before the overflow and reads it
       back failed (passes). ``f_rekey_flipped`` complements the stored zero
       tag, writes other data under it and replays the line's last valid
       ciphertext, and every read fails (passes).
   * - R2
     - The overflowing write was encrypted under the key ID recorded for its
       line, which is its previous owner's.
     - high
     - The overflowing line is encrypted under the write's own key ID, which
       is recorded in its slot. Its old content is not decrypted.
     - ``f_rekey_two_keys`` overflows a line that the other key ID wrote
       last, and each key ID reads its own lines (passes).
   * - R3
     - The page hold caught a write that had already taken its minor, so the
       re-encryption checked stale ciphertext against the new minor.
     - high
     - The hold catches only requests that have not taken a counter. A write
       that has taken one finishes, tag and DRAM B included, before the page
       is handed over.
     - ``f_rekey_taken_counter`` accepts the W beats of a full write and of an
       overflowing write of one page in consecutive clocks, in both orders and
       with the controller's write channels stalled, and fails if the two beats
       are not consecutive. Passes on seed 1 in ``make test``.
   * - R4
     - A dirty counter line is evicted while a demand walk for a sibling holds
       their parent in an MSHR, not yet verified. A second fetch of the
       parent would make two copies, and a plain wait looked like a deadlock.
     - high
     - The eviction walk waits for that check and then bumps the verified
       copy. The wait is safe because every wait points at a higher line, so
       no cycle can form (integrity metadata protocol, rule 12).
     - Metadata protocol model (``make model``). ``e_evict_under_demand_walk``
       holds the demand walk's fetch of the parent for 3,000 cycles while
       writes in the victim's set force it out, then reads the victim's page
       back and replays its old counter line (CTR_TAG). Passes on seed 1 in
       ``make test``.
       The trust checker (``sme_meta_trust_chk``) requires that a bump
       lands only in a verified MSHR copy and that the copy is installed
       with exactly its verified content plus its bumps, dirty. In ``make
       test`` (seed 1, pass) it saw 0 and 4 such bumps in ``d_gcm_traffic``
       and ``e_node_evict_under_walk`` on the default build and 11 in
       ``d_gcm_traffic`` on the min build. Whether any of them followed a
       wait for the check is not recorded.
   * - R5
     - A second region build left trusted lines of the old tree in the
       metadata cache.
     - medium
     - Before its first write, a build drains running evictions and
       invalidates the metadata cache and write-back buffer without writing
       them back.
     - ``e_rebuild_dirty_cache`` and ``e_rebuild_write_back_in_flight``
       (pass on seed 1), and the invalidation case of the metadata unit
       testbench.
   * - R6
     - Reset of the engine alone leaves the controller holding a write
       address without its data, so every later write lands one line late.
     - high
     - ``rst_n`` must also reset both neighbours' AXI port logic, which
       discard every outstanding transfer. The testbench models do so.
     - ``a_reset_traffic`` resets the engine 1 to 20 cycles long in random
       traffic on noisy ports, then requires refused first-cycle bursts with
       no DRAM read, and the model checks the traffic after the last reset.
       ``a_reset_busy`` and ``e_reset_mid_walk`` reset during a key command
       and during walks.
   * - R7
     - A partial GCM write whose read half fails on its counter line or a
       tree node goes on and takes a minor from a counter line that never
       passed its check.
     - high
     - The write is dropped, its counter is unchanged, B is SLVERR, and the
       failing metadata line is logged once (CTR_TAG or NODE_TAG, key ID 0).
     - ``d_gcm_rmw_meta_fail`` flips the counter line and then the level-1
       node, on a cold page and on a written page whose metadata went back to
       DRAM, under a partial write. Passes on seed 1 in ``make test``.
   * - C7
     - An increment that looks up while a fill of its line is written takes
       its column from the RAM's old contents, because only the write stage
       was forwarded.
     - high
     - The modify stage forwards from the write stage and from the writes of
       the two clocks before.
     - ``d_gcm_ctr_forward`` sweeps three writes of a cold page (two in the
       counter line's second column, one in its first, W beats in consecutive
       clocks) across the counter line's return, and checks the counter line in
       DRAM. Passes on seed 1 in ``make test``.
   * - C8
     - With the dirty bit set at write, a fill right behind an increment
       finds its victim clean and drops the increment.
     - high
     - The dirty bit is set at lookup.
     - ``e_evict_dirty_at_lookup`` installs counter line A clean with a read,
       makes it the oldest line of a full set, and sends the first write of
       A's page 0 to 100 clocks after the fetch of the fill that evicts A is
       due, one clock later in each round. It fails unless A is written back
       in some rounds and dropped clean in others, and it checks every
       increment in DRAM. The ports show neither the clock of the increment
       nor that of the fill's lookup, so a hit on the two-clock window is
       inferred from the change of outcome. On seed 1 of the default build
       in ``make test`` (566,182 cycles) A was written back in 56 of 101
       rounds, in all of them up to 51 clocks, at 53, 54, 56 and 57 clocks,
       and in none later.
   * - C9
     - A fill takes its victim copy before an increment of the victim is
       written, so the write-back loses the increment.
     - high
     - The victim copy is assembled with the same forwarding as an
       increment.
     - ``e_evict_victim_forward`` sweeps a write of the oldest line of a full
       set across a fill into that set, and checks every increment in DRAM.
       Passes on seed 1 in ``make test``.
   * - W1
     - Random reads with every counter line on chip: no walk runs, bank M's
       MAC misses take the 25 MSHRs that walks do not keep, and the 26th
       waits for room that only a walk's end would announce. Its ID hangs.
     - high
     - Each bank keeps a retry list that is handed back to the tracker one
       request per release of an MSHR or walk slot. Bank C passes a credit
       on when the retried request neither starts a walk nor goes back on
       the list. Bank M also wakes the list when room comes back without a
       release, and every 64 clocks while room lasts and the list is not
       empty, because a retried read can hit a line that a MAC write
       validated meanwhile and leave the room unused (counterexample 20).
     - ``e_fill_mac_retry`` and ``e_mac_wait_cold_slots`` at the top level,
       the metadata unit testbench's 48 cold MAC lines read at once, and
       the wait-list model (counterexamples 19 and 20).
       ``e_fill_retry_relookup`` at the top level for counterexample 20,
       which passes seed 1 in ``make test`` with the write's MAC write
       ahead of B's re-lookup in 14 of its 24 steps.
   * - W2
     - A line installs in the clock in which a lookup of it reads the tags
       and misses. The lookup then finds neither the way nor the freed MSHR
       and fetches a second copy whose minors are stale.
     - critical
     - An install is acked only when its MSHR's list is empty, no answer of
       that list is in flight and no lookup of the line sits between T and
       D. Later lookups see the way through the tag forwarding.
     - Metadata unit testbench, lookups of a line in every clock around its
       install. ``e_fill_cold_pages`` at the top level, with its check that
       no counter line is fetched twice without a write between. The
       assertions ``a_one_copy_mshr``, ``a_one_copy_way`` and
       ``a_install_list_done`` of ``sme_mcache_chk``. The wait-list model
       (counterexample 16).
   * - W3
     - A posted write's MAC write meets a MAC MSHR and is appended under its
       tracker entry. The entry is freed and reused, and the new user's list
       pointer overwrites the first list.
     - critical
     - A MAC write never waits on an MSHR list. It merges into the way, MSHR
       copy or unsent write-back entry it meets and is answered, and only the
       answer counts as taken. One that meets a sent write-back entry is
       handed back at the B and sent again with its own fields.
     - The assertion ``a_write_no_mshr_list``. Metadata unit testbench, a
       write merged into an MSHR during its fill. ``e_mac_wait_merge`` and
       ``e_fill_mac_merge`` at the top level. The wait-list model
       (counterexample 18).
   * - W4
     - A poisoned MAC fill fails a MAC write waiting on its list, so a
       write that got OKAY reads back as tampered.
     - high
     - Covered by W3. A poisoned fill merges nothing and installs exactly
       the slots that writes merged, and only reads of other slots fail.
     - Metadata unit testbench, a write merged into an MSHR whose fill
       comes back poisoned. ``e_fill_mac_poison`` at the top level, with
       controller poison on the MAC fill.
   * - W5
     - A node's eviction walk fails twice and its entry stays in the
       write-back buffer for good, so a read on that entry's list hangs.
     - high
     - Bank C answers every request on a stuck entry's list with fail, and a
       later lookup that meets the stuck entry fails at once. Bank M cannot
       meet such an entry, because MAC lines have no eviction walk.
     - ``e_evict_stuck_wait`` (a flipped node under a dirty victim with a
       read of its page waiting) and the assertion ``a_wb_no_walk``. The
       wait-list model (counterexample 21).
   * - W6
     - The budget said a cold page's passes fit one pass per clock, but 66
       passes in bank C and 72 in bank M per 64 lines do not.
     - low
     - The cold page budget of the microarchitecture gives each bank's cap
       from its measured passes per page.
     - ``d_gcm_perf`` prints the passes of each bank per page for every
       phase, and its 75 % target covers the throughput. Cold writes take
       82.34 bank C passes per page in ``make test``, above the budget
       (known issue ``d_gcm_perf``).
   * - E1
     - A victim joins an eviction walk after the walk has hashed and sent the
       shared node, so DRAM keeps the joiner's old version and the node's IV
       repeats when it is written again.
     - critical
     - A walk takes no joiner once it starts hashing the shared line. A later
       victim waits for that write's B and fetches the line again.
     - ``e_evict_join_gap`` (fills of two dirty siblings 0 to 200 clocks
       apart), with the tree audit after a flush. The audit requires every
       counter line and node on the test's paths to carry a tag valid under
       its parent's version in DRAM, and it is itself checked on a parent
       slot raised in DRAM. Mutant row 35 (a join after the hash) is killed
       by the ``e_evict_*`` tests in ``make mutants``.
   * - E2
     - A child's walk bumps its slot in a node's write-back entry after that
       entry's own walk hashed it.
     - critical
     - A write-back entry takes bumps only until its own eviction walk starts
       hashing it, and a child's walk then waits for the entry's B.
     - ``e_evict_wb_bump`` under a slow AW and W channel, with the tree audit.
       Mutant row 36 (a bump into an entry whose walk has asked for its tag)
       is killed by the ``e_evict_*`` tests in ``make mutants``.
   * - E3
     - Two walks under different off-chip parents fetch the same off-chip
       grandparent, and both tag their parent under one parent version.
     - critical
     - An ancestor held in any eviction walk's buffer is never fetched a
       second time. A walk that meets it waits for its B, and a join is
       allowed only where the holder never waits on the joiner.
     - ``e_evict_grandparent``, whose fetch watch fails on a second fetch of
       a line before the B of the write that puts it back. The eviction
       model's invariant of one on-chip copy of each line, eviction buffers
       included, which ``make model`` also shows broken by the rejected rule
       ``evict_second_copy``.
   * - E4
     - A demand walk installs a node from an eviction walk's buffer, or
       fetches its old image before that walk's B.
     - critical
     - Other walks may check lines below against an eviction buffer's line
       but never install from it, and a demand walk that needs such a line
       waits for its B.
     - ``e_evict_demand_meets``, whose replayed counter line must fail with
       CTR_TAG.
   * - E5
     - Demand walks hold every walk slot while every write-back entry waits
       for an eviction walk. The engine hangs.
     - high
     - Demand walks use four of the eight walk slots, and the other four
       are kept for eviction walks, one per bank C write-back entry.
     - ``e_evict_slots_full`` on the min build under the cycle watchdog.
