// Directed bank C cases: a dirty counter line evicted under a demand walk of its parent, and the
// forwarding and dirty-bit counterexamples of the metadata protocol's pipeline model
#include <algorithm>
#include <string>

#include "e_bank_c.h"

using namespace sme_tb;
using namespace d_tests;
using namespace bank_c;

namespace {

constexpr uint64_t kParentDelay = 3000;
constexpr int kLatency = 80;

struct MetaBench {
  GcmBench& bench;
  Tb& tb;
  uint8_t key = 0;
  std::unique_ptr<Pages> pages;
  std::shared_ptr<MetaPortLog> port;

  MetaBench(BuiltGcmBench& built, uint8_t keyid, uint64_t watchdog) : bench(built), tb(built.tb), key(keyid) {
    tb.set_watchdog(built.start_cycle + watchdog);
    commit_gcm(bench, key, 300 + key + tb.seed());
    pages = std::make_unique<Pages>(tb, bench.monitor.region());
    port = MetaPortLog::attach(tb, bench.monitor.region());
  }

  const sme_ref::RegionMap& region() const { return bench.monitor.region(); }

  BurstPtr write(uint64_t line, uint16_t id = 1, uint64_t strobes = kAllStrobes) {
    return tb.cache.write(id, line, 0, key, {tb.random_line()}, {strobes});
  }
  BurstPtr read(uint64_t line, uint16_t id = 2) { return tb.cache.read(id, line, 0, key); }

  // A counter line's stored minors and major against the model
  std::string counter_mismatch(uint64_t page) {
    sme_ref::CounterLine stored = sme_ref::unpack_counter(tb.dram.peek(pages->counter(page)));
    sme_ref::CounterLine expected = bench.model.gcm().counter_line(page);
    if (stored.major != expected.major) return strf("major %llu, expected %llu", (unsigned long long)stored.major,
                                                    (unsigned long long)expected.major);
    for (unsigned i = 0; i < 64; ++i)
      if (stored.minor[i] != expected.minor[i])
        return strf("line %u minor %u, expected %u", i, stored.minor[i], expected.minor[i]);
    return "";
  }

  // Pushes each page's counter line out and compares what reached DRAM with the model. A line
  // that was not written back since the cycle given is a failure of the push, not of the engine.
  void check_counters(const std::vector<uint64_t>& checked, uint64_t since) {
    for (uint64_t page : checked) {
      uint64_t counter = pages->counter(page);
      push_out(bench, *pages, counter, {}, key);
      tb.check(tb.dram.last_write(counter) > since,
               "counter line 0x%010llx of page %llu was not written back after %d reads in its set",
               (unsigned long long)counter, (unsigned long long)page, 3 * kWays);
      std::string mismatch = counter_mismatch(page);
      tb.check(mismatch.empty(), "counter line 0x%010llx of page %llu in DRAM: %s", (unsigned long long)counter,
               (unsigned long long)page, mismatch.c_str());
    }
  }

  void finish_all() {
    bench.score.check_log();
    finish(bench);
  }
};

}  // namespace

