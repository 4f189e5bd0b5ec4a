// XTS and GCM lines of several key IDs waiting on the cipher lanes together
#include <algorithm>
#include <deque>
#include <map>
#include <memory>
#include <vector>

#include "d_gcm_common.h"
#include "sme_tb_port.h"

using namespace sme_tb;
using namespace d_tests;

namespace {

constexpr unsigned kDramClassShift = 7;
constexpr uint64_t kColdFirstPage = 131072;  // upper half of the 1 GiB region
constexpr uint64_t kColdPages = 131072;
constexpr uint64_t kColdStride = 4099;  // odd, so no fresh page comes twice

enum Kind : int { kOther = 0, kXts = 1, kGcm = 2, kKinds = 3 };

struct Tracked {
  Kind kind = kOther;
  bool open = true;
};
using TrackedPtr = std::shared_ptr<Tracked>;

struct HostWrite {
  Kind kind = kOther;
  std::vector<uint64_t> lines;
  std::vector<TrackedPtr> beats;
};
using HostWritePtr = std::shared_ptr<HostWrite>;

// A line counts as waiting from its handshake at the slave port (its burst's AR, or its own W
// beat) until its DRAM read returns or its DRAM write is addressed. Its R beat or its burst's B
// closes it too, in case a line never shows on the master port.
struct LaneWatch {
  Tb& tb;
  const sme_ref::RegionMap& region;
  std::map<uint8_t, Kind> kinds;
  size_t slot;
  bool counting = false;

  std::map<uint16_t, std::deque<TrackedPtr>> host_reads;
  std::deque<HostWritePtr> w_order;
  std::map<uint16_t, std::deque<HostWritePtr>> host_writes;
  std::map<uint64_t, std::deque<TrackedPtr>> before_read;
  std::map<uint64_t, std::deque<TrackedPtr>> before_write;
  std::map<uint16_t, std::deque<TrackedPtr>> dram_reads;

  int waiting[kKinds] = {0, 0, 0};
  int most_waiting[kKinds] = {0, 0, 0};
  uint64_t lines[kKinds] = {0, 0, 0};
  uint64_t cycles = 0;
  uint64_t both_cycles = 0;
  uint64_t xts_dram = 0;
  uint64_t xts_dram_beside_gcm = 0;
  uint64_t counter_fetches = 0;

  LaneWatch(Tb& watch_tb, const sme_ref::RegionMap& map)
      : tb(watch_tb), region(map), slot(watch_tb.on_cycle.size()) {
    tb.on_cycle.push_back([this](const Snapshot& snap) { cycle(snap); });
  }
  ~LaneWatch() { tb.on_cycle[slot] = [](const Snapshot&) {}; }

  Kind kind_of(uint8_t keyid) const {
    auto found = kinds.find(keyid);
    return found == kinds.end() ? kOther : found->second;
  }

  static std::vector<uint64_t> lines_of(const AxiAddr& request) {
    Burst shape;
    shape.addr = request.addr;
    shape.len = request.len;
    shape.burst = request.burst;
    return shape.line_addrs();
  }

  TrackedPtr open(Kind kind) {
    auto line = std::make_shared<Tracked>();
    line->kind = kind;
    ++lines[kind];
    ++waiting[kind];
    most_waiting[kind] = std::max(most_waiting[kind], waiting[kind]);
    return line;
  }

  void close(const TrackedPtr& line) {
    if (!line || !line->open) return;
    line->open = false;
    --waiting[line->kind];
  }

  static TrackedPtr take(std::map<uint64_t, std::deque<TrackedPtr>>& lists, uint64_t addr) {
    auto found = lists.find(addr);
    if (found == lists.end()) return nullptr;
    std::deque<TrackedPtr>& list = found->second;
    while (!list.empty() && !list.front()->open) list.pop_front();
    TrackedPtr line;
    if (!list.empty()) {
      line = list.front();
      list.pop_front();
    }
    if (list.empty()) lists.erase(found);
    return line;
  }

