// Burst shapes, strobes and random traffic in bypass and XTS
#include "a_common.h"

using namespace sme_tb;
using namespace a_tests;

namespace {

// Every legal shape: INCR of 1 to 64 beats, WRAP of 2 to 16 at every start, unaligned starts
void all_shapes(Tb& tb, Scoreboard& score, uint8_t keyid, uint64_t base) {
  std::vector<BurstPtr> writes;
  auto data_for = [&](int beats) {
    std::vector<Line> data;
    for (int k = 0; k < beats; ++k) data.push_back(tb.random_line());
    return data;
  };

  for (int len = 0; len < 64; ++len) {
    uint64_t page = base + uint64_t(len) * 4096;
    uint64_t first = tb.rand(0, 63 - len);
    tb.cache.write(uint16_t(len), page + first * 64, uint8_t(len), keyid, data_for(len + 1));
    tb.cache.read(uint16_t(len), page + first * 64, uint8_t(len), keyid);
  }
  for (uint8_t len : {1, 3, 7, 15}) {
    uint64_t page = base + 64 * 4096 + uint64_t(len) * 4096;
    for (int start = 0; start <= len; ++start) {
      uint64_t addr = page + 0x400 + uint64_t(start) * 64;
      tb.cache.write(0x100 + len, addr, len, keyid, data_for(len + 1), {}, BURST_WRAP);
      tb.cache.read(0x200 + start, addr, len, keyid, BURST_WRAP);
    }
    tb.drain();
  }
  for (int n = 0; n < 32; ++n) {
    uint64_t page = base + 96 * 4096;
    uint8_t len = uint8_t(tb.rand(0, 15));
    uint64_t addr = page + tb.rand(0, 63 - len) * 64 + tb.rand(1, 63);
    std::vector<uint64_t> strb(len + 1, kAllStrobes);
    strb[0] = ~0ull << (addr & 63);
    tb.cache.write(0x300, addr, len, keyid, data_for(len + 1), strb);
    tb.cache.read(0x301, addr, len, keyid);
    tb.drain();
  }
  score.finish();
}

void setup_key(Tb& tb, uint8_t keyid, uint8_t mode) {
  tb.program_key(keyid, mode, random_key(tb), random_key(tb));
}

}  // namespace

SME_TEST(a_bypass_shapes, 1) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  setup_key(tb, 1, MODE_BYPASS);
  all_shapes(tb, score, 1, 0x4000000);
  tb.check(score.beats_checked() > 2000, "only %llu beats checked",
           (unsigned long long)score.beats_checked());
}

SME_TEST(a_xts_shapes, 1) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  setup_key(tb, 9, MODE_XTS);
  all_shapes(tb, score, 9, 0x8000000);
  tb.check(score.beats_checked() > 2000, "only %llu beats checked",
           (unsigned long long)score.beats_checked());
}

// Partial strobes: passthrough in bypass, read-modify-write in XTS
SME_TEST(a_strobes, 1, 2) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  setup_key(tb, 1, MODE_BYPASS);
  setup_key(tb, 2, MODE_XTS);
  noisy_ports(tb, 0.2);

  Traffic traffic(tb);
  traffic.keyids = {1, 2};
  traffic.pages = 2;
  traffic.max_len = 7;
  traffic.partial_share = 0.8;
  traffic.write_share = 0.6;
  traffic.run(400, 12);
  score.finish();
}

// Random traffic with backpressure everywhere and a reordering controller
static void random_traffic(Tb& tb, std::vector<std::pair<uint8_t, uint8_t>> keys, int bursts,
                           double noise) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  std::vector<uint8_t> keyids;
  for (auto& [keyid, mode] : keys) {
    if (mode != MODE_OFF) setup_key(tb, keyid, mode);
    keyids.push_back(keyid);
  }
  noisy_ports(tb, noise);

  Traffic traffic(tb);
  traffic.keyids = keyids;
  traffic.pages = 6;
  traffic.max_len = 31;
  traffic.ids = 12;
  traffic.run(bursts, 24);
  score.finish();
  tb.note("%llu bursts, %llu beats, %llu DRAM lines compared",
          (unsigned long long)score.bursts_checked(), (unsigned long long)score.beats_checked(),
          (unsigned long long)score.lines_compared());
}

SME_TEST(a_bypass_random, 1, 2) { random_traffic(tb, {{1, MODE_BYPASS}}, 500, 0.3); }

SME_TEST(a_xts_random, 1, 2) { random_traffic(tb, {{3, MODE_XTS}, {4, MODE_XTS}}, 500, 0.3); }

// Bypass, two XTS keys and an unprogrammed key ID on the same lines
SME_TEST(a_mixed_random, 1, 2, 3) {
  random_traffic(tb, {{1, MODE_BYPASS}, {5, MODE_XTS}, {6, MODE_XTS}, {7, MODE_OFF}}, 600, 0.4);
}
