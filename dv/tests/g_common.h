// Shared setup of the g_ tests: region build, keys, mixed traffic and the statistics compare
#pragma once

#include <map>
#include <string>
#include <vector>

#include "d_gcm_common.h"
#include "sme_ref.h"
#include "sme_tb.h"
#include "sme_tb_gcm.h"
#include "sme_tb_score.h"

namespace g_tests {

using namespace sme_tb;

constexpr uint64_t kPlainBase = 0x1000000;  // bypass and XTS pages, below every region
constexpr uint64_t kPageBytes = 4096;
constexpr uint8_t kBypassKey = 1;
constexpr uint8_t kXtsKey = 2;
constexpr uint8_t kGcmKey = 5;

using d_tests::noisy_ports;
using d_tests::random_lines;

// Integrity bench with the statistics disagreements held back
struct Bench : d_tests::GcmBench {
  // Statistics disagreements wait for the end of the test, so that a counter fault does not hide
  // the checks that come after it
  std::vector<std::string> stat_errors;

  using GcmBench::GcmBench;
};

inline sme_ref::Key make_key(uint64_t seed) {
  Line line = sme_ref::line_of(seed ^ 0x6E6F6973ull);
  sme_ref::Key key;
  for (unsigned k = 0; k < 32; k++) key[k] = line[k];
  return key;
}

inline void expect_status(Tb& tb, uint8_t status, uint8_t expected, const char* step) {
  tb.check(status == expected, "%s answered %s, expected %s", step, sme_ref::name(sme_ref::KeyStatus(status)),
           sme_ref::name(sme_ref::KeyStatus(expected)));
}

inline void program_plain_keys(Bench& bench, uint64_t seed) {
  bench.score.program_key(kBypassKey, MODE_BYPASS, make_key(2 * seed));
  bench.score.program_key(kXtsKey, MODE_XTS, make_key(2 * seed), make_key(2 * seed + 1));
}

// A region of 1 GiB << size_sel is placed at its own size, and its carve-out at twice that
struct Region {
  unsigned size_sel = 0;
  uint64_t size() const { return uint64_t(1) << (30 + size_sel); }
  uint64_t base() const { return size(); }
  uint64_t meta() const { return 2 * size(); }
  uint64_t page(uint64_t index) const { return base() + index * kPageBytes; }
  uint64_t pages() const { return size() / kPageBytes; }
};

// Region registers, internal key, build and one GCM key ID, each step checked by the model
inline void build_region(Bench& bench, const Region& region, uint64_t seed, uint64_t limit = 3000000) {
  Tb& tb = bench.tb;
  bench.score.write_reg(REG_PROT_BASE_LO, uint32_t(region.base() & 0xC0000000u));
  bench.score.write_reg(REG_PROT_BASE_HI, uint32_t(region.base() >> 32) & 0xFF);
  bench.score.write_reg(REG_PROT_SIZE, region.size_sel);
  bench.score.write_reg(REG_META_BASE_LO, uint32_t(region.meta() & 0xF0000000u));
  bench.score.write_reg(REG_META_BASE_HI, uint32_t(region.meta() >> 32) & 0xFF);
  expect_status(tb, tb.key_cmd(KCMD_LOAD_DATA, 0, 0, make_key(1000 + seed)), KSTAT_OK, "LOAD_DATA of the internal key");
  expect_status(tb, tb.key_cmd(KCMD_COMMIT_INTERNAL), KSTAT_OK, "COMMIT_INTERNAL");
  uint64_t start = tb.cycle();
  bench.monitor.start_build(3);
  bench.monitor.wait_built(limit);
  tb.note("%llu GiB region built in %llu cycles", static_cast<unsigned long long>(region.size() >> 30),
          static_cast<unsigned long long>(tb.cycle() - start));
}

inline void commit_gcm(Bench& bench, uint8_t keyid, uint64_t seed) {
  Tb& tb = bench.tb;
  expect_status(tb, tb.key_cmd(KCMD_LOAD_DATA, 0, 0, make_key(seed)), KSTAT_OK, "LOAD_DATA of a GCM key");
  expect_status(tb, tb.key_cmd(KCMD_COMMIT, keyid, MODE_GCM), KSTAT_OK, "COMMIT to GCM");
}

inline uint64_t partial_strobes(Tb& tb) {
  switch (tb.rand(0, 3)) {
    case 0:
      return 0;
    case 1:
      return ~0ull << tb.rand(1, 63);
    case 2:
      return 1ull << tb.rand(0, 63);
    default: {
      uint64_t strobes = tb.rng()();
      return strobes == ~0ull ? strobes >> 1 : strobes;
    }
  }
}

// Legal bursts of one key ID on a set of pages: INCR and WRAP, unaligned starts, partial strobes
struct Traffic {
  Tb& tb;
  std::vector<uint8_t> keyids;
  std::map<uint8_t, std::vector<uint64_t>> pages;  // page addresses per key ID
  double write_share = 0.5;
  double wrap_share = 0.2;
  double unaligned_share = 0.1;
  double partial_share = 0.2;
  int max_len = 15;
  uint16_t id_base = 0;
  int ids = 8;

