// Minor overflow against other requests of its page: writes and reads in flight, same-ID read
// bursts, and counter-line misses
#include "f_rekey_common.h"

using namespace sme_tb;
using namespace f_tests;

namespace {

// Brings a line that has taken written_before minors since its last overflow to minor 63
void to_minor_63(Tb& tb, uint64_t line, uint8_t keyid, int written_before) {
  hammer(tb, line, keyid, 63 - written_before);
  tb.drain();
}

}  // namespace

// Counterexample 1 of the metadata protocol model, a read whose fetch is out at the overflow,
// then random reads and writes of the page around three overflows on noisy ports
SME_SHARED_TEST(f_rekey_inflight, BuiltRekeyBench, bench, 1, 2, 3) {
  tb.set_watchdog(bench.start_cycle + 4000000);
  const uint8_t key = 23, other = 24;
  commit_gcm(bench, key, 230 + tb.seed());
  commit_gcm(bench, other, 240 + tb.seed());

  // A is written twice and B 63 times. With the controller's write channels stalled, A is
  // written again and B overflows one clock later.
  uint64_t page_a = page_addr(200 + tb.seed());
  uint64_t line_a = page_a + 5 * 64, line_b = page_a + 6 * 64;
  write_line(tb, 1, line_a, key);
  write_line(tb, 1, line_a, key);
  to_minor_63(tb, line_b, key, 0);
  tb.dram.config.aw_stall = 1.0;
  tb.dram.config.w_stall = 1.0;
  BurstPtr write_a = write_line(tb, 1, line_a, key);
  BurstPtr write_b = write_line(tb, 2, line_b, key);
  tb.run_until([&] { return write_a->w_cycles.size() == 1 && write_b->w_cycles.size() == 1; }, 2000,
               "the W beats of A and B");
  tb.note("W beat of A at %llu, of the overflowing B at %llu", (unsigned long long)write_a->w_cycles[0],
          (unsigned long long)write_b->w_cycles[0]);
  tb.tick(int(tb.rand(100, 300)));
  tb.dram.config.aw_stall = 0.0;
  tb.dram.config.w_stall = 0.0;
  tb.drain();
  tb.note("B of A at %llu, B of the overflowing write at %llu", (unsigned long long)write_a->b_cycle,
          (unsigned long long)write_b->b_cycle);
  read_lines(tb, {{line_a, key}, {line_b, key}});
  bench.score.check_log();

  // a read of A whose fetch is out when B overflows again
  to_minor_63(tb, line_b, key, 0);
  tb.dram.config.read_lat_min = 100;
  tb.dram.config.read_lat_max = 100;
  BurstPtr read_a = tb.cache.read(3, line_a, 0, key);
  tb.run_until([&] { return read_a->accepted; }, 2000, "the AR of the read of A");
  write_line(tb, 2, line_b, key);
  tb.drain();
  tb.dram.config.read_lat_min = 60;
  uint32_t rekeys = read_rekeys(bench);
  tb.check(rekeys == 2, "SME_STAT_REKEYS %u after two overflows", rekeys);
  bench.score.check_log();

  // random traffic: key owns the low half of the page, other the high half, every line written
  uint64_t page_b = page_addr(260 + tb.seed());
  std::map<uint64_t, uint8_t> owners;
  for (unsigned i = 0; i < 64; ++i) owners[page_b + i * 64] = i < 32 ? key : other;
  fill_lines(tb, page_b, 32, key);
  fill_lines(tb, page_b + 32 * 64, 32, other);
  uint64_t hammered = page_b + tb.rand(0, 31) * 64;
  to_minor_63(tb, hammered, key, 1 + int(tb.rand(0, 6)));
  noisy_ports(tb, 0.2);

  for (int step = 0; step < 3 * 64; ++step) {
    write_line(tb, uint16_t(step % 4), hammered, key);
    for (int k = int(tb.rand(0, 2)); k > 0; --k) {
      bool low = tb.chance(0.5);
      uint8_t keyid = low ? key : other;
      uint64_t first = page_b + (low ? 0 : 32 * 64);
      uint16_t id = uint16_t(4 + tb.rand(0, 3));
      if (tb.chance(0.5)) {
        uint8_t len = uint8_t(tb.rand(0, 7));
        tb.cache.read(id, first + tb.rand(0, 31 - len) * 64, len, keyid);
      } else {
        uint64_t line = first + tb.rand(0, 31) * 64;
        if (line == hammered) continue;
        write_line(tb, id, line, keyid, tb.chance(0.3) ? partial_strobes(tb) : kAllStrobes);
      }
    }
    while (tb.cache.pending() > 12) tb.tick();
  }
  tb.drain();
  noisy_ports(tb, 0.0);
  tb.note("%zu lines of the page were left to settle at the end", bench.model.lines_unsettled());
  rekeys = read_rekeys(bench);
  tb.check(rekeys == 5, "SME_STAT_REKEYS %u after five overflows", rekeys);

  read_lines(tb, owners);
  check_stats(bench);
  finish(bench);
}

