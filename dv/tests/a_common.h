// Stimulus helpers shared by the a_ tests
#pragma once

#include <algorithm>

#include "sme_ref.h"
#include "sme_tb.h"
#include "sme_tb_score.h"

namespace a_tests {

using namespace sme_tb;

inline sme_ref::Key random_key(Tb& tb) {
  sme_ref::Key key;
  for (auto& byte : key) byte = uint8_t(tb.rng()());
  return key;
}

// Random strobes with a few shapes: all, none, one byte, a run, scattered
inline uint64_t random_strobes(Tb& tb) {
  switch (tb.rand(0, 4)) {
    case 0:
      return kAllStrobes;
    case 1:
      return 0;
    case 2:
      return 1ull << tb.rand(0, 63);
    case 3: {
      int lo = int(tb.rand(0, 63));
      int hi = int(tb.rand(lo, 63));
      uint64_t mask = hi == 63 ? ~0ull : (1ull << (hi + 1)) - 1;
      return mask & ~((1ull << lo) - 1);
    }
    default:
      return tb.rng()();
  }
}

// Random legal bursts inside a window of 4 KiB pages
struct Traffic {
  explicit Traffic(Tb& tb_in) : tb(tb_in) {}

  Tb& tb;
  std::vector<uint8_t> keyids{1};
  uint64_t base = 0x100000;
  int pages = 4;
  int max_len = 63;
  double wrap_share = 0.2;
  double unaligned_share = 0.2;
  double partial_share = 0.2;
  double write_share = 1.0 / 3;
  int ids = 8;
  uint16_t id_base = 0;

  BurstPtr make(bool write) {
    auto b = std::make_shared<Burst>();
    b->write = write;
    b->id = uint16_t(id_base + tb.rand(0, ids - 1));
    b->keyid = keyids[tb.rand(0, keyids.size() - 1)];
    uint64_t page = base + tb.rand(0, pages - 1) * 4096;
    if (tb.chance(wrap_share)) {
      static const uint8_t lens[] = {1, 3, 7, 15};
      b->burst = BURST_WRAP;
      b->len = lens[tb.rand(0, 3)];
      b->addr = page + tb.rand(0, 63) * 64;
    } else {
      b->burst = BURST_INCR;
      b->len = uint8_t(tb.rand(0, max_len));
      uint64_t first = tb.rand(0, 63 - b->len);
      b->addr = page + first * 64;
      if (tb.chance(unaligned_share)) b->addr += tb.rand(1, 63);
    }
    if (write) {
      int beats = b->beat_count();
      for (int k = 0; k < beats; ++k) {
        b->data.push_back(tb.random_line());
        b->strb.push_back(tb.chance(partial_share) ? random_strobes(tb) : kAllStrobes);
      }
      // Lanes below an unaligned start carry no data
      if (b->addr & 63) b->strb[0] &= ~0ull << (b->addr & 63);
    }
    return b;
  }

  BurstPtr issue() { return tb.cache.push(make(tb.chance(write_share))); }

  // Keeps up to max_out bursts queued or running until count have been issued
  void run(int count, size_t max_out = 16) {
    int issued = 0;
    while (issued < count) {
      while (issued < count && tb.cache.pending() < max_out) {
        issue();
        ++issued;
      }
      tb.tick();
    }
  }
};

// Region registers, then ENABLE; returns the PSLVERR of the ENABLE write
inline bool setup_region(Scoreboard& score, uint64_t prot_base, unsigned size_sel,
                         uint64_t meta_base) {
  score.write_reg(REG_PROT_BASE_LO, uint32_t(prot_base & 0xC0000000u));
  score.write_reg(REG_PROT_BASE_HI, uint32_t(prot_base >> 32) & 0xFF);
  score.write_reg(REG_PROT_SIZE, size_sel);
  score.write_reg(REG_META_BASE_LO, uint32_t(meta_base & 0xF0000000u));
  score.write_reg(REG_META_BASE_HI, uint32_t(meta_base >> 32) & 0xFF);
  return score.write_reg(REG_REGION_CTRL, 1).slverr;
}

inline std::vector<Line> random_lines(Tb& tb, int count) {
  std::vector<Line> lines;
  for (int k = 0; k < count; ++k) lines.push_back(tb.random_line());
  return lines;
}

// Backpressure and valid gaps on every channel, and a reordering controller
inline void noisy_ports(Tb& tb, double level = 0.3) {
  tb.cache.ar_gap = level;
  tb.cache.aw_gap = level;
  tb.cache.w_gap = level;
  tb.cache.r_stall = level;
  tb.cache.b_stall = level;
  tb.cache.w_early = true;
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 100;
  tb.dram.config.reorder = true;
  tb.dram.config.ar_stall = level / 2;
  tb.dram.config.aw_stall = level / 2;
  tb.dram.config.w_stall = level / 2;
}

}  // namespace a_tests
