// Controller poison on data and metadata lines, failed read-modify-write reads, and key updates
// with integrity reads pending
#include <algorithm>

#include "d_gcm_common.h"

using namespace sme_tb;
using namespace d_tests;

namespace {

using sme_ref::LogClass;

void write_and_drain(Tb& tb, uint16_t id, uint64_t addr, int beats, uint8_t keyid) {
  tb.cache.write(id, addr, uint8_t(beats - 1), keyid, random_lines(tb, beats));
  tb.drain();
}

void read_and_drain(Tb& tb, uint16_t id, uint64_t addr, int beats, uint8_t keyid) {
  tb.cache.read(id, addr, uint8_t(beats - 1), keyid);
  tb.drain();
}

}  // namespace

// Poison and error responses on data lines, poison on a counter line and on a tree node
SME_TEST(d_gcm_poison, 1) {
  GcmBench bench(tb);
  tb.set_watchdog(tb.cycle() + 3000000);
  build_region(bench, tb.seed());
  const uint8_t key = 9;
  commit_gcm(bench, key, 90);
  const sme_ref::RegionMap& region = bench.monitor.region();

  // DATA_POISON and DRAM_RDERR on a written line, then the line reads back
  uint64_t data_line = page_addr(10) + 0x80;
  write_and_drain(tb, 1, data_line, 1, key);
  bench.score.set_read_fault(data_line, sme_ref::ReadFault::Poison);
  read_and_drain(tb, 2, data_line, 1, key);
  bench.score.set_read_fault(data_line, sme_ref::ReadFault::Error);
  read_and_drain(tb, 2, data_line, 1, key);
  bench.score.set_read_fault(data_line, sme_ref::ReadFault::None);
  read_and_drain(tb, 2, data_line, 1, key);

  // META_POISON on the counter line of a page nobody has touched since the build
  uint64_t cold_line = page_addr(2000) + 0x3C0;
  uint64_t counter_line = region.counter_line_addr(cold_line);
  tb.dram.poison_next_read(counter_line);
  bench.model.expect_meta_failure(cold_line, LogClass::MetaPoison, counter_line);
  read_and_drain(tb, 3, cold_line, 1, key);
  read_and_drain(tb, 3, cold_line, 1, key);

  // the same on a level-1 node, under a subtree nobody has touched
  uint64_t deep_line = page_addr(64 * 1000) + 0x40;
  uint64_t node = region.node_addr(1, region.line_index(deep_line) / 64 / 8);
  tb.dram.poison_next_read(node);
  bench.model.expect_meta_failure(deep_line, LogClass::MetaPoison, node);
  read_and_drain(tb, 4, deep_line, 1, key);
  read_and_drain(tb, 4, deep_line, 1, key);

  // a write that waits on a poisoned counter line is dropped, and the line stays unwritten
  uint64_t dropped = page_addr(3000);
  tb.dram.poison_next_read(region.counter_line_addr(dropped));
  bench.model.expect_meta_failure(dropped, LogClass::MetaPoison, region.counter_line_addr(dropped));
  write_and_drain(tb, 5, dropped, 1, key);
  read_and_drain(tb, 5, dropped, 1, key);
  write_and_drain(tb, 5, dropped, 1, key);
  read_and_drain(tb, 5, dropped, 1, key);

  bench.score.check_log();
  finish(bench);
}

