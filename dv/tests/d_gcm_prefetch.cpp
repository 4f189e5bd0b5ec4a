// Counter prefetch ahead of page streams, failed fetches met by many requests, metadata write errors
#include <algorithm>

#include "d_gcm_common.h"
#include "e_common.h"
#include "e_fill_watch.h"
#include "sme_tb_perf.h"
#include "../../include/sme_regs.h"

using namespace sme_tb;
using namespace d_tests;

#ifndef SME_REG_STAT_PF_ISSUED
#define SME_REG_STAT_PF_ISSUED 0x0B4u
#define SME_REG_STAT_PF_DROPPED 0x0B8u
#define SME_REG_STAT_PF_USED 0x0BCu
#endif
#ifndef SME_REG_STAT_ERR_12
#define SME_REG_STAT_ERR_12 0x0F0u
#endif

namespace {

using Entry = sme_ref::Registers::LogEntry;

struct PrefetchStats {
  uint32_t issued = 0;
  uint32_t dropped = 0;
  uint32_t used = 0;
};

// The prefetch counters are read past the model, because their values depend on timing. A
// refused read fails the test, so a build without them cannot pass.
PrefetchStats read_prefetch_stats(Tb& tb) {
  PrefetchStats stats;
  const uint16_t addrs[] = {SME_REG_STAT_PF_ISSUED, SME_REG_STAT_PF_DROPPED, SME_REG_STAT_PF_USED};
  uint32_t* fields[] = {&stats.issued, &stats.dropped, &stats.used};
  for (int k = 0; k < 3; k++) {
    ApbResult result = tb.apb_read(addrs[k]);
    tb.check(!result.slverr, "prefetch statistics register 0x%03x refused", addrs[k]);
    *fields[k] = result.data;
  }
  tb.note("prefetches issued %u, dropped %u, used %u", stats.issued, stats.dropped, stats.used);
  return stats;
}

void check_prefetch_rules(Tb& tb, const PrefetchStats& stats, bool stream) {
  tb.check(stats.issued >= stats.used, "prefetches used %u exceed those issued %u", stats.used, stats.issued);
  if (stream)
    tb.check(stats.issued > 0, "a stream of pages issued no prefetch");
  else
    tb.check(stats.issued == 0 && stats.used == 0, "%u prefetches issued and %u used without a stream",
             stats.issued, stats.used);
}

// Pops the engine's log through the scoreboard and matches it against the model's entries
std::vector<Entry> take_log(GcmBench& bench) {
  Scoreboard::LogContents log = bench.score.pop_log();
  std::vector<Entry> expected = bench.model.log_expected();
  bench.tb.check(log.lost == 0, "error log lost %u entries", log.lost);
  std::multiset<Entry> left(expected.begin(), expected.end());
  for (const Entry& entry : log.entries) {
    auto found = left.find(entry);
    if (found != left.end()) {
      bench.model.log_popped(*found);
      left.erase(found);
      continue;
    }
    bench.tb.check(bench.model.accept_open_entry(entry), "log entry class %s addr 0x%010llx key ID %u not expected%s",
                   sme_ref::name(entry.log_class), (unsigned long long)entry.addr, entry.keyid,
                   Scoreboard::log_listing(log.entries, expected).c_str());
  }
  bench.tb.check(left.empty(), "%zu expected log entries missing%s", left.size(),
                 Scoreboard::log_listing(log.entries, expected).c_str());
  return log.entries;
}

size_t entries_at(const std::vector<Entry>& entries, uint64_t addr) {
  return size_t(std::count_if(entries.begin(), entries.end(), [&](const Entry& entry) { return entry.addr == addr; }));
}

// Full writes of every line of the pages, then their metadata pushed off chip
void write_pages(GcmBench& bench, uint8_t keyid, uint64_t first_page, int pages) {
  Tb& tb = bench.tb;
  for (int p = 0; p < pages; p++) {
    while (tb.cache.pending() >= 16) tb.tick();
    tb.cache.write(uint16_t(p % 16), page_addr(first_page + uint64_t(p)), 63, keyid, random_lines(tb, 64));
  }
  tb.drain(400000);
}

// Reads of whole pages in order, one burst per page, at most four bursts out
void stream_pages(GcmBench& bench, uint8_t keyid, uint64_t first_page, int pages) {
  Tb& tb = bench.tb;
  for (int p = 0; p < pages; p++) {
    while (tb.cache.pending() >= 4) tb.tick();
    tb.cache.read(uint16_t(p % 4), page_addr(first_page + uint64_t(p)), 63, keyid);
  }
  tb.drain(400000);
}

// Metadata reads on the master port, by address
struct MetaReads {
  std::map<uint64_t, uint64_t> count;
  size_t slot;
  Tb& tb;
  MetaReads(Tb& watch_tb, const sme_ref::RegionMap& region) : slot(watch_tb.on_cycle.size()), tb(watch_tb) {
    tb.on_cycle.push_back([this, &region](const Snapshot& snap) {
      if (snap.m.ar.fire() && region.meta_kind(line_of(snap.m.ar.addr)) != sme_ref::MetaKind::None)
        count[line_of(snap.m.ar.addr)]++;
    });
  }
  uint64_t reads(uint64_t addr) const {
    auto found = count.find(addr);
    return found == count.end() ? 0 : found->second;
  }
  ~MetaReads() { tb.on_cycle[slot] = [](const Snapshot&) {}; }
};

// Eight cold pages, pages apart by stride, whose counter fills the controller holds back, so
// that they keep every demand walk slot busy
void hold_walk_slots(Tb& tb, const sme_ref::RegionMap& region, uint8_t keyid, uint64_t stride, uint64_t hold) {
  for (int k = 0; k < 8; k++) {
    uint64_t page = page_addr(90000 + stride * uint64_t(k));
    tb.dram.delay_next_read(region.counter_line_addr(page), hold);
    tb.cache.read(uint16_t(k), page, 0, keyid);
  }
  tb.tick(300);
}

}  // namespace

