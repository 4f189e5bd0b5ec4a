// A full write and an overflowing write of one page accepted in consecutive clocks
#include <algorithm>

#include "f_rekey_common.h"

using namespace sme_tb;
using namespace f_tests;

namespace {

// Lines X and Y of one page: X written to minor 7, Y to minor 63. Both writes are then queued
// together, and their W beats must be accepted in consecutive clocks, or the round proves nothing
// and the test fails. With x_first the full write of X goes one clock ahead of Y's overflow.
void consecutive_round(RekeyBench& bench, uint8_t key, uint64_t page, bool x_first, bool slow_writes,
                       uint32_t& overflows) {
  Tb& tb = bench.tb;
  uint64_t line_x = page + tb.rand(0, 31) * 64;
  uint64_t line_y = page + (32 + tb.rand(0, 31)) * 64;
  unsigned minor_x = bench.model.gcm().counter(line_x).minor;
  unsigned minor_y = bench.model.gcm().counter(line_y).minor;
  hammer(tb, line_x, key, int(7 - std::min(minor_x, 7u)));
  hammer(tb, line_y, key, int(63 - minor_y));
  tb.drain();
  tb.check(bench.model.gcm().counter(line_y).minor == 63, "line Y at minor %u before the round, expected 63",
           bench.model.gcm().counter(line_y).minor);

  if (slow_writes) {
    tb.dram.config.aw_stall = 1.0;
    tb.dram.config.w_stall = 1.0;
  }
  BurstPtr first = write_line(tb, 1, x_first ? line_x : line_y, key);
  BurstPtr second = write_line(tb, 2, x_first ? line_y : line_x, key);
  tb.run_until([&] { return first->w_cycles.size() == 1 && second->w_cycles.size() == 1; }, 2000,
               "the W beats of both writes");
  tb.check(second->w_cycles[0] == first->w_cycles[0] + 1,
           "W beat of the %s write at %llu and of the %s write at %llu, expected consecutive clocks",
           x_first ? "full" : "overflowing", (unsigned long long)first->w_cycles[0],
           x_first ? "overflowing" : "full", (unsigned long long)second->w_cycles[0]);
  if (slow_writes) {
    tb.tick(int(tb.rand(100, 300)));
    tb.dram.config.aw_stall = 0.0;
    tb.dram.config.w_stall = 0.0;
  }
  tb.drain();
  ++overflows;

  uint32_t rekeys = read_rekeys(bench);
  tb.check(rekeys == overflows, "SME_STAT_REKEYS %u after %u overflows", rekeys, overflows);
  tb.note("%s first%s: W beats at %llu and %llu, B at %llu and %llu", x_first ? "X" : "Y",
          slow_writes ? ", controller write channels stalled" : "", (unsigned long long)first->w_cycles[0],
          (unsigned long long)second->w_cycles[0], (unsigned long long)first->b_cycle,
          (unsigned long long)second->b_cycle);
  read_lines(tb, {{line_x, key}, {line_y, key}});
  bench.score.check_log();
}

}  // namespace

// Review row R3: the full write has taken its minor when the page overflows, so it finishes
// first and nothing is logged. Both orders, with and without the controller's write channels
// stalled, on two pages.
SME_SHARED_TEST(f_rekey_taken_counter, BuiltRekeyBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 4000000);
  const uint8_t key = 10;
  commit_gcm(bench, key, 100 + tb.seed());
  tb.cache.w_early = true;

  uint32_t overflows = 0;
  std::map<uint64_t, uint8_t> owners;
  for (uint64_t index : {400 + tb.seed(), 500 + tb.seed()}) {
    uint64_t page = page_addr(index);
    fill_lines(tb, page, 64, key);
    tb.drain();
    for (unsigned i = 0; i < 64; ++i) owners[page + i * 64] = key;
    consecutive_round(bench, key, page, true, false, overflows);
    consecutive_round(bench, key, page, true, true, overflows);
    consecutive_round(bench, key, page, false, false, overflows);
  }

  read_lines(tb, owners);
  check_stats(bench);
  finish(bench);
}