// A partial write whose read-modify-write read fails: tampered ciphertext, poison, error response
SME_SHARED_TEST(d_gcm_rmw_fail, BuiltGcmBench, bench, 1) {
  tb.set_watchdog(bench.start_cycle + 3000000);
  const uint8_t key = 17;
  commit_gcm(bench, key, 170);

  uint64_t base = page_addr(20);
  write_and_drain(tb, 1, base, 8, key);

  // tampered ciphertext: write dropped, B SLVERR, DATA_TAG, counter unchanged
  uint64_t tampered = base + 0x40;
  tb.dram.flip_bit(tampered, 301);
  bench.model.tamper(tampered, tb.dram.peek(tampered));
  tb.cache.write(2, tampered, 0, key, random_lines(tb, 1), {0x0000FFFF0000ull});
  tb.drain();
  read_and_drain(tb, 3, tampered, 1, key);

  // poison and an error response on the read half
  uint64_t poisoned = base + 0x80, errored = base + 0xC0;
  bench.score.set_read_fault(poisoned, sme_ref::ReadFault::Poison);
  bench.score.set_read_fault(errored, sme_ref::ReadFault::Error);
  tb.cache.write(4, poisoned, 1, key, random_lines(tb, 2), {0xFFull, 0xFF00ull});
  tb.drain();
  bench.score.set_read_fault(poisoned, sme_ref::ReadFault::None);
  bench.score.set_read_fault(errored, sme_ref::ReadFault::None);
  read_and_drain(tb, 5, poisoned, 2, key);

  // full writes afterwards take the next minor, which the monitor checks at DRAM
  write_and_drain(tb, 6, tampered, 3, key);
  read_and_drain(tb, 7, base, 8, key);

  // a partial write in the middle of other traffic to the line
  tb.dram.flip_bit(base, 7);
  bench.model.tamper(base, tb.dram.peek(base));
  tb.cache.write(8, base, 0, key, random_lines(tb, 1), {0x8000000000000001ull});
  tb.cache.read(9, base, 0, key);
  tb.cache.write(10, base, 0, key, random_lines(tb, 1));
  tb.cache.read(11, base, 0, key);
  tb.drain();

  bench.score.check_log();
  finish(bench);
}

// COMMIT and ZEROIZE of a GCM key ID while its reads wait for DRAM
SME_SHARED_TEST(d_gcm_key_update, BuiltGcmBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 3000000);
  const uint8_t key = 21, other = 22;
  commit_gcm(bench, key, 210);
  commit_gcm(bench, other, 220);
  tb.dram.config.read_lat_min = 100;
  tb.dram.config.read_lat_max = 100;

  uint64_t base = page_addr(40);
  write_and_drain(tb, 1, base, 16, key);
  write_and_drain(tb, 2, base + kPageBytes, 16, other);

  // reads accepted, then a new key for the key ID while their DRAM reads are out
  std::vector<BurstPtr> early;
  for (int n = 0; n < 8; ++n) early.push_back(tb.cache.read(uint16_t(n), base + uint64_t(n) * 128, 1, key));
  tb.cache.read(9, base + kPageBytes, 15, other);
  tb.run_until([&] { return std::all_of(early.begin(), early.end(), [](const BurstPtr& b) { return b->accepted; }); },
               2000, "reads to be accepted");
  tb.keys.issue(KCMD_LOAD_DATA, 0, 0, make_key(211));
  tb.keys.issue(KCMD_COMMIT, key, MODE_GCM);
  tb.tick(2);
  tb.cache.read(10, base, 1, key);
  tb.cache.read(11, base + 0x400, 0, key);
  tb.drain();

  // the new key writes its own lines, then a ZEROIZE with their reads out
  write_and_drain(tb, 12, base + 0x800, 8, key);
  early.clear();
  for (int n = 0; n < 8; ++n) early.push_back(tb.cache.read(uint16_t(n), base + 0x800 + uint64_t(n) * 64, 0, key));
  tb.run_until([&] { return std::all_of(early.begin(), early.end(), [](const BurstPtr& b) { return b->accepted; }); },
               2000, "reads to be accepted");
  tb.keys.issue(KCMD_ZEROIZE, key);
  tb.tick(1);
  tb.cache.read(13, base + 0x800, 3, key);
  tb.cache.read(14, base + kPageBytes, 15, other);
  tb.drain();

  bench.score.check_log();
  finish(bench);
}