// A replayed counter line is fetched while every demand walk slot is held by a cold counter line
// whose fill the controller holds back, so that up to thirty reads of its page wait on the retry
// list. Exactly one CTR_TAG entry must name the line, and every read of the page must fail. A
// read sent after that fetch has been answered must fetch the line again and make a second entry.
SME_SHARED_TEST(d_gcm_retry_failed_counter, BuiltGcmBench, bench, 1) {
  tb.set_watchdog(bench.start_cycle + 2500000);
  const uint8_t keyid = 11;
  commit_gcm(bench, keyid, 1100 + tb.seed());
  tb.dram.config.reorder = false;
  const sme_ref::RegionMap& region = bench.monitor.region();

  // page X written twice, with its counter line replayed from between the writes
  const uint64_t page_x = 61000 + 10 * tb.seed();
  const uint64_t counter_x = region.counter_line_addr(page_addr(page_x));
  write_pages(bench, keyid, page_x, 1);
  sweep_metadata(bench, keyid, 70000, 2048);
  Line old_counter = tb.dram.save(counter_x);
  write_pages(bench, keyid, page_x, 1);
  sweep_metadata(bench, keyid, 73000, 2048);
  tb.check(tb.dram.peek(counter_x) != old_counter, "counter line 0x%010llx not written back between the sweeps",
           (unsigned long long)counter_x);
  tb.dram.restore(counter_x, old_counter);

  // eight cold pages whose counter fills are held, then reads of page X
  // A read that takes its tracker entry only after the failure has been answered fetches the line
  // again, so we send no more reads than the tracker holds beside the eight held ones (24 on the
  // min build). One entry is then owed, and each read must be accepted before the line's fetch.
  hold_walk_slots(tb, region, keyid, 300, 3000);
  const int read_count = std::min(30, tb.num_trk() - 8);
  MetaReads fetches(tb, region);
  e_tests::MetaFetchWatch watch(tb, region);
  std::vector<BurstPtr> reads;
  for (int k = 0; k < read_count; k++) {
    uint64_t line = page_addr(page_x) + uint64_t(2 * k) * 64;
    bench.model.expect_meta_failure_once(line, sme_ref::LogClass::CtrTag, counter_x);
    reads.push_back(tb.cache.read(uint16_t(16 + k), line, 0, keyid));
  }
  tb.drain(200000);

  tb.check(fetches.reads(counter_x) == 1, "counter line 0x%010llx fetched %llu times for %d reads that waited on it",
           (unsigned long long)counter_x, (unsigned long long)fetches.reads(counter_x), read_count);
  const uint64_t fetch_ar = watch.last_ar(counter_x);
  for (const BurstPtr& read : reads)
    tb.check(read->accepted && read->addr_cycle < fetch_ar,
             "read of 0x%010llx accepted at cycle %llu, not before the counter line's fetch at %llu",
             (unsigned long long)read->addr, (unsigned long long)read->addr_cycle, (unsigned long long)fetch_ar);
  for (const BurstPtr& read : reads)
    tb.check(read->done && read->beats.size() == 1 && read->beats[0].resp == RESP_SLVERR && read->beats[0].poison,
             "read of 0x%010llx on the replayed counter line was not failed with poison",
             (unsigned long long)read->addr);
  std::vector<Entry> entries = take_log(bench);
  tb.check(entries_at(entries, counter_x) == 1, "%zu log entries name counter line 0x%010llx, expected one",
           entries_at(entries, counter_x), (unsigned long long)counter_x);

  // one more read of page X, accepted after every earlier read was answered
  const uint64_t late_line = page_addr(page_x) + (2 * tb.rand(0, 31) + 1) * 64;
  bench.model.expect_meta_failure_once(late_line, sme_ref::LogClass::CtrTag, counter_x);
  BurstPtr late = tb.cache.read(16, late_line, 0, keyid);
  tb.drain();
  tb.check(late->done && late->beats.size() == 1 && late->beats[0].resp == RESP_SLVERR && late->beats[0].poison,
           "read of 0x%010llx after the failure was answered was not failed with poison",
           (unsigned long long)late_line);
  tb.check(fetches.reads(counter_x) == 2, "counter line 0x%010llx fetched %llu times, expected a second fetch",
           (unsigned long long)counter_x, (unsigned long long)fetches.reads(counter_x));
  entries = take_log(bench);
  tb.check(entries.size() == 1 && entries_at(entries, counter_x) == 1,
           "%zu log entries for the read after the failure, %zu of them at counter line 0x%010llx, expected one",
           entries.size(), entries_at(entries, counter_x), (unsigned long long)counter_x);
  finish(bench, 400000);
}

