// Bank M's retry list when a MAC write validates a waiting line before its re-lookup
#include <algorithm>

#include "d_gcm_common.h"
#include "e_fill_watch.h"
#include "sme_tb_perf.h"

using namespace sme_tb;
using namespace d_tests;

namespace {

constexpr uint8_t kKey = 9;
constexpr int kPages = 84;
constexpr int kSteps = 24;

// 32 MSHRs, and MAC misses allocate only while more than 14 are free
constexpr int kMacMshrs = 18;

// Fills held back until the step is over, far beyond the bound below
constexpr uint64_t kHold = 20000;

// From the clock the first fill is due to the last clock of the write's window
constexpr uint64_t kLead = 120;
constexpr int kWindowBefore = 90;
constexpr int kWindowAfter = 20;

// B' must return within this many cycles of the first fill's R. The freed MSHR goes to B's
// re-lookup, so B' has to wait for the fetch of its own MAC line (at most 100 cycles of DRAM
// latency), the release of that MSHR and one wake of the list (at most 64 clocks). Every pass
// through the tracker and bank M is given 60 cycles, and four are on the way.
constexpr uint64_t kDramMax = 100;
constexpr uint64_t kWake = 64;
constexpr uint64_t kBound = kDramMax + kWake + 4 * 60;

void wait_room(Tb& tb, size_t limit) {
  while (tb.cache.pending() >= limit) tb.tick();
}

bool wait_for(Tb& tb, const std::function<bool()>& done, uint64_t limit) {
  uint64_t end = tb.cycle() + limit;
  while (!done() && tb.cycle() < end) tb.tick();
  return done();
}

uint64_t perf_again(PerfCounts::Cause cause) { return perf_counts().again[cause]; }

}  // namespace

