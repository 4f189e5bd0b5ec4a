// Dirty victims evicted together under shared off-chip ancestors, and the tree left in DRAM
#include <algorithm>
#include <string>

#include "e_evict.h"

using namespace sme_tb;
using namespace d_tests;
using namespace bank_c;
using namespace evict;

namespace {

// Each victim set gets eight clean lines first, so that the seven fills that later bury the
// victim evict nothing dirty
void prefill(EvictBench& eb, const std::vector<uint64_t>& victims) {
  for (uint64_t victim : victims) eb.fill_set(victim, kWays, victims);
}

// Seven installs after a victim's own make it the oldest line of its set, so that the next
// fill there takes its way. Installs the test did not ask for (a node fetched for a prefetch,
// say) count as well, so only the rest are filled.
void bury(EvictBench& eb, const std::vector<uint64_t>& victims) {
  for (uint64_t victim : victims) {
    int installed = eb.installs_since_own(victim);
    eb.tb.check(installed >= 0, "victim 0x%010llx was never fetched before its burial", (unsigned long long)victim);
    if (installed < kWays - 1) eb.fill_set(victim, kWays - 1 - installed, victims);
  }
}

// Pages written from the highest down, so that no lookup finds the page below its own in bank
// C's page table and starts a prefetch. The nodes of a prefetch land in sets that the test does
// not steer, and such an install beside a victim's own spoils the count that buries it.
void write_down(EvictBench& eb, std::vector<uint64_t> pages) {
  std::sort(pages.rbegin(), pages.rend());
  for (uint64_t page : pages) eb.write(page);
}

// Clean nodes pushed out of bank C, and pages under them kept out of later fills
void push_off_chip(EvictBench& eb, const std::vector<uint64_t>& nodes, const std::vector<uint64_t>& keep) {
  for (uint64_t node : nodes) eb.off_chip.insert(node);
  for (uint64_t node : nodes) eb.fill_set(node, 3 * kWays, keep);
}

bool all_apart(const std::vector<uint64_t>& lines) {
  for (size_t i = 0; i < lines.size(); ++i)
    for (size_t j = i + 1; j < lines.size(); ++j)
      if (!apart(lines[i], lines[j])) return false;
  return true;
}

bool subtree_fresh(const Pages& pages, uint64_t first_page, uint64_t count) {
  for (uint64_t page = first_page; page < first_page + count; ++page)
    if (pages.used.count(page)) return false;
  return true;
}

// A round's own pages are taken before any fill, because a fill that read a victim's page would
// install the victim's counter line early and spoil the count that makes it the oldest
void take_subtree(Pages& pages, uint64_t first_page, uint64_t count) {
  for (uint64_t page = first_page; page < first_page + count; ++page) pages.take(page);
}

struct Cue {
  uint64_t start = 0;       // clock of the first trigger read
  int64_t fill_gap = 0;     // clocks between the trigger counter lines' returns
  uint64_t first_fill = 0;  // return of the counter line that evicts the first victim
};

// Two buried victims, each evicted by the counter-line fill of its own trigger, the second
// trigger read gap clocks after the first (a negative gap swaps them)
Cue evict_pair(EvictBench& eb, uint64_t first, uint64_t second, int gap) {
  Tb& tb = eb.tb;
  std::vector<uint64_t> victims{first, second};
  EvictBench::Trigger trigger_first = eb.trigger_for(first, victims);
  EvictBench::Trigger trigger_second = eb.trigger_for(second, victims);
  eb.read(trigger_first.warm);
  eb.read(trigger_second.warm);
  tb.drain();
  bury(eb, victims);

  Cue cue;
  cue.start = tb.cycle();
  if (gap < 0) std::swap(trigger_first, trigger_second);
  eb.read(trigger_first.page);
  tb.tick(std::abs(gap));
  eb.read(trigger_second.page);
  tb.drain();

  const MetaPortLog::Access* fill_first =
      eb.port->read_of(eb.pages->counter(trigger_first.page), MetaPortLog::kAnyClass, cue.start);
  const MetaPortLog::Access* fill_second =
      eb.port->read_of(eb.pages->counter(trigger_second.page), MetaPortLog::kAnyClass, cue.start);
  tb.check(fill_first && fill_second, "a trigger's counter line was not fetched");
  cue.fill_gap = int64_t(fill_second->done) - int64_t(fill_first->done);
  cue.first_fill = fill_first->done;
  if (gap < 0) {
    cue.fill_gap = -cue.fill_gap;
    cue.first_fill = fill_second->done;
  }
  return cue;
}

// Tree-line reads and writes in a victim's set since a clock, for a failure message
std::string set_history(EvictBench& eb, uint64_t victim, uint64_t since) {
  std::multimap<uint64_t, std::string> events;
  auto collect = [&](const std::map<uint64_t, std::vector<MetaPortLog::Access>>& table, const char* what) {
    for (auto& [line, accesses] : table) {
      if (apart(line, victim) || !eb.watch->tree_line(line)) continue;
      for (const MetaPortLog::Access& access : accesses)
        if (access.issue >= since)
          events.emplace(access.issue, strf("\n  %llu %s 0x%010llx class %u done %llu",
                                            (unsigned long long)access.issue, what, (unsigned long long)line,
                                            access.id_class, (unsigned long long)access.done));
    }
  };
  collect(eb.port->reads, "read ");
  collect(eb.port->writes, "write");
  std::string text;
  for (auto& [issue, event] : events) text += event;
  return text;
}

// A walk that checks and tags four levels can stay off the ports for longer than the quiet
// clocks that end a drain, so a victim's write may still be to come. No eviction walk needs
// this long once the ports are quiet.
constexpr uint64_t kWriteWait = 4000;

// Victims must leave after the cue, never during the burial
void expect_evicted(EvictBench& eb, const std::vector<uint64_t>& victims, uint64_t round_start, uint64_t cue) {
  Tb& tb = eb.tb;
  auto all_written = [&] {
    for (uint64_t victim : victims)
      if (!eb.port->write_of(victim, MetaPortLog::kAnyClass, cue)) return false;
    return true;
  };
  uint64_t wait_start = tb.cycle();
  while (!all_written() && tb.cycle() - wait_start < kWriteWait) tb.tick();
  tb.drain();

  for (uint64_t victim : victims) {
    const MetaPortLog::Access* early = eb.port->write_of(victim, MetaPortLog::kAnyClass, round_start);
    if (early && early->issue >= cue) continue;
    eb.tb.fail("victim 0x%010llx was %s its trigger at %llu; tree lines of its set since the round began at %llu:%s",
               (unsigned long long)victim,
               early ? strf("written back at %llu, before", (unsigned long long)early->issue).c_str()
                     : "not written back after",
               (unsigned long long)cue, (unsigned long long)round_start, set_history(eb, victim, round_start).c_str());
  }
}

// Eviction-walk fetches of a line since a clock
int eviction_fetches(EvictBench& eb, uint64_t line, uint64_t since) {
  int count = 0;
  for (uint64_t after = since;;) {
    const MetaPortLog::Access* access = eb.port->read_of(line, kEviction, after);
    if (!access) return count;
    ++count;
    after = access->issue + 1;
  }
}

// Buried victims, each evicted by the counter-line fill of its own trigger, with every trigger
// read issued back to back. Returns the clock of the first trigger read.
uint64_t evict_together(EvictBench& eb, const std::vector<uint64_t>& victims) {
  Tb& tb = eb.tb;
  std::vector<EvictBench::Trigger> triggers;
  for (uint64_t victim : victims) triggers.push_back(eb.trigger_for(victim, victims));
  for (const EvictBench::Trigger& trigger : triggers) eb.read(trigger.warm);
  tb.drain();
  bury(eb, victims);

  uint64_t cue = tb.cycle();
  for (const EvictBench::Trigger& trigger : triggers) eb.read(trigger.page);
  tb.drain();
  return cue;
}

// Writes of a line since a clock
int writes_of(EvictBench& eb, uint64_t line, uint64_t since) {
  int count = 0;
  for (uint64_t after = since;;) {
    const MetaPortLog::Access* access = eb.port->write_of(line, MetaPortLog::kAnyClass, after);
    if (!access) return count;
    ++count;
    after = access->issue + 1;
  }
}

// Most of the given lines that had an eviction-walk fetch out at the same clock since a clock.
// A fetch is out from its AR handshake up to, not including, its R.
int most_fetched_together(EvictBench& eb, const std::vector<uint64_t>& lines, uint64_t since) {
  std::vector<std::pair<uint64_t, int>> events;
  for (uint64_t line : lines) {
    auto found = eb.port->reads.find(line);
    if (found == eb.port->reads.end()) continue;
    for (const MetaPortLog::Access& access : found->second)
      if (access.id_class == kEviction && access.issue >= since) {
        events.push_back({access.issue, 1});
        events.push_back({access.done, -1});
      }
  }
  std::sort(events.begin(), events.end());
  int out = 0, most = 0;
  for (auto [cycle, step] : events) {
    out += step;
    most = std::max(most, out);
  }
  return most;
}

}  // namespace