// The same in bank M. MAC line M of page X is fetched, then held counter fills keep every demand
// walk slot and most MSHRs, so the MAC misses of 26 more reads of X wait on bank M's retry list.
// M returns poisoned while they wait, with writes of its other slots merged before and during
// the hold. Exactly one META_POISON entry must name M, and the written lines must read back.
SME_SHARED_TEST(d_gcm_retry_failed_mac, BuiltGcmBench, bench, 1) {
  tb.set_watchdog(bench.start_cycle + 2500000);
  const uint8_t keyid = 9;
  commit_gcm(bench, keyid, 900 + tb.seed());
  tb.dram.config.reorder = false;
  const sme_ref::RegionMap& region = bench.monitor.region();

  // page X written whole and its metadata pushed out
  const uint64_t page_x = 62000 + 10 * tb.seed();
  const uint64_t group_m = tb.rand(0, 7);
  const uint64_t group_warm = (group_m + tb.rand(1, 7)) % 8;
  const uint64_t mac_m = region.mac_line_addr(page_addr(page_x) + group_m * 512);
  write_pages(bench, keyid, page_x, 1);
  const uint64_t swept = tb.cycle();
  sweep_metadata(bench, keyid, 70000, 2048);
  tb.check(tb.dram.last_write(mac_m) > swept, "MAC line 0x%010llx was not written back by the sweep",
           (unsigned long long)mac_m);

  // counter line of X back on chip through a line of another MAC line
  tb.cache.read(0, page_addr(page_x) + group_warm * 512, 0, keyid);
  tb.drain();

  // M's slots split between reads that must fail and writes that merge
  std::vector<uint64_t> slots = {0, 1, 2, 3, 4, 5, 6, 7};
  std::shuffle(slots.begin(), slots.end(), tb.rng());
  auto slot_line = [&](uint64_t slot) { return page_addr(page_x) + group_m * 512 + slot * 64; };
  MetaReads fetches(tb, region);
  const uint64_t start = tb.cycle();
  const PerfCounts perf_start = perf_counts();
  e_tests::MetaFetchWatch watch(tb, region);
  tb.dram.poison_next_read(mac_m);

  std::vector<BurstPtr> failing;
  for (int k = 0; k < 4; k++) {
    bench.model.expect_meta_failure_once(slot_line(slots[k]), sme_ref::LogClass::MetaPoison, mac_m);
    failing.push_back(tb.cache.read(uint16_t(16 + k), slot_line(slots[k]), 0, keyid));
  }
  tb.run_until([&] { return watch.last_ar(mac_m) >= start; }, 2000, "the fetch of MAC line M");
  const uint64_t due = tb.cycle() + 1200;
  tb.check(tb.dram.set_read_due(mac_m, due), "the fetch of MAC line 0x%010llx is not pending",
           (unsigned long long)mac_m);

  // eight cold pages, each under its own level-4 node, whose counter fills are held
  hold_walk_slots(tb, region, keyid, 4099, 3000);

  // 26 reads of the rest of page X, none under M
  // On the min build some of these reads and the writes below get a tracker entry only after M has
  // failed. None of them fetches M, because the reads lie under other MAC lines and a MAC write
  // merges without a fetch, so the one entry still holds there.
  std::vector<uint64_t> others;
  for (uint64_t line = 0; line < 64; line++)
    if (line / 8 != group_m) others.push_back(page_addr(page_x) + line * 64);
  std::shuffle(others.begin(), others.end(), tb.rng());
  others.resize(26);
  std::vector<BurstPtr> passing;
  for (size_t k = 0; k < others.size(); k++) passing.push_back(tb.cache.read(uint16_t(20 + k), others[k], 0, keyid));

  // writes of M's other four slots, from well before the fill to just after it
  const uint64_t write_at[4] = {due - tb.rand(300, 500), due - tb.rand(20, 50), due - tb.rand(0, 15),
                                due + tb.rand(0, 20)};
  std::vector<BurstPtr> writes;
  for (int k = 0; k < 4; k++) {
    while (tb.cycle() < write_at[k]) tb.tick();
    writes.push_back(tb.cache.write(uint16_t(60 + k), slot_line(slots[4 + k]), 0, keyid, {tb.random_line()}));
  }
  tb.drain(200000);
  const uint64_t fill_r = watch.last_r(mac_m);
  tb.check(fill_r >= due, "MAC line M returned at %llu, before its due cycle %llu", (unsigned long long)fill_r,
           (unsigned long long)due);
  tb.check(watch.last_r(region.counter_line_addr(page_addr(90000))) > fill_r,
           "the held counter fills returned before MAC line M, so the walk slots were free at its fill");
  const PerfCounts perf = perf_counts() - perf_start;
  tb.note("bank M retry list: %llu read misses without an MSHR, %llu answers; bank C: %llu misses without a walk slot",
          (unsigned long long)perf.again[PerfCounts::kSlotReadNoMshr],
          (unsigned long long)perf.again[PerfCounts::kSlotRetryAgain],
          (unsigned long long)perf.again[PerfCounts::kCounterNoWalk]);
  tb.check(perf.again[PerfCounts::kSlotReadNoMshr] > 0 && perf.again[PerfCounts::kCounterNoWalk] > 0,
           "the stimulus missed its case: %llu bank M reads waited for an MSHR, %llu bank C misses for a walk slot",
           (unsigned long long)perf.again[PerfCounts::kSlotReadNoMshr],
           (unsigned long long)perf.again[PerfCounts::kCounterNoWalk]);
  for (int k = 0; k < 4; k++)
    tb.note("write of slot %llu: AW at %lld, B at %lld, cycles from M's fill", (unsigned long long)slots[4 + k],
            (long long)(writes[k]->addr_cycle - fill_r), (long long)(writes[k]->b_cycle - fill_r));

  // outcomes
  for (const BurstPtr& read : failing)
    tb.check(read->done && read->beats.size() == 1 && read->beats[0].resp == RESP_SLVERR && read->beats[0].poison,
             "read of 0x%010llx under the poisoned MAC line was not failed with poison",
             (unsigned long long)read->addr);
  for (const BurstPtr& read : passing)
    tb.check(read->done && read->beats.size() == 1 && read->beats[0].resp == RESP_OKAY && !read->beats[0].poison,
             "read of 0x%010llx under another MAC line answered resp %u poison %d", (unsigned long long)read->addr,
             read->beats[0].resp, read->beats[0].poison);
  for (const BurstPtr& write : writes)
    tb.check(write->done && write->bresp == RESP_OKAY, "write of 0x%010llx merged around the poisoned fill got resp %u",
             (unsigned long long)write->addr, write->bresp);
  tb.check(fetches.reads(mac_m) == 1, "MAC line 0x%010llx fetched %llu times for the reads that waited on it",
           (unsigned long long)mac_m, (unsigned long long)fetches.reads(mac_m));
  std::vector<Entry> entries = take_log(bench);
  size_t poison_entries = size_t(std::count_if(entries.begin(), entries.end(), [&](const Entry& entry) {
    return entry.log_class == sme_ref::LogClass::MetaPoison && entry.addr == mac_m && entry.keyid == 0;
  }));
  tb.check(entries.size() == 1 && poison_entries == 1,
           "%zu log entries, %zu of them META_POISON at MAC line 0x%010llx, expected exactly that one", entries.size(),
           poison_entries, (unsigned long long)mac_m);

  // every line of M read back, the written ones with their data
  std::vector<BurstPtr> back;
  for (uint64_t slot = 0; slot < 8; slot++) back.push_back(tb.cache.read(uint16_t(slot), slot_line(slot), 0, keyid));
  tb.drain();
  for (int k = 0; k < 4; k++) {
    const BurstPtr& read = back[slots[4 + k]];
    tb.check(read->beats.size() == 1 && read->beats[0].resp == RESP_OKAY && !read->beats[0].poison,
             "written line 0x%010llx read back resp %u poison %d", (unsigned long long)read->addr,
             read->beats[0].resp, read->beats[0].poison);
  }
  entries = take_log(bench);
  tb.check(entries.empty(), "%zu log entries from the read-back of MAC line M's lines", entries.size());
  finish(bench, 400000);
}

