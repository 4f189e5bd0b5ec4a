// Minor overflow: hammering one line re-encrypts its page once every 64 writes
#include "d_gcm_common.h"

using namespace sme_tb;
using namespace d_tests;

// One line written 130 times under one key ID while two neighbours on its page hold data of
// another key ID and of the same one; every line reads back its last data
SME_SHARED_TEST(d_gcm_hammer, BuiltGcmBench, bench, 1) {
  tb.set_watchdog(bench.start_cycle + 3000000);
  // 33 and 34 on the default build, 1 and 2 with 16 key IDs
  const uint8_t key = uint8_t(33 % tb.num_keys());
  const uint8_t neighbour_key = uint8_t(34 % tb.num_keys());
  commit_gcm(bench, key, 330);
  commit_gcm(bench, neighbour_key, 340);

  uint64_t page = page_addr(77);
  uint64_t hammered = page + 0x240;
  tb.cache.write(1, page + 0x40, 0, neighbour_key, random_lines(tb, 1));
  tb.cache.write(2, page + 0x80, 1, key, random_lines(tb, 2));
  tb.drain();

  for (int n = 0; n < 130; ++n) {
    tb.cache.write(uint16_t(3 + n % 4), hammered, 0, key, random_lines(tb, 1),
                   {n % 5 == 4 ? 0x00000000FFFFFFFFull : kAllStrobes});
    if (n % 16 == 15) tb.cache.read(8, page, 15, key);
    while (tb.cache.pending() > 8) tb.tick();
  }
  tb.drain();

  tb.cache.read(9, page, 63, key);
  tb.cache.read(10, page + 0x40, 0, neighbour_key);
  tb.drain();

  tb.check(bench.model.gcm().overflows() == 2, "model counted %llu overflows in 130 writes, expected 2",
           (unsigned long long)bench.model.gcm().overflows());
  bench.score.check_log();
  finish(bench);
  tb.check(bench.monitor.data_writes() == 3 + 128 + 2 * 64,
           "%llu GCM data writes at DRAM, expected 3 + 128 + 2 * 64 for two page re-encryptions",
           (unsigned long long)bench.monitor.data_writes());
}
