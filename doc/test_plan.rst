Test plan
=========

Every test drives the ports of ``sme_top`` only and checks each R beat, each
B, each key-port status, each register read, the error log and the final DRAM
image against the reference model in ``dv/ref``. The model was written from
``interface.rst`` and calls OpenSSL for the cipher modes. Tests run on fixed
seeds from random initial state, with assertions on and a cycle watchdog, so
a hang fails the test. ``make test`` runs them all.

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
                               ``a_write_poison``, ``a_faults_random``
Key port                       ``a_key_commands``, ``b_key_status``, ``b_key_precedence``,
                               ``b_key_random``, ``b_key_unprogrammed``, ``b_key_storm``
Keys under traffic             ``a_key_update_traffic``, ``b_key_commit_traffic``,
                               ``b_key_zeroize_traffic``, ``b_key_mode_switch``,
                               ``b_key_race``, ``a_key_update_reads_pending``,
                               ``b_key_update_reads_pending``
Registers, log and interrupt   ``b_reg_access``, ``b_reg_region``, ``b_reg_enable_traffic``,
                               ``b_reg_size_values``, ``b_reg_log_irq``,
                               ``b_reg_log_collision``, ``b_reg_log_collision_protocol``
Reset                          ``a_reset_traffic`` (reset in mid-traffic, DRAM and cache
                               models discard their outstanding transfers),
                               ``a_reset_first_cycle`` (an access in the first cycle the
                               engine runs)
Performance                    ``a_perf_bypass_lat60``, ``a_perf_bypass_lat100``,
                               ``a_perf_xts_mix_lat60``, ``a_perf_xts_mix_lat60_100``,
                               ``a_perf_xts_latency``
=============================  ==============================================================

The 16-key and 32-entry builds run a subset of these. ``sme_aes`` and
``sme_ghash`` have unit testbenches against OpenSSL (``make unit``), and the
reference model has a self-test against OpenSSL known answers.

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

=========================  ==================================================================
Test                       What it checks
=========================  ==================================================================
``d_gcm_build``            BUILD refused with ENABLE 0, without a fresh internal key, during a
                           build and with a GCM key ID; COMMIT_INTERNAL answering IN_USE during
                           the build; BUILDING and BUILT; bypass traffic beside the build;
                           the built image; clearing ENABLE clears BUILT
``d_gcm_traffic``          INCR and WRAP bursts, unaligned starts and partial strobes on three
                           key IDs; lines never written read as zeros; two key IDs on one
                           line; a sweep of 2,048 pages that pushes metadata out, then a
                           read-back of every line
``d_gcm_poison``           DATA_POISON and DRAM_RDERR on a data line; META_POISON on a
                           counter line and on a level-1 node fails the waiting read or
                           write, and a retry succeeds
``d_gcm_rmw_fail``         Partial writes whose read fails its tag, returns poison or an
                           error response: write dropped, SLVERR on B, counter unchanged
``d_gcm_key_update``       COMMIT and ZEROIZE of a GCM key ID with its reads pending
``d_gcm_hammer``           130 writes to one line: two re-encryptions of its page, neighbours
                           of another key ID keep their data
``d_gcm_perf``             Sequential 4 KiB reads, writes and a 2:1 mix at 100 cycles of
                           latency, cold and warm, against 75 % of bypass; read latency with
                           a metadata hit against 8 cycles over bypass
=========================  ==================================================================

A metadata failure in a directed test is predicted by the test, not the
model, because only the test knows that the line cannot be cached yet (the
page or subtree was not touched since the build). The error log entry of a
metadata failure names the metadata line, with the key ID of the request
that waited on it.

Until integrity mode lands, every one of these tests stops at its region
build, which the engine accepts but never starts (``SME_STATUS`` never shows
BUILDING), and they stand in ``dv/known_issues.txt``. They have not yet run
past that point, and neither have their monitor checks.

Tests still to write
--------------------

These cover parts that are not built yet. Each comes from a requirement, a
review finding (``design_review.rst``) or the metadata protocol model.

* The fault campaign: 20,000 injected faults in six classes (flips in data,
  MAC, counter and tree lines, splices, replays of a line with its MAC and
  counter line), with evictions forced so that metadata faults are read back,
  every miss printed with its seed, at least 99.99 % detected.
* A monitor of the third invariant (every cached metadata line with a
  verified ancestor chain). It is not visible at the ports, so it needs a
  bound checker inside the design.
* A dirty node evicted while a walk beneath it is pending.
* Eviction deadlock: 16 GiB region, smallest cache, random integrity writes
  forcing dirty evictions with uncached parents, to the cycle watchdog.
* A partly valid MAC line in the write-back buffer read for another slot.
* A dirty line whose parent walk fails: never dropped, retried once, then
  lockdown, with the replay check and the IV monitor holding.
* Re-encryption: an overflow with other reads and writes of the page in
  flight; a same-ID read burst across the page while another write
  overflows; a counter-line miss overlapped with an overflow of its page;
  two key IDs sharing a page; a partial write during an overflow; a write
  that took its minor one clock before another line of its page overflows
  (it must finish first).
* A line that failed its check during re-encryption, then a bus write of the
  complement of every stored tag bit: the line must keep failing.
* An overflowing full-line write by a key ID other than the line's last
  writer: the line holds the new data under the new key ID.
* A second region build with a warm, dirty metadata cache: the first read
  returns zeros and nothing old is written back.
* Reset in the middle of a walk, of a re-encryption and of a build, each with
  an access in the first cycle after.
* Every counterexample of the metadata protocol model.
