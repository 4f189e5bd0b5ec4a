// Partial writes whose read half is out when their page overflows
#include <map>
#include <string>
#include <vector>

#include "f_rekey_common.h"
#include "sme_tb_port.h"

using namespace sme_tb;
using namespace f_tests;

namespace {

constexpr int kPages = 8;
constexpr uint64_t kFirstPage = 3000;
constexpr uint64_t kPageStride = 4096;  // 16 MiB
constexpr unsigned kMergedLine = 55;
constexpr unsigned kOtherFirstLine = 50;
constexpr uint64_t kColdFirstPage = 200000;
constexpr uint64_t kColdPages = 60000;
constexpr int kColdWrites = 1500;

// master-port ID classes
constexpr unsigned kDataClass = 0;
constexpr unsigned kMetaClass = 1;

Line merge_bytes(const Line& old_data, const Line& new_data, uint64_t strobes) {
  Line merged = old_data;
  for (unsigned k = 0; k < 64; ++k)
    if ((strobes >> k) & 1) merged[k] = new_data[k];
  return merged;
}

// Clears 4 to 16 random bytes of an all-ones strobe mask
uint64_t cleared_strobes(Tb& tb) {
  uint64_t strobes = kAllStrobes;
  for (int n = int(tb.rand(4, 16)); n > 0; --n) strobes &= ~(1ull << tb.rand(0, 63));
  return strobes;
}

// Data read of the merged line and fetch of the counter line, as seen on the master port
struct PageWatch {
  uint64_t merged_line = 0;
  uint64_t counter_line = 0;
  uint64_t data_read_out = 0;
  uint64_t counter_out = 0;
  uint64_t counter_answer = 0;

  bool reached() const { return data_read_out && counter_answer && data_read_out < counter_answer; }
};

}  // namespace

