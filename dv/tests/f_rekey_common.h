// Shared setup of the re-encryption tests
#pragma once

#include <string>
#include <vector>

#include "d_gcm_common.h"

namespace f_tests {

using namespace sme_tb;
using namespace d_tests;

// First page of the metadata sweeps, far above the pages the tests use
constexpr uint64_t kSweepPage = 140000;
constexpr int kSweepPages = 1024;

// Integrity bench that settles the writes in flight at each re-encryption
struct RekeyBench : GcmBench {
  explicit RekeyBench(Tb& bench_tb) : GcmBench(bench_tb) { settle_rekey_writes(); }

  uint64_t sweep_page = kSweepPage;
};

using BuiltRekeyBench = Built<RekeyBench>;

inline BurstPtr write_line(Tb& tb, uint16_t id, uint64_t addr, uint8_t keyid, uint64_t strobes = kAllStrobes) {
  return tb.cache.write(id, addr, 0, keyid, random_lines(tb, 1), {strobes});
}

// Full-line writes to one line, a few in flight at a time
inline void hammer(Tb& tb, uint64_t line, uint8_t keyid, int writes, size_t in_flight = 6) {
  for (int n = 0; n < writes; ++n) {
    write_line(tb, uint16_t(1 + n % 4), line, keyid);
    while (tb.cache.pending() > in_flight) tb.tick();
  }
}

// Whole-line writes of a range of lines, eight to a burst
inline void fill_lines(Tb& tb, uint64_t first, int lines, uint8_t keyid, uint16_t id = 1) {
  for (int n = 0; n < lines; n += 8) {
    int beats = std::min(8, lines - n);
    tb.cache.write(id, first + uint64_t(n) * 64, uint8_t(beats - 1), keyid, random_lines(tb, beats));
  }
}

inline uint32_t read_rekeys(GcmBench& bench) {
  return bench.score.read_reg(uint16_t(sme_ref::reg::kStatRekeys)).data;
}

// Every statistics counter the model predicts, compared after a drain; the others only for PSLVERR
inline void check_stats(GcmBench& bench) {
  bench.tb.drain();
  std::vector<uint32_t> offsets;
  for (uint32_t addr = sme_ref::reg::kStatRdBypass; addr <= sme_ref::reg::kStatSlvErr; addr += 4)
    offsets.push_back(addr);
  for (unsigned log_class = 1; log_class <= 12; ++log_class)
    offsets.push_back(sme_ref::reg::stat_err(sme_ref::LogClass(log_class)));
  for (uint32_t addr : offsets) bench.score.read_reg(uint16_t(addr), !sme_ref::reg::stat_timing(addr));
}

// Reads each line on its own under the key ID given for it
inline void read_lines(Tb& tb, const std::map<uint64_t, uint8_t>& owners, uint16_t id = 9) {
  for (auto& [line, keyid] : owners) {
    tb.cache.read(id, line, 0, keyid);
    while (tb.cache.pending() > 16) tb.tick();
  }
  tb.drain();
}

// One full-line write to each of kSweepPages fresh pages, so the metadata of older pages is
// written back and dropped from the cache
inline void sweep(RekeyBench& bench, uint8_t keyid) {
  sweep_metadata(bench, keyid, bench.sweep_page, kSweepPages);
  bench.sweep_page += kSweepPages;
}

// The counter line of a page and the MAC slots of its lines as they stand in DRAM, against the model
inline std::string page_metadata_mismatch(GcmBench& bench, uint64_t page_index) {
  const sme_ref::RegionMap& region = bench.monitor.region();
  uint64_t page = page_addr(page_index);
  sme_ref::CounterLine stored = sme_ref::unpack_counter(bench.tb.dram.peek(region.counter_line_addr(page)));
  sme_ref::CounterLine expected = bench.model.gcm().counter_line(page_index);
  if (stored.major != expected.major || stored.reserved != 0)
    return strf("counter line 0x%010llx: major %llu reserved 0x%x, expected major %llu",
                (unsigned long long)region.counter_line_addr(page), (unsigned long long)stored.major, stored.reserved,
                (unsigned long long)expected.major);
  for (unsigned i = 0; i < 64; ++i) {
    uint64_t line = page + i * 64;
    if (stored.minor[i] != expected.minor[i])
      return strf("counter line of page 0x%010llx: line %u minor %u, expected %u", (unsigned long long)page, i,
                  stored.minor[i], expected.minor[i]);
    sme_ref::MacSlot slot = sme_ref::get_mac_slot(bench.tb.dram.peek(region.mac_line_addr(line)), region.mac_slot(line));
    sme_ref::MacSlot want = bench.model.gcm().slot(line);

    // a slot value the model allows beside its own, as after a failed re-encryption write
    const std::vector<sme_ref::MacSlot>& history = bench.model.gcm().slot_history(line);
    bool allowed = !history.empty() && slot.tag == history.back().tag && slot.keyid == history.back().keyid &&
                   !slot.reserved;
    if ((slot.tag != want.tag || slot.keyid != want.keyid || slot.reserved) && !allowed) {
      unsigned wrong = 0;
      for (unsigned k = 0; k < 8; ++k) {
        uint64_t other = region.mac_data_line(region.mac_line_addr(line), k);
        sme_ref::MacSlot seen = sme_ref::get_mac_slot(bench.tb.dram.peek(region.mac_line_addr(line)), k);
        sme_ref::MacSlot model_slot = bench.model.gcm().slot(other);
        if (seen.tag != model_slot.tag || seen.keyid != model_slot.keyid || seen.reserved) ++wrong;
      }
      return strf("MAC slot of line 0x%010llx: tag 0x%014llx key ID %u reserved %d, expected tag 0x%014llx key ID %u "
                  "(%u of 8 slots of MAC line 0x%010llx differ, its last DRAM write at cycle %llu)",
                  (unsigned long long)line, (unsigned long long)slot.tag, slot.keyid, slot.reserved,
                  (unsigned long long)want.tag, want.keyid, wrong,
                  (unsigned long long)region.mac_line_addr(line),
                  (unsigned long long)bench.tb.dram.last_write(region.mac_line_addr(line)));
    }
  }
  return "";
}

// Sweeps until the page's counter line and MAC slots are back in DRAM, three sweeps at most
inline void check_page_metadata(RekeyBench& bench, uint8_t keyid, uint64_t page_index) {
  for (int round = 1;; ++round) {
    sweep(bench, keyid);
    std::string mismatch = page_metadata_mismatch(bench, page_index);
    if (mismatch.empty()) return;
    bench.tb.check(round < 3, "page %llu after %d metadata sweeps: %s", (unsigned long long)page_index, round,
                   mismatch.c_str());
  }
}

// Overflows a page whose MAC line of lines 16 to 23 is out of the cache and comes back to the
// re-encryption's fetch with poison or an error response, then reads the page's first 24 lines
// back and checks that a line under that MAC line was rewritten with a zero tag under key ID 0
inline void rekey_mac_fault(RekeyBench& bench, uint8_t keyid, uint64_t page_index, bool poison, bool error) {
  Tb& tb = bench.tb;
  const sme_ref::RegionMap& region = bench.monitor.region();
  uint64_t page = page_addr(page_index);
  uint64_t hammered = page + 3 * 64;
  fill_lines(tb, page, 24, keyid);
  hammer(tb, hammered, keyid, 62);
  tb.drain();
  uint64_t mac_line = region.mac_line_addr(page + 16 * 64);
  sweep(bench, keyid);

  // the 64th write of the hammered line overflows its minor
  uint64_t start = tb.cycle();
  if (poison) tb.dram.poison_next_read(mac_line);
  if (error) tb.dram.error_next_read(mac_line);
  bench.model.expect_rekey_mac_fault(mac_line, poison, error);
  write_line(tb, 1, hammered, keyid);
  tb.drain();
  tb.check(tb.dram.last_read(mac_line) > start, "stimulus: MAC line 0x%010llx was not fetched by the re-encryption",
           (unsigned long long)mac_line);
  uint32_t rekeys = read_rekeys(bench);
  tb.check(rekeys == 1, "SME_STAT_REKEYS %u after the overflow, expected 1", rekeys);
  bench.score.check_log();

  std::map<uint64_t, uint8_t> lines;
  for (unsigned i = 0; i < 24; ++i) lines[page + i * 64] = keyid;
  read_lines(tb, lines);
  bench.score.check_log();
  check_page_metadata(bench, keyid, page_index);
  sme_ref::MacSlot stored = sme_ref::get_mac_slot(tb.dram.peek(mac_line), region.mac_slot(page + 17 * 64));
  tb.check(stored.tag == 0 && stored.keyid == 0, "slot of a line under the failed MAC line: tag 0x%014llx key ID %u",
           (unsigned long long)stored.tag, stored.keyid);
}

inline void lockdown_enable(GcmBench& bench, bool enable) {
  bench.score.write_reg(REG_CTRL, enable ? 2u : 0u);
}

}  // namespace f_tests
