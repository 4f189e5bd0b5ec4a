// Error log under a flood of failing lines: nothing may go missing between the log and its lost count
#include <array>
#include <set>
#include <tuple>

#include "e_common.h"

using namespace sme_tb;
using namespace b_tests;
using namespace e_tests;

namespace {

using Kind = std::tuple<unsigned, uint64_t, unsigned>;  // class, line, key ID

constexpr int kPages = 16;

// Pages 0 to 5 fail on read, 6 to 11 on write, 12 to 15 carry WLAST errors. Even pages belong to
// bypass key ID 1, odd pages to XTS key ID 2.
struct Flood {
  Tb& tb;
  Bench& bench;
  uint64_t base;
  std::set<Kind> kinds;
  uint64_t bursts = 0;

  Flood(Tb& flood_tb, Bench& flood_bench, uint64_t flood_base) : tb(flood_tb), bench(flood_bench), base(flood_base) {}

  uint64_t page(int index) const { return base + uint64_t(index) * 0x1000; }
  unsigned key_of(int index) const { return index % 2 ? 2 : 1; }

  void setup() {
    for (int index = 0; index < kPages; index++) write_lines(tb, 0, page(index), 64, key_of(index));
    tb.drain();
    for (int index = 0; index < 12; index++)
      for (int line = 0; line < 64; line++) {
        uint64_t addr = page(index) + uint64_t(line) * 64;
        if (index < 6) {
          bool error = (line % 7) == 3;
          bench.score.set_read_fault(addr, error ? sme_ref::ReadFault::Error : sme_ref::ReadFault::Poison);
          kinds.insert({error ? LOG_DRAM_RDERR : LOG_DATA_POISON, addr, key_of(index)});
        } else {
          bench.score.set_write_fault(addr, true);
          kinds.insert({LOG_DRAM_WRERR, addr, key_of(index)});
        }
      }
  }

  // Shares of failing reads, DRAM write errors, failed read-modify-writes and WLAST errors
  unsigned shares[4] = {40, 30, 10, 20};

  // Back-to-back failing bursts on both channels
  void issue() {
    bursts++;
    unsigned total = shares[0] + shares[1] + shares[2] + shares[3];
    unsigned pick = static_cast<unsigned>(tb.rand(0, total - 1));
    unsigned reads = shares[0];
    unsigned writes = reads + shares[1];
    unsigned rmw = writes + shares[2];
    if (pick < reads) {
      int index = static_cast<int>(tb.rand(0, 5));
      read_lines(tb, static_cast<uint16_t>(tb.rand(0, 7)), page(index) + tb.rand(0, 3) * 0x400, 16, key_of(index));
    } else if (pick < writes) {
      int index = static_cast<int>(tb.rand(6, 11));
      write_lines(tb, static_cast<uint16_t>(tb.rand(8, 11)), page(index) + tb.rand(0, 3) * 0x400, 16, key_of(index));
    } else if (pick < rmw) {
      // read-modify-write whose read fails, logged with the read's class
      int index = static_cast<int>(1 + 2 * tb.rand(0, 2));
      std::vector<uint64_t> strobes(8);
      for (auto& strobe : strobes) strobe = partial_strobes(tb);
      write_lines(tb, static_cast<uint16_t>(tb.rand(12, 13)), page(index) + tb.rand(0, 7) * 0x200, 8, key_of(index),
                  BURST_INCR, strobes);
    } else {
      int index = static_cast<int>(tb.rand(12, 15));
      int beats = static_cast<int>(tb.rand(2, 16));
      BurstPtr burst = write_lines(tb, static_cast<uint16_t>(tb.rand(14, 15)), page(index) + tb.rand(0, 64 - beats) * 64,
                                   beats, key_of(index));
      burst->wlast.assign(static_cast<size_t>(beats), 0);
      // WLAST early on one beat, perhaps also on the last, or missing altogether
      int bad = static_cast<int>(tb.rand(0, beats - 1));
      if (bad < beats - 1) {
        burst->wlast[static_cast<size_t>(bad)] = 1;
        if (tb.chance(0.5)) burst->wlast[static_cast<size_t>(beats - 1)] = 1;
      }
      int first_bad = 0;
      while (burst->wlast_at(first_bad) == (first_bad == beats - 1)) first_bad++;
      kinds.insert({LOG_PROTOCOL, burst->line_addrs()[static_cast<size_t>(first_bad)], key_of(index)});
    }
  }