// Review row R4. Victim page C and sibling page S sit under one level-1 node N. C's counter line
// is made dirty, N is pushed out clean, and a read of S starts a demand walk whose fetch of N the
// controller holds for kParentDelay cycles. Writes to fresh pages in C's set then force C out while
// N sits unverified in the walk's MSHR, so C's eviction walk must wait for that check and bump
// the verified copy, without a fetch of its own. Afterwards C's page must read back through the
// bumped version, and C's old image, put back by the attacker, must fail with CTR_TAG.
SME_SHARED_TEST(e_evict_under_demand_walk, BuiltGcmBench, built, 1, 2) {
  MetaBench meta(built, 11, 3000000);
  GcmBench& bench = meta.bench;
  Pages& pages = *meta.pages;
  MetaPortLog& port = *meta.port;
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 100;

  int reached = 0;
  for (int attempt = 0; attempt < 5 && reached < 2; ++attempt) {
    // victim and sibling under one node, each set apart from the node's
    uint64_t node_index = 0, victim_page = 0, sibling_page = 0;
    for (;;) {
      node_index = tb.rand(0, kPages / 8 - 1);
      unsigned a = unsigned(tb.rand(0, 7)), b = unsigned(tb.rand(0, 6));
      if (b >= a) ++b;
      victim_page = node_index * 8 + a;
      sibling_page = node_index * 8 + b;
      bool fresh = true;
      for (uint64_t page = node_index * 8; page < node_index * 8 + 8; ++page) fresh = fresh && !pages.used.count(page);
      uint64_t node = pages.node(victim_page, 1);
      if (fresh && apart(pages.counter(victim_page), node) && apart(pages.counter(sibling_page), node)) break;
    }
    pages.take(victim_page);
    pages.take(sibling_page);
    uint64_t victim = pages.counter(victim_page);
    uint64_t node = pages.node(victim_page, 1);
    uint64_t victim_line = page_addr(victim_page) + tb.rand(0, 63) * 64;

    // victim dirty, node cached clean, then the node pushed out
    uint64_t start = tb.cycle();
    meta.write(victim_line);
    tb.drain();
    push_out(bench, pages, node, {victim}, meta.key);
    if (tb.dram.last_write(victim) > start) {
      tb.note("attempt %d: victim 0x%010llx left the cache while its node was pushed out", attempt,
              (unsigned long long)victim);
      continue;
    }
    Line old_image = tb.dram.peek(victim);

    // demand walk of the sibling, with the node's fetch held back by the controller
    uint64_t walk_start = tb.cycle();
    tb.dram.delay_next_read(node, kParentDelay);
    BurstPtr sibling = meta.read(page_addr(sibling_page) + tb.rand(0, 63) * 64, 3);
    tb.run_until([&] { return port.read_of(node, kMetaMiss, walk_start) || sibling->done; }, 3000,
                 "the sibling's walk to fetch its node or finish");
    const MetaPortLog::Access* walk_fetch = port.read_of(node, kMetaMiss, walk_start);
    if (!walk_fetch) {
      tb.dram.delay_next_read(node, 0);
      tb.note("attempt %d: the sibling's read finished without a demand fetch of node 0x%010llx", attempt,
              (unsigned long long)node);
      tb.drain();
      continue;
    }
    uint64_t walk_issue = walk_fetch->issue;

    // writes to fresh pages in the victim's set, away from the sibling's level-4 subtree
    std::vector<BurstPtr> stream;
    std::vector<uint64_t> stream_pages;
    while (stream.size() < 3 * kWays) {
      int64_t subtree = int64_t(sibling_page / 4096 + 1 + tb.rand(0, 62)) % 64;
      for (uint64_t page; stream.size() < 3 * kWays && (page = pages.in_set_of(victim, {node}, subtree)) != Pages::kNone;) {
        stream_pages.push_back(page);
        stream.push_back(meta.write(page_addr(page) + tb.rand(0, 63) * 64, uint16_t(8 + stream.size() % 8)));
      }
    }
    tb.drain();

    const MetaPortLog::Access* walk_done = port.read_of(node, kMetaMiss, walk_start);
    uint64_t node_return = walk_done ? walk_done->done : 0;
    const MetaPortLog::Access* write_back = port.write_of(victim, MetaPortLog::kAnyClass, walk_start);
    const MetaPortLog::Access* own_fetch = port.read_of(node, MetaPortLog::kAnyClass, walk_issue + 1);
    int before_return = int(std::count_if(stream.begin(), stream.end(), [&](const BurstPtr& burst) {
      return burst->b_cycle != 0 && burst->b_cycle < node_return;
    }));
    int fills = int(std::count_if(stream_pages.begin(), stream_pages.end(), [&](uint64_t page) {
      const MetaPortLog::Access* fill = port.read_of(pages.counter(page), kMetaMiss, walk_start);
      return fill && fill->done != 0 && fill->done < node_return;
    }));
    uint64_t next_b = 0;
    for (const BurstPtr& burst : stream)
      if (burst->b_cycle >= node_return && (next_b == 0 || burst->b_cycle < next_b)) next_b = burst->b_cycle;
    tb.note("attempt %d: node 0x%010llx fetched by the walk at %llu, returned at %llu; %d of %zu writes in the "
            "victim's set had their B before it, the next at %llu, and %d their counter line; victim 0x%010llx "
            "written back at %llu, ID class %u",
            attempt, (unsigned long long)node, (unsigned long long)walk_issue, (unsigned long long)node_return,
            before_return, stream.size(), (unsigned long long)next_b, fills, (unsigned long long)victim,
            (unsigned long long)(write_back ? write_back->issue : 0), write_back ? write_back->id_class : 0);

    tb.check(node_return >= walk_issue + kParentDelay, "the node's fetch returned at %llu, before the delay ended",
             (unsigned long long)node_return);
    tb.check(write_back != nullptr, "victim counter line 0x%010llx not written back after %zu writes in its set",
             (unsigned long long)victim, stream.size());
    tb.check(own_fetch == nullptr || own_fetch->issue > write_back->issue,
             "node 0x%010llx fetched again at %llu (ID class %u) before the victim's write-back",
             (unsigned long long)node, (unsigned long long)(own_fetch ? own_fetch->issue : 0),
             own_fetch ? own_fetch->id_class : 0);
    tb.check(write_back->issue > node_return,
             "victim 0x%010llx written back at %llu, before its parent's demand fetch returned at %llu",
             (unsigned long long)victim, (unsigned long long)write_back->issue, (unsigned long long)node_return);

    // The ports do not show the clock at which the victim leaves its way. A round counts when
    // at least eight fills for the victim's set had come back while the node was held.
    if (fills < kWays) {
      tb.note("attempt %d: fewer than %d fills for the victim's set came back while the node was held", attempt,
              kWays);
      continue;
    }
    ++reached;

    // the victim's page reads back through the bumped version
    uint64_t refetch = tb.cycle();
    meta.read(victim_line, 4);
    tb.drain();
    tb.check(tb.dram.last_read(victim) > refetch, "victim 0x%010llx was not fetched again for its page's read",
             (unsigned long long)victim);

    // the attacker puts back the victim's image from before the eviction
    push_out(bench, pages, victim, {node}, meta.key);
    Line current = tb.dram.peek(victim);
    tb.dram.poke(victim, old_image);
    bench.model.expect_meta_failure(victim_line, sme_ref::LogClass::CtrTag, victim);
    uint64_t replay = tb.cycle();
    meta.read(victim_line, 5);
    tb.drain();
    tb.check(tb.dram.last_read(victim) > replay, "victim 0x%010llx was not fetched for the read after the replay",
             (unsigned long long)victim);
    tb.dram.poke(victim, current);
    meta.read(victim_line, 6);
    tb.drain();
    bench.score.check_log();
  }
  tb.check(reached >= 2, "the eviction under a demand walk was reached in %d of the attempts, expected 2", reached);
  meta.finish_all();
}