// A stream of pages reads up to the last page of the region. The two lines after the last
// counter line, where the counter lines of the next two pages would sit, are the first nodes of
// level 1, which no walk of this test needs, so a read of either is a prefetch past the end.
SME_SHARED_TEST(d_gcm_prefetch_last_page, BuiltGcmBench, bench, 1) {
  tb.set_watchdog(bench.start_cycle + 2000000);
  const uint8_t keyid = 12;
  commit_gcm(bench, keyid, 1200 + tb.seed());
  const sme_ref::RegionMap& region = bench.monitor.region();
  const uint64_t pages = region.pages();
  const uint64_t last_counter = region.counter_line_addr(page_addr(pages - 1));

  write_pages(bench, keyid, pages - 6, 6);
  sweep_metadata(bench, keyid, 100000, 2048);
  MetaReads watch(tb, region);
  stream_pages(bench, keyid, pages - 6, 6);

  for (uint64_t ahead = 1; ahead <= 2; ahead++)
    tb.check(watch.reads(last_counter + ahead * 64) == 0, "line 0x%010llx, %llu past the last counter line, was read",
             (unsigned long long)(last_counter + ahead * 64), (unsigned long long)ahead);
  tb.check(watch.reads(last_counter) > 0, "the last page's counter line was never fetched");
  std::vector<Entry> entries = take_log(bench);
  tb.check(entries.empty(), "%zu log entries from a stream to the region's end", entries.size());
  finish(bench, 400000);
}