// Every page under one level-1 node is written, the node is pushed out clean, and a burst of
// reads in the eight counter-line sets then evicts the eight dirty siblings together, so their
// eviction walks all meet the off-chip parent. Odd rounds push the level-2 node out as well.
SME_SHARED_TEST(e_evict_siblings, BuiltGcmBench, built, 1, 2) {
  EvictBench eb(built, 2, 3000000);
  Pages& pages = *eb.pages;

  for (int round = 0; round < 4; ++round) {
    uint64_t node_index = 0;
    std::vector<uint64_t> counters;
    for (;;) {
      node_index = tb.rand(0, kPages / 8 - 1);
      if (!subtree_fresh(pages, node_index * 8, 8)) continue;
      counters.clear();
      for (uint64_t page = node_index * 8; page < node_index * 8 + 8; ++page) counters.push_back(pages.counter(page));
      if (pages.clear_of(node_index * 8, counters)) break;
    }
    uint64_t first_page = node_index * 8;
    uint64_t node = pages.node(first_page, 1);
    take_subtree(pages, first_page, 8);
    uint64_t round_start = tb.cycle();

    for (uint64_t page = first_page; page < first_page + 8; ++page) {
      eb.write(page);
      eb.write(page);
    }
    tb.drain();
    std::vector<uint64_t> off{node};
    if (round % 2) off.push_back(pages.node(first_page, 2));
    push_off_chip(eb, off, counters);

    uint64_t burst = tb.cycle();
    for (int n = 0; n < kWays; ++n)
      for (uint64_t counter : counters) {
        while (tb.cache.pending() >= 24) tb.tick();
        eb.read(eb.fresh_in_set(counter, {}));
      }
    tb.drain();

    expect_evicted(eb, counters, round_start, burst);
    uint64_t first_write = ~uint64_t{0}, last_write = 0;
    for (uint64_t counter : counters) {
      uint64_t issue = eb.port->write_of(counter, MetaPortLog::kAnyClass, burst)->issue;
      first_write = std::min(first_write, issue);
      last_write = std::max(last_write, issue);
    }
    tb.note("round %d: node 0x%010llx%s off chip, eight siblings written back within %llu clocks, %d eviction "
            "fetches of the node",
            round, (unsigned long long)node, round % 2 ? " and its parent" : "",
            (unsigned long long)(last_write - first_write), eviction_fetches(eb, node, burst));
  }
  eb.finish_all();
}

