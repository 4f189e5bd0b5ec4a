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
  std::map<uint64_t, uint64_t> node_read;           // node address and the clock of its last AR
  uint64_t write_over_walk = 0;                     // node write issued with a walk beneath pending
  uint64_t cached_over_walk = 0;                    // the same, for a node not fetched just before
  uint64_t walk_under_write = 0;                    // walk started beneath a node write in flight
  uint64_t node_writes = 0;

  // An eviction walk writes an uncached ancestor back soon after fetching it. A node written
  // with no fetch in this many clocks before was a cached dirty line.
  static constexpr uint64_t kFetchWindow = 2000;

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
    sme_ref::MetaKind read_kind = sme_ref::MetaKind::None;
    if (snap.m.ar.fire()) read_kind = region.meta_kind(snap.m.ar.addr, &level);
    if (read_kind == sme_ref::MetaKind::Node) node_read[snap.m.ar.addr] = snap.cycle;
    if (read_kind == sme_ref::MetaKind::Counter) {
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
      auto fetched = node_read.find(node);
      bool cached = fetched == node_read.end() || snap.cycle - fetched->second > kFetchWindow;
      for (auto& [id, lines] : reads)
        for (uint64_t line : lines)
          if (beneath(line, node)) {
            write_over_walk++;
            if (cached) cached_over_walk++;
          }
    }
  }
};

}  // namespace

// Pages under a few dozen level-1 nodes are written once each, so their counter lines and nodes
// are cached and the counter lines dirty. A sweep of fresh pages then pushes them out, which
// bumps the cached nodes and later evicts them dirty, while reads of the written lines start
// demand walks beneath those nodes. Reads return the last data, every metadata write carries a
// new version (integrity monitor), and a cached node's write-back over a pending walk must be
// seen on the master port.
SME_SHARED_TEST(e_node_evict_under_walk, BuiltGcmBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 4000000);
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
  int round = 0;
  for (; round < 3 && watch->cached_over_walk < 10; ++round) {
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
    tb.note("round %d: %llu node writes, %llu issued over a pending walk (%llu of cached nodes), %llu walks started "
            "under a node write",
            round, (unsigned long long)watch->node_writes, (unsigned long long)watch->write_over_walk,
            (unsigned long long)watch->cached_over_walk, (unsigned long long)watch->walk_under_write);
  }

  read_back(bench, written);
  bench.score.check_log();
  finish(bench);

  tb.check(watch->cached_over_walk > 0,
           "no cached dirty node was written back while a demand walk beneath it was pending, in %d rounds "
           "(%llu node writes over a pending walk, all right after a fetch of the node)",
           round, (unsigned long long)watch->write_over_walk);
  tb.note("node writes %llu, over a pending walk %llu (%llu of cached nodes), walks under a node write %llu",
          (unsigned long long)watch->node_writes, (unsigned long long)watch->write_over_walk,
          (unsigned long long)watch->cached_over_walk, (unsigned long long)watch->walk_under_write);
}