// Counterexample 7. A read of a cold page starts the counter line's walk, and three full writes
// of the page, lines 11 and 13 (second column) then line 2 (first column), follow with their W
// beats in consecutive clocks. The writes are swept across the clock the counter line returns,
// so that their increments meet the install in the bank C pipeline.
SME_SHARED_TEST(d_gcm_ctr_forward, BuiltGcmBench, built, 1, 2) {
  MetaBench meta(built, 12, 3000000);
  Pages& pages = *meta.pages;
  MetaPortLog& port = *meta.port;
  tb.dram.config.read_lat_min = kLatency;
  tb.dram.config.read_lat_max = kLatency;
  tb.cache.w_early = true;

  std::vector<uint64_t> touched;
  int consecutive = 0, rounds = 0;
  uint64_t start = tb.cycle();
  for (int offset = -12; offset <= 48; offset += 2, ++rounds) {
    uint64_t page = pages.fresh();
    touched.push_back(page);
    uint64_t counter = pages.counter(page);
    uint64_t base = page_addr(page);
    uint64_t issued = tb.cycle();
    meta.read(base + 40 * 64, 3);
    tb.run_until([&] { return port.read_of(counter, kMetaMiss, issued) != nullptr; }, 2000,
                 "the counter line's fetch");
    uint64_t due = port.read_of(counter, kMetaMiss, issued)->issue + kLatency + offset;
    if (tb.cycle() < due) tb.tick(int(due - tb.cycle()));
    BurstPtr first = meta.write(base + 11 * 64, 4);
    BurstPtr second = meta.write(base + 13 * 64, 5);
    BurstPtr third = meta.write(base + 2 * 64, 6);
    tb.drain();
    if (second->w_cycles[0] == first->w_cycles[0] + 1 && third->w_cycles[0] == second->w_cycles[0] + 1) ++consecutive;
  }
  tb.note("%d of %d rounds had their three W beats in consecutive clocks", consecutive, rounds);
  tb.check(consecutive > 0, "no round had its three W beats in consecutive clocks");

  meta.check_counters(touched, start);
  for (uint64_t page : touched)
    for (unsigned line : {2u, 11u, 13u, 40u}) meta.read(page_addr(page) + line * 64, 7);
  tb.drain();
  meta.finish_all();
}