  explicit Traffic(Tb& traffic_tb) : tb(traffic_tb) {}

  BurstPtr make(bool write) {
    auto burst = std::make_shared<Burst>();
    burst->write = write;
    burst->id = uint16_t(id_base + tb.rand(0, ids - 1));
    burst->keyid = keyids[tb.rand(0, keyids.size() - 1)];
    const std::vector<uint64_t>& own = pages[burst->keyid];
    uint64_t page = own[tb.rand(0, own.size() - 1)];
    if (tb.chance(wrap_share)) {
      static const uint8_t lengths[] = {1, 3, 7, 15};
      burst->burst = BURST_WRAP;
      burst->len = lengths[tb.rand(0, 3)];
      burst->addr = page + tb.rand(0, 63) * 64;
    } else {
      burst->len = uint8_t(tb.rand(0, max_len));
      burst->addr = page + tb.rand(0, 63 - burst->len) * 64;
      if (tb.chance(unaligned_share)) burst->addr += tb.rand(1, 63);
    }
    if (write) {
      for (int beat = 0; beat < burst->beat_count(); beat++) {
        burst->data.push_back(tb.random_line());
        burst->strb.push_back(tb.chance(partial_share) ? partial_strobes(tb) : kAllStrobes);
      }
      if (burst->addr & 63) burst->strb[0] &= ~0ull << (burst->addr & 63);
    }
    return burst;
  }

