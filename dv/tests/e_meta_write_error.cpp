// Controller error response on a dirty counter line's write-back
#include "f_rekey_common.h"

using namespace sme_tb;
using namespace f_tests;

namespace {

using Entry = sme_ref::Registers::LogEntry;

// Tells the model about every metadata write that the controller answers with an error
struct MetaWriteErrorBench : RekeyBench {
  explicit MetaWriteErrorBench(Tb& bench_tb) : RekeyBench(bench_tb) {
    auto previous = tb.dram.on_write;
    tb.dram.on_write = [this, previous](uint64_t addr, uint16_t id, const Line& data, uint64_t strb, bool poison,
                                        uint8_t resp) {
      if (previous) previous(addr, id, data, strb, poison, resp);
      if (resp != RESP_OKAY && model.gcm().region().meta_kind(addr) != sme_ref::MetaKind::None) {
        model.meta_write_error(addr);
        failed_lines.push_back(addr & ~uint64_t{63});
      }
    };
  }

  std::vector<uint64_t> failed_lines;
};

using BuiltMetaWriteErrorBench = Built<MetaWriteErrorBench>;

// Pops the log and checks that it holds exactly one entry, of the class and line given
void expect_one_entry(MetaWriteErrorBench& bench, sme_ref::LogClass log_class, uint64_t line, const char* when) {
  Tb& tb = bench.tb;
  Scoreboard::LogContents log = bench.score.pop_log();
  tb.check(log.lost == 0, "%s: error log lost %u entries", when, log.lost);
  tb.check(log.entries.size() == 1, "%s: %zu log entries, expected one", when, log.entries.size());
  for (const Entry& entry : log.entries) {
    tb.check(entry.log_class == log_class && entry.addr == line && entry.keyid == 0,
             "%s: entry class %s line 0x%010llx key ID %u, expected %s at 0x%010llx key ID 0", when,
             sme_ref::name(entry.log_class), (unsigned long long)entry.addr, entry.keyid, sme_ref::name(log_class),
             (unsigned long long)line);
    if (!bench.model.accept_open_entry(entry)) bench.model.log_popped(entry);
  }
}

}  // namespace

// A page is written, then its dirty counter line is forced out by a sweep of fresh pages and the
// controller answers that write-back with SLVERR. The log gets one META_WRERR entry at the counter
// line. DRAM keeps the old counter line while its parent has moved on, so the next read of the
// page fails with SLVERR and poison and logs one CTR_TAG entry at the same line.
SME_SHARED_TEST(e_meta_write_error, BuiltMetaWriteErrorBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 4000000);
  // the last key ID of the build (63 in the default build, 15 in the min build)
  const uint8_t key = static_cast<uint8_t>(tb.num_keys() - 1);
  commit_gcm(bench, key, 630 + tb.seed());

  uint64_t page = page_addr(1900 + tb.seed());
  uint64_t counter_line = bench.monitor.region().counter_line_addr(page);
  fill_lines(tb, page, 64, key);
  tb.drain();
  bench.score.check_log();

  tb.dram.error_next_write(counter_line);
  for (int round = 1; bench.failed_lines.empty(); ++round) {
    tb.check(round <= 3, "counter line 0x%010llx not written back after three sweeps",
             (unsigned long long)counter_line);
    if (round > 3) break;
    sweep(bench, key);
  }
  tb.check(bench.failed_lines.size() == 1 && bench.failed_lines.front() == counter_line,
           "write error taken by %zu lines, armed on counter line 0x%010llx", bench.failed_lines.size(),
           (unsigned long long)counter_line);
  expect_one_entry(bench, sme_ref::LogClass::MetaWrErr, counter_line, "after the write-back");
  uint32_t class_count = bench.score.read_reg(uint16_t(sme_ref::reg::stat_err(12)), false).data;
  tb.check(class_count == 1, "SME_STAT_ERR_12 reads %u after one metadata write error", class_count);

  uint64_t line = page + 17 * 64;
  BurstPtr read = tb.cache.read(9, line, 0, key);
  tb.drain();
  tb.check(read->done && read->beats.size() == 1, "read of 0x%010llx did not finish", (unsigned long long)line);
  if (read->done && read->beats.size() == 1)
    tb.check(read->beats[0].resp == RESP_SLVERR && read->beats[0].poison,
             "read of 0x%010llx under the stale counter line: resp %u poison %d, expected SLVERR with poison",
             (unsigned long long)line, read->beats[0].resp, read->beats[0].poison);
  expect_one_entry(bench, sme_ref::LogClass::CtrTag, counter_line, "after the read");
}