// A same-ID read burst across a page waits on an older write to one of its lines while another
// line of the page overflows, with RREADY backpressure so finished lines wait for their turn
SME_SHARED_TEST(f_rekey_read_burst, BuiltRekeyBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 4000000);
  const uint8_t key = 25;
  commit_gcm(bench, key, 250 + tb.seed());

  uint64_t page = page_addr(300 + tb.seed());
  fill_lines(tb, page, 64, key);
  uint64_t hammered = page + 10 * 64;
  to_minor_63(tb, hammered, key, 1);
  tb.cache.r_stall = 0.5;

  for (int round = 1; round <= 3; ++round) {
    uint64_t waited = page + tb.rand(32, 63) * 64;
    write_line(tb, 2, waited, key);
    tb.cache.read(7, page, 63, key);
    tb.cache.read(7, page + 16 * 64, 15, key, BURST_WRAP);
    write_line(tb, 3, hammered, key);
    tb.cache.read(7, page + 32 * 64, 31, key);
    write_line(tb, 2, waited, key);
    tb.cache.read(7, page, 63, key);
    tb.drain();

    uint32_t rekeys = read_rekeys(bench);
    tb.check(rekeys == uint32_t(round), "SME_STAT_REKEYS %u after %d overflows", rekeys, round);
    if (round < 3) to_minor_63(tb, hammered, key, 0);
  }

  tb.cache.r_stall = 0.0;
  tb.cache.read(8, page, 63, key);
  check_stats(bench);
  finish(bench);
}

// Counterexample 2 of the metadata protocol model: a read whose counter line misses, right ahead
// of an overflow of its page; the same with a partial write, and with both
SME_SHARED_TEST(f_rekey_ctr_miss, BuiltRekeyBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 6000000);
  const uint8_t key = 26;
  commit_gcm(bench, key, 260 + tb.seed());
  const sme_ref::RegionMap& region = bench.monitor.region();
  tb.dram.config.read_lat_min = 100;
  tb.dram.config.read_lat_max = 100;

  // a case is tried again on fresh pages if the sweep left its counter line cached
  uint32_t overflows = 0;
  for (int attempt = 0;; ++attempt) {
    uint64_t first_page = 400 + uint64_t(attempt) * 8 + tb.seed() * 32;
    std::vector<uint64_t> pages = {page_addr(first_page), page_addr(first_page + 1), page_addr(first_page + 2)};
    for (uint64_t page : pages) {
      write_line(tb, 1, page + 3 * 64, key);
      to_minor_63(tb, page + 20 * 64, key, 0);
    }
    sweep(bench, key);

    uint64_t start = tb.cycle();
    tb.cache.read(1, pages[0] + 3 * 64, 0, key);
    write_line(tb, 2, pages[0] + 20 * 64, key);
    write_line(tb, 3, pages[1] + 3 * 64, key, partial_strobes(tb));
    write_line(tb, 4, pages[1] + 20 * 64, key);
    tb.cache.read(5, pages[2] + 3 * 64, 0, key);
    write_line(tb, 6, pages[2] + 3 * 64, key, partial_strobes(tb));
    write_line(tb, 7, pages[2] + 20 * 64, key);
    tb.drain();
    overflows += 3;

    uint32_t rekeys = read_rekeys(bench);
    tb.check(rekeys == overflows, "SME_STAT_REKEYS %u, expected %u", rekeys, overflows);
    std::map<uint64_t, uint8_t> lines;
    for (uint64_t page : pages) {
      lines[page + 3 * 64] = key;
      lines[page + 20 * 64] = key;
    }
    read_lines(tb, lines);

    int missed = 0;
    for (uint64_t page : pages)
      if (tb.dram.last_read(region.counter_line_addr(page)) > start) ++missed;
    tb.note("attempt %d: %d of 3 counter lines fetched after the sweep", attempt, missed);
    if (missed == 3) break;
    tb.check(attempt < 2, "after three attempts the sweep still left a counter line cached, so no case missed");
  }

  check_stats(bench);
  finish(bench);
}

