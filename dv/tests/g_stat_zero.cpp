// Metadata lookups of GCM lines that were never written, next to written ones
#include "g_common.h"

using namespace sme_tb;
using namespace g_tests;

// Reads and writes one at a time on quiet ports, with META_HIT + META_MISS compared with the
// model after each step. A line whose counter is zero reads as zeros without a tag check.
SME_TEST(g_stat_zero, 1) {
  Bench bench(tb);
  Region region;
  MetaActivity activity = start_gcm_region(bench, region);
  uint64_t page = region.page(100);
  constexpr uint64_t kHalfStrobes = 0x00FF00FF00FF00FFull;

  for (int line = 0; line < 8; line++) {
    tb.cache.read(1, page + 64 * line, 0, kGcmKey);
    tb.drain();
  }
  check_stats(bench, activity, "after 8 one-line reads of never-written lines");

  tb.cache.write(1, page + 0x400, 0, kGcmKey, {tb.random_line()});
  tb.drain();
  check_stats(bench, activity, "after a full write");
  tb.cache.read(1, page + 0x400, 0, kGcmKey);
  tb.drain();
  check_stats(bench, activity, "after a read of the written line");

  tb.cache.read(1, page + 0x800, 7, kGcmKey);
  tb.drain();
  check_stats(bench, activity, "after an 8-line read of never-written lines");

  tb.cache.write(1, page + 0xC00, 0, kGcmKey, {tb.random_line()}, {kHalfStrobes});
  tb.drain();
  check_stats(bench, activity, "after a partial write of a never-written line");
  tb.cache.write(1, page + 0x400, 0, kGcmKey, {tb.random_line()}, {kHalfStrobes});
  tb.drain();
  check_stats(bench, activity, "after a partial write of the written line");

  bench.score.finish(400000);
  bench.score.check_log();
  bench.monitor.finish();
  report_stats(bench);
}
