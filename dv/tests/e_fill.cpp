// Requests that meet a metadata fill: MSHR shortage, MAC writes and poison on a MAC fill, cold pages
#include <algorithm>
#include <deque>

#include "d_gcm_common.h"
#include "e_common.h"
#include "sme_tb_port.h"

using namespace sme_tb;
using namespace d_tests;

namespace {

using sme_ref::MetaKind;

// Metadata reads on the master port, matched to their R by DRAM ID
struct FetchWatch {
  Tb& tb;
  const sme_ref::RegionMap& region;
  size_t slot;
  std::map<uint16_t, std::deque<uint64_t>> out;
  std::map<uint64_t, uint64_t> ar_cycle;
  std::map<uint64_t, uint64_t> r_cycle;
  std::map<uint64_t, std::vector<uint64_t>> counter_reads;
  std::map<uint64_t, std::vector<uint64_t>> counter_writes;
  int mac_out = 0;
  int mac_peak = 0;
  uint64_t counter_fetches = 0;
  uint64_t mac_fetches = 0;

  FetchWatch(Tb& watch_tb, const sme_ref::RegionMap& map) : tb(watch_tb), region(map), slot(watch_tb.on_cycle.size()) {
    tb.on_cycle.push_back([this](const Snapshot& snap) { cycle(snap); });
  }
  ~FetchWatch() {
    tb.on_cycle[slot] = [](const Snapshot&) {};
  }

  void cycle(const Snapshot& snap) {
    if (snap.m.r.fire()) {
      auto found = out.find(snap.m.r.id);
      if (found != out.end() && !found->second.empty()) {
        uint64_t addr = found->second.front();
        found->second.pop_front();
        r_cycle[addr] = snap.cycle;
        if (region.meta_kind(addr) == MetaKind::Mac) mac_out--;
      }
    }
    if (snap.m.ar.fire()) {
      uint64_t addr = line_of(snap.m.ar.addr);
      out[snap.m.ar.id].push_back(addr);
      ar_cycle[addr] = snap.cycle;
      MetaKind kind = region.meta_kind(addr);
      if (kind == MetaKind::Mac) {
        mac_fetches++;
        mac_peak = std::max(mac_peak, ++mac_out);
      } else if (kind == MetaKind::Counter) {
        counter_fetches++;
        counter_reads[addr].push_back(snap.cycle);
      }
    }
    if (snap.m.aw.fire() && region.meta_kind(snap.m.aw.addr) == MetaKind::Counter)
      counter_writes[line_of(snap.m.aw.addr)].push_back(snap.cycle);
  }

  void reset_peak() { mac_peak = mac_out; }
  uint64_t last_ar(uint64_t addr) const {
    auto found = ar_cycle.find(addr);
    return found == ar_cycle.end() ? 0 : found->second;
  }
  uint64_t last_r(uint64_t addr) const {
    auto found = r_cycle.find(addr);
    return found == r_cycle.end() ? 0 : found->second;
  }
};

void wait_room(Tb& tb, size_t limit) {
  while (tb.cache.pending() >= limit) tb.tick();
}

// Groups of eight lines that share a MAC line, each on a page of its own, written whole and then
// pushed out of bank M by one write to each MAC line of 256 other pages. A group whose MAC line
// was written back after the group's writes and not read since is off chip, because a MAC line
// goes to DRAM only when it is evicted.
struct ColdGroups {
  std::vector<uint64_t> groups;
  std::map<uint64_t, Line> plain;

  void setup(GcmBench& bench, uint8_t keyid, int count) {
    Tb& tb = bench.tb;
    std::set<uint64_t> pages;
    while (pages.size() < size_t(count)) pages.insert(tb.rand(0, 131071));
    for (uint64_t page : pages) groups.push_back(page_addr(page) + tb.rand(0, 7) * 512);
    std::shuffle(groups.begin(), groups.end(), tb.rng());

    for (uint64_t group : groups) {
      wait_room(tb, 32);
      BurstPtr burst = tb.cache.write(uint16_t(tb.rand(0, 15)), group, 7, keyid, random_lines(tb, 8));
      for (int beat = 0; beat < 8; beat++) plain[group + uint64_t(beat) * 64] = burst->data[size_t(beat)];
    }
    tb.drain(400000);
    uint64_t written = tb.cycle();

    uint64_t first_page = tb.rand(131072, 262143 - 256);
    for (uint64_t mac = 0; mac < 256 * 8; mac++) {
      wait_room(tb, 32);
      tb.cache.write(uint16_t(tb.rand(0, 15)), page_addr(first_page) + mac * 512 + tb.rand(0, 7) * 64, 0, keyid,
                     {tb.random_line()});
    }
    tb.drain(1000000);

    const sme_ref::RegionMap& region = bench.monitor.region();
    size_t before = groups.size();
    groups.erase(std::remove_if(groups.begin(), groups.end(),
                                [&](uint64_t group) {
                                  return tb.dram.last_write(region.mac_line_addr(group)) < written;
                                }),
                 groups.end());
    tb.note("%zu of %zu target MAC lines written back by the sweep", groups.size(), before);
    tb.check(groups.size() * 4 >= before * 3, "only %zu of %zu target MAC lines left bank M in the sweep",
             groups.size(), before);
  }