  void count_xts_dram(const TrackedPtr& line) {
    if (!counting || !line || line->kind != kXts) return;
    ++xts_dram;
    if (waiting[kGcm] > 0) ++xts_dram_beside_gcm;
  }

  void cycle(const Snapshot& snap) {
    // responses at the slave port
    if (snap.s.r.fire()) {
      std::deque<TrackedPtr>& list = host_reads[snap.s.r.id];
      if (!list.empty()) {
        close(list.front());
        list.pop_front();
      }
    }
    if (snap.s.b.fire()) {
      std::deque<HostWritePtr>& list = host_writes[snap.s.b.id];
      if (!list.empty()) {
        for (const TrackedPtr& line : list.front()->beats) close(line);
        list.pop_front();
      }
    }

    // data lines at DRAM
    if (snap.m.r.fire() && (snap.m.r.id >> kDramClassShift) == 0) {
      std::deque<TrackedPtr>& list = dram_reads[snap.m.r.id];
      if (!list.empty()) {
        close(list.front());
        list.pop_front();
      }
    }
    if (snap.m.ar.fire()) {
      uint64_t line = line_of(snap.m.ar.addr);
      if ((snap.m.ar.id >> kDramClassShift) == 0) {
        // a read-modify-write read finds no read of its line and keeps its ID's order with a null
        TrackedPtr tracked = take(before_read, line);
        count_xts_dram(tracked);
        dram_reads[snap.m.ar.id].push_back(tracked);
      } else if (counting && region.meta_kind(line) == sme_ref::MetaKind::Counter) {
        ++counter_fetches;
      }
    }
    if (snap.m.aw.fire() && (snap.m.aw.id >> kDramClassShift) == 0) {
      TrackedPtr tracked = take(before_write, line_of(snap.m.aw.addr));
      count_xts_dram(tracked);
      close(tracked);
    }

    // requests at the slave port
    if (snap.s.ar.fire()) {
      Kind kind = kind_of(snap.s.ar.user);
      for (uint64_t line : lines_of(snap.s.ar)) {
        TrackedPtr tracked = open(kind);
        host_reads[snap.s.ar.id].push_back(tracked);
        before_read[line].push_back(tracked);
      }
    }
    if (snap.s.aw.fire()) {
      auto burst = std::make_shared<HostWrite>();
      burst->kind = kind_of(snap.s.aw.user);
      burst->lines = lines_of(snap.s.aw);
      w_order.push_back(burst);
      host_writes[snap.s.aw.id].push_back(burst);
    }
    if (snap.s.w.fire() && !w_order.empty()) {
      HostWritePtr burst = w_order.front();
      TrackedPtr tracked = open(burst->kind);
      before_write[burst->lines[burst->beats.size()]].push_back(tracked);
      burst->beats.push_back(tracked);
      if (burst->beats.size() == burst->lines.size()) w_order.pop_front();
    }

    if (counting) {
      ++cycles;
      if (waiting[kXts] > 0 && waiting[kGcm] > 0) ++both_cycles;
    }
  }
};

// Bursts of three kinds: XTS lines on plain pages, GCM lines on a small set of written pages, and
// single GCM lines on pages never touched before, whose metadata walks keep the mask lane busy
struct LaneTraffic {
  Tb& tb;
  std::vector<uint8_t> xts_keys;
  std::vector<uint8_t> gcm_keys;
  std::map<uint8_t, std::vector<uint64_t>> pages;
  std::map<uint8_t, std::vector<uint64_t>> written;
  std::vector<std::pair<uint64_t, uint8_t>> cold_written;
  uint64_t cold_pages = 0;

  explicit LaneTraffic(Tb& traffic_tb) : tb(traffic_tb) {}

  uint8_t pick(const std::vector<uint8_t>& keys) { return keys[tb.rand(0, keys.size() - 1)]; }
  uint16_t pick_id() { return uint16_t(tb.rand(0, 15)); }

