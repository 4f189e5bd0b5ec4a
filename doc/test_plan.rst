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
                               ``a_write_poison``, ``a_faults_random``, ``a_log_flood``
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

Tests still to write
--------------------

These cover parts that are not built yet. Each comes from a requirement, a
review finding (``design_review.rst``) or the metadata protocol model.

* Integrity streams: sequential 4 KiB reads, writes and a 2:1 mix at 100
  cycles of latency, cold and warm metadata, against 75 % of bypass. Read
  latency with a metadata hit against 8 cycles over bypass.
* DRAM contents against OpenSSL AES-256-GCM, data lines and metadata tags.
* The fault campaign: 20,000 injected faults in six classes (flips in data,
  MAC, counter and tree lines, splices, replays of a line with its MAC and
  counter line), with evictions forced so that metadata faults are read back,
  every miss printed with its seed, at least 99.99 % detected.
* Invariant monitors in every integrity test: no (key, IV) pair used twice,
  every cached metadata line with a verified ancestor chain.
* A dirty node evicted while a walk beneath it is pending. A partial write
  whose read-modify-write read fails its tag. Poison on a tree node. A key
  update with integrity reads pending.
* Eviction deadlock: 16 GiB region, smallest cache, random integrity writes
  forcing dirty evictions with uncached parents, to the cycle watchdog.
* A partly valid MAC line in the write-back buffer read for another slot.
* A dirty line whose parent walk fails: never dropped, retried once, then
  lockdown, with the replay check and the IV monitor holding.
* Re-encryption: exactly one overflow per 64 writes of one line; an overflow
  with other reads and writes of the page in flight; a same-ID read burst
  across the page while another write overflows; a counter-line miss
  overlapped with an overflow of its page; two key IDs sharing a page; a
  partial write during an overflow; a write that took its minor one clock
  before another line of its page overflows (it must finish first).
* A line that failed its check during re-encryption, then a bus write of the
  complement of every stored tag bit: the line must keep failing.
* An overflowing full-line write by a key ID other than the line's last
  writer: the line holds the new data under the new key ID.
* A second region build with a warm, dirty metadata cache: the first read
  returns zeros and nothing old is written back.
* Reset in the middle of a walk, of a re-encryption and of a build, each with
  an access in the first cycle after.
* Every counterexample of the metadata protocol model.
