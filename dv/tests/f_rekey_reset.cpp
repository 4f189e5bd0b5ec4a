// Reset in the middle of a re-encryption
#include "f_rekey_common.h"

using namespace sme_tb;
using namespace f_tests;

// Reset once the re-encryption has written a seed-dependent number of the page's lines, with a
// GCM read and write, a key command and a register read waiting for the first cycle after it.
// The engine comes back with nothing programmed, and a new build re-encrypts the same page.
SME_SHARED_TEST(f_rekey_reset, BuiltRekeyBench, bench, 1, 2, 3) {
  tb.set_watchdog(bench.start_cycle + 3000000);
  const uint8_t key = 27;
  commit_gcm(bench, key, 270 + tb.seed());

  uint64_t page = page_addr(800 + tb.seed());
  fill_lines(tb, page, 64, key);
  uint64_t hammered = page + tb.rand(0, 63) * 64;
  hammer(tb, hammered, key, 62);
  tb.drain();

  // wait for the re-encryption to write some of the page's other lines
  BurstPtr overflow = write_line(tb, 1, hammered, key);
  tb.run_until([&] { return overflow->w_cycles.size() == 1; }, 5000, "the overflowing W beat");
  uint64_t since = overflow->w_cycles[0];
  int wanted = int(1 + (tb.seed() * 17) % 40);
  auto rewritten = [&] {
    int count = 0;
    for (unsigned i = 0; i < 64; ++i)
      if (page + i * 64 != hammered && tb.dram.last_write(page + i * 64) > since) ++count;
    return count;
  };
  tb.run_until([&] { return rewritten() >= wanted; }, 40000, strf("%d lines of the page rewritten", wanted));
  tb.note("reset with %d lines of the page rewritten, %d DRAM reads outstanding", rewritten(),
          tb.dram.reads_outstanding());
  tb.assert_reset();
  tb.tick(int(tb.rand(1, 8)));

  // requests waiting for the first cycle the engine runs; every key ID is off again
  BurstPtr first_read = tb.cache.read(0x30, page, 1, key);
  BurstPtr first_write = tb.cache.write(0x31, page + 0x800, 1, key, random_lines(tb, 2));
  KeyCommandPtr first_load = tb.keys.issue(KCMD_LOAD_DATA, 0, 0, make_key(900 + tb.seed()));
  ApbResult first_status{};
  bool status_done = false;
  tb.apb.queue({false, REG_STATUS, 0, 0, [&](const ApbResult& result) {
                  first_status = result;
                  status_done = true;
                }});
  uint64_t dram_reads = tb.dram.stats().reads;
  tb.release_reset();
  tb.wait_running();
  tb.drain();
  tb.check(first_read->done && first_write->done && first_load->done && status_done,
           "requests of the first cycle did not finish");
  tb.check(first_load->status == KSTAT_OK, "first-cycle LOAD_DATA answered %u", first_load->status);
  tb.check(status_done && !first_status.slverr && first_status.data == 1,
           "SME_STATUS in the first cycle 0x%08x PSLVERR %d, expected RUN alone", first_status.data,
           first_status.slverr);
  tb.check(tb.dram.stats().reads == dram_reads, "DRAM reads after the reset for refused bursts");
  tb.note("first AR at +%lld, first AW at +%lld cycles from the first ready",
          (long long)(first_read->addr_cycle - tb.run_cycle()), (long long)(first_write->addr_cycle - tb.run_cycle()));
  uint32_t rekeys = read_rekeys(bench);
  tb.check(rekeys == 0, "SME_STAT_REKEYS %u after reset", rekeys);

  // a new build, and the page hammered to an overflow again
  build_region(bench, tb.seed() + 10);
  commit_gcm(bench, key, 280 + tb.seed());
  std::map<uint64_t, uint8_t> owners;
  for (unsigned i = 0; i < 64; ++i) owners[page + i * 64] = key;
  read_lines(tb, owners);
  fill_lines(tb, page, 8, key);
  hammer(tb, hammered, key, 64);
  tb.drain();
  rekeys = read_rekeys(bench);
  tb.check(rekeys == 1, "SME_STAT_REKEYS %u after the overflow since reset", rekeys);
  read_lines(tb, owners);
  check_stats(bench);
  finish(bench);
}