// Dirty counter lines under different off-chip level-1 nodes, in different level-3 subtrees,
// are evicted within a few clocks of each other, so each needs its own eviction walk and the
// walks have no ancestor to wait on between them. Their parent fetches must overlap at DRAM.
// Later rounds evict three siblings under one off-chip node, the second and third a set time
// before or after the first walk's fetch of the node. A victim that finds the fetched copy
// checked and not yet hashed joins that walk, so one fetch and one write of the node serve both.
SME_SHARED_TEST(e_evict_concurrent, BuiltGcmBench, built, 1, 2) {
  EvictBench eb(built, 5, 4000000);
  Pages& pages = *eb.pages;
  std::vector<std::string> shortfalls;

  // Walks with different parents
  constexpr int kWalks = 4;
  std::string seen;
  int rounds_of_four = 0;
  for (int round = 0; round < 6; ++round) {
    std::vector<uint64_t> chosen, victims, parents;
    for (;;) {
      chosen.clear();
      std::set<uint64_t> subtrees;
      while (chosen.size() < size_t(kWalks)) {
        uint64_t page = tb.rand(0, kPages - 1);
        if (subtrees.insert(page / 512).second) chosen.push_back(page);
      }
      victims.clear();
      parents.clear();
      for (uint64_t page : chosen) {
        victims.push_back(pages.counter(page));
        parents.push_back(pages.node(page, 1));
      }
      std::vector<uint64_t> lines = victims;
      lines.insert(lines.end(), parents.begin(), parents.end());
      bool usable = all_apart(lines) && eb.placeable(lines, victims);
      for (uint64_t page : chosen)
        usable = usable && subtree_fresh(pages, page & ~uint64_t{7}, 8) && pages.clear_of(page, victims);
      if (usable) break;
    }
    for (uint64_t page : chosen) take_subtree(pages, page & ~uint64_t{7}, 8);
    uint64_t round_start = tb.cycle();

    prefill(eb, victims);
    for (uint64_t page : chosen) eb.write(page);
    tb.drain();
    push_off_chip(eb, parents, victims);
    uint64_t cue = evict_together(eb, victims);

    expect_evicted(eb, victims, round_start, cue);
    std::string fetches;
    for (uint64_t parent : parents) {
      tb.check(writes_of(eb, parent, cue) > 0,
               "off-chip parent 0x%010llx was not written back after its child's eviction", (unsigned long long)parent);
      fetches += strf("%s%d", fetches.empty() ? "" : ",", eviction_fetches(eb, parent, cue));
    }
    int together = most_fetched_together(eb, parents, cue);
    if (together == kWalks) ++rounds_of_four;
    seen += strf(" %d/%s", together, fetches.c_str());
    if (together < 2)
      shortfalls.push_back(strf("round %d: the eviction walks of four victims with different off-chip parents never "
                                "had two parent fetches out at once",
                                round));
  }
  tb.note("parents fetched at once by eviction walks / eviction fetches of each parent:%s", seen.c_str());
  tb.note("%d of 6 rounds had all four parent fetches out at once", rounds_of_four);

  // Victims joining one walk. A gap of zero or more counts from the first walk's fetch of the
  // node. A negative gap counts back from where that fetch came in the round before, so that the
  // later victims can also leave while the node is still being fetched.
  std::vector<int> gaps;
  for (int gap = 0; gap <= 40; gap += 2) gaps.push_back(gap);
  for (int gap : {48, 56, 64, 80, 120}) gaps.push_back(gap);
  for (int gap = -4; gap >= -88; gap -= 4) gaps.push_back(gap);
  seen.clear();
  int joined_rounds = 0;
  int64_t lead = 0;
  for (int gap : gaps) {
    uint64_t node_index = 0;
    std::vector<uint64_t> chosen, victims;
    for (;;) {
      node_index = tb.rand(0, kPages / 8 - 1);
      chosen.clear();
      while (chosen.size() < 3) {
        uint64_t page = node_index * 8 + tb.rand(0, 7);
        if (std::find(chosen.begin(), chosen.end(), page) == chosen.end()) chosen.push_back(page);
      }
      victims.clear();
      for (uint64_t page : chosen) victims.push_back(pages.counter(page));
      std::vector<uint64_t> lines = victims;
      lines.push_back(pages.node(chosen[0], 1));
      if (subtree_fresh(pages, node_index * 8, 8) && all_apart(lines) && pages.clear_of(chosen[0], victims) &&
          eb.placeable(lines, victims))
        break;
    }
    uint64_t node = pages.node(chosen[0], 1);
    take_subtree(pages, node_index * 8, 8);
    uint64_t round_start = tb.cycle();

    prefill(eb, victims);
    write_down(eb, chosen);
    tb.drain();
    push_off_chip(eb, {node}, victims);

    std::vector<EvictBench::Trigger> triggers;
    for (uint64_t victim : victims) triggers.push_back(eb.trigger_for(victim, victims));
    for (const EvictBench::Trigger& trigger : triggers) eb.read(trigger.warm);
    tb.drain();
    bury(eb, victims);

    // first victim, then the other two
    uint64_t cue = tb.cycle();
    eb.read(triggers[0].page);
    if (gap < 0) {
      tb.tick(int(std::max<int64_t>(lead + gap, 0)));
    } else {
      while (!eb.port->read_of(node, kEviction, cue) && tb.cycle() - cue < 3000) tb.tick();
      tb.tick(gap);
    }
    uint64_t late_start = tb.cycle();
    eb.read(triggers[1].page);
    eb.read(triggers[2].page);
    tb.drain();

    const MetaPortLog::Access* node_fetch = eb.port->read_of(node, kEviction, cue);
    if (!node_fetch)
      tb.fail("no eviction-walk fetch of node 0x%010llx after the triggers; tree lines of the first victim's set "
              "since the round began at %llu:%s",
              (unsigned long long)node, (unsigned long long)round_start,
              set_history(eb, victims[0], round_start).c_str());
    lead = int64_t(node_fetch->issue) - int64_t(cue);
    expect_evicted(eb, victims, round_start, cue);
    int fetches = eviction_fetches(eb, node, cue);
    int writes = writes_of(eb, node, cue);
    tb.check(writes > 0, "node 0x%010llx was not written back after its children's eviction", (unsigned long long)node);
    if (fetches < int(victims.size()) && writes == fetches) ++joined_rounds;
    const MetaPortLog::Access* late_fill =
        eb.port->read_of(eb.pages->counter(triggers[1].page), MetaPortLog::kAnyClass, cue);
    tb.check(late_fill != nullptr, "a trigger's counter line was not fetched");
    seen += strf(" %lld/%lld/%d/%d", (long long)late_start - (long long)node_fetch->issue,
                 (long long)late_fill->done - (long long)node_fetch->done, fetches, writes);
  }
  tb.note("later triggers minus the node's fetch / their fill minus the node's R / eviction fetches of the node / "
          "writes of the node:%s",
          seen.c_str());
  tb.note("%d of %zu rounds served two or more victims with one fetch and one write of the node", joined_rounds,
          gaps.size());
  if (joined_rounds == 0)
    shortfalls.push_back("no round served two victims under one off-chip node with one fetch and one write of it");

  // Concurrency is checked after the DRAM audit and the read-back, so a walker that runs one
  // eviction walk at a time still shows whether it lost anything
  eb.finish_all();
  std::string listing;
  for (const std::string& text : shortfalls) listing += "\n  " + text;
  tb.check(shortfalls.empty(), "eviction walks did not run side by side:%s", listing.c_str());
}