// The counter line two pages ahead of a stream is tampered. While the stream reads the pages before
// it nothing may be logged, and the read of that page must then fail with exactly one entry.
SME_SHARED_TEST(d_gcm_prefetch_tamper_ahead, BuiltGcmBench, bench, 1) {
  tb.set_watchdog(bench.start_cycle + 2500000);
  const uint8_t keyid = 13;
  commit_gcm(bench, keyid, 1300 + tb.seed());
  const sme_ref::RegionMap& region = bench.monitor.region();
  const uint64_t first = 120000 + 16 * tb.seed();

  write_pages(bench, keyid, first, 6);
  sweep_metadata(bench, keyid, 130000, 2048);
  const uint64_t bad_page = first + 4;
  const uint64_t bad_counter = region.counter_line_addr(page_addr(bad_page));
  tb.dram.flip_bit(bad_counter, int(tb.rand(0, 511)));

  stream_pages(bench, keyid, first, 4);
  std::vector<Entry> before = take_log(bench);
  tb.check(before.empty(), "%zu log entries while the stream read the pages ahead of the tampered one",
           before.size());

  const uint64_t line = page_addr(bad_page) + tb.rand(0, 63) * 64;
  bench.model.expect_meta_failure(line, sme_ref::LogClass::CtrTag, bad_counter);
  BurstPtr read = tb.cache.read(1, line, 0, keyid);
  tb.drain();
  tb.check(read->beats.size() == 1 && read->beats[0].resp == RESP_SLVERR && read->beats[0].poison,
           "read of the page under the tampered counter line was not failed");
  std::vector<Entry> after = take_log(bench);
  tb.check(after.size() == 1 && entries_at(after, bad_counter) == 1,
           "%zu log entries after the read, %zu of them at the counter line, expected exactly one", after.size(),
           entries_at(after, bad_counter));
  finish(bench, 400000);
}

