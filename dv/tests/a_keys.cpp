// Key port commands, their statuses, and key updates under traffic
#include "a_common.h"

using namespace sme_tb;
using namespace a_tests;

namespace {

constexpr uint64_t kPlain = 0x300000;

uint8_t command(Tb& tb, uint8_t cmd, uint8_t keyid = 0, uint8_t mode = 0,
                const sme_ref::Key& key = {}) {
  return tb.key_cmd(cmd, keyid, mode, key);
}

// One read and one write of a key ID, checked by the scoreboard
void probe(Tb& tb, uint8_t keyid, uint64_t addr) {
  tb.cache.write(0x40, addr, 1, keyid, random_lines(tb, 2));
  tb.cache.read(0x41, addr, 1, keyid);
  tb.drain();
}

}  // namespace

// Every command and status, with the effect of each checked by traffic
SME_TEST(a_key_commands, 1) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  sme_ref::Key k1 = random_key(tb), k2 = random_key(tb);
  uint8_t top = uint8_t(tb.num_keys() - 1);

  // Unknown commands and COMMIT with mode off
  for (uint8_t cmd : {uint8_t(KCMD_NOP), uint8_t(6), uint8_t(7)}) command(tb, cmd, 1, MODE_BYPASS, k1);
  command(tb, KCMD_LOAD_DATA, 0, 0, k1);
  command(tb, KCMD_COMMIT, 1, MODE_OFF);

  // Staging rules
  command(tb, KCMD_COMMIT, 1, MODE_XTS);
  command(tb, KCMD_LOAD_DATA, 0, 0, k1);
  command(tb, KCMD_COMMIT, 1, MODE_XTS);
  command(tb, KCMD_LOAD_TWEAK, 0, 0, k2);
  command(tb, KCMD_COMMIT, 1, MODE_XTS);
  command(tb, KCMD_LOAD_DATA, 0, 0, k1);
  command(tb, KCMD_LOAD_TWEAK, 0, 0, k2);
  command(tb, KCMD_COMMIT, 1, MODE_XTS);
  probe(tb, 1, kPlain);
  command(tb, KCMD_COMMIT, 2, MODE_XTS);  // halves were cleared by the commit
  probe(tb, 2, kPlain + 0x1000);
  command(tb, KCMD_COMMIT, 2, MODE_BYPASS);
  probe(tb, 2, kPlain + 0x1000);

  // GCM before a build, internal key, key ID range
  command(tb, KCMD_COMMIT, 3, MODE_GCM);
  command(tb, KCMD_LOAD_DATA, 0, 0, k1);
  command(tb, KCMD_COMMIT, 3, MODE_GCM);
  command(tb, KCMD_COMMIT_INTERNAL);
  command(tb, KCMD_LOAD_DATA, 0, 0, k2);
  command(tb, KCMD_COMMIT_INTERNAL);
  command(tb, KCMD_LOAD_DATA, 0, 0, k1);
  command(tb, KCMD_LOAD_TWEAK, 0, 0, k2);
  command(tb, KCMD_COMMIT, top, MODE_XTS);
  probe(tb, top, kPlain + 0x2000);
  command(tb, KCMD_LOAD_DATA, 0, 0, k1);
  command(tb, KCMD_COMMIT, 127, MODE_BYPASS);
  command(tb, KCMD_ZEROIZE, 127);
  if (tb.num_keys() < 128) {
    command(tb, KCMD_LOAD_DATA, 0, 0, k1);
    command(tb, KCMD_COMMIT, uint8_t(tb.num_keys()), MODE_BYPASS);
    probe(tb, uint8_t(tb.num_keys()), kPlain + 0x3000);
  }

  // Zeroize, then the key ID is refused until committed again
  command(tb, KCMD_ZEROIZE, 1);
  probe(tb, 1, kPlain);
  command(tb, KCMD_ZEROIZE, 1);
  command(tb, KCMD_ZEROIZE, 4);
  command(tb, KCMD_COMMIT, 1, MODE_BYPASS);
  probe(tb, 1, kPlain);

  // Back-to-back commands without waiting for each response
  for (int n = 0; n < 20; ++n)
    tb.keys.issue(uint8_t(tb.rand(0, 7)), uint8_t(tb.rand(0, 127)), uint8_t(tb.rand(0, 3)),
                  random_key(tb));
  tb.drain();
  for (uint8_t keyid = 0; keyid < 8; ++keyid) probe(tb, keyid, kPlain + 0x4000 + keyid * 0x1000);
  score.finish();
}

