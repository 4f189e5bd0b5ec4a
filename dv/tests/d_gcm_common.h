// Shared setup of the integrity-mode tests: one 1 GiB region, built once per simulation
#pragma once

#include <map>
#include <set>
#include <vector>

#include "sme_ref.h"
#include "sme_tb.h"
#include "sme_tb_gcm.h"
#include "sme_tb_score.h"

namespace d_tests {

using namespace sme_tb;

constexpr uint64_t kProtBase = 0x100000000ull;  // 1 GiB at 4 GiB
constexpr uint64_t kMetaBase = 0x140000000ull;
constexpr unsigned kSizeSel = 0;
constexpr uint64_t kPlainBase = 0x1000000ull;  // bypass and XTS lines, below the region
constexpr uint64_t kPageBytes = 4096;
constexpr uint8_t kInUse = uint8_t(sme_ref::KeyStatus::InUse);

inline uint64_t page_addr(uint64_t page) { return kProtBase + page * kPageBytes; }

// Harness, model, scoreboard and integrity monitor of one test
struct GcmBench {
  Tb& tb;
  sme_ref::Model model;
  Scoreboard score;
  GcmMonitor monitor;

  explicit GcmBench(Tb& bench_tb)
      : tb(bench_tb), model(bench_tb.num_keys()), score(bench_tb, model), monitor(bench_tb, model, score) {}

  // Lets the model learn from each DRAM write of a data line which side of a re-encryption the
  // writes in flight fell on, before the monitor checks that write. Tests with writes to a page
  // while it overflows need this, because the page hold may take them either way.
  void settle_rekey_writes() {
    auto monitor_hook = tb.dram.on_write;
    tb.dram.on_write = [this, monitor_hook](uint64_t addr, uint16_t id, const Line& data, uint64_t strb, bool poison,
                                            uint8_t resp) {
      if (model.gcm().region().in_region(addr) && !model.settle_data_write(line_of(addr), data))
        if (model.floating(line_of(addr)))
          tb.note("DRAM write of 0x%010llx matches no side of its re-encryption: %s", (unsigned long long)addr,
                  model.explain_float_write(line_of(addr), data).c_str());
      if (monitor_hook) monitor_hook(addr, id, data, strb, poison, resp);
    };
  }
};

inline sme_ref::Key make_key(uint64_t seed) {
  Line line = sme_ref::line_of(seed ^ 0x67636DULL);
  sme_ref::Key key;
  for (unsigned k = 0; k < 32; k++) key[k] = line[k];
  return key;
}

inline uint8_t expect_key_status(GcmBench& bench, uint8_t cmd, unsigned keyid, uint8_t mode,
                                 const sme_ref::Key& key, uint8_t expected, const char* step) {
  uint8_t status = bench.tb.key_cmd(cmd, uint8_t(keyid), mode, key);
  bench.tb.check(status == expected, "%s: command %u key ID %u answered %s, expected %s", step, cmd, keyid,
                 sme_ref::name(sme_ref::KeyStatus(status)), sme_ref::name(sme_ref::KeyStatus(expected)));
  return status;
}

// Region registers without ENABLE
inline void program_region(GcmBench& bench) {
  bench.score.write_reg(REG_PROT_BASE_LO, uint32_t(kProtBase & 0xC0000000u));
  bench.score.write_reg(REG_PROT_BASE_HI, uint32_t(kProtBase >> 32) & 0xFF);
  bench.score.write_reg(REG_PROT_SIZE, kSizeSel);
  bench.score.write_reg(REG_META_BASE_LO, uint32_t(kMetaBase & 0xF0000000u));
  bench.score.write_reg(REG_META_BASE_HI, uint32_t(kMetaBase >> 32) & 0xFF);
}

inline void commit_internal(GcmBench& bench, uint64_t seed) {
  expect_key_status(bench, KCMD_LOAD_DATA, 0, 0, make_key(seed), KSTAT_OK, "LOAD_DATA of the internal key");
  expect_key_status(bench, KCMD_COMMIT_INTERNAL, 0, 0, {}, KSTAT_OK, "COMMIT_INTERNAL");
}

inline void commit_gcm(GcmBench& bench, unsigned keyid, uint64_t seed) {
  expect_key_status(bench, KCMD_LOAD_DATA, 0, 0, make_key(seed), KSTAT_OK, "LOAD_DATA");
  expect_key_status(bench, KCMD_COMMIT, keyid, MODE_GCM, {}, KSTAT_OK, "COMMIT to GCM");
}

// Region, internal key and the build, as every test but the build test starts
inline void build_region(GcmBench& bench, uint64_t seed) {
  program_region(bench);
  commit_internal(bench, 1000 + seed);
  bench.monitor.build(3);
}

// A bench with the region built, the start that tests of one seed share. start_cycle is the
// cycle before the build, from which each test sets its own watchdog.
template <class BenchType>
struct Built : BenchType {
  uint64_t start_cycle;

