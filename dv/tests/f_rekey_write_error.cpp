// Error responses from the controller to the writes of a re-encryption
#include "f_rekey_common.h"

using namespace sme_tb;
using namespace f_tests;

namespace {

using Entry = sme_ref::Registers::LogEntry;

// Bench that tells the model about every metadata write the controller answers with an error
struct WriteErrorBench : RekeyBench {
  // Log entries found missing, reported at the end so that the reads after them are still checked
  std::vector<std::string> missing;

  explicit WriteErrorBench(Tb& bench_tb) : RekeyBench(bench_tb) {
    auto previous = tb.dram.on_write;
    tb.dram.on_write = [this, previous](uint64_t addr, uint16_t id, const Line& data, uint64_t strb, bool poison,
                                        uint8_t resp) {
      if (previous) previous(addr, id, data, strb, poison, resp);
      if (resp != RESP_OKAY && model.gcm().region().meta_kind(addr) != sme_ref::MetaKind::None) {
        tb.note("write-back of metadata line 0x%010llx answered %u at cycle %llu", (unsigned long long)addr, resp,
                (unsigned long long)tb.cycle());
        model.meta_write_error(addr);
        meta_errors.push_back(line_of(addr));
      }
    };
  }

  std::vector<uint64_t> meta_errors;
};

using BuiltWriteErrorBench = Built<WriteErrorBench>;

// Pops the whole error log in queue order and matches it against the model. The key ID of a
// DRAM_WRERR at a data line is only noted, because the specification does not say which key ID a
// re-encryption write carries. Failures of reads that the model leaves open are accepted through
// the model.
std::vector<Entry> pop_log(WriteErrorBench& bench, size_t* open_entries = nullptr, bool defer_missing = false) {
  Tb& tb = bench.tb;
  Scoreboard::LogContents log = bench.score.pop_log();
  tb.check(log.lost == 0, "error log lost %u entries", log.lost);
  const std::vector<Entry>& seen = log.entries;
  std::vector<Entry> expected = bench.model.log_expected();
  auto listing = [&] { return Scoreboard::log_listing(seen, expected); };

  std::multiset<Entry> left(expected.begin(), expected.end());
  size_t open = 0;
  for (const Entry& entry : seen) {
    auto found = left.find(entry);
    bool data_line = bench.model.gcm().region().in_region(entry.addr);
    if (found == left.end() && entry.log_class == sme_ref::LogClass::DramWrErr && data_line)
      found = std::find_if(left.begin(), left.end(), [&](const Entry& e) {
        return e.log_class == entry.log_class && e.addr == entry.addr;
      });
    if (found != left.end()) {
      if (found->keyid != entry.keyid)
        tb.note("DRAM_WRERR of line 0x%010llx logged with key ID %u, the model takes key ID %u",
                (unsigned long long)entry.addr, entry.keyid, found->keyid);
      bench.model.log_popped(*found);
      left.erase(found);
      continue;
    }
    tb.check(bench.model.accept_open_entry(entry), "log entry class %s addr 0x%010llx key ID %u not expected%s",
             sme_ref::name(entry.log_class), (unsigned long long)entry.addr, entry.keyid, listing().c_str());
    ++open;
  }
  if (defer_missing && !left.empty()) {
    for (const Entry& entry : left) {
      bench.missing.push_back(strf("class %s addr 0x%010llx key ID %u (cycle %llu)", sme_ref::name(entry.log_class),
                                   (unsigned long long)entry.addr, entry.keyid, (unsigned long long)tb.cycle()));
      tb.note("log entry missing: %s", bench.missing.back().c_str());
      bench.model.log_popped(entry);
    }
    left.clear();
  }
  tb.check(left.empty(), "%zu expected log entries missing%s", left.size(), listing().c_str());
  if (open_entries) *open_entries = open;
  return log.entries;
}

// The entries of one re-encryption: its other entries in line order, then its DRAM_WRERR entries
void check_rekey_order(Tb& tb, const std::vector<Entry>& seen) {
  bool write_errors = false;
  uint64_t last = 0;
  for (const Entry& entry : seen) {
    bool write_error =
        entry.log_class == sme_ref::LogClass::DramWrErr || entry.log_class == sme_ref::LogClass::MetaWrErr;
    tb.check(write_error || !write_errors, "log entry class %s of line 0x%010llx after a DRAM_WRERR",
             sme_ref::name(entry.log_class), (unsigned long long)entry.addr);
    tb.check(write_error || entry.addr >= last, "log entry of line 0x%010llx after one of line 0x%010llx",
             (unsigned long long)entry.addr, (unsigned long long)last);
    if (!write_error) last = entry.addr;
    write_errors |= write_error;
  }
}

// Fills 16 lines of a page, brings one of them to minor 63 and overflows it
void overflow_page(WriteErrorBench& bench, uint64_t page, unsigned hammered_index, uint8_t keyid,
                   const std::function<void()>& before_overflow = {}) {
  Tb& tb = bench.tb;
  uint64_t hammered = page + hammered_index * 64;
  fill_lines(tb, page, 16, keyid);
  hammer(tb, hammered, keyid, 62);
  tb.drain();
  if (before_overflow) before_overflow();
  write_line(tb, 1, hammered, keyid);
  tb.drain();
}

// Sweeps until the armed write-back error has been taken, three sweeps at most
void sweep_until_error(WriteErrorBench& bench, uint8_t keyid, uint64_t meta_line, const char* what) {
  Tb& tb = bench.tb;
  size_t before = bench.meta_errors.size();
  for (int round = 1; bench.meta_errors.size() == before; ++round) {
    tb.check(round <= 3, "%s 0x%010llx not written back after three metadata sweeps (last DRAM write at cycle %llu)",
             what, (unsigned long long)meta_line, (unsigned long long)tb.dram.last_write(meta_line));
    sweep(bench, keyid);
  }
  tb.check(bench.meta_errors.back() == meta_line, "write error taken by 0x%010llx, armed on %s 0x%010llx",
           (unsigned long long)bench.meta_errors.back(), what, (unsigned long long)meta_line);
}

// Reads the lines twice after a failed write-back; every read either returns the line's data or
// fails with a log entry
void read_open_lines(WriteErrorBench& bench, const std::map<uint64_t, uint8_t>& owners, const char* what) {
  Tb& tb = bench.tb;
  for (int pass = 0; pass < 2; ++pass) {
    uint32_t slverr_before = bench.model.stats().slverr();
    read_lines(tb, owners);
    uint32_t failed = bench.model.stats().slverr() - slverr_before;
    size_t open = 0;
    pop_log(bench, &open);
    tb.note("after the %s write-back error, pass %d: %u of %zu reads failed, %zu log entries", what, pass, failed,
            owners.size(), open);
    tb.check(failed == 0 || open > 0, "%u reads failed after the %s write-back error without a log entry", failed,
             what);
  }
}

// Overflows a page and reads it back, then fails the next write-back of its counter line, or of
// the MAC line that holds the hammered line's slot, and reads the page twice more
void fail_meta_write_back(WriteErrorBench& bench, uint64_t page, unsigned hammered_index, uint8_t keyid,
                          uint32_t rekeys, bool mac) {
  Tb& tb = bench.tb;
  std::map<uint64_t, uint8_t> owners;
  for (unsigned i = 0; i < 64; ++i) owners[page + i * 64] = keyid;
  overflow_page(bench, page, hammered_index, keyid);
  uint32_t seen = read_rekeys(bench);
  tb.check(seen == rekeys, "SME_STAT_REKEYS %u after overflow %u", seen, rekeys);
  read_lines(tb, owners);
  bench.score.check_log();

  const sme_ref::RegionMap& region = bench.monitor.region();
  uint64_t meta_line = mac ? region.mac_line_addr(page + hammered_index * 64) : region.counter_line_addr(page);
  const char* what = mac ? "MAC line" : "counter line";
  tb.dram.error_next_write(meta_line);
  sweep_until_error(bench, keyid, meta_line, what);
  pop_log(bench, nullptr, true);
  read_open_lines(bench, owners, what);
}

}  // namespace

