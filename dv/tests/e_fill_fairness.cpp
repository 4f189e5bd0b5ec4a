// A fill list that waits while another one keeps streaming, in bank C and in bank M
#include <algorithm>

#include "d_gcm_common.h"
#include "e_fill_watch.h"

using namespace sme_tb;
using namespace d_tests;

namespace {

constexpr uint8_t kKey = 10;
constexpr int kWaiting = 4;
constexpr int kCounterBursts = 48;  // 64 lines each
constexpr int kMacBursts = 200;     // 8 lines each
constexpr uint16_t kWaitId = 40;

// The controller alternates R and W and then returns the oldest due read, which is the waiting
// line's, so the streaming line is made due a few clocks ahead to return first
constexpr uint64_t kApart = 4;

// Bound on the last waiting read, counted from its line's fill R. Bank C first checks the
// counter line (a walk check of about 30 cycles, behind at most the mask lane's age bound of 48),
// and then the other list can hold at most every tracker entry ahead of the waiting list, at one
// answer per clock. The answer, the tag check and the R beat are given 48 cycles.
constexpr uint64_t kCheck = 30 + 48 + 50;
constexpr uint64_t kPipe = 48;

struct Outcome {
  uint64_t fill_r = 0;
  uint64_t last_answer = 0;  // last waiting read's R beat
  uint64_t stream_end = 0;   // last R beat of the stream
  uint64_t stream_between = 0;
  uint64_t latency() const { return last_answer - fill_r; }
};

// Waiting reads against the streaming bursts: the last waiting R beat and how many stream beats
// came between the waiting line's fill and that beat
Outcome score(uint64_t fill_r, const std::vector<BurstPtr>& waiting, const std::vector<BurstPtr>& stream) {
  Outcome outcome;
  outcome.fill_r = fill_r;
  for (const BurstPtr& read : waiting) outcome.last_answer = std::max(outcome.last_answer, read->beats[0].cycle);
  for (const BurstPtr& burst : stream)
    for (const ReadBeat& beat : burst->beats) {
      outcome.stream_end = std::max(outcome.stream_end, beat.cycle);
      if (beat.cycle > fill_r && beat.cycle < outcome.last_answer) outcome.stream_between++;
    }
  return outcome;
}

bool wait_for(Tb& tb, const std::function<bool()>& done, uint64_t limit) {
  uint64_t end = tb.cycle() + limit;
  while (!done() && tb.cycle() < end) tb.tick();
  return done();
}

}  // namespace