  BurstPtr write_burst(uint8_t keyid, uint64_t addr, uint8_t len, uint8_t shape, double partial) {
    auto burst = std::make_shared<Burst>();
    burst->write = true;
    burst->id = pick_id();
    burst->keyid = keyid;
    burst->addr = addr;
    burst->len = len;
    burst->burst = shape;
    for (int k = 0; k < burst->beat_count(); ++k) {
      burst->data.push_back(tb.random_line());
      burst->strb.push_back(tb.chance(partial) ? partial_strobes(tb) : kAllStrobes);
    }
    if (addr & 63) burst->strb[0] &= ~0ull << (addr & 63);
    return burst;
  }

  BurstPtr read_burst(uint8_t keyid, uint64_t addr, uint8_t len, uint8_t shape) {
    auto burst = std::make_shared<Burst>();
    burst->id = pick_id();
    burst->keyid = keyid;
    burst->addr = addr;
    burst->len = len;
    burst->burst = shape;
    return burst;
  }

  BurstPtr xts_burst() {
    uint8_t keyid = pick(xts_keys);
    const std::vector<uint64_t>& own = pages[keyid];
    uint64_t page = own[tb.rand(0, own.size() - 1)];
    uint8_t shape = BURST_INCR;
    uint8_t len;
    uint64_t addr;
    if (tb.chance(0.2)) {
      static const uint8_t wraps[] = {1, 3, 7, 15};
      shape = BURST_WRAP;
      len = wraps[tb.rand(0, 3)];
      addr = page + tb.rand(0, 63) * 64;
    } else {
      len = uint8_t(tb.rand(0, 15));
      addr = page + tb.rand(0, 63 - len) * 64;
      if (tb.chance(0.1)) addr += tb.rand(1, 63);
    }
    if (tb.chance(0.45)) return write_burst(keyid, addr, len, shape, 0.15);
    return read_burst(keyid, addr, len, shape);
  }

  BurstPtr gcm_burst() {
    uint8_t keyid = pick(gcm_keys);
    if (tb.chance(0.6)) {
      const std::vector<uint64_t>& lines = written[keyid];
      uint64_t first = lines[tb.rand(0, lines.size() - 1)];
      uint64_t room = 63 - ((first >> 6) & 63);
      return read_burst(keyid, first, uint8_t(std::min<uint64_t>(room, tb.rand(0, 7))), BURST_INCR);
    }
    const std::vector<uint64_t>& own = pages[keyid];
    uint8_t len = uint8_t(tb.rand(0, 7));
    uint64_t addr = own[tb.rand(0, own.size() - 1)] + tb.rand(0, 63 - len) * 64;
    BurstPtr burst = write_burst(keyid, addr, len, BURST_INCR, 0.2);
    for (uint64_t line : burst->line_addrs()) written[keyid].push_back(line);
    return burst;
  }

  BurstPtr cold_burst() {
    if (!cold_written.empty() && tb.chance(0.3)) {
      auto [line, keyid] = cold_written[tb.rand(0, cold_written.size() - 1)];
      return read_burst(keyid, line, 0, BURST_INCR);
    }
    uint8_t keyid = pick(gcm_keys);
    uint64_t page = kColdFirstPage + (cold_pages * kColdStride) % kColdPages;
    uint64_t line = page_addr(page) + (cold_pages % 64) * 64;
    ++cold_pages;
    cold_written.push_back({line, keyid});
    return write_burst(keyid, line, 0, BURST_INCR, 0.0);
  }

  void run(int count, size_t max_out) {
    for (int n = 0; n < count; ++n) {
      while (tb.cache.pending() >= max_out) tb.tick();
      double draw = std::uniform_real_distribution<double>(0.0, 1.0)(tb.rng());
      tb.cache.push(draw < 0.45 ? xts_burst() : draw < 0.8 ? gcm_burst() : cold_burst());
    }
  }
};

}  // namespace

