// Dirty tree nodes written back while demand walks beneath them are pending
#include <deque>
#include <memory>

#include "d_gcm_common.h"
#include "sme_tb_port.h"

using namespace sme_tb;
using namespace d_tests;

namespace {

// Counter-line reads and node writes on the master port, and the clocks where one of them meets
// a node on its own path. A counter-line read is a demand walk, since no page overflows here.
struct NodeWalkWatch {
  const sme_ref::RegionMap& region;
  std::map<uint16_t, std::deque<uint64_t>> reads;   // outstanding counter-line reads by DRAM ID
  std::map<uint16_t, std::deque<uint64_t>> writes;  // outstanding node writes by DRAM ID
  std::map<uint64_t, int> nodes_written;            // node address and its writes outstanding
  uint64_t write_over_walk = 0;                     // node write issued with a walk beneath pending
  uint64_t walk_under_write = 0;                    // walk started beneath a node write in flight
  uint64_t node_writes = 0;

  explicit NodeWalkWatch(const sme_ref::RegionMap& map) : region(map) {}

  // Ancestor of a counter line's page at one node level
  uint64_t ancestor(uint64_t counter_line, unsigned level) const {
    uint64_t index = region.counter_page(counter_line);
    for (unsigned k = 0; k < level; ++k) index /= 8;
    return region.node_addr(level, index);
  }

  bool beneath(uint64_t counter_line, uint64_t node) const {
    unsigned level = 0;
    if (region.meta_kind(node, &level) != sme_ref::MetaKind::Node) return false;
    return ancestor(counter_line, level) == node;
  }

  void cycle(const Snapshot& snap) {
    if (snap.m.r.fire()) {
      auto found = reads.find(snap.m.r.id);
      if (found != reads.end() && !found->second.empty()) found->second.pop_front();
    }
    if (snap.m.b.fire()) {
      auto found = writes.find(snap.m.b.id);
      if (found != writes.end() && !found->second.empty()) {
        if (--nodes_written[found->second.front()] == 0) nodes_written.erase(found->second.front());
        found->second.pop_front();
      }
    }

    unsigned level = 0;
    if (snap.m.ar.fire() && region.meta_kind(snap.m.ar.addr, &level) == sme_ref::MetaKind::Counter) {
      uint64_t line = snap.m.ar.addr;
      reads[snap.m.ar.id].push_back(line);
      for (auto& [node, count] : nodes_written)
        if (beneath(line, node)) walk_under_write++;
    }
    if (snap.m.aw.fire() && region.meta_kind(snap.m.aw.addr, &level) == sme_ref::MetaKind::Node) {
      uint64_t node = snap.m.aw.addr;
      node_writes++;
      writes[snap.m.aw.id].push_back(node);
      nodes_written[node]++;
      for (auto& [id, lines] : reads)
        for (uint64_t line : lines)
          if (beneath(line, node)) write_over_walk++;
    }
  }
};

}  // namespace

// Pages under a few dozen level-1 nodes are written once each, so their counter lines and nodes
// are cached and the counter lines dirty. A sweep of fresh pages then pushes them out, which
// bumps the cached nodes and later evicts them dirty, while reads of the written lines start
// demand walks beneath those nodes. Reads return the last data, every metadata write carries a
// new version (integrity monitor), and the collision must be seen on the master port.
SME_TEST(e_node_evict_under_walk, 1, 2) {
  GcmBench bench(tb);
  tb.set_watchdog(tb.cycle() + 4000000);
  build_region(bench, tb.seed());
  const uint8_t key = 7;
  commit_gcm(bench, key, 70 + tb.seed());
  tb.dram.config.read_lat_min = 100;
  tb.dram.config.read_lat_max = 100;
  tb.dram.config.write_lat_min = 2;
  tb.dram.config.write_lat_max = 150;

  auto watch = std::make_shared<NodeWalkWatch>(bench.monitor.region());
  tb.on_cycle.push_back([watch](const Snapshot& snap) { watch->cycle(snap); });

  std::map<uint64_t, uint8_t> written;
  uint64_t sweep_page = 100000;
  const int target_hits = 20;
  int round = 0;
  for (; round < 6 && watch->write_over_walk + watch->walk_under_write < target_hits; ++round) {
    // one line in every page under 32 level-1 nodes
    std::vector<uint64_t> lines;
    std::set<uint64_t> nodes;
    while (nodes.size() < 32) nodes.insert(tb.rand(0, 7999));
    for (uint64_t node : nodes)
      for (uint64_t page = node * 8; page < node * 8 + 8; ++page) {
        uint64_t line = page_addr(page) + tb.rand(0, 63) * 64;
        while (tb.cache.pending() >= 32) tb.tick();
        tb.cache.write(uint16_t(lines.size() % 16), line, 0, key, random_lines(tb, 1));
        lines.push_back(line);
        written[line] = key;
      }
    tb.drain();

    // sweep of fresh pages, with a read of a written line every fourth write
    for (int n = 0; n < 2048; ++n) {
      while (tb.cache.pending() >= 32) tb.tick();
      tb.cache.write(uint16_t(n % 16), page_addr(sweep_page++) + uint64_t(n % 64) * 64, 0, key, random_lines(tb, 1));
      if (n % 4 == 3) tb.cache.read(uint16_t(16 + n % 8), lines[tb.rand(0, lines.size() - 1)], 0, key);
    }
    tb.drain();
    tb.note("round %d: %llu node writes, %llu issued over a pending walk, %llu walks started under a node write",
            round, (unsigned long long)watch->node_writes, (unsigned long long)watch->write_over_walk,
            (unsigned long long)watch->walk_under_write);
  }

  read_back(bench, written);
  bench.score.check_log();
  finish(bench);

  tb.check(watch->write_over_walk > 0,
           "no node write-back was issued while a demand walk beneath it was pending, in %d rounds", round);
  tb.note("node writes %llu, over a pending walk %llu, walks under a node write %llu",
          (unsigned long long)watch->node_writes, (unsigned long long)watch->write_over_walk,
          (unsigned long long)watch->walk_under_write);
}