// Line k of page k is at minor 63 and the pages' metadata is out of the cache. The overflowing
// writes go back to back with a read and a partial write of line 55 per page, whose read is then
// out while the page is held. Seed 2 adds partial writes of key ID 12 to its own lines.
SME_SHARED_TEST(f_rekey_rmw_read_out, BuiltRekeyBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 4000000);
  const uint8_t key = 9, other = 12;
  const uint64_t key_seed = 90 + tb.seed(), other_seed = 120 + tb.seed();
  commit_gcm(bench, key, key_seed);
  commit_gcm(bench, other, other_seed);
  const bool other_partials = tb.seed() % 2 == 0;
  const sme_ref::RegionMap& region = bench.monitor.region();
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 60;
  tb.dram.config.write_lat_min = 4;
  tb.dram.config.write_lat_max = 4;

  std::vector<uint64_t> pages;
  for (int k = 0; k < kPages; ++k) pages.push_back(kFirstPage + tb.seed() + uint64_t(k) * kPageStride);
  auto line_of_page = [&](int k, unsigned index) { return page_addr(pages[size_t(k)]) + index * 64; };

  std::map<uint64_t, uint8_t> owners;
  std::map<uint64_t, Line> plain;
  auto full_write = [&](uint16_t id, uint64_t line, uint8_t keyid) {
    BurstPtr burst = write_line(tb, id, line, keyid);
    owners[line] = keyid;
    plain[line] = burst->data[0];
    while (tb.cache.pending() > 16) tb.tick();
  };

  // lines of key ID 12 on the pages
  for (int k = 0; k < kPages; ++k)
    for (unsigned index = kOtherFirstLine; index < kOtherFirstLine + 4; ++index)
      full_write(5, line_of_page(k, index), other);
  full_write(5, line_of_page(0, 13), other);
  full_write(5, line_of_page(1, 40), other);
  full_write(5, line_of_page(1, 41), other);

  // line 55 in full, then line k of page k to minor 63, the last dozen writes partial
  for (int k = 0; k < kPages; ++k) full_write(1, line_of_page(k, kMergedLine), key);
  for (int n = 0; n < 63; ++n)
    for (int k = 0; k < kPages; ++k) {
      uint64_t strobes = n >= 51 ? partial_strobes(tb) : kAllStrobes;
      write_line(tb, uint16_t(2 + n % 4), line_of_page(k, unsigned(k)), key, strobes);
      owners[line_of_page(k, unsigned(k))] = key;
      while (tb.cache.pending() > 24) tb.tick();
    }
  tb.drain();
  for (int k = 0; k < kPages; ++k) {
    unsigned minor = bench.model.gcm().counter(line_of_page(k, unsigned(k))).minor;
    tb.check(minor == 63, "line %d of page %llu at minor %u before the overflow, expected 63", k,
             (unsigned long long)pages[size_t(k)], minor);
  }
  std::map<uint64_t, uint64_t> major_before;
  for (uint64_t page : pages) major_before[page] = bench.model.gcm().counter_line(page).major;

  // cold pages of key ID 12 push the pages' counter and MAC lines out of the cache
  for (int n = 0; n < kColdWrites; ++n) {
    while (tb.cache.pending() >= 32) tb.tick();
    uint64_t line = page_addr(kColdFirstPage + tb.rand(0, kColdPages - 1)) + tb.rand(0, 63) * 64;
    tb.cache.write(uint16_t(n % 16), line, 0, other, {tb.random_line()});
  }
  tb.drain();

  // watch the master port from here on
  std::vector<PageWatch> watch(kPages);
  std::map<uint64_t, int> watched;
  for (int k = 0; k < kPages; ++k) {
    watch[size_t(k)].merged_line = line_of_page(k, kMergedLine);
    watch[size_t(k)].counter_line = region.counter_line_addr(page_addr(pages[size_t(k)]));
    watched[watch[size_t(k)].merged_line] = k;
    watched[watch[size_t(k)].counter_line] = k;
  }
  bool watching = true;
  size_t hooks = tb.on_cycle.size();
  tb.on_cycle.push_back([&](const Snapshot& snap) {
    if (!watching || !snap.m.ar.fire()) return;
    auto found = watched.find(snap.m.ar.addr);
    if (found == watched.end()) return;
    PageWatch& page = watch[size_t(found->second)];
    unsigned id_class = unsigned(snap.m.ar.id >> 7);
    if (snap.m.ar.addr == page.merged_line && id_class == kDataClass && !page.data_read_out)
      page.data_read_out = snap.cycle;
    if (snap.m.ar.addr == page.counter_line && id_class == kMetaClass && !page.counter_out)
      page.counter_out = snap.cycle;
  });
  auto read_hook = tb.dram.on_read;
  tb.dram.on_read = [&, read_hook](uint64_t addr, uint16_t id, uint8_t resp, bool poison) {
    auto found = watched.find(addr);
    if (watching && found != watched.end()) {
      PageWatch& page = watch[size_t(found->second)];
      if (addr == page.counter_line && unsigned(id >> 7) == kMetaClass && page.counter_out && !page.counter_answer)
        page.counter_answer = tb.cycle();
    }
    if (read_hook) read_hook(addr, id, resp, poison);
  };

  // back to back: every overflowing write, then per page a read and the partial writes
  std::vector<BurstPtr> partials;
  for (int k = 0; k < kPages; ++k) write_line(tb, uint16_t(0x10 + k), line_of_page(k, unsigned(k)), key);
  for (int k = 0; k < kPages; ++k) {
    tb.cache.read(uint16_t(0x20 + k), line_of_page(k, 0), 15, key);
    if (other_partials) {
      uint64_t own = line_of_page(k, kOtherFirstLine + unsigned(k) % 4);
      uint64_t strobes = cleared_strobes(tb);
      BurstPtr burst = write_line(tb, uint16_t(0x40 + k), own, other, strobes);
      plain[own] = merge_bytes(plain[own], burst->data[0], strobes);
      partials.push_back(burst);
    }
    uint64_t merged = line_of_page(k, kMergedLine);
    uint64_t strobes = cleared_strobes(tb);
    BurstPtr burst = write_line(tb, uint16_t(0x30 + k), merged, key, strobes);
    plain[merged] = merge_bytes(plain[merged], burst->data[0], strobes);
    partials.push_back(burst);
  }
  tb.drain();
  watching = false;
  tb.on_cycle.resize(hooks);
  tb.dram.on_read = read_hook;

  for (const BurstPtr& burst : partials)
    tb.check(burst->bresp == RESP_OKAY, "partial write of 0x%010llx by key ID %u answered B %u at cycle %llu",
             (unsigned long long)burst->addr, burst->keyid, burst->bresp, (unsigned long long)burst->b_cycle);
  uint32_t rekeys = read_rekeys(bench);
  tb.check(rekeys == kPages, "SME_STAT_REKEYS %u after %d overflows", rekeys, kPages);

  // the case needs a read half out before the page's counter line came back
  int reached = 0;
  for (int k = 0; k < kPages; ++k) {
    const PageWatch& page = watch[size_t(k)];
    tb.note("page %llu: line 55 read out at %llu, counter line out at %llu and back at %llu%s",
            (unsigned long long)pages[size_t(k)], (unsigned long long)page.data_read_out,
            (unsigned long long)page.counter_out, (unsigned long long)page.counter_answer,
            page.reached() ? ", read out first" : "");
    if (page.reached()) ++reached;
  }
  tb.check(reached > 0, "no partial write had its read out before its page's counter line came back");
  bench.score.check_log();

  // read back under the owners, and the merged lines against the test's own merge
  read_lines(tb, owners);
  std::vector<uint64_t> merged_lines;
  for (const BurstPtr& burst : partials) merged_lines.push_back(burst->addr);
  for (uint64_t line : merged_lines) {
    BurstPtr read = tb.cache.read(9, line, 0, owners[line]);
    tb.drain();
    tb.check(read->beats.size() == 1 && read->beats[0].resp == RESP_OKAY && read->beats[0].data == plain[line],
             "line 0x%010llx read back %s, expected the merge %s", (unsigned long long)line,
             read->beats.empty() ? "nothing" : hex_line(read->beats[0].data).c_str(), hex_line(plain[line]).c_str());
  }
  bench.score.check_log();

  // counter lines and MAC slots in DRAM against the model, after at most three sweeps
  for (int pass = 1;; ++pass) {
    sweep(bench, key);
    std::string mismatch;
    for (uint64_t page : pages) {
      mismatch = page_metadata_mismatch(bench, page);
      if (!mismatch.empty()) break;
    }
    if (mismatch.empty()) break;
    tb.check(pass < 3, "after %d metadata sweeps: %s", pass, mismatch.c_str());
  }

  // each merged line as stored opens with OpenSSL under major + 1
  for (uint64_t line : merged_lines) {
    uint64_t page_index = region.line_index(line) / 64;
    sme_ref::CounterLine counters =
        sme_ref::unpack_counter(tb.dram.peek(region.counter_line_addr(page_addr(page_index))));
    unsigned index = region.line_index(line) % 64;
    tb.check(counters.major == major_before[page_index] + 1, "page %llu stored under major %llu, expected %llu",
             (unsigned long long)page_index, (unsigned long long)counters.major,
             (unsigned long long)(major_before[page_index] + 1));
    sme_ref::MacSlot slot = sme_ref::get_mac_slot(tb.dram.peek(region.mac_line_addr(line)), region.mac_slot(line));
    uint8_t owner = owners[line];
    sme_ref::Iv iv = sme_ref::gcm_data_iv(region.line_index(line), counters.major, counters.minor[index]);
    sme_ref::Aad aad = sme_ref::gcm_data_aad(line, owner);
    Line cipher = tb.dram.peek(line), opened{};
    bool ok = sme_ref::gcm_decrypt(owner == key ? make_key(key_seed) : make_key(other_seed), iv, aad.data(),
                                   aad.size(), &cipher, slot.tag, &opened);
    tb.check(ok && slot.keyid == owner && opened == plain[line],
             "line 0x%010llx in DRAM at major %llu minor %u, slot key ID %u: %s", (unsigned long long)line,
             (unsigned long long)counters.major, counters.minor[index], slot.keyid,
             ok ? "opens to other data than the merge" : "tag refused by OpenSSL");
  }

  check_stats(bench);
  finish(bench);
}