  BurstPtr issue() { return tb.cache.push(make(tb.chance(write_share))); }
};

// What a test knows about the timing-dependent counters
struct MetaActivity {
  bool walks = false;      // a counter line had to be fetched since the last clear
  bool evictions = false;  // dirty metadata was forced out since the last clear
};

// Region build and GCM key of the statistics tests. Counter lines are fetched from the first
// lookup on, so walks are expected.
inline MetaActivity start_gcm_region(Bench& bench, const Region& region) {
  Tb& tb = bench.tb;
  tb.set_watchdog(tb.cycle() + 3000000);
  build_region(bench, region, tb.seed());
  commit_gcm(bench, kGcmKey, 500 + tb.seed());
  MetaActivity activity;
  activity.walks = true;
  return activity;
}

// Reads every statistics counter straight from the engine and compares it with the model. The
// exact counters must match. META_HIT plus META_MISS must equal the model's lookups, and WALKS and
// EVICTIONS are checked for plausibility only.
inline void check_stats(Bench& bench, const MetaActivity& activity, const char* when) {
  Tb& tb = bench.tb;
  struct Counter {
    const char* name;
    uint32_t addr;
  };
  static const Counter counters[] = {
      {"RD_BYPASS", 0x080}, {"WR_BYPASS", 0x084}, {"RD_XTS", 0x088},      {"WR_XTS", 0x08C},  {"RD_GCM", 0x090},
      {"WR_GCM", 0x094},    {"META_HIT", 0x098},  {"META_MISS", 0x09C},   {"WALKS", 0x0A0},   {"EVICTIONS", 0x0A4},
      {"REKEYS", 0x0A8},    {"POISON", 0x0AC},    {"SLVERR", 0x0B0},      {"ERR_1", 0x0C4},   {"ERR_2", 0x0C8},
      {"ERR_3", 0x0CC},     {"ERR_4", 0x0D0},     {"ERR_5", 0x0D4},       {"ERR_6", 0x0D8},   {"ERR_7", 0x0DC},
      {"ERR_8", 0x0E0},     {"ERR_9", 0x0E4},     {"ERR_10", 0x0E8},      {"ERR_11", 0x0EC},
      {"ERR_12", 0x0F0}};

  std::map<uint32_t, uint32_t> seen;
  std::string errors;
  std::string listing;
  for (const Counter& counter : counters) {
    ApbResult result = tb.apb_read(uint16_t(counter.addr));
    seen[counter.addr] = result.data;
    sme_ref::Registers::Access expected = bench.model.apb_read(counter.addr);
    listing += strf("\n  SME_STAT_%-10s %10u", counter.name, result.data);
    if (expected.exact) listing += strf(", expected %u", expected.rdata);
    if (result.slverr) errors += strf("; SME_STAT_%s read got PSLVERR", counter.name);
    else if (expected.exact && result.data != expected.rdata)
      errors += strf("; SME_STAT_%s reads %u, expected %u", counter.name, result.data, expected.rdata);
  }

  const sme_ref::Stats& stats = bench.model.stats();
  uint64_t lookups = uint64_t(seen[0x098]) + seen[0x09C];
  listing += strf("\n  metadata lookups %llu, expected %u", static_cast<unsigned long long>(lookups),
                  stats.meta_lookups());
  if (lookups != stats.meta_lookups())
    errors += strf("; META_HIT + META_MISS = %llu, expected %u lookups", static_cast<unsigned long long>(lookups),
                   stats.meta_lookups());
  if (seen[0x0A0] > seen[0x09C])
    errors += strf("; %u walks started on %u metadata misses", seen[0x0A0], seen[0x09C]);
  if (activity.walks && seen[0x0A0] == 0) errors += "; WALKS is 0 although counter lines had to be fetched";
  if (activity.walks && seen[0x09C] == 0) errors += "; META_MISS is 0 although counter lines had to be fetched";
  if (activity.evictions && seen[0x0A4] == 0) errors += "; EVICTIONS is 0 after forced evictions";
  if (!stats.gcm_seen() && (seen[0x0A0] || seen[0x0A4]))
    errors += "; WALKS or EVICTIONS moved without a GCM line";

  tb.note("statistics %s:%s", when, listing.c_str());
  tb.count_check();
  if (!errors.empty()) bench.stat_errors.push_back(strf("statistics %s%s", when, errors.c_str()));
}

inline void report_stats(Bench& bench) {
  std::string text;
  for (const std::string& error : bench.stat_errors) text += "\n  " + error;
  bench.tb.check(bench.stat_errors.empty(), "%zu statistics checks failed:%s", bench.stat_errors.size(), text.c_str());
}

// Clears the statistics through SME_STAT_CTRL while the engine is idle
inline void clear_stats(Bench& bench) {
  bench.tb.drain();
  ApbResult result = bench.tb.apb_write(0x070, 1);
  bench.model.apb_write(0x070, 1);
  bench.tb.count_check();
  if (result.slverr) bench.stat_errors.push_back("write of 1 to SME_STAT_CTRL got PSLVERR");
}

}  // namespace g_tests
