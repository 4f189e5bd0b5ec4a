// A key ID moved between GCM and XTS or bypass while its long bursts are half split
#include <algorithm>

#include "d_gcm_common.h"

using namespace sme_tb;
using namespace d_tests;

namespace {

BurstPtr long_write(Tb& tb, uint16_t id, uint64_t page, uint8_t keyid) {
  std::vector<uint64_t> strobes;
  for (int k = 0; k < 64; ++k) strobes.push_back(tb.chance(0.2) ? partial_strobes(tb) : kAllStrobes);
  return tb.cache.write(id, page, 63, keyid, random_lines(tb, 64), strobes);
}

// Start address of a page of key ID keyid under mode, inside the region for GCM and below it otherwise
uint64_t page_for(uint8_t mode, uint64_t index) {
  return mode == MODE_GCM ? page_addr(2000 + index) : kPlainBase + index * kPageBytes;
}

}  // namespace

// Each round writes page A of key ID K in its current mode, then starts a 64-beat write of
// page B and a 64-beat read of A. Once one of them is half done, K is committed to the next
// mode (GCM to XTS or bypass, and back to GCM with a new key). Bursts of K queued behind the
// command address both the region and plain memory, so the area check of the new mode refuses
// one of them. Another GCM key ID and an XTS key ID run beside it.
SME_SHARED_TEST(d_gcm_mode_switch, BuiltGcmBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 3000000);
  const uint8_t key = 3, other = 4, xts = 6;
  commit_gcm(bench, key, 30 + tb.seed());
  commit_gcm(bench, other, 40 + tb.seed());
  bench.score.program_key(xts, MODE_XTS, make_key(60 + tb.seed()), make_key(61 + tb.seed()));
  noisy_ports(tb, 0.1);

  uint8_t mode = MODE_GCM;
  uint64_t next_page = 0;
  uint64_t key_seed = 1000 * tb.seed();
  uint64_t other_page = page_addr(3000);
  uint64_t xts_page = kPlainBase + 0x200000;
  int straddled = 0;
  int waited = 0;
  std::vector<uint64_t> old_gcm_lines;

  for (int round = 0; round < 8; ++round) {
    uint8_t next = mode != MODE_GCM ? MODE_GCM : round % 4 == 2 ? MODE_BYPASS : MODE_XTS;

    // page A in the current mode, and the staged keys of the next one
    uint64_t page_a = page_for(mode, next_page++);
    uint64_t page_b = page_for(mode, next_page++);
    tb.cache.write(1, page_a, 63, key, random_lines(tb, 64));
    tb.keys.issue(KCMD_LOAD_DATA, 0, 0, make_key(key_seed++));
    if (next == MODE_XTS) tb.keys.issue(KCMD_LOAD_TWEAK, 0, 0, make_key(key_seed++));
    tb.drain();
    if (mode == MODE_GCM) old_gcm_lines.push_back(page_a + tb.rand(0, 63) * 64);

    // long bursts of K with other key IDs beside them
    BurstPtr write = long_write(tb, 2, page_b, key);
    BurstPtr read = tb.cache.read(3, page_a, 63, key);
    for (int n = 0; n < 4; ++n) {
      uint8_t len = uint8_t(tb.rand(0, 15));
      uint64_t offset = tb.rand(0, 63 - len) * 64;
      if (tb.chance(0.5))
        tb.cache.write(uint16_t(8 + n), (n % 2 ? xts_page : other_page) + offset, len, n % 2 ? xts : other,
                       random_lines(tb, len + 1));
      else
        tb.cache.read(uint16_t(8 + n), (n % 2 ? xts_page : other_page) + offset, len, n % 2 ? xts : other);
    }

    bool on_write = round % 2 == 0;
    tb.run_until(
        [&] {
          return on_write ? write->w_cycles.size() >= 20 && write->w_cycles.size() < 64
                          : read->beats.size() >= 10 && read->beats.size() < 64;
        },
        200000, "a 64-beat burst of the switched key ID to reach its middle");
    KeyCommandPtr commit = tb.keys.issue(KCMD_COMMIT, key, next);

    // behind the command: the region and plain memory, one of them refused
    std::vector<BurstPtr> behind;
    behind.push_back(tb.cache.read(4, page_a, 7, key));
    behind.push_back(tb.cache.write(5, page_for(next, next_page), 15, key, random_lines(tb, 16)));
    behind.push_back(tb.cache.read(6, page_for(next, next_page), 15, key));
    behind.push_back(tb.cache.write(7, page_for(mode, next_page + 1), 7, key, random_lines(tb, 8)));
    next_page += 2;
    tb.drain(400000);

    tb.check(commit->done && commit->status == KSTAT_OK, "round %d: COMMIT of key ID %u to mode %u answered %u",
             round, key, next, commit->status);
    uint64_t accept = commit->accept_cycle;
    uint64_t rsp = commit->rsp_cycle;
    BurstPtr split = on_write ? write : read;
    uint64_t split_end = on_write ? write->w_cycles.back() : read->beats.back().cycle;
    if (split->addr_cycle <= accept && split_end > accept) straddled++;
    // a handshake after the command parks the burst in the input register, and the
    // scoreboard has checked it under the new state
    for (const BurstPtr& burst : behind)
      if (burst->addr_cycle > accept) waited++;
    tb.note("round %d: mode %u to %u, COMMIT accepted %llu answered %llu, %s burst ends %llu", round, mode, next,
            (unsigned long long)accept, (unsigned long long)rsp, on_write ? "write" : "read",
            (unsigned long long)split_end);
    mode = next;
  }

  // GCM lines of earlier keys fail under the current one
  for (uint64_t line : old_gcm_lines) tb.cache.read(12, line, 0, key);
  tb.drain();
  bench.score.check_log();
  finish(bench);

  tb.check(straddled > 0, "no 64-beat burst of key ID %u was half split when its COMMIT was accepted", key);
  tb.check(waited > 0, "no burst of key ID %u waited behind its COMMIT", key);
  tb.note("rounds with a burst split across the COMMIT: %d; bursts that waited for the response: %d", straddled,
          waited);
}