// Fault E1. Two dirty siblings under one off-chip node are evicted by fills 0 to 200 clocks
// apart, so the second victim's walk comes up while the first one's fetch, check, hash or
// write of the node is under way. A join after the hash loses the second bump.
SME_SHARED_TEST(e_evict_join_gap, BuiltGcmBench, built, 1, 2) {
  EvictBench eb(built, 3, 4000000);
  Pages& pages = *eb.pages;
  std::vector<int> gaps;
  for (int gap = 0; gap <= 40; gap += 2) gaps.push_back(gap);
  for (int gap = 60; gap <= 200; gap += 35) gaps.push_back(gap);

  std::string seen;
  for (int gap : gaps) {
    uint64_t node_index = 0, page_a = 0, page_b = 0;
    for (;;) {
      node_index = tb.rand(0, kPages / 8 - 1);
      unsigned a = unsigned(tb.rand(0, 7)), b = unsigned(tb.rand(0, 6));
      if (b >= a) ++b;
      page_a = node_index * 8 + a;
      page_b = node_index * 8 + b;
      std::vector<uint64_t> victims{pages.counter(page_a), pages.counter(page_b)};
      if (subtree_fresh(pages, node_index * 8, 8) && pages.clear_of(page_a, victims) &&
          eb.placeable({victims[0], victims[1], pages.node(page_a, 1)}, victims))
        break;
    }
    uint64_t counter_a = pages.counter(page_a), counter_b = pages.counter(page_b);
    uint64_t node = pages.node(page_a, 1);
    std::vector<uint64_t> victims{counter_a, counter_b};
    take_subtree(pages, node_index * 8, 8);
    uint64_t round_start = tb.cycle();

    prefill(eb, victims);
    write_down(eb, {page_a, page_b});
    tb.drain();
    push_off_chip(eb, {node}, victims);
    Cue cue = evict_pair(eb, counter_a, counter_b, gap);

    expect_evicted(eb, victims, round_start, cue.start);
    int fetches = eviction_fetches(eb, node, cue.start);
    seen += strf(" %d/%lld/%d", gap, (long long)cue.fill_gap, fetches);
  }
  tb.note("gap asked / fill gap seen / eviction fetches of the node:%s", seen.c_str());
  eb.finish_all();
}

