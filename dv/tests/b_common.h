// Shared helpers of the key, refusal, register and XTS tests
#pragma once

#include <vector>

#include "sme_ref.h"
#include "sme_tb.h"
#include "sme_tb_score.h"

namespace b_tests {

using sme_tb::BurstPtr;
using sme_tb::Line;
using sme_tb::Tb;

// Harness, model and scoreboard of one test
struct Bench {
  Tb& tb;
  sme_ref::Model model;
  sme_tb::Scoreboard score;

  explicit Bench(Tb& bench_tb) : tb(bench_tb), model(bench_tb.num_keys()), score(bench_tb, model) {}
};

inline sme_ref::Key make_key(uint64_t seed) {
  Line line = sme_ref::line_of(seed ^ 0x6B6579ull);
  sme_ref::Key key;
  for (unsigned k = 0; k < 32; k++) key[k] = line[k];
  return key;
}

// Two distinct halves per seed
inline void program(Bench& bench, unsigned keyid, uint8_t mode, uint64_t seed) {
  bench.score.program_key(static_cast<uint8_t>(keyid), mode, make_key(2 * seed), make_key(2 * seed + 1));
}

inline std::vector<Line> random_lines(Tb& tb, int count) {
  std::vector<Line> lines;
  for (int k = 0; k < count; k++) lines.push_back(tb.random_line());
  return lines;
}

// A partial strobe pattern: runs of set bytes, sometimes none at all
inline uint64_t partial_strobes(Tb& tb) {
  switch (tb.rand(0, 5)) {
    case 0:
      return 0;
    case 1:
      return ~0ull << tb.rand(1, 63);
    case 2:
      return ~0ull >> tb.rand(1, 63);
    case 3:
      return ~(1ull << tb.rand(0, 63));
    default: {
      uint64_t strobes = tb.rng()();
      return strobes == ~0ull ? strobes >> 1 : strobes;
    }
  }
}

inline BurstPtr write_lines(Tb& tb, uint16_t id, uint64_t addr, int beats, unsigned keyid,
                            uint8_t burst = sme_tb::BURST_INCR, const std::vector<uint64_t>& strobes = {}) {
  return tb.cache.write(id, addr, static_cast<uint8_t>(beats - 1), static_cast<uint8_t>(keyid),
                        random_lines(tb, beats), strobes, burst);
}

inline BurstPtr read_lines(Tb& tb, uint16_t id, uint64_t addr, int beats, unsigned keyid,
                           uint8_t burst = sme_tb::BURST_INCR) {
  return tb.cache.read(id, addr, static_cast<uint8_t>(beats - 1), static_cast<uint8_t>(keyid), burst);
}

// Region registers through the scoreboard, so the model sees the same state
inline void enable_region(Bench& bench, uint64_t prot_base, unsigned size_sel, uint64_t meta_base) {
  bench.score.write_reg(sme_tb::REG_PROT_BASE_LO, static_cast<uint32_t>(prot_base));
  bench.score.write_reg(sme_tb::REG_PROT_BASE_HI, static_cast<uint32_t>(prot_base >> 32));
  bench.score.write_reg(sme_tb::REG_PROT_SIZE, size_sel);
  bench.score.write_reg(sme_tb::REG_META_BASE_LO, static_cast<uint32_t>(meta_base));
  bench.score.write_reg(sme_tb::REG_META_BASE_HI, static_cast<uint32_t>(meta_base >> 32));
  sme_tb::ApbResult result = bench.score.write_reg(sme_tb::REG_REGION_CTRL, 1);
  bench.tb.check(!result.slverr, "region 0x%010llx size %u carve-out 0x%010llx refused",
                 static_cast<unsigned long long>(prot_base), size_sel, static_cast<unsigned long long>(meta_base));
}

// Random traffic settings that every test uses unless it measures something
inline void noisy_ports(Tb& tb, double level = 0.2) {
  tb.cache.ar_gap = level;
  tb.cache.aw_gap = level;
  tb.cache.w_gap = level;
  tb.cache.r_stall = level;
  tb.cache.b_stall = level;
  tb.dram.config.ar_stall = level / 2;
  tb.dram.config.aw_stall = level / 2;
  tb.dram.config.w_stall = level / 2;
}

// Pops the whole error log and compares it with the model's entries, in any order
inline void check_log(Bench& bench) {
  Tb& tb = bench.tb;
  std::vector<sme_ref::Registers::LogEntry> seen;

  // The specification gives no latency from a failure to its log entry, so we let the log settle
  tb.tick(100);
  uint32_t waiting = tb.apb_read(sme_tb::REG_LOG_STATUS).data & 0x1F;
  for (uint32_t n = 0; n < waiting; n++) {
    uint32_t addr_lo = tb.apb_read(sme_tb::REG_LOG_ADDR_LO).data;
    uint32_t addr_hi = tb.apb_read(sme_tb::REG_LOG_ADDR_HI).data;
    uint32_t info = tb.apb_read(sme_tb::REG_LOG_INFO).data;
    tb.check((info >> 31) != 0, "log entry %u of %u without VALID", n, waiting);
    sme_ref::Registers::LogEntry entry;
    entry.log_class = static_cast<sme_ref::LogClass>(info & 0xF);
    entry.keyid = (info >> 8) & 0x7F;
    entry.addr = (uint64_t(addr_hi & 0xFF) << 32) | addr_lo;
    seen.push_back(entry);
    tb.apb_write(sme_tb::REG_LOG_POP, 1);
  }
  std::string errors = bench.model.compare_log(seen);
  for (auto& entry : seen) bench.model.log_popped(entry);
  for (auto& entry : bench.model.log_expected()) bench.model.log_popped(entry);
  tb.check(errors.empty(), "error log: %s", errors.c_str());
}

// Final checks every test ends with: drained, every response seen, DRAM image and log
inline void finish(Bench& bench, uint64_t limit = 400000) {
  bench.score.finish(limit);
  check_log(bench);
  bench.tb.check(bench.score.beats_checked() + bench.score.bursts_checked() > 0, "no response was checked");
}

}  // namespace b_tests
