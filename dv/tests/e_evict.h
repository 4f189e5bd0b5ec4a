// Helpers of the e_evict tests: victims evicted on cue, a watch on tree fetches, the DRAM tree audit
#pragma once

#include <algorithm>
#include <map>
#include <memory>
#include <set>
#include <string>
#include <vector>

#include "e_bank_c.h"

namespace evict {

using namespace sme_tb;
using namespace d_tests;
using namespace bank_c;

// Reads of counter lines and nodes on the master port. One on-chip copy per line means that a
// line is never fetched while an earlier fetch of it is still out, and never between an eviction
// walk's fetch of it and the B of the write that puts it back.
struct TreeFetchWatch {
  const sme_ref::RegionMap& region;
  std::map<uint64_t, int> reads_out;          // line and its fetches without R
  std::map<uint16_t, std::deque<uint64_t>> read_ids;
  std::map<uint64_t, uint64_t> eviction_held;  // line and the cycle of the eviction walk's fetch
  std::map<uint64_t, int> held_writes;         // held line and its writes without B
  std::map<uint16_t, std::deque<uint64_t>> write_ids;
  std::vector<std::string> errors;
  uint64_t eviction_fetches = 0;

  // Demand-walk counter-line fetches and eviction-walk fetches without R
  uint64_t demand_counters_out = 0;
  uint64_t max_demand_counters_out = 0;
  uint64_t eviction_reads_out = 0;

  // Clocks, and eviction-walk fetches issued, while at least crowd_level demand-walk
  // counter-line fetches were out
  uint64_t crowd_level = 4;
  uint64_t crowded_cycles = 0;
  uint64_t crowded_eviction_fetches = 0;

  explicit TreeFetchWatch(const sme_ref::RegionMap& map) : region(map) {}

  bool tree_line(uint64_t addr) const {
    sme_ref::MetaKind kind = region.meta_kind(addr);
    return kind == sme_ref::MetaKind::Counter || kind == sme_ref::MetaKind::Node;
  }

  void cycle(const Snapshot& snap) {
    if (snap.m.r.fire()) {
      auto found = read_ids.find(snap.m.r.id);
      if (found != read_ids.end() && !found->second.empty()) {
        uint64_t line = found->second.front();
        found->second.pop_front();
        if (line != ~uint64_t{0}) {
          unsigned id_class = snap.m.r.id >> 7;
          if (--reads_out[line] == 0) reads_out.erase(line);
          if (id_class == kMetaMiss && region.meta_kind(line) == sme_ref::MetaKind::Counter && demand_counters_out)
            --demand_counters_out;
          if (id_class == kEviction && eviction_reads_out) --eviction_reads_out;
        }
      }
    }
    if (snap.m.b.fire()) {
      auto found = write_ids.find(snap.m.b.id);
      if (found != write_ids.end() && !found->second.empty()) {
        uint64_t line = found->second.front();
        found->second.pop_front();
        auto held = held_writes.find(line);
        if (held != held_writes.end() && --held->second == 0) {
          held_writes.erase(held);
          eviction_held.erase(line);
        }
      }
    }

    if (snap.m.ar.fire()) {
      uint64_t line = line_of(snap.m.ar.addr);
      bool tree = tree_line(line);
      read_ids[snap.m.ar.id].push_back(tree ? line : ~uint64_t{0});
      if (tree) {
        unsigned id_class = snap.m.ar.id >> 7;
        if (reads_out.count(line))
          errors.push_back(strf("cycle %llu: line 0x%010llx fetched (ID class %u) while an earlier fetch of it was out",
                                (unsigned long long)snap.cycle, (unsigned long long)line, id_class));
        auto held = eviction_held.find(line);
        if (held != eviction_held.end())
          errors.push_back(strf("cycle %llu: line 0x%010llx fetched (ID class %u) while the eviction walk that fetched "
                                "it at cycle %llu had not had the B of its write",
                                (unsigned long long)snap.cycle, (unsigned long long)line, id_class,
                                (unsigned long long)held->second));
        ++reads_out[line];
        if (id_class == kEviction) {
          ++eviction_fetches;
          ++eviction_reads_out;
          eviction_held[line] = snap.cycle;
          if (demand_counters_out >= crowd_level) ++crowded_eviction_fetches;
        }
        if (id_class == kMetaMiss && region.meta_kind(line) == sme_ref::MetaKind::Counter) {
          ++demand_counters_out;
          max_demand_counters_out = std::max(max_demand_counters_out, demand_counters_out);
        }
      }
    }
    if (demand_counters_out >= crowd_level && eviction_reads_out > 0) ++crowded_cycles;
    if (snap.m.aw.fire()) {
      uint64_t line = line_of(snap.m.aw.addr);
      write_ids[snap.m.aw.id].push_back(line);
      if (eviction_held.count(line)) ++held_writes[line];
    }
  }
};

// One GCM key ID on the 1 GiB region of the d_gcm tests, with the pages a test has used, the
// lines it wrote and a port log of the carve-out. It starts from the shared region build, and
// its watchdog counts from the cycle before that build.
struct EvictBench {
  GcmBench& bench;
  Tb& tb;
  uint8_t key = 0;
  std::unique_ptr<Pages> pages;
  std::shared_ptr<MetaPortLog> port;
  std::shared_ptr<TreeFetchWatch> watch;
  std::map<uint64_t, uint8_t> written;  // data lines and their key ID
  std::set<uint64_t> audited;           // pages whose chains are checked in DRAM at the end
  std::set<uint64_t> off_chip;          // nodes that fresh pages must not pass under
  uint16_t next_id = 0;