// Three XTS and three GCM key IDs with up to 24 bursts in flight under DRAM latency, reordering
// and R and B backpressure. GCM traffic mixes a few written pages with single writes to fresh
// pages, whose walks load the mask lane that the XTS tweaks use. The watch counts, from the
// ports, the cycles in which lines of both kinds waited between the slave port and DRAM.
SME_SHARED_TEST(d_gcm_lanes, BuiltGcmBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 3000000);
  noisy_ports(tb, 0.2);

  LaneTraffic traffic(tb);
  LaneWatch watch(tb, bench.monitor.region());
  traffic.gcm_keys = {9, 10, 11};
  traffic.xts_keys = {12, 13, 14};
  for (size_t k = 0; k < 3; ++k) {
    uint8_t gcm = traffic.gcm_keys[k];
    uint8_t xts = traffic.xts_keys[k];
    commit_gcm(bench, gcm, 900 + 10 * tb.seed() + k);
    bench.score.program_key(xts, MODE_XTS, make_key(950 + 10 * tb.seed() + k), make_key(980 + 10 * tb.seed() + k));
    watch.kinds[gcm] = kGcm;
    watch.kinds[xts] = kXts;
    for (uint64_t n = 0; n < 3; ++n) {
      traffic.pages[gcm].push_back(page_addr(k * 4096 + n * tb.rand(1, 900)));
      traffic.pages[xts].push_back(kPlainBase + (k * 16 + n) * kPageBytes);
    }
  }
  watch.counting = true;

  // every working page written once, both kinds interleaved
  for (size_t k = 0; k < 3; ++k) {
    for (size_t n = 0; n < 3; ++n) {
      for (uint64_t quarter = 0; quarter < 4; ++quarter) {
        uint8_t gcm = traffic.gcm_keys[k];
        uint8_t xts = traffic.xts_keys[k];
        while (tb.cache.pending() >= 24) tb.tick();
        uint64_t gcm_start = traffic.pages[gcm][n] + quarter * 16 * 64;
        tb.cache.push(traffic.write_burst(gcm, gcm_start, 15, BURST_INCR, 0.0));
        for (uint64_t line = 0; line < 16; ++line) traffic.written[gcm].push_back(gcm_start + line * 64);
        tb.cache.push(traffic.write_burst(xts, traffic.pages[xts][n] + quarter * 16 * 64, 15, BURST_INCR, 0.0));
      }
    }
  }

  // mixed traffic
  traffic.run(1800, 24);
  tb.drain(400000);
  watch.counting = false;

  finish(bench);

  tb.note("lane watch: %llu cycles, both kinds waiting in %llu; XTS lines %llu, GCM lines %llu; at most %d XTS and "
          "%d GCM lines waiting; %llu of %llu XTS DRAM accesses with GCM lines waiting; %llu cold pages, %llu "
          "counter line fetches",
          (unsigned long long)watch.cycles, (unsigned long long)watch.both_cycles,
          (unsigned long long)watch.lines[kXts], (unsigned long long)watch.lines[kGcm], watch.most_waiting[kXts],
          watch.most_waiting[kGcm], (unsigned long long)watch.xts_dram_beside_gcm,
          (unsigned long long)watch.xts_dram, (unsigned long long)traffic.cold_pages,
          (unsigned long long)watch.counter_fetches);
  tb.check(watch.waiting[kXts] == 0 && watch.waiting[kGcm] == 0,
           "lane watch left %d XTS and %d GCM lines open after the drain", watch.waiting[kXts], watch.waiting[kGcm]);
  tb.check(watch.both_cycles * 4 >= watch.cycles, "XTS and GCM lines waited together in only %llu of %llu cycles",
           (unsigned long long)watch.both_cycles, (unsigned long long)watch.cycles);
  tb.check(watch.xts_dram > 0 && watch.xts_dram_beside_gcm * 2 >= watch.xts_dram,
           "only %llu of %llu XTS DRAM accesses went out while GCM lines waited",
           (unsigned long long)watch.xts_dram_beside_gcm, (unsigned long long)watch.xts_dram);
  tb.check(watch.counter_fetches * 2 >= traffic.cold_pages,
           "%llu counter line fetches for %llu fresh pages, so the walks did not run",
           (unsigned long long)watch.counter_fetches, (unsigned long long)traffic.cold_pages);
  tb.check(bench.monitor.data_writes() > 0, "no GCM data write reached DRAM");
}
