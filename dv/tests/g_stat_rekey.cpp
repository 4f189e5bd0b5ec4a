// Metadata lookups around page re-encryptions on quiet ports
#include "g_common.h"

using namespace sme_tb;
using namespace g_tests;

// One line of a 1 GiB region is written to overflow six times, each time with a different
// neighbourhood, and META_HIT + META_MISS is compared with the model after every step
SME_TEST(g_stat_rekey, 1) {
  Bench bench(tb);
  bench.settle_rekey_writes();
  Region region;
  MetaActivity activity = start_gcm_region(bench, region);

  uint64_t page = region.page(100);
  uint64_t line = page + 0x5C0;
  constexpr uint64_t kHalfStrobes = 0x00FF00FF00FF00FFull;
  auto one_by_one = [&](int count, uint64_t strobes) {
    for (int write = 0; write < count; write++) {
      tb.cache.write(1, line, 0, kGcmKey, {tb.random_line()}, {strobes});
      tb.drain();
    }
  };
  auto back_to_back = [&](int count) {
    for (int write = 0; write < count; write++)
      tb.cache.write(uint16_t(8 + write % 4), line, 0, kGcmKey, {tb.random_line()});
  };

  // The re-encryption runs on after the overflowing write's B, so each overflow is given a
  // few thousand cycles before the counters are read.
  auto settle = [&] {
    tb.drain();
    tb.tick(3000);
  };

  // overflow with only the hammered line written
  one_by_one(63, kAllStrobes);
  check_stats(bench, activity, "after 63 full writes");
  one_by_one(1, kAllStrobes);
  settle();
  check_stats(bench, activity, "after an overflow with one line of the page written");

  // overflow with every line of the page written
  tb.cache.write(2, page, 63, kGcmKey, random_lines(tb, 64));
  one_by_one(62, kAllStrobes);
  one_by_one(1, kAllStrobes);
  settle();
  check_stats(bench, activity, "after an overflow with every line written");

  // partial writes and a partial overflowing write
  one_by_one(63, kHalfStrobes);
  check_stats(bench, activity, "after 63 partial writes");
  one_by_one(1, kHalfStrobes);
  settle();
  check_stats(bench, activity, "after a partial overflowing write");

  // reads of the whole page right behind the overflowing write
  one_by_one(64, kAllStrobes);
  for (int read = 0; read < 8; read++) tb.cache.read(uint16_t(4 + read), page + 512 * read, 7, kGcmKey);
  settle();
  check_stats(bench, activity, "after an overflow with the page read behind it");

  // writes of the same line queued back to back, across an overflow
  back_to_back(32);
  tb.drain();
  check_stats(bench, activity, "after 32 writes of the line back to back");
  back_to_back(39);
  settle();
  check_stats(bench, activity, "after an overflow with 7 writes of the line queued behind it");

  // full and partial writes of other lines of the page right behind the overflowing write
  one_by_one(56, kAllStrobes);
  tb.cache.write(1, line, 0, kGcmKey, {tb.random_line()});
  for (int other = 0; other < 8; other++)
    tb.cache.write(uint16_t(2 + other), page + 64 * other, 0, kGcmKey, {tb.random_line()});
  settle();
  check_stats(bench, activity, "after an overflow with full writes of other lines behind it");
  one_by_one(63, kAllStrobes);
  tb.cache.write(1, line, 0, kGcmKey, {tb.random_line()});
  for (int other = 0; other < 8; other++)
    tb.cache.write(uint16_t(2 + other), page + 64 * other, 0, kGcmKey, {tb.random_line()}, {kHalfStrobes});
  settle();
  check_stats(bench, activity, "after an overflow with partial writes of other lines behind it");

  bench.score.finish(400000);
  bench.score.check_log();
  bench.monitor.finish();
  tb.check(bench.model.stats().rekeys() == 7, "the model counted %u re-encryptions, expected 7",
           bench.model.stats().rekeys());
  report_stats(bench);
}