  explicit Built(Tb& bench_tb) : BenchType(bench_tb), start_cycle(bench_tb.cycle()) {
    bench_tb.set_watchdog(start_cycle + 3000000);
    build_region(*this, bench_tb.seed());
  }
};

using BuiltGcmBench = Built<GcmBench>;

inline std::vector<Line> random_lines(Tb& tb, int count) {
  std::vector<Line> lines;
  for (int k = 0; k < count; k++) lines.push_back(tb.random_line());
  return lines;
}

inline uint64_t partial_strobes(Tb& tb) {
  switch (tb.rand(0, 4)) {
    case 0:
      return 0;
    case 1:
      return ~0ull << tb.rand(1, 63);
    case 2:
      return ~0ull >> tb.rand(1, 63);
    case 3:
      return 1ull << tb.rand(0, 63);
    default: {
      uint64_t strobes = tb.rng()();
      return strobes == ~0ull ? strobes >> 1 : strobes;
    }
  }
}

// Random legal bursts, each key ID on pages of its own
struct GcmTraffic {
  explicit GcmTraffic(Tb& tb_in) : tb(tb_in) {}

  Tb& tb;
  std::vector<uint8_t> keyids;
  std::map<uint8_t, std::vector<uint64_t>> pages;  // page indexes per key ID
  double write_share = 0.5;
  double wrap_share = 0.25;
  double unaligned_share = 0.1;
  double partial_share = 0.25;
  int max_len = 31;
  int ids = 8;
  std::map<uint64_t, uint8_t> written;  // line and its last writer

  BurstPtr make(bool write) {
    auto b = std::make_shared<Burst>();
    b->write = write;
    b->id = uint16_t(tb.rand(0, ids - 1));
    b->keyid = keyids[tb.rand(0, keyids.size() - 1)];
    const std::vector<uint64_t>& own = pages[b->keyid];
    uint64_t page = page_addr(own[tb.rand(0, own.size() - 1)]);
    if (tb.chance(wrap_share)) {
      static const uint8_t lens[] = {1, 3, 7, 15};
      b->burst = BURST_WRAP;
      b->len = lens[tb.rand(0, 3)];
      b->addr = page + tb.rand(0, 63) * 64;
    } else {
      b->burst = BURST_INCR;
      b->len = uint8_t(tb.rand(0, max_len));
      b->addr = page + tb.rand(0, 63 - b->len) * 64;
      if (tb.chance(unaligned_share)) b->addr += tb.rand(1, 63);
    }
    if (write) {
      for (int k = 0; k < b->beat_count(); ++k) {
        b->data.push_back(tb.random_line());
        b->strb.push_back(tb.chance(partial_share) ? partial_strobes(tb) : kAllStrobes);
      }
      if (b->addr & 63) b->strb[0] &= ~0ull << (b->addr & 63);
      for (uint64_t line : b->line_addrs()) written[line] = b->keyid;
    }
    return b;
  }

  void run(int count, size_t max_out = 16) {
    int issued = 0;
    while (issued < count) {
      while (issued < count && tb.cache.pending() < max_out) {
        tb.cache.push(make(tb.chance(write_share)));
        ++issued;
      }
      tb.tick();
    }
  }
};

// One full-line write to each of count pages from first_page on, so every counter line and MAC
// line it touches is new and older metadata is pushed out of the cache. The line offset walks
// all 64 lines of a page, because a MAC line's cache set is its line number's low bits and one
// offset per page would reach only one bank M set in eight.
inline void sweep_metadata(GcmBench& bench, uint8_t keyid, uint64_t first_page, int count) {
  Tb& tb = bench.tb;
  for (int n = 0; n < count; ++n) {
    while (tb.cache.pending() >= 32) tb.tick();
    tb.cache.write(uint16_t(n % 16), page_addr(first_page + uint64_t(n)) + uint64_t(n % 64) * 64, 0, keyid,
                   {tb.random_line()});
  }
  tb.drain();
}

// Reads back every line of a set, one line per burst, under the key ID given for it
inline void read_back(GcmBench& bench, const std::map<uint64_t, uint8_t>& lines) {
  Tb& tb = bench.tb;
  int n = 0;
  for (auto& [line, keyid] : lines) {
    while (tb.cache.pending() >= 32) tb.tick();
    tb.cache.read(uint16_t(n++ % 16), line, 0, keyid);
  }
  tb.drain();
}

// Final checks: drained, every response seen, DRAM image, error log, owed GCM writes
inline void finish(GcmBench& bench, uint64_t limit = 400000) {
  bench.score.finish(limit);
  bench.score.check_log();
  bench.monitor.finish();
  bench.tb.check(bench.score.beats_checked() + bench.score.bursts_checked() > 0, "no response was checked");
}

inline void noisy_ports(Tb& tb, double level = 0.2) {
  tb.cache.ar_gap = level;
  tb.cache.aw_gap = level;
  tb.cache.w_gap = level;
  tb.cache.r_stall = level;
  tb.cache.b_stall = level;
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 100;
  tb.dram.config.reorder = true;
  tb.dram.config.ar_stall = level / 2;
  tb.dram.config.aw_stall = level / 2;
  tb.dram.config.w_stall = level / 2;
}

}  // namespace d_tests
