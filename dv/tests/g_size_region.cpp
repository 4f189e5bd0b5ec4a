// Region sizes across the range: build, random GCM traffic and forced evictions
#include <cstdlib>
#include <set>
#include <string>

#include "Vsme_top.h"
#include "g_common.h"
#include "verilated.h"

using namespace sme_tb;
using namespace g_tests;

namespace {

// Seed 1 builds 2 GiB, seed 2 4 GiB and seed 3 16 GiB; +region_gib=N picks any size from 1 to 16
unsigned size_select(Tb& tb) {
  std::string arg = tb.top().contextp()->commandArgsPlusMatch("region_gib=");
  unsigned gib = 0;
  if (!arg.empty()) gib = unsigned(std::strtoul(arg.c_str() + arg.find('=') + 1, nullptr, 0));
  else gib = tb.seed() == 1 ? 2 : tb.seed() == 2 ? 4 : 16;
  for (unsigned size_sel = 0; size_sel <= 4; size_sel++)
    if (gib == 1u << size_sel) return size_sel;
  tb.fail("+region_gib=%u is not a region size (1, 2, 4, 8 or 16)", gib);
}

}  // namespace

SME_TEST(g_size_region, 1, 2, 3) {
  Bench bench(tb);
  Region region;
  region.size_sel = size_select(tb);
  uint64_t build_lines = region.pages() * 8 / 7;  // counter lines and the nodes above them
  tb.set_watchdog(tb.cycle() + build_lines * 2 + 3000000);
  tb.set_hang_limit(100000);
  build_region(bench, region, tb.seed(), build_lines * 2);

  const uint8_t keys[] = {kGcmKey, 9};
  commit_gcm(bench, keys[0], 700 + tb.seed());
  commit_gcm(bench, keys[1], 800 + tb.seed());
  noisy_ports(tb, 0.1);

  // 2,048 pages spread over the whole region, the last one included, split between the key IDs
  std::set<uint64_t> chosen = {region.pages() - 1};
  while (chosen.size() < 2048) chosen.insert(tb.rand(0, region.pages() - 1));
  Traffic traffic(tb);
  traffic.keyids = {keys[0], keys[1]};
  traffic.max_len = 7;
  int n = 0;
  for (uint64_t page : chosen) traffic.pages[keys[n++ % 2]].push_back(region.page(page));

  // one write on every page pushes dirty counter lines out, most of them with uncached parents
  n = 0;
  for (uint64_t page : chosen) {
    while (tb.cache.pending() >= 32) tb.tick();
    tb.cache.write(uint16_t(n % 16), region.page(page) + 64 * tb.rand(0, 63), 0, keys[n % 2], {tb.random_line()});
    n++;
  }
  tb.drain(1000000);

  // random bursts over all of them, then a second sweep and a read of every page's first lines
  for (int burst = 0; burst < 1500; burst++) {
    while (tb.cache.pending() >= 24) tb.tick();
    traffic.issue();
  }
  tb.drain(1000000);
  n = 0;
  for (uint64_t page : chosen) {
    while (tb.cache.pending() >= 32) tb.tick();
    tb.cache.read(uint16_t(n % 16), region.page(page), 7, keys[n % 2]);
    n++;
  }

  bench.score.finish(1500000);
  bench.score.check_log();
  bench.monitor.finish();
  tb.check(bench.monitor.counter_writes() > 0, "no counter line was written back, so nothing was evicted");
  tb.check(bench.monitor.ivs_used() > 2048, "only %llu (key, IV) pairs were used",
           static_cast<unsigned long long>(bench.monitor.ivs_used()));
  tb.note("%llu GiB region, %d key IDs and %d trackers: %llu counter-line and %llu node write-backs, %llu cycles in all",
          static_cast<unsigned long long>(region.size() >> 30), tb.num_keys(), tb.num_trk(),
          static_cast<unsigned long long>(bench.monitor.counter_writes()),
          static_cast<unsigned long long>(bench.monitor.node_writes()), static_cast<unsigned long long>(tb.cycle()));
}