  EvictBench(BuiltGcmBench& built, uint8_t keyid, uint64_t watchdog) : bench(built), tb(built.tb), key(keyid) {
    tb.set_watchdog(built.start_cycle + watchdog);
    commit_gcm(bench, key, 400 + key + tb.seed());
    pages = std::make_unique<Pages>(tb, bench.monitor.region());
    port = MetaPortLog::attach(tb, bench.monitor.region());
    watch = std::make_shared<TreeFetchWatch>(bench.monitor.region());
    auto hook = watch;
    tb.on_cycle.push_back([hook](const Snapshot& snap) { hook->cycle(snap); });
    tb.dram.config.read_lat_min = 80;
    tb.dram.config.read_lat_max = 80;
    tb.dram.config.reorder = false;
  }

  const sme_ref::RegionMap& region() const { return bench.monitor.region(); }
  uint16_t id() { return uint16_t(next_id++ % 32); }

  BurstPtr write(uint64_t page) {
    uint64_t line = page_addr(page) + tb.rand(0, 63) * 64;
    written[line] = key;
    audited.insert(page);
    pages->take(page);
    return tb.cache.write(id(), line, 0, key, {tb.random_line()});
  }
  BurstPtr read(uint64_t page) {
    pages->take(page);
    return tb.cache.read(id(), page_addr(page) + tb.rand(0, 63) * 64, 0, key);
  }

  bool under_off_chip(uint64_t page) const {
    std::vector<uint64_t> path = pages->path(page);
    for (uint64_t line : path)
      if (off_chip.count(line)) return true;
    return false;
  }

  // A fresh page whose counter line shares target's set, whose nodes keep clear of the sets of
  // avoid, and which passes under no node the test keeps off chip
  uint64_t fresh_in_set(uint64_t target, const std::vector<uint64_t>& avoid) {
    for (;;) {
      uint64_t page = pages->in_set_of(target, avoid);
      if (!under_off_chip(page)) return page;
    }
  }

