// Statistics counters, with expected counts taken from the stimulus
#include <array>

#include "b_common.h"

using namespace sme_tb;
using namespace b_tests;

namespace {

constexpr uint16_t kStatCtrl = 0x070;
constexpr int kEvents = 13;
constexpr int kClasses = 12;

enum Counter { RD_BYPASS, WR_BYPASS, RD_XTS, WR_XTS, RD_GCM, WR_GCM, META_HIT, META_MISS, WALKS,
               EVICTIONS, REKEYS, POISON, SLVERR };

uint16_t event_reg(int counter) { return static_cast<uint16_t>(0x080 + 4 * counter); }
uint16_t class_reg(int log_class) { return static_cast<uint16_t>(0x0C0 + 4 * log_class); }

struct Expected {
  std::array<uint32_t, kEvents> events{};
  std::array<uint32_t, kClasses + 1> classes{};
};

void check_stats(Tb& tb, const Expected& expected, const char* when) {
  for (int counter = 0; counter < kEvents; counter++) {
    ApbResult result = tb.apb_read(event_reg(counter));
    tb.check(!result.slverr && result.data == expected.events[counter],
             "%s: 0x%03x reads %u (PSLVERR %d), expected %u", when, event_reg(counter), result.data,
             result.slverr, expected.events[counter]);
  }
  for (int log_class = 1; log_class <= kClasses; log_class++) {
    ApbResult result = tb.apb_read(class_reg(log_class));
    tb.check(!result.slverr && result.data == expected.classes[log_class],
             "%s: 0x%03x reads %u (PSLVERR %d), expected %u", when, class_reg(log_class),
             result.data, result.slverr, expected.classes[log_class]);
  }
}

// Key IDs 1 (bypass) and 2 (XTS) own four clean pages each and two pages whose reads fail at
// the controller. Key ID 9 is never programmed, so its bursts are refused.
struct Traffic {
  Tb& tb;
  Bench& bench;
  Expected expected;

  static constexpr uint64_t kBase = 0x0040000000ull;
  static constexpr unsigned kRefusedKey = 9;

  Traffic(Tb& traffic_tb, Bench& traffic_bench) : tb(traffic_tb), bench(traffic_bench) {}

  static uint64_t page(unsigned keyid, int index) {
    return kBase + uint64_t(keyid) * 0x100000 + uint64_t(index) * 0x1000;
  }
  static uint64_t fault_page(unsigned keyid, int index) { return page(keyid, 8 + index); }

  // Every other line of a fault page is poisoned, the rest return an error response
  void arm_faults() {
    for (unsigned keyid : {1u, 2u})
      for (int index = 0; index < 2; index++)
        for (int line = 0; line < 64; line++) {
          uint64_t addr = fault_page(keyid, index) + uint64_t(line) * 64;
          bench.score.preload(addr, tb.random_line());
          bench.score.set_read_fault(addr, line % 2 ? sme_ref::ReadFault::Error
                                                    : sme_ref::ReadFault::Poison);
        }
  }

  void burst() {
    unsigned keyid = tb.chance(0.15) ? kRefusedKey : (tb.chance(0.5) ? 1u : 2u);
    bool write = tb.chance(0.45);
    bool faulty = !write && keyid != kRefusedKey && tb.chance(0.2);
    int beats = static_cast<int>(tb.rand(1, 16));
    int first = static_cast<int>(tb.rand(0, 64 - beats));
    uint64_t base = faulty ? fault_page(keyid, static_cast<int>(tb.rand(0, 1)))
                           : page(keyid, static_cast<int>(tb.rand(0, 3)));
    uint64_t addr = base + uint64_t(first) * 64;
    uint16_t id = static_cast<uint16_t>(tb.rand(0, 7));
    int mode_row = keyid == 1 ? RD_BYPASS : RD_XTS;

    if (write) {
      std::vector<uint64_t> strobes;
      for (int beat = 0; beat < beats; beat++)
        strobes.push_back(tb.chance(0.2) ? partial_strobes(tb) : ~0ull);
      write_lines(tb, id, addr, beats, keyid, BURST_INCR, strobes);
      if (keyid == kRefusedKey) {
        expected.events[SLVERR] += 1;
      } else {
        expected.events[mode_row + 1] += static_cast<uint32_t>(beats);
      }
      return;
    }

    read_lines(tb, id, addr, beats, keyid);
    if (keyid == kRefusedKey) {
      expected.events[SLVERR] += static_cast<uint32_t>(beats);
      return;
    }
    expected.events[mode_row] += static_cast<uint32_t>(beats);
    if (faulty) {
      for (int line = first; line < first + beats; line++) {
        expected.events[POISON] += 1;
        expected.events[SLVERR] += 1;
        expected.classes[line % 2 ? LOG_DRAM_RDERR : LOG_DATA_POISON] += 1;
      }
    }
  }

  void run(int bursts) {
    for (int n = 0; n < bursts; n++) burst();
    bench.score.finish();
  }
};

}  // namespace

// Line, response and failure counts under mixed bypass, XTS and refused traffic, then the clear
SME_TEST(s_stat_counts, 1, 2) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 1500000);
  tb.cache.r_stall = 0.2;
  tb.cache.b_stall = 0.2;

  Expected zero;
  check_stats(tb, zero, "after reset");

  program(bench, 1, MODE_BYPASS, 1);
  program(bench, 2, MODE_XTS, 2);

  Traffic traffic(tb, bench);
  traffic.arm_faults();
  traffic.run(300);
  check_stats(tb, traffic.expected, "after traffic");

  // A write without bit 0, or without byte lane 0, clears nothing, and the counters ignore writes
  tb.apb_write(kStatCtrl, 0xFFFFFFFE);
  tb.apb_write(kStatCtrl, 0xFFFFFFFF, 0xE);
  for (int counter = 0; counter < kEvents; counter++) {
    ApbResult result = tb.apb_write(event_reg(counter), 0);
    tb.check(!result.slverr, "write to 0x%03x gave PSLVERR", event_reg(counter));
  }
  check_stats(tb, traffic.expected, "after writes that do not clear");

  ApbResult ctrl = tb.apb_read(kStatCtrl);
  tb.check(!ctrl.slverr && ctrl.data == 0, "SME_STAT_CTRL reads 0x%08x (PSLVERR %d)", ctrl.data, ctrl.slverr);
  for (uint16_t unmapped : {uint16_t(0x0C0), uint16_t(0x0F4), uint16_t(0x0FC)}) {
    ApbResult result = tb.apb_read(unmapped);
    tb.check(result.slverr, "read of unmapped 0x%03x completed without PSLVERR", unmapped);
  }

  ApbResult clear = tb.apb_write(kStatCtrl, 1);
  tb.check(!clear.slverr, "clear gave PSLVERR");
  check_stats(tb, zero, "after clear");

  // Counting starts again from zero, and CFG_LOCK does not stop a clear
  traffic.expected = Expected{};
  traffic.run(120);
  check_stats(tb, traffic.expected, "after second traffic");

  tb.apb_write(REG_CTRL, 1);
  tb.apb_write(kStatCtrl, 1);
  check_stats(tb, zero, "after clear under CFG_LOCK");
}