// Sibling victims under one off-chip node, the second evicted in every clock around the
// moment the first one's walk asks the node's tag, around the node's B and around the last B
// of that walk. Every round pushes the whole chain above the victims off chip, so the first
// walk always fetches each node level and keeps the same timing. A first round with the
// second victim far behind measures that timing at the ports. A late sibling is refused and
// must wait until the holder lets go of the node, never hang or resend early.
SME_SHARED_TEST(e_evict_join_offsets, BuiltGcmBench, built, 1) {
  EvictBench eb(built, 3, 12000000);
  Pages& pages = *eb.pages;

  // The tag is asked about one mask-lane and GHASH pass before the write is issued
  constexpr int64_t kTagAhead = 24;
  constexpr int64_t kAround = 10;
  constexpr int kAlone = 1500;

  // The first walk's port events, in clocks after its trigger's fill
  struct Timing {
    int64_t fetch = 0;
    int64_t write = 0;
    int64_t node_b = 0;
    int64_t last_b = 0;
  };

  auto run_round = [&](int gap, Timing* timing) {
    uint64_t node_index = 0, page_a = 0, page_b = 0;
    std::vector<uint64_t> path;
    for (;;) {
      node_index = tb.rand(0, kPages / 8 - 1);
      unsigned a = unsigned(tb.rand(0, 7)), b = unsigned(tb.rand(0, 6));
      if (b >= a) ++b;
      page_a = node_index * 8 + a;
      page_b = node_index * 8 + b;
      path = pages.path(page_a);
      std::vector<uint64_t> victims{pages.counter(page_a), pages.counter(page_b)};
      std::vector<uint64_t> lines = victims;
      lines.insert(lines.end(), path.begin() + 1, path.end());
      if (subtree_fresh(pages, node_index * 8, 8) && pages.clear_of(page_a, victims) &&
          eb.placeable(lines, victims))
        break;
    }
    uint64_t counter_a = pages.counter(page_a), counter_b = pages.counter(page_b);
    uint64_t node = path[1];
    std::vector<uint64_t> victims{counter_a, counter_b};
    std::vector<uint64_t> chain(path.begin() + 1, path.end());
    take_subtree(pages, node_index * 8, 8);
    uint64_t round_start = tb.cycle();

    prefill(eb, victims);
    write_down(eb, {page_a, page_b});
    tb.drain();
    push_off_chip(eb, chain, victims);
    Cue cue = evict_pair(eb, counter_a, counter_b, gap);
    expect_evicted(eb, victims, round_start, cue.start);
    for (uint64_t line : chain)
      tb.check(eb.port->write_of(line, MetaPortLog::kAnyClass, cue.start) != nullptr,
               "round of gap %d: off-chip node 0x%010llx was not written back", gap, (unsigned long long)line);

    // Every walk that fetched the node wrote it back once, and a joiner did neither
    int fetches = eviction_fetches(eb, node, cue.start);
    int writes = writes_of(eb, node, cue.start);
    tb.check(fetches >= 1 && writes == fetches,
             "round of gap %d: node 0x%010llx had %d eviction fetches and %d writes", gap,
             (unsigned long long)node, fetches, writes);

    std::vector<std::string> mismatches = eb.audit_tree();
    std::string listing;
    for (size_t n = 0; n < mismatches.size() && n < 12; ++n) listing += "\n  " + mismatches[n];
    tb.check(mismatches.empty(), "round of gap %d: %zu tree lines in DRAM disagree:%s", gap, mismatches.size(),
             listing.c_str());

    if (timing) {
      int64_t fill = int64_t(cue.first_fill);
      const MetaPortLog::Access* fetch = eb.port->read_of(node, kEviction, cue.start);
      const MetaPortLog::Access* write = eb.port->write_of(node, MetaPortLog::kAnyClass, cue.start);
      timing->fetch = int64_t(fetch->issue) - fill;
      timing->write = int64_t(write->issue) - fill;
      timing->node_b = int64_t(write->done) - fill;
      timing->last_b = 0;
      std::vector<uint64_t> holder_lines = chain;
      holder_lines.push_back(gap < 0 ? counter_b : counter_a);
      for (uint64_t line : holder_lines) {
        const MetaPortLog::Access* access = eb.port->write_of(line, MetaPortLog::kAnyClass, cue.start);
        timing->last_b = std::max(timing->last_b, int64_t(access->done) - fill);
      }
    }
    for (size_t level = 1; level < chain.size(); ++level) eb.off_chip.erase(chain[level]);
    return strf(" %d/%lld/%d/%d", gap, (long long)cue.fill_gap, fetches, writes);
  };

  Timing timing;
  run_round(kAlone, &timing);
  tb.check(timing.fetch > 0 && timing.write > timing.fetch + kTagAhead && timing.node_b > timing.write &&
               timing.last_b >= timing.node_b,
           "the first round's node fetch, write and B were not seen in order (%lld, %lld, %lld, %lld)",
           (long long)timing.fetch, (long long)timing.write, (long long)timing.node_b, (long long)timing.last_b);

  // The second walk's bump is answered a few clocks before its node fetch would go out, so a
  // gap puts that answer at the first walk's moment minus the fetch's lead
  std::set<int> gaps;
  for (int64_t moment : {timing.write - kTagAhead, timing.node_b, timing.last_b})
    for (int64_t gap = moment - timing.fetch - kAround; gap <= moment - timing.fetch + kAround; ++gap)
      if (gap >= 0) gaps.insert(int(gap));

  std::string seen;
  for (int gap : gaps) seen += run_round(gap, nullptr);
  tb.note("first walk's node fetch %lld, node write %lld, node B %lld and last B %lld clocks after its fill",
          (long long)timing.fetch, (long long)timing.write, (long long)timing.node_b, (long long)timing.last_b);
  tb.note("gap asked / fill gap seen / eviction fetches of the node / writes of the node:%s", seen.c_str());
  eb.finish_all();
}