  // Whether fresh pages in the set of every target can keep their nodes clear of the sets of
  // avoid. The pages of one counter-line residue have only two level-1 nodes modulo 16, and a
  // pick whose victims block both has no such page.
  bool placeable(const std::vector<uint64_t>& targets, const std::vector<uint64_t>& avoid) const {
    for (uint64_t target : targets) {
      uint64_t residue = ((target >> 6) - (pages->counter(0) >> 6)) % kSetsDefault;
      bool found = false;
      for (uint64_t page : {residue, residue + kSetsDefault}) {
        bool clear = true;
        for (uint64_t other : avoid) clear = clear && apart(pages->node(page, 1), other);
        found = found || clear;
      }
      if (!found) return false;
    }
    return true;
  }

  // Installs in target's set on the 16-set build since target's own latest fetch. Every demand
  // or prefetch fetch of a counter line or node installs it, and an eviction walk's fetch
  // installs nothing. Returns -1 if target was never fetched.
  int installs_since_own(uint64_t target) const {
    auto found = port->reads.find(target);
    if (found == port->reads.end()) return -1;
    uint64_t own = 0;
    bool fetched = false;
    for (const MetaPortLog::Access& access : found->second)
      if (access.id_class != kEviction) {
        own = std::max(own, access.issue);
        fetched = true;
      }
    if (!fetched) return -1;
    int count = 0;
    for (auto& [line, accesses] : port->reads) {
      if (line == target || apart(line, target) || !watch->tree_line(line)) continue;
      for (const MetaPortLog::Access& access : accesses)
        if (access.id_class != kEviction && access.issue > own) ++count;
    }
    return count;
  }

  // Never-written lines of count fresh pages in target's set, read at once. Each read installs
  // a clean counter line there.
  void fill_set(uint64_t target, int count, const std::vector<uint64_t>& avoid) {
    for (int n = 0; n < count; ++n) {
      while (tb.cache.pending() >= 24) tb.tick();
      read(fresh_in_set(target, avoid));
    }
    tb.drain();
  }

  // A fresh page whose counter line fill will evict target once target is the oldest line of its
  // set, and a sibling under the same level-1 node whose read warms the nodes above it, so that
  // the later read fetches the counter line alone
  struct Trigger {
    uint64_t page = 0;
    uint64_t warm = 0;
  };
  Trigger trigger_for(uint64_t target, const std::vector<uint64_t>& avoid) {
    for (;;) {
      Trigger trigger;
      trigger.page = fresh_in_set(target, avoid);
      std::vector<uint64_t> siblings;
      for (uint64_t page = trigger.page & ~uint64_t{7}; page < (trigger.page | 7) + 1; ++page) {
        if (page == trigger.page || pages->used.count(page)) continue;
        bool clear = true;
        for (uint64_t other : avoid) clear = clear && apart(pages->counter(page), other);
        if (clear) siblings.push_back(page);
      }
      if (siblings.empty()) continue;
      trigger.warm = pages->take(siblings[tb.rand(0, siblings.size() - 1)]);
      return trigger;
    }
  }

  // Reads never-written lines of 8 fresh pages per counter-line residue (every bank C set, many
  // times over on the min build), so every line cached at the start leaves its way
  void flush() {
    for (uint64_t residue = 0; residue < kSetsDefault; ++residue)
      for (int n = 0; n < kWays; ++n) {
        while (tb.cache.pending() >= 24) tb.tick();
        uint64_t page = pages->in_set_of(pages->counter(residue), {});
        tb.cache.read(id(), page_addr(page) + tb.rand(0, 63) * 64, 0, key);
      }
    tb.drain(400000);
  }

  // Version slot of a line in its parent: page index or node index below, modulo 8
  static unsigned slot_of(uint64_t page, unsigned level) { return unsigned((page >> (3 * level)) & 7); }

