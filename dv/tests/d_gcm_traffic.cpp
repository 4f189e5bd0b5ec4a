// Random integrity traffic on several key IDs, checked beat by beat and write by write at DRAM
#include <algorithm>
#include <numeric>

#include "d_gcm_common.h"

using namespace sme_tb;
using namespace d_tests;

namespace {

std::vector<uint8_t> pick_keyids(Tb& tb, unsigned count) {
  std::vector<uint8_t> pool(size_t(tb.num_keys() - 2));
  std::iota(pool.begin(), pool.end(), uint8_t(2));
  std::shuffle(pool.begin(), pool.end(), tb.rng());
  pool.resize(count);
  return pool;
}

}  // namespace

// Bursts of every shape and partial strobes on three key IDs, reads of lines never written, two
// key IDs on one line, then a sweep that pushes the metadata out and a read-back of every line
SME_SHARED_TEST(d_gcm_traffic, BuiltGcmBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 4000000);
  noisy_ports(tb);

  std::vector<uint8_t> keyids = pick_keyids(tb, 3);
  tb.note("key IDs %u %u %u", keyids[0], keyids[1], keyids[2]);
  GcmTraffic traffic(tb);
  traffic.keyids = keyids;
  for (size_t k = 0; k < keyids.size(); ++k) {
    commit_gcm(bench, keyids[k], 100 * tb.seed() + k);
    for (uint64_t n = 0; n < 6; ++n) traffic.pages[keyids[k]].push_back(k * 4096 + n * tb.rand(1, 600));
  }

  // random traffic
  traffic.run(400);
  tb.drain();

  // lines never written read as zeros, INCR and WRAP
  for (size_t k = 0; k < keyids.size(); ++k) {
    uint64_t page = page_addr(50000 + k);
    tb.cache.read(uint16_t(k), page, 63, keyids[k]);
    tb.cache.read(uint16_t(k), page + 0x5C0, 15, keyids[k], BURST_WRAP);
  }
  tb.drain();

  // two key IDs on one line: the reader other than the last writer gets SLVERR
  uint64_t shared = page_addr(60000) + 0x140;
  uint8_t first = keyids[0], second = keyids[1];
  tb.cache.write(1, shared, 0, first, random_lines(tb, 1));
  tb.drain();
  tb.cache.write(2, shared, 0, second, random_lines(tb, 1));
  tb.drain();
  tb.cache.read(3, shared, 0, first);
  tb.cache.read(4, shared, 0, second);
  tb.drain();
  tb.cache.write(5, shared, 0, first, random_lines(tb, 1), {0x00FFFF00ull});
  tb.drain();
  tb.cache.read(6, shared, 0, second);
  tb.drain();

  // back to back on one line, the order of the W beats decides
  tb.cache.write(7, shared, 0, first, random_lines(tb, 1));
  tb.cache.write(8, shared, 0, second, random_lines(tb, 1));
  tb.drain();
  tb.cache.read(9, shared, 0, first);
  tb.cache.read(10, shared, 0, second);
  tb.drain();
  bench.score.check_log();

  // metadata pushed out to DRAM, then every line read back through it
  sweep_metadata(bench, keyids[2], 100000, 2048);
  read_back(bench, traffic.written);
  finish(bench);

  tb.check(bench.monitor.data_writes() > 0 && bench.monitor.mac_slots() > 0 && bench.monitor.counter_writes() > 0,
           "integrity traffic left no data, MAC or counter write at DRAM");
}