// Fault E2. A level-1 node made dirty by a sibling's eviction and a dirty child of it are evicted
// -40 to +40 clocks apart (in single clocks from -16 to 0) while the controller holds AW and W back, so the child's walk finds
// the node's write-back entry before or after the node's own walk has hashed it. Odd rounds
// push the level-2 node out first, so the node's walk must fetch its parent.
SME_SHARED_TEST(e_evict_wb_bump, BuiltGcmBench, built, 1, 2) {
  EvictBench eb(built, 4, 4000000);
  Pages& pages = *eb.pages;

  std::vector<int> gaps;
  for (int gap = -40; gap < -16; gap += 4) gaps.push_back(gap);
  for (int gap = -16; gap <= 0; ++gap) gaps.push_back(gap);
  for (int gap = 4; gap <= 40; gap += 4) gaps.push_back(gap);

  std::string seen;
  int round = 0, between = 0;
  for (int gap : gaps) {
    ++round;
    uint64_t node_index = 0, page_c2 = 0, page_c3 = 0;
    std::vector<uint64_t> path;
    for (;;) {
      node_index = tb.rand(0, kPages / 8 - 1);
      unsigned c2 = unsigned(tb.rand(0, 7)), c3 = unsigned(tb.rand(0, 6));
      if (c3 >= c2) ++c3;
      page_c2 = node_index * 8 + c2;
      page_c3 = node_index * 8 + c3;
      path = pages.path(page_c3);
      std::vector<uint64_t> lines{pages.counter(page_c2), pages.counter(page_c3), path[1]};
      if (!subtree_fresh(pages, node_index * 8, 8) || !all_apart(lines)) continue;
      bool clear = true;
      for (size_t level = 2; level < path.size(); ++level)
        clear = clear && apart(path[level], path[1]) && apart(path[level], path[0]);
      if (clear && eb.placeable({path[0], path[1], pages.counter(page_c2), path[2]}, {path[1], path[0]})) break;
    }
    uint64_t node = path[1], counter_c3 = path[0], counter_c2 = pages.counter(page_c2);
    std::vector<uint64_t> victims{node, counter_c3};
    take_subtree(pages, node_index * 8, 8);
    uint64_t round_start = tb.cycle();

    // node and both children cached, then the node made dirty by C2's eviction
    prefill(eb, victims);
    eb.write(page_c2);
    tb.drain();
    eb.write(page_c3);
    tb.drain();
    eb.off_chip.insert(node);
    eb.fill_set(counter_c2, 3 * kWays, victims);
    const MetaPortLog::Access* c2_out = eb.port->write_of(counter_c2, MetaPortLog::kAnyClass, round_start);
    tb.check(c2_out != nullptr, "counter line 0x%010llx was not written back after %d fills in its set",
             (unsigned long long)counter_c2, 3 * kWays);
    tb.check(eviction_fetches(eb, node, round_start) == 0,
             "the eviction of 0x%010llx fetched its parent 0x%010llx, which should have been cached",
             (unsigned long long)counter_c2, (unsigned long long)node);
    if (round % 2) push_off_chip(eb, {path[2]}, victims);

    // slow write channel while the two walks run
    tb.dram.config.aw_stall = 0.6;
    tb.dram.config.w_stall = 0.3;
    tb.dram.config.write_lat_min = 40;
    tb.dram.config.write_lat_max = 150;
    Cue cue = evict_pair(eb, node, counter_c3, gap);
    tb.dram.config.aw_stall = 0;
    tb.dram.config.w_stall = 0;
    tb.dram.config.write_lat_min = 2;
    tb.dram.config.write_lat_max = 10;

    expect_evicted(eb, victims, round_start, cue.start);
    uint64_t child_write = eb.port->write_of(counter_c3, MetaPortLog::kAnyClass, cue.start)->issue;
    uint64_t node_write = eb.port->write_of(node, MetaPortLog::kAnyClass, cue.start)->issue;
    seen += strf(" %d/%lld/%lld", gap, (long long)cue.fill_gap, (long long)child_write - (long long)node_write);

    // Only in these rounds can the child's walk have met the node in the write-back buffer,
    // though the ports cannot tell that from a bump of the node in its way just before
    if (cue.first_fill < child_write && child_write < node_write) ++between;
  }
  tb.note("gap asked / fill gap seen / child write minus node write:%s", seen.c_str());
  tb.note("%d of %d rounds wrote the child back between the node's eviction fill and the node's own write", between,
          round);
  eb.finish_all();
}