// Three line writes of a re-encryption get SLVERR from the controller, which keeps the old lines:
// a line of the writer's key ID, one of another key ID and a never-written one. Two flipped lines
// fail the re-encryption's check. The log holds the REKEY_TAG entries in line order and the three
// DRAM_WRERR entries after them, and every line whose write failed then fails its check until it
// is written again.
SME_SHARED_TEST(f_rekey_write_error, BuiltWriteErrorBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 6000000);
  const uint8_t key = 60, other = 61;
  commit_gcm(bench, key, 600 + tb.seed());
  commit_gcm(bench, other, 610 + tb.seed());

  uint64_t page_index = 1400 + tb.seed();
  uint64_t page = page_addr(page_index);
  uint64_t own_line = page + 5 * 64, other_line = page + 30 * 64, unwritten = page + 44 * 64;
  std::vector<uint64_t> flipped{page + 12 * 64, page + 14 * 64};
  std::map<uint64_t, uint8_t> owners;
  for (unsigned i = 0; i < 64; ++i) owners[page + i * 64] = key;
  owners[other_line] = other;

  uint64_t errors_before = tb.dram.stats().write_errors;
  overflow_page(bench, page, 3, key, [&] {
    write_line(tb, 2, other_line, other);
    tb.drain();
    for (uint64_t line : flipped) {
      int bit = int(tb.rand(0, 511));
      tb.dram.flip_bit(line, bit);
      bench.model.tamper(line, tb.dram.peek(line));
      tb.note("flipped bit %d of line 0x%010llx", bit, (unsigned long long)line);
    }
    for (uint64_t line : {own_line, other_line, unwritten}) {
      tb.dram.error_next_write(line);
      bench.model.expect_rekey_write_error(line);
    }
  });

  uint64_t taken = tb.dram.stats().write_errors - errors_before;
  tb.check(taken == 3, "%llu of the 3 armed write errors taken by the re-encryption", (unsigned long long)taken);
  uint32_t rekeys = read_rekeys(bench);
  tb.check(rekeys == 1, "SME_STAT_REKEYS %u after the overflow", rekeys);
  check_rekey_order(tb, pop_log(bench));

  // the lines whose write failed, and the flipped ones, fail every read
  for (int pass = 0; pass < 2; ++pass) {
    read_lines(tb, owners);
    bench.score.check_log();
  }

  // a full write restores a line
  write_line(tb, 1, own_line, key);
  write_line(tb, 2, other_line, other);
  tb.drain();
  read_lines(tb, {{own_line, key}, {other_line, other}});
  bench.score.check_log();

  check_stats(bench);
  finish(bench);
  check_page_metadata(bench, key, page_index);
  bench.score.check_log();
}

// After a re-encryption, the controller answers the write-back of the page's counter line, and on
// a second page the write-back of a MAC line, with SLVERR. Each is logged once as DRAM_WRERR at
// the metadata line with key ID 0. What the lines under it read afterwards is not settled, so
// each of their reads must return its data or fail with a log entry.
SME_SHARED_TEST(f_rekey_meta_write_error, BuiltWriteErrorBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 8000000);
  const uint8_t key = 62;
  commit_gcm(bench, key, 620 + tb.seed());

  fail_meta_write_back(bench, page_addr(1600 + tb.seed()), 6, key, 1, false);
  fail_meta_write_back(bench, page_addr(1700 + tb.seed()), 9, key, 2, true);

  std::string missing;
  for (auto& text : bench.missing) missing += "\n  " + text;
  tb.check(bench.missing.empty(), "%zu log entries of write-back errors missing:%s", bench.missing.size(),
           missing.c_str());
  check_stats(bench);
  finish(bench);
}