  // Every group read again after the MAC lines are swept out once more
  void read_after_sweep(GcmBench& bench, uint8_t keyid) {
    Tb& tb = bench.tb;
    sweep_metadata(bench, keyid, 200000, 2048);
    for (uint64_t group : groups) {
      wait_room(tb, 32);
      tb.cache.read(uint16_t(tb.rand(0, 15)), group, 7, keyid);
    }
  }
};

}  // namespace

// Random reads over 1 MiB whose counter lines are all cached, so that no walk runs and the MAC
// misses alone use up the MSHRs that walks do not keep. The key ID is committed again while reads
// wait for a free MSHR, which needs every one of them to end.
SME_SHARED_TEST(e_fill_mac_retry, BuiltGcmBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 1500000);
  const uint8_t key = 11;
  const uint64_t key_seed = 1100 + tb.seed();
  commit_gcm(bench, key, key_seed);
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 100;
  FetchWatch watch(tb, bench.monitor.region());

  // every line of 256 pages, then one read per page so that each counter line is cached
  const uint64_t first_page = tb.rand(0, 262143 - 256);
  for (uint64_t burst = 0; burst < 256 * 4; burst++) {
    wait_room(tb, 32);
    tb.cache.write(uint16_t(burst % 16), page_addr(first_page) + burst * 1024, 15, key, random_lines(tb, 16));
  }
  tb.drain(400000);
  for (uint64_t page = 0; page < 256; page++) {
    wait_room(tb, 32);
    tb.cache.read(uint16_t(page % 16), page_addr(first_page + page) + tb.rand(0, 63) * 64, 0, key);
  }
  tb.drain();

  // random single-line reads, up to 112 in flight, with the key update a quarter of the way in
  const int kReads = 4000;
  uint64_t counters_before = watch.counter_fetches;
  uint64_t macs_before = watch.mac_fetches;
  watch.reset_peak();
  KeyCommandPtr commit;
  uint64_t commit_issued = 0;
  for (int n = 0; n < kReads; n++) {
    wait_room(tb, 112);
    tb.cache.read(uint16_t(tb.rand(0, 63)), page_addr(first_page) + tb.rand(0, 256 * 64 - 1) * 64, 0, key);
    if (n == kReads / 4) {
      tb.keys.issue(KCMD_LOAD_DATA, 0, 0, make_key(key_seed));
      commit = tb.keys.issue(KCMD_COMMIT, key, MODE_GCM);
      commit_issued = tb.cycle();
    }
  }
  tb.drain(400000);

  uint64_t counter_fetches = watch.counter_fetches - counters_before;
  tb.note("%d reads: %llu MAC fetches, at most %d at once, %llu counter fetches; COMMIT answered after %llu cycles",
          kReads, static_cast<unsigned long long>(watch.mac_fetches - macs_before), watch.mac_peak,
          static_cast<unsigned long long>(counter_fetches),
          static_cast<unsigned long long>(commit->done ? commit->rsp_cycle - commit_issued : 0));
  tb.check(commit->done && commit->status == KSTAT_OK, "COMMIT of key ID %u during the reads: done %d status %u", key,
           commit->done, commit->status);
  tb.check(counter_fetches == 0, "%llu counter lines fetched although every counter line was cached",
           static_cast<unsigned long long>(counter_fetches));
  // MAC misses allocate only while more than 14 MSHRs are free, so 18 MAC fetches at once means
  // the MAC side ran out
  tb.check(watch.mac_peak >= 18, "at most %d MAC fetches at once, so the reads never ran out of MSHRs",
           watch.mac_peak);
  finish(bench);
}

