// Page picking by bank C set, and metadata traffic on the master port, for the directed metadata tests
#pragma once

#include <deque>
#include <map>
#include <memory>
#include <set>
#include <vector>

#include "d_gcm_common.h"
#include "sme_tb_port.h"

namespace bank_c {

using namespace sme_tb;
using namespace d_tests;

// The tests take a bank C line's set from the low bits of its line address. The 16 KiB build has
// 16 sets and the default build 64, so lines equal modulo 64 share a set in both builds, and
// lines that differ modulo 16 are apart in both.
constexpr uint64_t kSetsDefault = 64;
constexpr uint64_t kSetsMin = 16;
constexpr int kWays = 8;
constexpr uint64_t kPages = uint64_t{1} << 18;

inline bool same_set(uint64_t a, uint64_t b) { return ((a >> 6) % kSetsDefault) == ((b >> 6) % kSetsDefault); }
inline bool apart(uint64_t a, uint64_t b) { return ((a >> 6) % kSetsMin) != ((b >> 6) % kSetsMin); }

enum IdClass : unsigned { kData = 0, kMetaMiss = 1, kEviction = 2, kRekey = 3 };

// Pages handed out so far, so that every page a test calls fresh has never been touched
struct Pages {
  Tb& tb;
  const sme_ref::RegionMap& region;
  std::set<uint64_t> used;

  Pages(Tb& pages_tb, const sme_ref::RegionMap& map) : tb(pages_tb), region(map) {}

  uint64_t counter(uint64_t page) const { return region.counter_line_addr(page_addr(page)); }
  uint64_t node(uint64_t page, unsigned level) const { return region.node_addr(level, page >> (3 * level)); }

  // Counter line and every node above it, lowest first
  std::vector<uint64_t> path(uint64_t page) const {
    std::vector<uint64_t> lines{counter(page)};
    for (unsigned level = 1; level <= region.node_levels(); ++level) lines.push_back(node(page, level));
    return lines;
  }

  // The nodes above a page keep clear of the sets of avoid
  bool clear_of(uint64_t page, const std::vector<uint64_t>& avoid) const {
    std::vector<uint64_t> lines = path(page);
    for (size_t level = 1; level < lines.size(); ++level)
      for (uint64_t other : avoid)
        if (!apart(lines[level], other)) return false;
    return true;
  }

  uint64_t take(uint64_t page) {
    used.insert(page);
    return page;
  }

  // A fresh page whose nodes keep clear of its own counter line's set
  uint64_t fresh() {
    for (;;) {
      uint64_t page = tb.rand(0, kPages - 1);
      if (!used.count(page) && clear_of(page, {counter(page)})) return take(page);
    }
  }

  // A fresh page whose counter line shares the set of target and whose nodes keep clear of the
  // sets of avoid. Candidates are drawn under the level-4 node given, or anywhere if none, and
  // kNone comes back when the subtree has none left.
  static constexpr uint64_t kNone = ~uint64_t{0};

  uint64_t in_set_of(uint64_t target, const std::vector<uint64_t>& avoid, int64_t subtree = -1) {
    uint64_t residue = ((target >> 6) - (counter(0) >> 6)) % kSetsDefault;
    for (int attempt = 0; attempt < 100000; ++attempt) {
      if (subtree >= 0 && attempt == 1000) return kNone;
      uint64_t page = subtree >= 0 ? uint64_t(subtree) * 4096 + tb.rand(0, 63) * kSetsDefault + residue
                                   : tb.rand(0, kPages / kSetsDefault - 1) * kSetsDefault + residue;
      if (used.count(page) || !clear_of(page, avoid)) continue;
      return take(page);
    }
    tb.fail("no fresh page in the set of line 0x%010llx", (unsigned long long)target);
  }
};

// Reads of never-written lines in fresh pages that share target's set, so that clean installs
// push target out of its set. The nodes on their paths keep clear of the sets of keep.
inline void push_out(GcmBench& bench, Pages& pages, uint64_t target, const std::vector<uint64_t>& keep,
                     uint8_t keyid, int count = 3 * kWays) {
  Tb& tb = bench.tb;
  for (int n = 0; n < count; ++n) {
    uint64_t page = pages.in_set_of(target, keep);
    while (tb.cache.pending() >= 16) tb.tick();
    tb.cache.read(uint16_t(40 + n % 8), page_addr(page) + tb.rand(0, 63) * 64, 0, keyid);
  }
  tb.drain();
}

// Every access of the carve-out on the master port, per line, with its ID class and the cycles
// of its address handshake and of its R or B
struct MetaPortLog {
  struct Access {
    unsigned id_class = 0;
    uint64_t issue = 0;
    uint64_t done = 0;
  };
  uint64_t first = 0;
  uint64_t end = 0;
  std::map<uint64_t, std::vector<Access>> reads;
  std::map<uint64_t, std::vector<Access>> writes;
  std::map<uint16_t, std::deque<std::pair<uint64_t, size_t>>> read_ids;
  std::map<uint16_t, std::deque<std::pair<uint64_t, size_t>>> write_ids;

  static std::shared_ptr<MetaPortLog> attach(Tb& tb, const sme_ref::RegionMap& region) {
    auto log = std::make_shared<MetaPortLog>();
    log->first = region.meta_base;
    log->end = region.meta_end();
    tb.on_cycle.push_back([log](const Snapshot& snap) { log->cycle(snap); });
    return log;
  }

  void cycle(const Snapshot& snap) {
    if (snap.m.r.fire()) finish(read_ids, reads, snap.m.r.id, snap.cycle);
    if (snap.m.b.fire()) finish(write_ids, writes, snap.m.b.id, snap.cycle);
    if (snap.m.ar.fire()) start(read_ids, reads, snap.m.ar.id, snap.m.ar.addr, snap.cycle);
    if (snap.m.aw.fire()) start(write_ids, writes, snap.m.aw.id, snap.m.aw.addr, snap.cycle);
  }

  static constexpr unsigned kAnyClass = 4;

  // First access of a line of one ID class, or of any, whose handshake came at or after a cycle
  const Access* read_of(uint64_t line, unsigned id_class, uint64_t after) const { return find(reads, line, id_class, after); }
  const Access* write_of(uint64_t line, unsigned id_class, uint64_t after) const {
    return find(writes, line, id_class, after);
  }

 private:
  using Table = std::map<uint64_t, std::vector<Access>>;
  using Ids = std::map<uint16_t, std::deque<std::pair<uint64_t, size_t>>>;

  void start(Ids& ids, Table& table, uint16_t id, uint64_t addr, uint64_t cycle) {
    uint64_t line = line_of(addr);
    size_t index = SIZE_MAX;
    if (line >= first && line < end) {
      index = table[line].size();
      table[line].push_back({unsigned(id >> 7), cycle, 0});
    }
    ids[id].push_back({line, index});
  }

  void finish(Ids& ids, Table& table, uint16_t id, uint64_t cycle) {
    auto found = ids.find(id);
    if (found == ids.end() || found->second.empty()) return;
    auto [line, index] = found->second.front();
    found->second.pop_front();
    if (index != SIZE_MAX) table[line][index].done = cycle;
  }

  static const Access* find(const Table& table, uint64_t line, unsigned id_class, uint64_t after) {
    auto found = table.find(line);
    if (found == table.end()) return nullptr;
    for (const Access& access : found->second)
      if ((id_class == kAnyClass || access.id_class == id_class) && access.issue >= after) return &access;
    return nullptr;
  }
};

}  // namespace bank_c