// A line of page P + 1 is hammered to its overflow while a stream reads page P, so the prefetch
// of P + 1 can meet the page under re-encryption. The scoreboard checks every read and the image.
SME_SHARED_TEST(d_gcm_prefetch_overflow, BuiltGcmBench, bench, 1) {
  tb.set_watchdog(bench.start_cycle + 2500000);
  const uint8_t keyid = 14;
  commit_gcm(bench, keyid, 1400 + tb.seed());
  bench.settle_rekey_writes();
  const uint64_t first = 140000 + 16 * tb.seed();

  write_pages(bench, keyid, first, 3);
  const uint64_t hammered = page_addr(first + 1) + tb.rand(0, 63) * 64;
  for (int n = 0; n < 62; n++) {
    while (tb.cache.pending() >= 8) tb.tick();
    tb.cache.write(uint16_t(n % 4), hammered, 0, keyid, {tb.random_line()});
  }
  tb.drain();
  sweep_metadata(bench, keyid, 150000, 2048);

  for (int round = 0; round < 3; round++) {
    tb.cache.read(0, page_addr(first - 1), 63, keyid);
    tb.cache.read(1, page_addr(first), 63, keyid);
    tb.tick(int(tb.rand(0, 60)));
    for (int n = 0; n < 3; n++) tb.cache.write(uint16_t(4 + n), hammered, 0, keyid, {tb.random_line()});
    tb.cache.read(2, page_addr(first + 1), 63, keyid);
    tb.drain();
  }
  tb.check(bench.model.rekeys() > 0, "no overflow of page 0x%010llx was reached", (unsigned long long)page_addr(first + 1));
  std::vector<Entry> entries = take_log(bench);
  tb.check(entries.empty(), "%zu log entries around the overflow", entries.size());
  finish(bench, 400000);
}

