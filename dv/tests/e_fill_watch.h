// Metadata reads on the master port, for the fill tests
#pragma once

#include <deque>
#include <map>

#include "sme_tb.h"
#include "sme_tb_port.h"

namespace e_tests {

using sme_tb::Snapshot;
using sme_tb::Tb;

// First AR and last R of each metadata line, matched by DRAM ID. Data line writes are kept too,
// because a data line's DRAM write goes out only after its MAC write was taken.
struct MetaFetchWatch {
  Tb& tb;
  const sme_ref::RegionMap& region;
  size_t slot;
  std::map<uint16_t, std::deque<uint64_t>> out;
  std::map<uint64_t, uint64_t> ar_cycle;
  std::map<uint64_t, uint64_t> r_cycle;
  std::map<uint64_t, uint64_t> data_aw_cycle;
  uint64_t counter_fetches = 0;
  uint64_t mac_fetches = 0;

  MetaFetchWatch(Tb& watch_tb, const sme_ref::RegionMap& map)
      : tb(watch_tb), region(map), slot(watch_tb.on_cycle.size()) {
    tb.on_cycle.push_back([this](const Snapshot& snap) { cycle(snap); });
  }
  ~MetaFetchWatch() {
    tb.on_cycle[slot] = [](const Snapshot&) {};
  }

  void cycle(const Snapshot& snap) {
    if (snap.m.r.fire()) {
      auto found = out.find(snap.m.r.id);
      if (found != out.end() && !found->second.empty()) {
        r_cycle[found->second.front()] = snap.cycle;
        found->second.pop_front();
      }
    }
    if (snap.m.ar.fire()) {
      uint64_t addr = sme_tb::line_of(snap.m.ar.addr);
      sme_ref::MetaKind kind = region.meta_kind(addr);
      if (kind == sme_ref::MetaKind::Mac) mac_fetches++;
      if (kind == sme_ref::MetaKind::Counter) counter_fetches++;
      if (kind == sme_ref::MetaKind::None) return;
      out[snap.m.ar.id].push_back(addr);
      ar_cycle[addr] = snap.cycle;
    }
    if (snap.m.aw.fire() && region.in_region(snap.m.aw.addr))
      data_aw_cycle[sme_tb::line_of(snap.m.aw.addr)] = snap.cycle;
  }

  uint64_t last_ar(uint64_t addr) const {
    auto found = ar_cycle.find(addr);
    return found == ar_cycle.end() ? 0 : found->second;
  }
  uint64_t last_r(uint64_t addr) const {
    auto found = r_cycle.find(addr);
    return found == r_cycle.end() ? 0 : found->second;
  }
  uint64_t last_data_aw(uint64_t addr) const {
    auto found = data_aw_cycle.find(addr);
    return found == data_aw_cycle.end() ? 0 : found->second;
  }
};

}  // namespace e_tests