// Full-line writes to a group whose MAC line is being fetched for a read of another slot, each
// issued 0 to 40 cycles after the fetch's AR so that its MAC write meets the fill. Reads of every
// line of the group afterwards must return the written data.
SME_SHARED_TEST(e_fill_mac_merge, BuiltGcmBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 2500000);
  const uint8_t key = 12;
  commit_gcm(bench, key, 1200 + tb.seed());
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 100;
  const sme_ref::RegionMap& region = bench.monitor.region();
  FetchWatch watch(tb, region);
  ColdGroups cold;
  cold.setup(bench, key, 64);

  int met = 0;
  int fetched = 0;
  for (size_t round = 0; round < cold.groups.size(); round++) {
    uint64_t group = cold.groups[round];
    uint64_t mac = region.mac_line_addr(group);
    unsigned read_slot = unsigned(tb.rand(0, 7));
    uint64_t start = tb.cycle();
    tb.cache.read(uint16_t(tb.rand(0, 15)), group + read_slot * 64, 0, key);
    tb.run_until([&] { return watch.last_ar(mac) >= start; }, 2000, "the MAC fetch of a cold group's read");
    fetched++;
    tb.tick(int(tb.rand(0, 40)));

    // one to three other slots, whole lines
    std::vector<BurstPtr> writes;
    int count = int(tb.rand(1, 3));
    for (int n = 0; n < count; n++) {
      unsigned slot = (read_slot + 1 + unsigned(tb.rand(0, 6))) % 8;
      writes.push_back(tb.cache.write(uint16_t(tb.rand(0, 15)), group + slot * 64, 0, key, {tb.random_line()}));
    }
    tb.run_until([&] { return std::all_of(writes.begin(), writes.end(), [](auto& w) { return w->done; }); }, 20000,
                 "the writes that meet the MAC fill");
    if (writes.front()->w_cycles[0] < watch.last_r(mac) || watch.last_r(mac) < start) met++;

    tb.cache.read(uint16_t(tb.rand(0, 15)), group, 7, key);
    tb.drain();
  }
  tb.note("%d of %d rounds had a write's W beat in before the MAC fill returned", met, fetched);
  tb.check(met * 2 >= fetched, "only %d of %d writes met the MAC fill", met, fetched);

  // the written slots must also survive the MAC lines' next write-back and fetch
  cold.read_after_sweep(bench, key);
  finish(bench, 1000000);
}

// Controller poison on a MAC fill while reads of some slots wait on it and a full write of another
// slot meets it. The reads fail with one META_POISON entry for the MAC line, and the written line
// and the other slots read back correctly afterwards.
SME_SHARED_TEST(e_fill_mac_poison, BuiltGcmBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 2500000);
  const uint8_t key = 13;
  commit_gcm(bench, key, 1300 + tb.seed());
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 100;
  const sme_ref::RegionMap& region = bench.monitor.region();
  FetchWatch watch(tb, region);
  ColdGroups cold;
  cold.setup(bench, key, 48);
  bench.score.check_log();

  int met = 0;
  for (size_t round = 0; round < cold.groups.size(); round++) {
    uint64_t group = cold.groups[round];
    uint64_t mac = region.mac_line_addr(group);
    std::vector<unsigned> slots = {0, 1, 2, 3, 4, 5, 6, 7};
    std::shuffle(slots.begin(), slots.end(), tb.rng());
    unsigned write_slot = slots[0];
    std::vector<uint64_t> failing;
    size_t count = tb.rand(1, 4);
    for (size_t n = 1; n <= count; n++) failing.push_back(group + slots[n] * 64);

    tb.dram.poison_next_read(mac);
    for (uint64_t line : failing) bench.model.expect_meta_failure(line, sme_ref::LogClass::MetaPoison, mac);
    uint64_t start = tb.cycle();
    std::vector<BurstPtr> reads;
    for (uint64_t line : failing) reads.push_back(tb.cache.read(uint16_t(tb.rand(0, 15)), line, 0, key));
    tb.run_until([&] { return watch.last_ar(mac) >= start; }, 2000, "the MAC fetch of a cold group's reads");
    tb.tick(int(tb.rand(0, 30)));
    BurstPtr write = tb.cache.write(uint16_t(tb.rand(0, 15)), group + write_slot * 64, 0, key, {tb.random_line()});
    tb.drain();
    if (write->w_cycles[0] < watch.last_r(mac)) met++;
    for (const BurstPtr& read : reads)
      tb.check(read->beats[0].resp == RESP_SLVERR && read->beats[0].poison,
               "round %zu: read of 0x%010llx waiting on a poisoned MAC fill: resp %u poison %d", round,
               static_cast<unsigned long long>(read->addr), read->beats[0].resp, read->beats[0].poison);

    // The model logs each failed line, and the engine logs a failed metadata line once, so the
    // round's entries are checked here and then dropped from the model.
    std::vector<e_tests::LogEntry> seen = e_tests::pop_log(tb);
    tb.check(seen.size() == 1 && seen[0].log_class == LOG_META_POISON && seen[0].addr == mac && seen[0].keyid == 0,
             "round %zu: %zu log entries for a poisoned MAC fill (first class %u addr 0x%010llx), expected one "
             "META_POISON at 0x%010llx",
             round, seen.size(), seen.empty() ? 0u : seen[0].log_class,
             static_cast<unsigned long long>(seen.empty() ? 0 : seen[0].addr), static_cast<unsigned long long>(mac));
    for (const sme_ref::Registers::LogEntry& entry : bench.model.log_expected()) {
      tb.check(entry.log_class == sme_ref::LogClass::MetaPoison && entry.addr == mac,
               "round %zu: the model expects a log entry of class %s at 0x%010llx", round,
               sme_ref::name(entry.log_class), static_cast<unsigned long long>(entry.addr));
      bench.model.log_popped(entry);
    }

    // the written line, the failed lines and the rest of the group
    tb.cache.read(uint16_t(tb.rand(0, 15)), group + write_slot * 64, 0, key);
    tb.cache.read(uint16_t(tb.rand(0, 15)), group, 7, key);
    tb.drain();
  }
  tb.note("%d of %zu writes had their W beat in before the poisoned MAC fill returned", met, cold.groups.size());
  tb.check(size_t(met) * 2 >= cold.groups.size(), "only %d of %zu writes met the poisoned MAC fill", met,
           cold.groups.size());

  cold.read_after_sweep(bench, key);
  finish(bench, 1000000);
}