// Fault E3. Two dirty counter lines under different off-chip level-1 nodes that share an
// off-chip level-2 node are evicted 0 to 200 clocks apart, so both walks climb to the shared
// node. A second copy of it fetched from DRAM would carry a stale version and repeat its IV.
SME_SHARED_TEST(e_evict_grandparent, BuiltGcmBench, built, 1, 2) {
  EvictBench eb(built, 6, 4000000);
  Pages& pages = *eb.pages;
  std::vector<int> gaps;
  for (int gap = 0; gap <= 40; gap += 4) gaps.push_back(gap);
  for (int gap = 60; gap <= 200; gap += 35) gaps.push_back(gap);

  std::string seen;
  for (int gap : gaps) {
    uint64_t page_a = 0, page_b = 0, grand = 0;
    for (;;) {
      grand = tb.rand(0, kPages / 64 - 1);
      unsigned i = unsigned(tb.rand(0, 7)), j = unsigned(tb.rand(0, 6));
      if (j >= i) ++j;
      page_a = grand * 64 + i * 8 + tb.rand(0, 7);
      page_b = grand * 64 + j * 8 + tb.rand(0, 7);
      std::vector<uint64_t> victims{pages.counter(page_a), pages.counter(page_b)};
      std::vector<uint64_t> lines{victims[0], victims[1], pages.node(page_a, 1), pages.node(page_b, 1),
                                  pages.node(page_a, 2)};
      if (subtree_fresh(pages, grand * 64, 64) && all_apart(lines) && pages.clear_of(page_a, victims) &&
          pages.clear_of(page_b, victims) && eb.placeable(lines, victims))
        break;
    }
    uint64_t counter_a = pages.counter(page_a), counter_b = pages.counter(page_b);
    uint64_t grandparent = pages.node(page_a, 2);
    std::vector<uint64_t> victims{counter_a, counter_b};
    take_subtree(pages, grand * 64, 64);
    uint64_t round_start = tb.cycle();

    prefill(eb, victims);
    write_down(eb, {page_a, page_b});
    tb.drain();
    push_off_chip(eb, {pages.node(page_a, 1), pages.node(page_b, 1), grandparent}, victims);
    Cue cue = evict_pair(eb, counter_a, counter_b, gap);

    expect_evicted(eb, victims, round_start, cue.start);
    seen += strf(" %d/%lld/%d", gap, (long long)cue.fill_gap, eviction_fetches(eb, grandparent, cue.start));
  }
  tb.note("gap asked / fill gap seen / eviction fetches of the shared level-2 node:%s", seen.c_str());
  eb.finish_all();
}

// Fault E4. A dirty counter line under an off-chip node is evicted, and 0 to 240 clocks after
// its eviction walk fetches the node, a read of a never-written sibling page starts a demand
// walk that needs the node, beside a read of the victim's own page. Neither may fetch a line
// that the eviction walk holds. Every eighth round the attacker then puts the victim's old
// image back, and the next read of its page must fail with CTR_TAG.
SME_SHARED_TEST(e_evict_demand_meets, BuiltGcmBench, built, 1, 2) {
  EvictBench eb(built, 7, 4000000);
  GcmBench& bench = eb.bench;
  Pages& pages = *eb.pages;

  std::string seen;
  int round = 0, replays = 0;
  for (int gap = 0; gap <= 240; gap += 8, ++round) {
    uint64_t node_index = 0, page_a = 0, page_s = 0;
    for (;;) {
      node_index = tb.rand(0, kPages / 8 - 1);
      unsigned a = unsigned(tb.rand(0, 7)), s = unsigned(tb.rand(0, 6));
      if (s >= a) ++s;
      page_a = node_index * 8 + a;
      page_s = node_index * 8 + s;
      std::vector<uint64_t> victims{pages.counter(page_a)};
      if (subtree_fresh(pages, node_index * 8, 8) && pages.clear_of(page_a, victims) &&
          eb.placeable({victims[0], pages.node(page_a, 1)}, victims))
        break;
    }
    uint64_t counter_a = pages.counter(page_a);
    uint64_t node = pages.node(page_a, 1);
    std::vector<uint64_t> victims{counter_a};
    take_subtree(pages, node_index * 8, 8);
    uint64_t round_start = tb.cycle();

    prefill(eb, victims);
    BurstPtr written = eb.write(page_a);
    tb.drain();
    uint64_t victim_line = written->addr;
    push_off_chip(eb, {node}, victims);
    Line old_image = tb.dram.peek(counter_a);

    EvictBench::Trigger trigger = eb.trigger_for(counter_a, victims);
    eb.read(trigger.warm);
    tb.drain();
    bury(eb, victims);
    uint64_t cue = tb.cycle();
    eb.read(trigger.page);
    while (!eb.port->read_of(node, kEviction, cue))
      if (tb.cycle() - cue < 3000) {
        tb.tick();
      } else {
        tb.fail("no eviction-walk fetch of node 0x%010llx within 3000 clocks of the trigger; tree lines of the "
                "victim's set since the round began at %llu:%s",
                (unsigned long long)node, (unsigned long long)round_start,
                set_history(eb, counter_a, round_start).c_str());
      }
    uint64_t walk_fetch = eb.port->read_of(node, kEviction, cue)->issue;
    tb.tick(gap);
    uint64_t reads_at = tb.cycle();
    tb.cache.read(eb.id(), page_addr(page_s) + tb.rand(0, 63) * 64, 0, eb.key);
    tb.cache.read(eb.id(), victim_line, 0, eb.key);
    tb.drain();

    expect_evicted(eb, victims, round_start, cue);
    const MetaPortLog::Access* node_write = eb.port->write_of(node, MetaPortLog::kAnyClass, walk_fetch);
    const MetaPortLog::Access* demand = eb.port->read_of(node, kMetaMiss, walk_fetch);
    tb.check(node_write != nullptr, "the eviction walk that fetched node 0x%010llx at %llu never wrote it back",
             (unsigned long long)node, (unsigned long long)walk_fetch);
    seen += strf(" %d/%lld/%s", gap, (long long)(node_write->done) - (long long)reads_at,
                 demand ? strf("%lld", (long long)demand->issue - (long long)node_write->done).c_str() : "none");

    if (round % 8 == 0) {
      // the victim's image from before its eviction, replayed once its page is off chip again
      eb.fill_set(counter_a, 3 * kWays, {node});
      Line current = tb.dram.peek(counter_a);
      tb.check(current != old_image, "counter line 0x%010llx in DRAM did not change with its eviction",
               (unsigned long long)counter_a);
      tb.dram.poke(counter_a, old_image);
      bench.model.expect_meta_failure(victim_line, sme_ref::LogClass::CtrTag, counter_a);
      uint64_t replay = tb.cycle();
      tb.cache.read(eb.id(), victim_line, 0, eb.key);
      tb.drain();
      tb.check(tb.dram.last_read(counter_a) > replay, "counter line 0x%010llx was not fetched after the replay",
               (unsigned long long)counter_a);
      tb.dram.poke(counter_a, current);
      bench.score.check_log();
      ++replays;
    }
  }
  tb.note("gap after the walk's fetch / node write B minus sibling read / demand fetch of the node minus that B:%s",
          seen.c_str());
  tb.note("%d replays of an evicted counter line failed with CTR_TAG", replays);
  eb.finish_all();
}