namespace {

// Counter lines A and B of two cold pages share a set that reads of fresh pages have filled with
// clean lines. A is installed, written or only read, and buried under seven more, so that it is
// the oldest line of the set and B's fill takes its way. A write of A's page is swept across B's
// fill, gap clocks after B's fetch is due, so that its increment meets the victim copy of A.
void dirty_victim_rounds(MetaBench& meta, bool a_written, int first_gap, int last_gap, int step,
                         std::vector<int>& written_back, std::vector<uint64_t>& touched) {
  Tb& tb = meta.tb;
  Pages& pages = *meta.pages;
  MetaPortLog& port = *meta.port;
  for (int gap = first_gap; gap <= last_gap; gap += step) {
    uint64_t page_a = pages.fresh();
    uint64_t counter_a = pages.counter(page_a);
    touched.push_back(page_a);
    uint64_t line_a = page_addr(page_a) + tb.rand(0, 63) * 64;
    uint64_t round_start = tb.cycle();
    auto fill_set = [&](int count) {
      for (int n = 0; n < count; ++n) {
        uint64_t page = pages.in_set_of(counter_a, {counter_a});
        meta.read(page_addr(page) + tb.rand(0, 63) * 64, uint16_t(40 + n));
      }
      tb.drain();
    };

    // A after eight clean lines, then seven more on top of it
    fill_set(kWays);
    if (a_written)
      meta.write(line_a, 1);
    else
      meta.read(line_a, 1);
    tb.drain();
    fill_set(kWays - 1);

    // B's fill is the event, and the write to A is swept around it
    uint64_t page_b = pages.in_set_of(counter_a, {counter_a});
    uint64_t counter_b = pages.counter(page_b);
    uint64_t issued = tb.cycle();
    meta.read(page_addr(page_b) + tb.rand(0, 63) * 64, 3);
    tb.run_until([&] { return port.read_of(counter_b, kMetaMiss, issued) != nullptr; }, 2000,
                 "B's counter line fetch");
    uint64_t due = port.read_of(counter_b, kMetaMiss, issued)->issue + kLatency + gap;
    if (tb.cycle() < due) tb.tick(int(due - tb.cycle()));
    uint64_t second = page_addr(page_a) + ((line_a - page_addr(page_a)) / 64 + 1 + tb.rand(0, 61)) % 64 * 64;
    meta.write(second, 4);
    tb.drain();
    if (port.write_of(counter_a, MetaPortLog::kAnyClass, round_start)) written_back.push_back(gap);
  }
}

// Gaps of the rounds, with runs of consecutive rounds as first..last
std::string gap_list(const std::vector<int>& gaps, int step) {
  std::string text;
  for (size_t i = 0; i < gaps.size();) {
    size_t j = i;
    while (j + 1 < gaps.size() && gaps[j + 1] - gaps[j] == step) ++j;
    text += strf("%s%d", text.empty() ? "" : ", ", gaps[i]);
    if (j > i) text += strf("..%d", gaps[j]);
    i = j + 1;
  }
  return text.empty() ? "none" : text;
}

}  // namespace

// Counterexample 8. Counter line A is installed clean by a read and becomes the oldest line of a
// full set. A cold read in the set fills B over A, and the first write of A's page is swept
// across that fill one clock at a time. Where the increment looks up just ahead of B's fill, A
// leaves dirty and must be written back with the increment; where it comes after, A leaves clean
// and the write fetches it again. The ports show which of the two happened in each round, so the
// sweep must see both, and every increment must reach DRAM.
SME_SHARED_TEST(e_evict_dirty_at_lookup, BuiltGcmBench, built, 1, 2) {
  MetaBench meta(built, 13, 3000000);
  tb.dram.config.read_lat_min = kLatency;
  tb.dram.config.read_lat_max = kLatency;
  std::vector<uint64_t> touched;
  std::vector<int> written_back;
  uint64_t start = tb.cycle();
  dirty_victim_rounds(meta, false, 0, 100, 1, written_back, touched);
  tb.note("A written back during its round in %zu of %zu rounds, at gaps %s", written_back.size(), touched.size(),
          gap_list(written_back, 1).c_str());
  tb.check(!written_back.empty() && written_back.size() < touched.size(),
           "A was written back in %zu of %zu rounds, so the sweep did not cross B's fill", written_back.size(),
           touched.size());
  meta.check_counters(touched, start);
  for (uint64_t page : touched)
    for (unsigned line = 0; line < 64; line += 9) meta.read(page_addr(page) + line * 64, 7);
  tb.drain();
  meta.finish_all();
}

// Counterexample 9. Counter line A is written and then becomes the oldest line of a full set.
// A cold read in the set fills B over a victim, and a write of another line of A's page is swept
// across that fill, so that an increment of A is in flight while A's victim copy is taken.
SME_SHARED_TEST(e_evict_victim_forward, BuiltGcmBench, built, 1, 2) {
  MetaBench meta(built, 14, 3000000);
  tb.dram.config.read_lat_min = kLatency;
  tb.dram.config.read_lat_max = kLatency;
  std::vector<uint64_t> touched;
  std::vector<int> written_back;
  uint64_t start = tb.cycle();
  dirty_victim_rounds(meta, true, -16, 40, 2, written_back, touched);
  tb.note("A written back during its round in %zu of %zu rounds", written_back.size(), touched.size());
  tb.check(!written_back.empty(), "A was never the victim of B's fill in %zu rounds", touched.size());
  meta.check_counters(touched, start);
  for (uint64_t page : touched)
    for (unsigned line = 0; line < 64; line += 9) meta.read(page_addr(page) + line * 64, 7);
  tb.drain();
  meta.finish_all();
}