// Reads and writes of a cold page back to back, then the same page again 0 to 60 cycles after its
// counter line returns from DRAM, while the line is checked and installed. A second copy of the
// counter line would read a stale minor, which the model sees as a wrong line, or write back an
// older counter line, which the monitor sees as a version that does not advance.
SME_SHARED_TEST(e_fill_cold_pages, BuiltGcmBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 2500000);
  const uint8_t key = 14;
  commit_gcm(bench, key, 1400 + tb.seed());
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 100;
  const sme_ref::RegionMap& region = bench.monitor.region();
  FetchWatch watch(tb, region);

  std::set<uint64_t> chosen;
  while (chosen.size() < 50) chosen.insert(tb.rand(0, 262143));
  std::vector<uint64_t> pages(chosen.begin(), chosen.end());
  std::shuffle(pages.begin(), pages.end(), tb.rng());
  std::map<uint64_t, uint8_t> written;

  std::set<uint64_t> dirtied;
  auto batch = [&](uint64_t page, int count, bool first) {
    for (int n = 0; n < count; n++) {
      uint64_t line = page_addr(page) + tb.rand(0, 63) * 64;
      if (tb.chance(0.5)) {
        tb.cache.write(uint16_t(tb.rand(0, 15)), line, 0, key, {tb.random_line()});
        written[line] = key;
        if (first) dirtied.insert(page);
      } else {
        tb.cache.read(uint16_t(tb.rand(0, 15)), line, 0, key);
      }
    }
  };

  int timed = 0;
  for (uint64_t page : pages) {
    uint64_t counter = region.counter_line_addr(page_addr(page));
    uint64_t start = tb.cycle();
    batch(page, int(tb.rand(16, 40)), true);
    tb.run_until([&] { return watch.last_r(counter) >= start; }, 20000, "the counter line of a cold page");
    int gap = int(tb.rand(0, 60));
    tb.tick(gap);
    if (tb.cache.pending() > 0) timed++;
    batch(page, int(tb.rand(16, 40)), false);
    if (tb.chance(0.5)) tb.drain();
  }
  tb.drain();
  tb.note("%d of %zu second batches started with the first one still in flight", timed, pages.size());

  // A counter line written in the first batch leaves the chip only through a write-back, so a second fetch with no
  // write of the line since the first is a second copy
  int refetched = 0;
  for (uint64_t page : dirtied) {
    uint64_t counter = region.counter_line_addr(page_addr(page));
    const std::vector<uint64_t>& reads = watch.counter_reads[counter];
    const std::vector<uint64_t>& writes = watch.counter_writes[counter];
    for (size_t n = 1; n < reads.size(); n++) {
      refetched++;
      bool written_back = std::any_of(writes.begin(), writes.end(),
                                      [&](uint64_t cycle) { return cycle > reads[n - 1] && cycle < reads[n]; });
      tb.check(written_back,
               "counter line 0x%010llx of page %llu fetched at cycle %llu and again at %llu with no write of it "
               "in between",
               static_cast<unsigned long long>(counter), static_cast<unsigned long long>(page),
               static_cast<unsigned long long>(reads[n - 1]), static_cast<unsigned long long>(reads[n]));
    }
  }
  tb.note("%d counter lines of the cold pages fetched again after their write-back", refetched);
  tb.check(timed * 2 >= int(pages.size()), "only %d of %zu second batches met the first", timed, pages.size());

  // every written line again, once with its counter line cached and once after a sweep
  read_back(bench, written);
  sweep_metadata(bench, key, 200000, 2048);
  read_back(bench, written);
  finish(bench, 1000000);
  tb.check(bench.monitor.counter_writes() > 0, "no counter line was written back");
}