// A stream stopped in the middle of a page, its key ID switched to bypass, a new internal key
// committed and the region built again while prefetches may still be out. Nothing may be logged,
// and lines never written read as zeros under a new integrity key.
SME_SHARED_TEST(d_gcm_prefetch_rebuild, BuiltGcmBench, bench, 1) {
  tb.set_watchdog(bench.start_cycle + 3500000);
  const uint8_t keyid = 15;
  commit_gcm(bench, keyid, 1500 + tb.seed());
  const uint64_t first = 160000 + 16 * tb.seed();

  write_pages(bench, keyid, first, 8);
  sweep_metadata(bench, keyid, 170000, 2048);
  for (int p = 0; p < 5; p++) tb.cache.read(uint16_t(p), page_addr(first + uint64_t(p)), 63, keyid);
  tb.cache.read(5, page_addr(first + 5), 20, keyid);
  tb.run_until([&] { return tb.cache.pending() == 0; }, 100000, "the stream's reads");

  // no drain, so that prefetches of the pages ahead may still be out
  expect_key_status(bench, KCMD_LOAD_DATA, 0, 0, make_key(1510 + tb.seed()), KSTAT_OK, "LOAD_DATA");
  expect_key_status(bench, KCMD_COMMIT, keyid, MODE_BYPASS, {}, KSTAT_OK, "COMMIT to bypass");
  commit_internal(bench, 1520 + tb.seed());
  bench.monitor.build(3);
  std::vector<Entry> entries = take_log(bench);
  tb.check(entries.empty(), "%zu log entries across the rebuild", entries.size());

  commit_gcm(bench, keyid, 1530 + tb.seed());
  std::vector<BurstPtr> reads;
  for (int p = 0; p < 8; p++) reads.push_back(tb.cache.read(uint16_t(p), page_addr(first + uint64_t(p)), 63, keyid));
  tb.drain();
  for (const BurstPtr& read : reads)
    for (const ReadBeat& beat : read->beats)
      tb.check(beat.resp == RESP_OKAY && !beat.poison && beat.data == Line{},
               "line of page 0x%010llx after the rebuild: resp %u poison %d, expected zeros", (unsigned long long)read->addr,
               beat.resp, beat.poison);
  entries = take_log(bench);
  tb.check(entries.empty(), "%zu log entries from reads after the rebuild", entries.size());
  finish(bench, 400000);
}

// Prefetch statistics: a stream of pages must issue prefetches, and no more may be used than
// issued. Traffic with no integrity key ID must issue none.
SME_TEST(d_gcm_prefetch_stats, 1) {
  GcmBench bench(tb);
  tb.set_watchdog(3000000);
  program_region(bench);
  commit_internal(bench, 1600 + tb.seed());
  bench.monitor.build(3);
  const uint8_t xts = 16;
  bench.score.program_key(xts, MODE_XTS, make_key(1610 + tb.seed()), make_key(1620 + tb.seed()));
  for (int p = 0; p < 8; p++) {
    tb.cache.write(uint16_t(p), kPlainBase + uint64_t(p) * kPageBytes, 63, xts, random_lines(tb, 64));
    tb.cache.read(uint16_t(8 + p), kPlainBase + uint64_t(p) * kPageBytes, 63, xts);
  }
  tb.drain();
  check_prefetch_rules(tb, read_prefetch_stats(tb), false);

  const uint8_t keyid = 17;
  commit_gcm(bench, keyid, 1630 + tb.seed());
  write_pages(bench, keyid, 180000, 12);
  sweep_metadata(bench, keyid, 190000, 2048);
  stream_pages(bench, keyid, 180000, 12);
  check_prefetch_rules(tb, read_prefetch_stats(tb), true);
  finish(bench, 400000);
}