// Bank C: page S's counter line takes the lower MSHR and then gets 3,072 reads back to back, so
// its list never runs dry, while four reads of page W wait on the next MSHR. Both counter lines
// return from DRAM four clocks apart under a cached level-1 node. Bank M: four reads of one cold
// MAC line take the higher MSHR (bank M allocates from the top), then 1,600 reads of another
// MAC line's group pile up on the lower one until both fills return four clocks apart. Each
// waiting read must return within the bound above of its own fill.
SME_SHARED_TEST(e_fill_list_fairness, BuiltGcmBench, bench, 1, 2, 3) {
  tb.set_watchdog(bench.start_cycle + 2000000);
  commit_gcm(bench, kKey, 1000 + tb.seed());
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 100;
  tb.dram.config.reorder = false;
  const sme_ref::RegionMap& region = bench.monitor.region();
  e_tests::MetaFetchWatch watch(tb, region);
  const uint64_t bound = kCheck + uint64_t(tb.num_trk()) + kWaiting + kPipe;

  // five pages under one level-1 node, written whole, then the metadata pushed out
  const uint64_t base = 8 * (20000 + 50 * tb.seed());
  const uint64_t warm = page_addr(base);
  const uint64_t page_s = page_addr(base + 1);
  const uint64_t page_w = page_addr(base + 2);
  const uint64_t page_s2 = page_addr(base + 3);
  const uint64_t page_w2 = page_addr(base + 4);
  for (uint64_t page : {warm, page_s, page_w, page_s2, page_w2})
    tb.cache.write(uint16_t((page >> 12) % 16), page, 63, kKey, random_lines(tb, 64));
  tb.drain();
  sweep_metadata(bench, kKey, 220000 + 2100 * tb.seed(), 2048);

  // the node chain back on chip through a sibling page
  tb.cache.read(0, warm, 0, kKey);
  tb.drain();

  // bank C
  const uint64_t counter_s = region.counter_line_addr(page_s);
  const uint64_t counter_w = region.counter_line_addr(page_w);
  uint64_t start = tb.cycle();
  std::vector<BurstPtr> stream;
  stream.push_back(tb.cache.read(0, page_s, 0, kKey));
  bool fetched_s = wait_for(tb, [&] { return watch.last_ar(counter_s) >= start; }, 2000);
  std::vector<BurstPtr> waiting;
  for (int n = 0; n < kWaiting; n++)
    waiting.push_back(tb.cache.read(uint16_t(kWaitId + n), page_w + tb.rand(0, 63) * 64, 0, kKey));
  bool fetched_w = wait_for(tb, [&] { return watch.last_ar(counter_w) >= start; }, 2000);
  tb.check(fetched_s && fetched_w, "counter lines of the two cold pages fetched: S %d, W %d", int(fetched_s),
           int(fetched_w));
  const uint64_t due = tb.cycle() + 60;
  tb.check(tb.dram.set_read_due(counter_s, due) && tb.dram.set_read_due(counter_w, due + kApart),
           "the counter line fetches are not pending");
  for (int b = 0; b < kCounterBursts; b++) {
    while (tb.cache.pending_reads() >= 8) tb.tick();
    stream.push_back(tb.cache.read(uint16_t(b % 16), page_s, 63, kKey));
  }
  tb.drain();
  Outcome counter = score(watch.last_r(counter_w), waiting, stream);
  tb.check(watch.last_r(counter_s) < counter.fill_r, "counter line S returned at %llu, not before W at %llu",
           static_cast<unsigned long long>(watch.last_r(counter_s)), static_cast<unsigned long long>(counter.fill_r));

  // bank M, with the counter lines on chip first
  tb.cache.read(0, page_s2, 0, kKey);
  tb.cache.read(1, page_w2, 0, kKey);
  tb.drain();
  const uint64_t group_s = page_s2 + tb.rand(1, 7) * 512;
  const uint64_t group_w = page_w2 + tb.rand(1, 7) * 512;
  const uint64_t mac_s = region.mac_line_addr(group_s);
  const uint64_t mac_w = region.mac_line_addr(group_w);
  start = tb.cycle();
  std::vector<BurstPtr> mac_waiting;
  for (int n = 0; n < kWaiting; n++)
    mac_waiting.push_back(tb.cache.read(uint16_t(kWaitId + n), group_w + uint64_t(n) * 64, 0, kKey));
  fetched_w = wait_for(tb, [&] { return watch.last_ar(mac_w) >= start; }, 2000);
  std::vector<BurstPtr> mac_stream;
  mac_stream.push_back(tb.cache.read(0, group_s, 7, kKey));
  fetched_s = wait_for(tb, [&] { return watch.last_ar(mac_s) >= start; }, 2000);
  tb.check(fetched_s && fetched_w, "MAC lines of the two cold groups fetched: S %d, W %d", int(fetched_s),
           int(fetched_w));
  const uint64_t mac_due = tb.cycle() + 20;
  tb.check(tb.dram.set_read_due(mac_s, mac_due) && tb.dram.set_read_due(mac_w, mac_due + kApart),
           "the MAC line fetches are not pending");
  for (int b = 1; b < kMacBursts; b++) {
    while (tb.cache.pending_reads() >= 16) tb.tick();
    mac_stream.push_back(tb.cache.read(uint16_t(b % 16), group_s, 7, kKey));
  }
  tb.drain();
  Outcome mac = score(watch.last_r(mac_w), mac_waiting, mac_stream);
  tb.check(watch.last_r(mac_s) < mac.fill_r, "MAC line S returned at %llu, not before W at %llu",
           static_cast<unsigned long long>(watch.last_r(mac_s)), static_cast<unsigned long long>(mac.fill_r));

  tb.measure("fairness_bound_cycles", double(bound));
  tb.measure("fairness_counter_wait_after_fill", double(counter.latency()));
  tb.measure("fairness_counter_stream_beats_between", double(counter.stream_between));
  tb.measure("fairness_counter_stream_end_after_fill", double(counter.stream_end - counter.fill_r));
  tb.measure("fairness_mac_wait_after_fill", double(mac.latency()));
  tb.measure("fairness_mac_stream_beats_between", double(mac.stream_between));
  tb.measure("fairness_mac_stream_end_after_fill", double(mac.stream_end - mac.fill_r));
  finish(bench);
  for (const std::vector<BurstPtr>* reads : {&waiting, &mac_waiting})
    for (const BurstPtr& read : *reads)
      tb.check(read->beats[0].resp == RESP_OKAY && !read->beats[0].poison,
               "waiting read of 0x%010llx answered resp %u poison %d", static_cast<unsigned long long>(read->addr),
               read->beats[0].resp, read->beats[0].poison);
  tb.check(counter.latency() <= bound,
           "bank C: the reads waiting on page W's counter line returned %llu cycles after its fill, bound %llu, "
           "behind %llu beats of the stream on page S",
           static_cast<unsigned long long>(counter.latency()), static_cast<unsigned long long>(bound),
           static_cast<unsigned long long>(counter.stream_between));
  tb.check(mac.latency() <= bound,
           "bank M: the reads waiting on MAC line 0x%010llx returned %llu cycles after its fill, bound %llu, "
           "behind %llu beats of the stream",
           static_cast<unsigned long long>(mac_w), static_cast<unsigned long long>(mac.latency()),
           static_cast<unsigned long long>(bound), static_cast<unsigned long long>(mac.stream_between));
}
