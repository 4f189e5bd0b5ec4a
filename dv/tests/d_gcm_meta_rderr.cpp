// Error responses to metadata fetches, logged apart from controller poison
#include "f_rekey_common.h"

using namespace sme_tb;
using namespace f_tests;

namespace {

constexpr uint8_t kKeyId = 9;

// One single-line read of a page no request has touched since the build, so its counter line and
// its lower tree nodes must come from DRAM. The fetch of meta_line gets the faults given.
BurstPtr failed_fetch_read(RekeyBench& bench, uint64_t line, uint64_t meta_line, bool poison, bool error) {
  Tb& tb = bench.tb;
  if (poison) tb.dram.poison_next_read(meta_line);
  if (error) tb.dram.error_next_read(meta_line);
  bench.model.expect_meta_failure(line, sme_ref::meta_fetch_class(poison, error), meta_line);
  uint64_t before = tb.cycle();
  BurstPtr read = tb.cache.read(3, line, 0, kKeyId);
  tb.drain();
  tb.check(tb.dram.last_read(meta_line) > before, "stimulus: metadata line 0x%010llx was not fetched for line 0x%010llx",
           (unsigned long long)meta_line, (unsigned long long)line);
  tb.check(read->done && read->beats.size() == 1 && read->beats[0].resp == RESP_SLVERR && read->beats[0].poison,
           "read of 0x%010llx under a failed fetch of 0x%010llx was not failed with poison", (unsigned long long)line,
           (unsigned long long)meta_line);
  return read;
}

// The line reads as never written once its metadata line is fetched again
void read_again(RekeyBench& bench, uint64_t line) {
  BurstPtr read = bench.tb.cache.read(4, line, 0, kKeyId);
  bench.tb.drain();
  bench.tb.check(read->done && read->beats.size() == 1 && read->beats[0].resp == RESP_OKAY,
                 "read of 0x%010llx after the failed fetch was not answered OKAY", (unsigned long long)line);
}

}  // namespace

// The first fetch of the counter line of page 1234 is answered SLVERR without poison. The read
// fails with poison and the log holds one DRAM_RDERR at the counter line with key ID 0. A fetch
// of another page's counter line answered with poison and SLVERR together comes first and stays
// one META_POISON entry.
SME_SHARED_TEST(d_gcm_meta_rderr, BuiltRekeyBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 4000000);
  commit_gcm(bench, kKeyId, 900 + tb.seed());
  const sme_ref::RegionMap& region = bench.monitor.region();

  uint64_t both_line = page_addr(20000 + tb.seed()) + 5 * 64;
  failed_fetch_read(bench, both_line, region.counter_line_addr(both_line), true, true);
  bench.score.check_log();
  read_again(bench, both_line);

  uint64_t line = page_addr(1234);
  failed_fetch_read(bench, line, region.counter_line_addr(line), false, true);
  bench.score.check_log();
  read_again(bench, line);

  finish(bench);
}

// The same on a level-1 tree node of a fresh page: DRAM_RDERR at the node with key ID 0
SME_SHARED_TEST(d_gcm_meta_rderr_node, BuiltRekeyBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 4000000);
  commit_gcm(bench, kKeyId, 900 + tb.seed());
  const sme_ref::RegionMap& region = bench.monitor.region();

  uint64_t page_index = 50000 + 8 * tb.seed();
  uint64_t line = page_addr(page_index) + 17 * 64;
  uint64_t node = region.node_addr(1, page_index / 8);
  failed_fetch_read(bench, line, node, false, true);
  bench.score.check_log();
  read_again(bench, line);

  finish(bench);
}

// A re-encryption fetches the MAC line of lines 16 to 23 of its page and gets SLVERR without
// poison. One DRAM_RDERR names the MAC line with key ID 0, and its lines are rewritten as zeros
// with a zero tag under key ID 0, with no entry of their own.
SME_SHARED_TEST(d_gcm_meta_rderr_rekey, BuiltRekeyBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 6000000);
  commit_gcm(bench, kKeyId, 900 + tb.seed());
  rekey_mac_fault(bench, kKeyId, 1600 + tb.seed(), false, true);
  check_stats(bench);
  finish(bench);
}