// Counterexample 20 of the metadata protocol. Every counter line is on chip, 18 reads of cold
// MAC lines hold every MSHR that MAC misses may take, and reads B and B' of one more cold MAC
// line go on bank M's retry list. The fills are held, and the first is let go at a chosen clock.
// A full write B'' of a third slot of that MAC line is issued over a window of clocks around
// that release, so that in some steps its MAC write validates the line just before B's
// re-lookup. B' must still be looked up again and every read must return its data.
SME_SHARED_TEST(e_fill_retry_relookup, BuiltGcmBench, bench, 1, 2, 3) {
  tb.set_watchdog(bench.start_cycle + 2000000);
  commit_gcm(bench, kKey, 900 + tb.seed());
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = int(kDramMax);
  tb.dram.config.reorder = false;
  const sme_ref::RegionMap& region = bench.monitor.region();
  e_tests::MetaFetchWatch watch(tb, region);

  // every line of the pages written, then the metadata pushed out of both banks
  const uint64_t first_page = 150000 + 100 * tb.seed();
  std::vector<BurstPtr> page_writes;
  for (int p = 0; p < kPages; p++) {
    wait_room(tb, 16);
    page_writes.push_back(
        tb.cache.write(uint16_t(p % 16), page_addr(first_page + uint64_t(p)), 63, kKey, random_lines(tb, 64)));
  }
  tb.drain(400000);
  sweep_metadata(bench, kKey, 200000 + 2100 * tb.seed(), 2048);

  // counter lines back on chip through line 0, which brings MAC line 0 of each page
  for (int p = 0; p < kPages; p++) {
    wait_room(tb, 32);
    tb.cache.read(uint16_t(p % 16), page_addr(first_page + uint64_t(p)), 0, kKey);
  }
  tb.drain();

  // MAC groups 1 to 7 of each page, written back after the page's B and not read since
  std::vector<uint64_t> pool;
  for (int p = 0; p < kPages; p++)
    for (uint64_t group = 1; group < 8; group++) {
      uint64_t line = page_addr(first_page + uint64_t(p)) + group * 512;
      if (tb.dram.last_write(region.mac_line_addr(line)) > page_writes[size_t(p)]->b_cycle) pool.push_back(line);
    }
  std::shuffle(pool.begin(), pool.end(), tb.rng());
  tb.note("%zu of %d MAC groups are off chip", pool.size(), kPages * 7);
  tb.check(pool.size() >= size_t(kSteps * (kMacMshrs + 1)), "only %zu cold MAC groups for %d steps", pool.size(),
           kSteps);

  int reached = 0;
  int retried = 0;
  int write_first = 0;
  int64_t closest = -1;
  uint64_t worst = 0;
  const uint64_t counters_before = watch.counter_fetches;
  const int span = (kWindowBefore + kWindowAfter) / kSteps;
  for (int step = 0; step < kSteps; step++) {
    std::vector<uint64_t> groups(pool.begin() + step * (kMacMshrs + 1), pool.begin() + (step + 1) * (kMacMshrs + 1));
    const uint64_t target = groups.back();
    const uint64_t target_mac = region.mac_line_addr(target);
    std::vector<uint64_t> slots = {0, 1, 2, 3, 4, 5, 6, 7};
    std::shuffle(slots.begin(), slots.end(), tb.rng());
    const uint64_t line_b = target + slots[0] * 64;
    const uint64_t line_b1 = target + slots[1] * 64;
    const uint64_t line_b2 = target + slots[2] * 64;
    const uint64_t start = tb.cycle();
    const uint64_t no_mshr_before = perf_again(PerfCounts::kSlotReadNoMshr);
    const uint64_t retry_before = perf_again(PerfCounts::kSlotRetryAgain);
    const uint64_t partial_before = perf_again(PerfCounts::kSlotPartNoMshr);

    // the held reads, one per cold MAC line
    std::vector<BurstPtr> reads;
    for (int k = 0; k < kMacMshrs; k++) {
      tb.dram.delay_next_read(region.mac_line_addr(groups[size_t(k)]), kHold);
      reads.push_back(tb.cache.read(uint16_t(k), groups[size_t(k)] + tb.rand(0, 7) * 64, 0, kKey));
    }
    bool fetched = wait_for(
        tb,
        [&] {
          for (int k = 0; k < kMacMshrs; k++)
            if (watch.last_ar(region.mac_line_addr(groups[size_t(k)])) < start) return false;
          return true;
        },
        2000);

    // B and B' find no MSHR
    BurstPtr read_b = tb.cache.read(20, line_b, 0, kKey);
    BurstPtr read_b1 = tb.cache.read(21, line_b1, 0, kKey);
    bool listed = wait_for(tb, [&] { return perf_again(PerfCounts::kSlotReadNoMshr) - no_mshr_before >= 2; }, 400);

    // first fill let go, and B'' somewhere in the window around it
    const uint64_t first_mac = region.mac_line_addr(groups[0]);
    const uint64_t release = tb.cycle() + kLead;
    if (!fetched || !listed || !tb.dram.set_read_due(first_mac, release)) {
      tb.note("step %d: the MSHRs were not used up (fetched %d, listed %d)", step, int(fetched), int(listed));
      for (int k = 0; k < kMacMshrs; k++)
        tb.dram.set_read_due(region.mac_line_addr(groups[size_t(k)]), tb.cycle() + 1 + uint64_t(k));
      tb.drain();
      continue;
    }
    int offset = -kWindowBefore + step * span + int(tb.rand(0, uint64_t(span - 1)));
    tb.tick(int(int64_t(release) + offset - int64_t(tb.cycle())));
    BurstPtr write = tb.cache.write(22, line_b2, 0, kKey, {tb.random_line()});

    // B' within the bound of the first fill's R, while the other fills are still held
    wait_for(tb, [&] { return read_b1->done && read_b->done && write->done; }, release + kBound + 200 - tb.cycle());
    const uint64_t first_r = watch.last_r(first_mac);
    tb.check(first_r >= release, "step %d: the first fill never returned", step);
    tb.check(read_b1->done, "step %d: B' (0x%010llx) not answered %llu cycles after the first fill's R", step,
             static_cast<unsigned long long>(line_b1), static_cast<unsigned long long>(tb.cycle() - first_r));
    tb.check(read_b->done, "step %d: B (0x%010llx) not answered %llu cycles after the first fill's R", step,
             static_cast<unsigned long long>(line_b), static_cast<unsigned long long>(tb.cycle() - first_r));
    uint64_t latency = read_b1->beats[0].cycle - first_r;
    worst = std::max(worst, latency);
    tb.check(latency <= kBound, "step %d: B' answered %llu cycles after the first fill's R, bound %llu", step,
             static_cast<unsigned long long>(latency), static_cast<unsigned long long>(kBound));
    for (const BurstPtr& read : {read_b, read_b1})
      tb.check(read->beats[0].resp == RESP_OKAY && !read->beats[0].poison,
               "step %d: read of 0x%010llx answered resp %u poison %d", step,
               static_cast<unsigned long long>(read->addr), read->beats[0].resp, read->beats[0].poison);

    // the held fills
    for (int k = 1; k < kMacMshrs; k++)
      tb.dram.set_read_due(region.mac_line_addr(groups[size_t(k)]), tb.cycle() + 1 + uint64_t(k));
    tb.drain();
    for (const BurstPtr& read : reads)
      tb.check(read->beats[0].resp == RESP_OKAY && !read->beats[0].poison,
               "step %d: held read of 0x%010llx answered resp %u poison %d", step,
               static_cast<unsigned long long>(read->addr), read->beats[0].resp, read->beats[0].poison);
    tb.check(write->bresp == RESP_OKAY, "step %d: write of 0x%010llx answered %u", step,
             static_cast<unsigned long long>(line_b2), write->bresp);

    // Retried: the list answered again at least twice. The data line's DRAM
    // write goes out only after its MAC write was taken, so a write ahead of the MAC line's fetch
    // means the MAC write came before B's re-lookup.
    bool again = perf_again(PerfCounts::kSlotRetryAgain) - retry_before >= 2;
    uint64_t fetch = watch.last_ar(target_mac);
    uint64_t data_write = watch.last_data_aw(line_b2);
    bool first = data_write > start && fetch > data_write;
    reached++;
    if (again) retried++;
    if (first) {
      write_first++;
      int64_t gap = int64_t(fetch) - int64_t(data_write);
      if (closest < 0 || gap < closest) closest = gap;
    }
    tb.note("step %d: write at %+d, retry answers %llu, partial misses %llu, B'' DRAM write %lld and "
            "MAC fetch %lld after the first fill's R, B' after %llu",
            step, offset,
            static_cast<unsigned long long>(perf_again(PerfCounts::kSlotRetryAgain) - retry_before),
            static_cast<unsigned long long>(perf_again(PerfCounts::kSlotPartNoMshr) - partial_before),
            static_cast<long long>(data_write) - static_cast<long long>(first_r),
            static_cast<long long>(fetch) - static_cast<long long>(first_r), static_cast<unsigned long long>(latency));
  }

  tb.measure("retry_relookup_steps_on_list", reached);
  tb.measure("retry_relookup_steps_retried", retried);
  tb.measure("retry_relookup_steps_write_first", write_first);
  tb.measure("retry_relookup_closest_write_cycles", double(closest));
  tb.measure("retry_relookup_bprime_worst_cycles", double(worst));
  tb.check(watch.counter_fetches == counters_before, "%llu counter lines fetched in the steps, so walks took MSHRs",
           static_cast<unsigned long long>(watch.counter_fetches - counters_before));
  tb.check(retried > 0, "no step put B and B' on the retry list and answered them from it");
  tb.check(write_first > 0, "no step had B'''s MAC write ahead of B's re-lookup");
  finish(bench, 1000000);
}