  // Every counter line and node on the audited pages' paths below the top level must carry a tag
  // that is valid under the version its parent holds in DRAM, and each counter line must hold the
  // model's counters. The top level's versions are on chip and are checked by the read-back.
  std::vector<std::string> audit_tree() {
    const sme_ref::Key& internal = bench.model.keys().internal_key();
    std::vector<std::string> mismatches;
    std::set<uint64_t> seen;
    for (uint64_t page : audited) {
      std::vector<uint64_t> path = pages->path(page);
      for (size_t level = 0; level + 1 < path.size(); ++level) {
        uint64_t line = path[level];
        if (!seen.insert(line).second) continue;
        Line image = tb.dram.peek(line);
        sme_ref::TreeNode parent = sme_ref::unpack_node(tb.dram.peek(path[level + 1]));
        uint64_t version = parent.version[slot_of(page, unsigned(level))];
        tb.count_check();
        if (!sme_ref::meta_tag_ok(internal, line, version, image)) {
          std::string found = "no version up to " + std::to_string(version + 256);
          for (uint64_t tried = 0; tried <= version + 256; ++tried)
            if (sme_ref::meta_tag_ok(internal, line, tried, image)) {
              found = "version " + std::to_string(tried);
              break;
            }
          mismatches.push_back(strf("%s 0x%010llx (page %llu, level %zu) is tagged under %s, and its parent 0x%010llx "
                                    "holds version %llu",
                                    level ? "node" : "counter line", (unsigned long long)line,
                                    (unsigned long long)page, level, found.c_str(),
                                    (unsigned long long)path[level + 1], (unsigned long long)version));
        }
        if (level == 0) {
          sme_ref::CounterLine stored = sme_ref::unpack_counter(image);
          sme_ref::CounterLine expected = bench.model.gcm().counter_line(page);
          bool same = stored.major == expected.major && stored.minor == expected.minor && stored.reserved == 0;
          tb.count_check();
          if (!same)
            mismatches.push_back(strf("counter line 0x%010llx of page %llu holds major %llu and minors other than "
                                      "the model's (major %llu)",
                                      (unsigned long long)line, (unsigned long long)page,
                                      (unsigned long long)stored.major, (unsigned long long)expected.major));
        }
      }
    }
    return mismatches;
  }

  // Flushes until the audited tree in DRAM is whole, then reads every written line back through
  // the engine and runs the final checks. A bump still on chip reaches DRAM within a few flushes,
  // because each climbs one level, so a mismatch that outlives six of them is a lost update.
  void finish_all() {
    std::vector<std::string> mismatches;
    int passes = 0;
    for (; passes < 6; ++passes) {
      flush();
      mismatches = audit_tree();
      if (mismatches.empty()) break;
    }
    std::string listing;
    for (size_t n = 0; n < mismatches.size() && n < 12; ++n) listing += "\n  " + mismatches[n];
    tb.check(mismatches.empty(), "%zu tree lines in DRAM disagree after %d flushes:%s", mismatches.size(), passes,
             listing.c_str());
    tb.note("tree in DRAM whole after %d flushes: %zu pages audited", passes + 1, audited.size());

    // The audit itself must fail on a parent slot raised by one in DRAM, which is then put back
    // before the engine can read it
    uint64_t page = *audited.begin();
    std::vector<uint64_t> path = pages->path(page);
    Line saved = tb.dram.peek(path[1]);
    sme_ref::TreeNode raised = sme_ref::unpack_node(saved);
    raised.version[slot_of(page, 0)] += 1;
    tb.dram.poke(path[1], sme_ref::pack(raised));
    std::vector<std::string> planted = audit_tree();
    tb.dram.poke(path[1], saved);
    std::string planted_line = strf("0x%010llx", (unsigned long long)path[0]);
    tb.check(std::any_of(planted.begin(), planted.end(),
                         [&](const std::string& text) { return text.find(planted_line) != std::string::npos; }),
             "the audit missed counter line %s under a parent slot raised in DRAM", planted_line.c_str());

    read_back(bench, written);
    std::string errors;
    for (size_t n = 0; n < watch->errors.size() && n < 12; ++n) errors += "\n  " + watch->errors[n];
    tb.check(watch->errors.empty(), "%zu tree fetches broke the one-copy rule:%s", watch->errors.size(),
             errors.c_str());
    bench.score.check_log();
    finish(bench);
  }
};

}  // namespace evict