// Commits and zeroizes of busy key IDs, mode changes both ways in the middle of long bursts
SME_TEST(a_key_update_traffic, 1, 2, 3) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  std::vector<uint8_t> keyids = {1, 2, 3, 4};
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));
  tb.program_key(3, MODE_XTS, random_key(tb), random_key(tb));
  tb.program_key(4, MODE_BYPASS, random_key(tb));
  noisy_ports(tb, 0.2);

  Traffic traffic(tb);
  traffic.keyids = keyids;
  traffic.base = kPlain;
  traffic.pages = 4;
  traffic.max_len = 63;
  traffic.wrap_share = 0.1;
  traffic.ids = 10;

  int updates = 0;
  uint64_t next_update = tb.cycle() + tb.rand(200, 600);
  int issued = 0;
  while (issued < 400) {
    while (issued < 400 && tb.cache.pending() < 20) {
      traffic.issue();
      ++issued;
    }
    if (tb.cycle() >= next_update && !tb.keys.busy()) {
      // Only key IDs 1 to 3 change, so key ID 4 shows that others are not held up
      uint8_t keyid = uint8_t(tb.rand(1, 3));
      switch (tb.rand(0, 3)) {
        case 0:
          tb.keys.issue(KCMD_ZEROIZE, keyid);
          break;
        case 1:
          tb.keys.issue(KCMD_LOAD_DATA, 0, 0, random_key(tb));
          tb.keys.issue(KCMD_COMMIT, keyid, MODE_BYPASS);
          break;
        default:
          tb.keys.issue(KCMD_LOAD_DATA, 0, 0, random_key(tb));
          tb.keys.issue(KCMD_LOAD_TWEAK, 0, 0, random_key(tb));
          tb.keys.issue(KCMD_COMMIT, keyid, MODE_XTS);
          break;
      }
      ++updates;
      next_update = tb.cycle() + tb.rand(100, 800);
    }
    tb.tick();
  }
  score.finish();
  tb.check(updates >= 10, "only %d key updates under traffic", updates);
  tb.note("%d key updates, %llu beats checked", updates,
          (unsigned long long)score.beats_checked());
}

// A key update while reads of that key ID wait in DRAM
SME_TEST(a_key_update_reads_pending, 1) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));
  tb.program_key(5, MODE_XTS, random_key(tb), random_key(tb));
  tb.dram.config.read_lat_min = 100;
  tb.dram.config.read_lat_max = 100;

  for (int page = 0; page < 4; ++page)
    tb.cache.write(0, kPlain + page * 4096, 63, page < 2 ? 2 : 5, random_lines(tb, 64));
  score.finish();

  for (int round = 0; round < 3; ++round) {
    for (int page = 0; page < 4; ++page)
      tb.cache.read(uint16_t(page), kPlain + page * 4096, 63, page < 2 ? 2 : 5);
    int enough = std::min(40, tb.num_trk() * 3 / 4);
    tb.run_until([&] { return tb.dram.reads_outstanding() > enough; }, 2000, "reads in DRAM");

    // New key for 2 while its reads are pending; reads of 2 behind it wait for the update
    tb.keys.issue(KCMD_LOAD_DATA, 0, 0, random_key(tb));
    tb.keys.issue(KCMD_LOAD_TWEAK, 0, 0, random_key(tb));
    KeyCommandPtr commit = tb.keys.issue(KCMD_COMMIT, 2, MODE_XTS);
    tb.cache.read(7, kPlain, 15, 2);
    tb.cache.read(8, kPlain + 2 * 4096, 15, 5);
    tb.cache.write(9, kPlain + 0x40, 0, 2, random_lines(tb, 1));
    tb.run_until([&] { return commit->done; }, 20000, "the commit under pending reads");
    tb.check(commit->status == KSTAT_OK, "commit status %u", commit->status);
    score.finish();
  }
}
