// Long random runs that combine traffic, key updates, controller faults and resets
#include "a_common.h"

using namespace sme_tb;
using namespace a_tests;

namespace {

constexpr uint64_t kBase = 0x700000;

void random_key_update(Tb& tb, uint8_t keyid) {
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
}

}  // namespace

SME_TEST(a_soak, 1, 2, 3, 4) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  noisy_ports(tb, 0.35);

  // Standing controller faults on a few lines
  for (int line = 0; line < 4 * 64; ++line) {
    uint64_t addr = kBase + uint64_t(line) * 64;
    if (tb.chance(0.02)) score.set_read_fault(addr, sme_ref::ReadFault::Poison);
    else if (tb.chance(0.02)) score.set_read_fault(addr, sme_ref::ReadFault::Error);
    else if (tb.chance(0.02)) score.set_write_fault(addr, true);
  }

  Traffic traffic(tb);
  traffic.keyids = {1, 2, 3, 4};
  traffic.base = kBase;
  traffic.pages = 4;
  traffic.max_len = 31;
  traffic.partial_share = 0.3;
  traffic.ids = 16;

  int resets = 0, updates = 0;
  for (int phase = 0; phase < 40; ++phase) {
    if (phase % 10 == 0) {
      tb.program_key(1, MODE_BYPASS, random_key(tb));
      tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));
      tb.program_key(3, MODE_XTS, random_key(tb), random_key(tb));
    }

    // A short burst of traffic with key updates of 1 to 3 mixed in
    int update_after = tb.chance(0.6) ? int(tb.rand(1, 5)) : -1;
    int issued = 0;
    while (issued < 6) {
      while (issued < 6 && tb.cache.pending() < 16) {
        traffic.issue();
        ++issued;
      }
      if (issued >= update_after && update_after >= 0 && !tb.keys.busy()) {
        random_key_update(tb, uint8_t(tb.rand(1, 3)));
        update_after = -1;
        ++updates;
      }
      tb.tick();
    }

    // Now and then a reset in the middle of it, otherwise a log check once it drains
    if (phase % 10 == 9) {
      tb.tick(int(tb.rand(0, 200)));
      tb.assert_reset();
      tb.tick(int(tb.rand(1, 10)));
      tb.release_reset();
      tb.wait_running();
      ++resets;
    } else {
      score.check_log();
    }
  }
  tb.program_key(4, MODE_XTS, random_key(tb), random_key(tb));
  traffic.keyids = {4};
  for (int chunk = 0; chunk < 5; ++chunk) {
    traffic.run(4, 16);
    score.check_log();
  }
  score.finish();
  tb.note("%d resets, %d key updates, %llu beats checked", resets, updates,
          (unsigned long long)score.beats_checked());
}

// Many IDs on four lines: same-line ordering, read-modify-write and per-ID order
SME_TEST(a_hammer, 1, 2, 3) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));
  noisy_ports(tb, 0.2);

  for (int n = 0; n < 600; ++n) {
    while (tb.cache.pending() >= 24) tb.tick();
    auto b = std::make_shared<Burst>();
    b->write = tb.chance(0.5);
    b->id = uint16_t(tb.rand(0, 15));
    b->keyid = uint8_t(tb.rand(1, 2));
    b->len = uint8_t(tb.rand(0, 3));
    b->addr = kBase + tb.rand(0, 3 - b->len) * 64;
    if (b->len == 3 && tb.chance(0.3)) {
      b->burst = BURST_WRAP;
      b->addr = kBase + tb.rand(0, 3) * 64;
    }
    if (b->write) {
      b->data = random_lines(tb, b->len + 1);
      for (int k = 0; k <= b->len; ++k)
        b->strb.push_back(tb.chance(0.5) ? random_strobes(tb) : kAllStrobes);
    }
    tb.cache.push(b);
    tb.tick();
  }
  score.finish();
}
