// Partial writes whose read-modify-write read fails on its counter line or on a tree node
#include "e_bank_c.h"

using namespace sme_tb;
using namespace d_tests;
using namespace bank_c;

namespace {

constexpr uint64_t kPartial = 0x0000FFFF0000ull;

struct RmwMetaBench {
  GcmBench& bench;
  Tb& tb;
  const uint8_t key = 9;
  std::unique_ptr<Pages> pages;

  explicit RmwMetaBench(BuiltGcmBench& built) : bench(built), tb(built.tb) {
    commit_gcm(bench, key, 90 + tb.seed());
    pages = std::make_unique<Pages>(tb, bench.monitor.region());
  }

  void write(uint64_t line, uint64_t strobes = kAllStrobes) {
    tb.cache.write(uint16_t(tb.rand(0, 7)), line, 0, key, {tb.random_line()}, {strobes});
    tb.drain();
  }
  void read(uint64_t line) {
    tb.cache.read(uint16_t(8 + tb.rand(0, 7)), line, 0, key);
    tb.drain();
  }

  // The attacker flips one bit of a metadata line, and the partial write must fail on it with the
  // class given. The flip is then undone, and the line must read as before, so the counter did
  // not move. A full write and a read follow. A node's flip stays in its tag, because a flipped
  // version of the counter line below may be reported as CTR_TAG.
  void fail_partial(uint64_t line, uint64_t meta_line, sme_ref::LogClass log_class, const char* what) {
    Line good = tb.dram.peek(meta_line);
    int first_bit = log_class == sme_ref::LogClass::NodeTag ? 456 : 0;
    tb.dram.flip_bit(meta_line, int(tb.rand(uint64_t(first_bit), 511)));
    bench.model.expect_meta_failure(line, log_class, meta_line);
    uint64_t before = tb.cycle();
    write(line, kPartial);
    tb.check(tb.dram.last_read(meta_line) > before, "%s: metadata line 0x%010llx was not fetched for the partial write",
             what, (unsigned long long)meta_line);
    tb.dram.poke(meta_line, good);
    read(line);
    write(line, kPartial);
    write(line);
    read(line);
    bench.score.check_log();
    tb.note("%s: line 0x%010llx, metadata line 0x%010llx", what, (unsigned long long)line,
            (unsigned long long)meta_line);
  }
};

}  // namespace

// A cold page's counter line, the level-1 node of another cold subtree, and then the same two on
// pages whose lines were written and whose metadata was pushed back to DRAM
SME_SHARED_TEST(d_gcm_rmw_meta_fail, BuiltGcmBench, built, 1, 2) {
  RmwMetaBench meta(built);
  Pages& pages = *meta.pages;

  // never-written lines: the read half finds no data, but its counter lookup still walks
  uint64_t page = pages.fresh();
  meta.fail_partial(page_addr(page) + tb.rand(0, 63) * 64, pages.counter(page), sme_ref::LogClass::CtrTag,
                    "counter line of a cold page");
  uint64_t node_index = 0;
  do node_index = tb.rand(0, kPages / 8 - 1);
  while ([&] {
    for (uint64_t p = node_index * 8; p < node_index * 8 + 8; ++p)
      if (pages.used.count(p)) return true;
    return false;
  }());
  page = pages.take(node_index * 8 + tb.rand(0, 7));
  meta.fail_partial(page_addr(page) + tb.rand(0, 63) * 64, pages.node(page, 1), sme_ref::LogClass::NodeTag,
                    "level-1 node of a cold subtree");

  // a written line whose counter line went back to DRAM
  page = pages.fresh();
  uint64_t line = page_addr(page) + tb.rand(0, 63) * 64;
  uint64_t counter = pages.counter(page);
  uint64_t start = tb.cycle();
  meta.write(line);
  push_out(meta.bench, pages, counter, {}, meta.key);
  tb.check(tb.dram.last_write(counter) > start, "counter line 0x%010llx was not written back after %d reads in its set",
           (unsigned long long)counter, 3 * kWays);
  meta.fail_partial(line, counter, sme_ref::LogClass::CtrTag, "counter line of a written page");

  // a written line whose counter line and level-1 node both went back to DRAM
  page = pages.fresh();
  line = page_addr(page) + tb.rand(0, 63) * 64;
  counter = pages.counter(page);
  uint64_t node = pages.node(page, 1);
  start = tb.cycle();
  meta.write(line);
  push_out(meta.bench, pages, counter, {node}, meta.key);
  push_out(meta.bench, pages, node, {counter}, meta.key);
  tb.check(tb.dram.last_write(node) > start, "node 0x%010llx was not written back after %d reads in its set",
           (unsigned long long)node, 3 * kWays);
  meta.fail_partial(line, node, sme_ref::LogClass::NodeTag, "level-1 node of a written page");

  meta.bench.score.check_log();
  finish(meta.bench);
}