// The controller answers the write-back of a dirty counter line with SLVERR. Exactly one
// META_WRERR entry must name the line, and the next read of its page must fail with its own entry.
SME_SHARED_TEST(d_gcm_meta_write_error, BuiltGcmBench, bench, 1) {
  tb.set_watchdog(bench.start_cycle + 2500000);
  const uint8_t keyid = 18;
  commit_gcm(bench, keyid, 1800 + tb.seed());
  const sme_ref::RegionMap& region = bench.monitor.region();
  const uint64_t page = 200000 + 16 * tb.seed();
  const uint64_t counter = region.counter_line_addr(page_addr(page));

  std::vector<uint64_t> errors;
  auto previous = tb.dram.on_write;
  tb.dram.on_write = [&, previous](uint64_t addr, uint16_t id, const Line& data, uint64_t strb, bool poison,
                                   uint8_t resp) {
    if (previous) previous(addr, id, data, strb, poison, resp);
    if (resp != RESP_OKAY && region.meta_kind(addr) != sme_ref::MetaKind::None) {
      bench.model.meta_write_error(addr, sme_ref::LogClass::MetaWrErr);
      errors.push_back(line_of(addr));
    }
  };

  write_pages(bench, keyid, page, 1);
  tb.dram.error_next_write(counter);
  for (int round = 0; errors.empty(); round++) {
    tb.check(round < 3, "counter line 0x%010llx not written back after three sweeps", (unsigned long long)counter);
    sweep_metadata(bench, keyid, 210000 + 2100 * uint64_t(round), 2048);
  }
  tb.check(errors.size() == 1 && errors[0] == counter, "write error taken by 0x%010llx, armed on 0x%010llx",
           (unsigned long long)errors[0], (unsigned long long)counter);
  std::vector<Entry> entries = take_log(bench);
  size_t class12 = size_t(std::count_if(entries.begin(), entries.end(), [&](const Entry& entry) {
    return entry.log_class == sme_ref::LogClass::MetaWrErr && entry.addr == counter && entry.keyid == 0;
  }));
  tb.check(entries.size() == 1 && class12 == 1, "%zu log entries after the write-back error, %zu of class 12",
           entries.size(), class12);
  tb.check(tb.apb_read(SME_REG_STAT_ERR_12).data == 1, "SME_STAT_ERR_12 does not count the write-back error");

  BurstPtr read = tb.cache.read(1, page_addr(page) + tb.rand(0, 63) * 64, 0, keyid);
  tb.drain();
  tb.check(read->beats.size() == 1 && read->beats[0].resp == RESP_SLVERR && read->beats[0].poison,
           "read of the page after its counter line's write error answered resp %u poison %d", read->beats[0].resp,
           read->beats[0].poison);
  entries = take_log(bench);
  tb.check(entries.size() == 1, "%zu log entries for the read after the write error, expected its own one",
           entries.size());
  finish(bench, 400000);
}

// Reset in the middle of a stream of pages, while its prefetches may be out, with a GCM read
// waiting for the first cycle after it. The read must get SLVERR with no DRAM access, and after
// a new build the stream's pages read as zeros with nothing logged.
SME_SHARED_TEST(d_gcm_prefetch_reset, BuiltGcmBench, bench, 1) {
  tb.set_watchdog(bench.start_cycle + 3500000);
  const uint8_t keyid = 19;
  commit_gcm(bench, keyid, 1900 + tb.seed());
  const uint64_t first = 220000 + 16 * tb.seed();

  write_pages(bench, keyid, first, 8);
  sweep_metadata(bench, keyid, 230000, 2048);
  std::vector<BurstPtr> stream;
  for (int p = 0; p < 8; p++) stream.push_back(tb.cache.read(uint16_t(p % 4), page_addr(first + uint64_t(p)), 63, keyid));
  tb.run_until([&] { return stream[2]->beats.size() >= 20; }, 100000, "the stream to reach its third page");

  tb.assert_reset();
  tb.tick(int(tb.rand(1, 8)));
  BurstPtr first_read = tb.cache.read(0x30, page_addr(first + 3), 0, keyid);
  uint64_t dram_reads = tb.dram.stats().reads;
  tb.release_reset();
  tb.wait_running();
  tb.drain();
  tb.check(first_read->done && first_read->beats.size() == 1 && first_read->beats[0].resp == RESP_SLVERR,
           "read in the first cycle after reset was not refused");
  tb.check(tb.dram.stats().reads == dram_reads, "DRAM reads after the reset for a refused read");

  build_region(bench, tb.seed() + 20);
  commit_gcm(bench, keyid, 1910 + tb.seed());
  std::vector<BurstPtr> reads;
  for (int p = 0; p < 8; p++) reads.push_back(tb.cache.read(uint16_t(p), page_addr(first + uint64_t(p)), 63, keyid));
  tb.drain();
  for (const BurstPtr& read : reads)
    for (const ReadBeat& beat : read->beats)
      tb.check(beat.resp == RESP_OKAY && !beat.poison && beat.data == Line{},
               "line of page 0x%010llx after reset and build: resp %u poison %d, expected zeros",
               (unsigned long long)read->addr, beat.resp, beat.poison);
  std::vector<Entry> entries = take_log(bench);
  tb.check(entries.empty(), "%zu log entries after reset and build", entries.size());
  finish(bench, 400000);
}
