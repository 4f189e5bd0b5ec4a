// MAC requests that meet a MAC line in flight, and more MAC misses than free MSHRs
#include "d_gcm_common.h"

using namespace sme_tb;
using namespace d_tests;

namespace {

constexpr uint8_t kKey = 7;
constexpr int kRounds = 32;
constexpr int kColdPages = 16;
constexpr int kColdReads = 1024;

}  // namespace

// A read of slot 0 starts the fetch of a cold MAC line while its counter line is on chip, and a
// full write of another line under the same MAC line follows it by 0 to 124 cycles, so its MAC
// write meets the MSHR before, during or after the fill. Both lines are read back, and the
// written slot must reach DRAM when the metadata is pushed out.
SME_SHARED_TEST(e_mac_wait_merge, BuiltGcmBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 3000000);
  commit_gcm(bench, kKey, 700 + tb.seed());
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 100;
  tb.dram.config.reorder = true;

  // lines 0 and 63 of every page written, then the metadata pushed out
  std::map<uint64_t, uint8_t> written;
  for (int r = 0; r < kRounds; ++r) {
    uint64_t page = page_addr(81000 + 64 * tb.seed() + uint64_t(r));
    for (uint64_t line : {page, page + 63 * 64}) {
      tb.cache.write(uint16_t(r % 16), line, 0, kKey, random_lines(tb, 1));
      written[line] = kKey;
    }
  }
  tb.drain();
  sweep_metadata(bench, kKey, 100000, 2048);

  uint64_t merged_before = bench.monitor.mac_slots();
  for (int r = 0; r < kRounds; ++r) {
    uint64_t page = page_addr(81000 + 64 * tb.seed() + uint64_t(r));
    uint64_t other = page + uint64_t(1 + r % 7) * 64;

    // the counter line comes back with line 63, whose MAC line is another one
    tb.cache.read(1, page + 63 * 64, 0, kKey);
    tb.drain();

    tb.cache.read(2, page, 0, kKey);
    tb.tick(4 * (r % 32));
    tb.cache.write(3, other, 0, kKey, random_lines(tb, 1));
    written[other] = kKey;
    tb.drain();

    tb.cache.read(4, other, 0, kKey);
    tb.cache.read(5, page, 0, kKey);
    tb.drain();
  }

  sweep_metadata(bench, kKey, 110000, 2048);
  read_back(bench, written);
  finish(bench);
  tb.check(bench.monitor.mac_slots() > merged_before, "no MAC slot reached DRAM after the merged writes");
}

// Every counter line of sixteen pages is on chip and their MAC lines are not, and 1,024 random
// single-line reads of those pages run with up to 64 in flight. They miss on far more MAC lines
// at once than bank M has MSHRs outside the walks' share, so reads wait for room and must all be
// answered.
SME_SHARED_TEST(e_mac_wait_cold_slots, BuiltGcmBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 3000000);
  tb.set_hang_limit(20000);
  commit_gcm(bench, kKey, 800 + tb.seed());
  noisy_ports(tb, 0.05);

  std::vector<uint64_t> pages;
  for (int p = 0; p < kColdPages; ++p) pages.push_back(page_addr(90000 + 64 * tb.seed() + uint64_t(p)));
  for (size_t p = 0; p < pages.size(); ++p) tb.cache.write(uint16_t(p), pages[p], 63, kKey, random_lines(tb, 64));
  tb.drain();
  sweep_metadata(bench, kKey, 120000, 2048);

  // counter lines back on chip through line 0 of each page, which brings one MAC line in eight
  for (size_t p = 0; p < pages.size(); ++p) tb.cache.read(uint16_t(p), pages[p], 0, kKey);
  tb.drain();

  for (int n = 0; n < kColdReads; ++n) {
    while (tb.cache.pending() >= 64) tb.tick();
    uint64_t page = pages[size_t(tb.rand(0, kColdPages - 1))];
    tb.cache.read(uint16_t(n % 64), page + uint64_t(tb.rand(8, 63)) * 64, 0, kKey);
  }
  tb.drain();
  finish(bench);
}