  void check_entry(const LogEntry& entry, const char* when) {
    tb.check(kinds.count({entry.log_class, entry.addr, entry.keyid}) != 0,
             "%s: log entry class %u addr 0x%010llx key ID %u matches no failing line", when, entry.log_class,
             static_cast<unsigned long long>(entry.addr), entry.keyid);
  }
};

void setup(Bench& bench) {
  Tb& tb = bench.tb;
  tb.set_watchdog(tb.cycle() + 3000000);
  tb.set_hang_limit(40000);
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 100;
  tb.dram.config.reorder = true;
  program(bench, 1, MODE_BYPASS, 10 * tb.seed());
  program(bench, 2, MODE_XTS, 10 * tb.seed() + 1);
}

// Log never read while lines fail back to back, from the sources that shares selects
void flood_unread(Tb& tb, const std::array<unsigned, 4>& shares, uint64_t minimum) {
  Bench bench(tb);
  setup(bench);
  Flood flood(tb, bench, 0x3000000 + (tb.seed() % 4) * 0x100000);
  std::copy(shares.begin(), shares.end(), flood.shares);
  flood.setup();
  uint64_t events_before = model_log_events(bench.model);
  tb.check(events_before == 0, "log events before the flood: %llu", static_cast<unsigned long long>(events_before));

  while (flood.bursts < 220) {
    while (flood.bursts < 220 && tb.cache.pending() < 32) flood.issue();
    tb.tick();
  }
  bench.score.finish(800000);
  tb.tick(100);

  uint64_t expected = model_log_events(bench.model);
  LogStatus status = read_log_status(tb);
  tb.note("%llu failures expected, log holds %u, lost %u", static_cast<unsigned long long>(expected), status.waiting,
          status.lost);
  tb.check(expected >= minimum, "the flood produced only %llu failures", static_cast<unsigned long long>(expected));
  tb.check(status.waiting + uint64_t(status.lost) == expected,
           "log holds %u entries and lost %u, %lld short of the %llu failing lines", status.waiting, status.lost,
           static_cast<long long>(expected) - status.waiting - status.lost, static_cast<unsigned long long>(expected));
  uint32_t irq = tb.apb_read(REG_IRQ_STATUS).data;
  tb.check((irq & 3) == 3, "SME_IRQ_STATUS 0x%08x, expected LOG and LOG_OVERFLOW set", irq);

  // the model saw the same events in the same queue, so the registers compare exactly
  bench.score.read_reg(REG_LOG_STATUS);
  bench.score.read_reg(REG_IRQ_STATUS);
  for (const LogEntry& entry : pop_log(tb)) flood.check_entry(entry, "after the flood");
}

}  // namespace

// About 2,700 failures from every source at once
SME_TEST(e_log_flood, 1, 2, 3) { flood_unread(tb, {40, 30, 10, 20}, 1000); }

// Each source alone: failing reads, DRAM write errors, failed read-modify-write reads, WLAST errors
SME_TEST(e_log_flood_reads, 1) { flood_unread(tb, {1, 0, 0, 0}, 1000); }
SME_TEST(e_log_flood_write_errors, 1) { flood_unread(tb, {0, 1, 0, 0}, 1000); }
SME_TEST(e_log_flood_rmw, 1) { flood_unread(tb, {0, 0, 1, 0}, 1000); }
SME_TEST(e_log_flood_wlast, 1) { flood_unread(tb, {0, 0, 0, 1}, 200); }

// Two sources at a time
SME_TEST(e_log_flood_reads_write_errors, 1) { flood_unread(tb, {1, 1, 0, 0}, 1000); }
SME_TEST(e_log_flood_reads_wlast, 1) { flood_unread(tb, {3, 0, 0, 1}, 1000); }
SME_TEST(e_log_flood_write_errors_wlast, 1) { flood_unread(tb, {0, 3, 0, 1}, 1000); }

namespace {

}  // namespace

// The same flood while software pops a few entries now and then
SME_TEST(e_log_flood_pops, 1, 2, 3) {
  Bench bench(tb);
  setup(bench);
  Flood flood(tb, bench, 0x3800000 + (tb.seed() % 4) * 0x100000);
  flood.setup();

  uint64_t popped = 0;
  uint64_t next_pop = tb.cycle() + tb.rand(100, 600);
  while (flood.bursts < 220) {
    while (flood.bursts < 220 && tb.cache.pending() < 32) flood.issue();
    if (tb.cycle() >= next_pop) {
      // pops only what LOG_STATUS showed, so every pop drops one entry
      unsigned waiting = read_log_status(tb).waiting;
      unsigned count = std::min<unsigned>(waiting, static_cast<unsigned>(tb.rand(1, 6)));
      for (unsigned n = 0; n < count; n++) flood.check_entry(pop_log_entry(tb), "during the flood");
      popped += count;
      next_pop = tb.cycle() + tb.rand(100, 600);
    }
    tb.tick();
  }
  bench.score.finish(800000);
  tb.tick(100);

  uint64_t expected = model_log_events(bench.model);
  LogStatus status = read_log_status(tb);
  tb.note("%llu failures expected, %llu popped, log holds %u, lost %u", static_cast<unsigned long long>(expected),
          static_cast<unsigned long long>(popped), status.waiting, status.lost);
  tb.check(expected > 1000, "the flood produced only %llu failures", static_cast<unsigned long long>(expected));
  tb.check(popped > 0, "no entry was popped during the flood");
  tb.check(popped + status.waiting + status.lost == expected,
           "%llu popped, %u waiting and %u lost make %llu entries for %llu failing lines",
           static_cast<unsigned long long>(popped), status.waiting, status.lost,
           static_cast<unsigned long long>(popped + status.waiting + status.lost),
           static_cast<unsigned long long>(expected));
  uint32_t irq = tb.apb_read(REG_IRQ_STATUS).data;
  tb.check((irq & 3) == 3, "SME_IRQ_STATUS 0x%08x, expected LOG and LOG_OVERFLOW set", irq);
  for (const LogEntry& entry : pop_log(tb)) flood.check_entry(entry, "after the flood");
}