// Fault E5. Bank C is filled with dirty counter lines whose parents are mostly off chip, then
// rounds of twelve cold demand walks in different subtrees start a few clocks apart, while
// writes to fresh pages keep making dirty victims. Deep rounds take pages in different level-3
// subtrees, so each walk holds MSHRs for most of its chain. Shallow rounds take pages under
// different level-1 nodes whose level-2 parents were warmed, so each walk needs two MSHRs and
// the demand walks quickly hold every walk slot they may have. Half the rounds hold the write
// channel back, so the write-back buffer stays full. Eviction walks must still run then, and a
// dirty victim that never gets a walk slot hangs the engine, which the hang limit and the
// watchdog catch.
SME_SHARED_TEST(e_evict_slots_full, BuiltGcmBench, built, 1, 2) {
  EvictBench eb(built, 8, 3000000);
  Pages& pages = *eb.pages;
  tb.dram.config.read_lat_min = 100;
  tb.dram.config.read_lat_max = 100;

  // Four of the eight walk slots are kept for eviction walks, one per bank C write-back entry
  constexpr uint64_t kDemandWalks = 4;
  eb.watch->crowd_level = kDemandWalks;

  for (int n = 0; n < 256; ++n) {
    while (tb.cache.pending() >= 24) tb.tick();
    eb.write(pages.fresh());
  }
  tb.drain();

  std::set<uint64_t> subtrees;
  std::vector<std::string> shortfalls;
  std::string seen;
  for (int round = 0; round < 8; ++round) {
    bool shallow = round % 2 == 1;
    std::vector<uint64_t> cold, warm;
    while (cold.size() < 12) {
      uint64_t page = pages.fresh();
      if (!shallow) {
        if (subtrees.insert(page / 512).second) cold.push_back(page);
        continue;
      }
      uint64_t partner = (page & ~uint64_t{63}) + (page + 8 + tb.rand(0, 6) * 8) % 64;
      if (pages.used.count(partner) || !subtrees.insert(page / 8).second) continue;
      cold.push_back(page);
      warm.push_back(pages.take(partner));
    }
    for (uint64_t page : warm) eb.read(page);
    tb.drain();
    std::vector<uint64_t> dirty;
    for (int n = 0; n < 12; ++n) dirty.push_back(pages.fresh());

    bool slow = round % 4 >= 2;
    tb.dram.config.aw_stall = slow ? 0.7 : 0;
    tb.dram.config.write_lat_min = slow ? 50 : 2;
    tb.dram.config.write_lat_max = slow ? 200 : 10;
    eb.watch->max_demand_counters_out = 0;
    uint64_t crowded_before = eb.watch->crowded_eviction_fetches;
    for (size_t n = 0; n < cold.size(); ++n) {
      if (round % 4 == 1) eb.write(cold[n]);
      else eb.read(cold[n]);
      eb.write(dirty[n]);
      tb.tick(int(n % 3));
    }
    tb.drain();

    uint64_t most = eb.watch->max_demand_counters_out;
    seen += strf(" %s%s/%llu/%llu", shallow ? "shallow" : "deep", slow ? " slow" : "", (unsigned long long)most,
                 (unsigned long long)(eb.watch->crowded_eviction_fetches - crowded_before));
    if (shallow)
      tb.check(most >= kDemandWalks,
               "round %d: at most %llu demand-walk counter-line fetches were out at once, so the demand walks "
               "never held all their walk slots together",
               round, (unsigned long long)most);
    if (most > kDemandWalks)
      shortfalls.push_back(strf("round %d had %llu demand-walk counter-line fetches out at once, more than the %llu "
                                "walk slots that demand walks may hold",
                                round, (unsigned long long)most, (unsigned long long)kDemandWalks));
  }
  tb.dram.config.aw_stall = 0;
  tb.dram.config.write_lat_min = 2;
  tb.dram.config.write_lat_max = 10;

  tb.note("rounds, the most demand-walk counter-line fetches out at once, and the eviction-walk fetches issued "
          "while four or more were out:%s",
          seen.c_str());
  tb.note("%llu clocks had an eviction-walk fetch out while four or more demand-walk counter-line fetches were out",
          (unsigned long long)eb.watch->crowded_cycles);
  if (eb.watch->crowded_cycles == 0)
    shortfalls.push_back("no eviction-walk fetch was out while the demand walks held their four walk slots");

  // The slot split is checked after the data and DRAM checks, so a walker that runs too many
  // demand walks still shows whether it lost anything
  eb.finish_all();
  std::string listing;
  for (const std::string& text : shortfalls) listing += "\n  " + text;
  tb.check(shortfalls.empty(), "walk slots not split as specified:%s", listing.c_str());
}
