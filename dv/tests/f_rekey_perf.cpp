// Cost of re-encryption on write throughput at 100 cycles of DRAM latency
#include <algorithm>

#include "f_rekey_common.h"

using namespace sme_tb;
using namespace f_tests;

namespace {

constexpr int kLatency = 100;

// Single-line write bursts, up to in_flight outstanding; returns the B cycle of each
std::vector<uint64_t> write_stream(Tb& tb, const std::vector<uint64_t>& lines, uint8_t keyid, size_t in_flight) {
  std::vector<BurstPtr> bursts;
  for (size_t n = 0; n < lines.size(); ++n) {
    bursts.push_back(write_line(tb, uint16_t(n % 16), lines[n], keyid));
    while (tb.cache.pending() >= in_flight) tb.tick();
  }
  tb.drain();
  std::vector<uint64_t> cycles;
  for (auto& burst : bursts) cycles.push_back(burst->b_cycle);
  return cycles;
}

double lines_per_clock(const std::vector<uint64_t>& cycles) {
  auto [first, last] = std::minmax_element(cycles.begin(), cycles.end());
  return double(cycles.size() - 1) / double(*last - *first);
}

}  // namespace

// A hammer stream of writes to one line against a sequential write stream over warm pages; the
// B gap at each overflow against the median gap gives the cycles one re-encryption costs
SME_SHARED_TEST(f_rekey_perf, BuiltRekeyBench, bench, 1) {
  tb.set_watchdog(bench.start_cycle + 4000000);
  const uint8_t key = 28;
  commit_gcm(bench, key, 280 + tb.seed());
  tb.dram.config.read_lat_min = kLatency;
  tb.dram.config.read_lat_max = kLatency;
  tb.dram.config.write_lat_min = 2;
  tb.dram.config.write_lat_max = 2;
  tb.dram.config.reorder = false;

  // sequential stream over 16 pages, measured on its second pass with the metadata cached
  const int pages = 16;
  std::vector<uint64_t> sequential;
  for (int n = 0; n < pages * 64; ++n) sequential.push_back(page_addr(900) + uint64_t(n) * 64);
  write_stream(tb, sequential, key, 32);
  double sequential_rate = lines_per_clock(write_stream(tb, sequential, key, 32));

  // ten overflows of one line
  const int overflows = 10;
  uint64_t hammered = page_addr(950) + 7 * 64;
  std::vector<uint64_t> hammer_lines(size_t(overflows) * 64, hammered);
  std::vector<uint64_t> cycles = write_stream(tb, hammer_lines, key, 32);
  double hammer_rate = lines_per_clock(cycles);

  // B responses of different IDs may pass each other, so a gap can be negative
  std::vector<int64_t> gaps;
  for (size_t n = 1; n < cycles.size(); ++n) gaps.push_back(int64_t(cycles[n]) - int64_t(cycles[n - 1]));
  std::vector<int64_t> sorted = gaps;
  std::sort(sorted.begin(), sorted.end());
  int64_t median = sorted[sorted.size() / 2];
  double rekey_gap = 0;
  for (int k = 0; k < overflows; ++k) rekey_gap += double(gaps[size_t(k) * 64 + 62]);
  rekey_gap /= overflows;

  uint32_t rekeys = read_rekeys(bench);
  tb.check(rekeys == uint32_t(overflows), "SME_STAT_REKEYS %u after %d blocks of 64 writes", rekeys, overflows);
  tb.measure("rekey_perf_sequential_write_lat100", sequential_rate);
  tb.measure("rekey_perf_hammer_write_lat100", hammer_rate);
  tb.measure("rekey_perf_hammer_vs_sequential", hammer_rate / sequential_rate);
  tb.measure("rekey_perf_median_b_gap_cycles", double(median));
  tb.measure("rekey_perf_overflow_b_gap_cycles", rekey_gap);

  std::map<uint64_t, uint8_t> owners = {{hammered, key}, {sequential.front(), key}, {sequential.back(), key}};
  read_lines(tb, owners);
  check_stats(bench);
  finish(bench);
}