// Two lines of one page at minor 63 written back to back with the controller's write channels
// stalled. The page is re-encrypted once and the second line's write then takes minor 1. Two
// other lines come back from the re-encryption's fetch with poison and an error response.
SME_SHARED_TEST(f_rekey_double, BuiltRekeyBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 4000000);
  const uint8_t key = 27;
  commit_gcm(bench, key, 270 + tb.seed());

  uint64_t page_index = 1100 + tb.seed();
  uint64_t page = page_addr(page_index);
  uint64_t first = page + 9 * 64, second = page + 30 * 64;
  uint64_t poisoned = page + 10 * 64, failed = page + 11 * 64;
  fill_lines(tb, page, 16, key);
  to_minor_63(tb, first, key, 1);
  to_minor_63(tb, second, key, 0);
  bench.score.set_read_fault(poisoned, sme_ref::ReadFault::Poison);
  bench.score.set_read_fault(failed, sme_ref::ReadFault::Error);
  uint32_t before = read_rekeys(bench);

  tb.dram.config.aw_stall = 1.0;
  tb.dram.config.w_stall = 1.0;
  BurstPtr write_first = write_line(tb, 1, first, key);
  BurstPtr write_second = write_line(tb, 2, second, key);
  tb.run_until([&] { return write_first->w_cycles.size() == 1 && write_second->w_cycles.size() == 1; }, 2000,
               "the W beats of both overflowing writes");
  tb.tick(int(tb.rand(50, 200)));
  tb.dram.config.aw_stall = 0.0;
  tb.dram.config.w_stall = 0.0;
  tb.drain();
  tb.note("W beats at %llu and %llu, B at %llu and %llu", (unsigned long long)write_first->w_cycles[0],
          (unsigned long long)write_second->w_cycles[0], (unsigned long long)write_first->b_cycle,
          (unsigned long long)write_second->b_cycle);

  uint32_t rekeys = read_rekeys(bench) - before;
  tb.check(rekeys == 1, "SME_STAT_REKEYS rose by %u for two overflows of one page, expected 1", rekeys);
  bench.score.check_log();
  bench.score.set_read_fault(poisoned, sme_ref::ReadFault::None);
  bench.score.set_read_fault(failed, sme_ref::ReadFault::None);

  std::map<uint64_t, uint8_t> lines;
  for (unsigned i = 0; i < 16; ++i)
    if (page + i * 64 != poisoned && page + i * 64 != failed) lines[page + i * 64] = key;
  lines[second] = key;
  read_lines(tb, lines);
  check_page_metadata(bench, key, page_index);
  sme_ref::CounterLine counters = bench.model.gcm().counter_line(page_index);
  tb.check(counters.minor[9] + counters.minor[30] == 1, "model minors %u and %u, expected 0 and 1 in W order",
           counters.minor[9], counters.minor[30]);
  bench.score.check_log();

  check_stats(bench);
  finish(bench);
}
