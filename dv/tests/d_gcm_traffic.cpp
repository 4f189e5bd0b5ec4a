// Random integrity traffic on several key IDs, checked beat by beat and write by write at DRAM
#include <algorithm>
#include <memory>
#include <numeric>

#include "d_gcm_common.h"
#include "sme_tb_port.h"
#include "../../include/sme_regs.h"

using namespace sme_tb;
using namespace d_tests;

namespace {

std::vector<uint8_t> pick_keyids(Tb& tb, unsigned count) {
  std::vector<uint8_t> pool(size_t(tb.num_keys() - 2));
  std::iota(pool.begin(), pool.end(), uint8_t(2));
  std::shuffle(pool.begin(), pool.end(), tb.rng());
  pool.resize(count);
  return pool;
}

struct PrefetchCounts {
  uint32_t issued = 0;
  uint32_t used = 0;
};

PrefetchCounts read_prefetch_counts(Tb& tb) {
  ApbResult issued = tb.apb_read(SME_REG_STAT_PF_ISSUED);
  ApbResult used = tb.apb_read(SME_REG_STAT_PF_USED);
  tb.check(!issued.slverr && !used.slverr, "prefetch statistics registers refused");
  return {issued.data, used.data};
}

}  // namespace

// Bursts of every shape and partial strobes on three key IDs, reads of lines never written, two
// key IDs on one line, then a sweep that pushes the metadata out and a read-back of every line
SME_SHARED_TEST(d_gcm_traffic, BuiltGcmBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 4000000);
  noisy_ports(tb);
  const sme_ref::RegionMap& region = bench.monitor.region();
  const PrefetchCounts before = read_prefetch_counts(tb);
  auto reads = std::make_shared<std::array<uint64_t, 2>>();  // metadata, counter lines
  tb.on_cycle.push_back([reads, &region](const Snapshot& snap) {
    if (!snap.m.ar.fire()) return;
    sme_ref::MetaKind kind = region.meta_kind(line_of(snap.m.ar.addr));
    if (kind != sme_ref::MetaKind::None) (*reads)[0]++;
    if (kind == sme_ref::MetaKind::Counter) (*reads)[1]++;
  });

  std::vector<uint8_t> keyids = pick_keyids(tb, 3);
  tb.note("key IDs %u %u %u", keyids[0], keyids[1], keyids[2]);
  GcmTraffic traffic(tb);
  traffic.keyids = keyids;
  for (size_t k = 0; k < keyids.size(); ++k) {
    commit_gcm(bench, keyids[k], 100 * tb.seed() + k);
    for (uint64_t n = 0; n < 6; ++n) traffic.pages[keyids[k]].push_back(k * 4096 + n * tb.rand(1, 600));
  }

  // random traffic
  traffic.run(400);
  tb.drain();

  // lines never written read as zeros, INCR and WRAP
  for (size_t k = 0; k < keyids.size(); ++k) {
    uint64_t page = page_addr(50000 + k);
    tb.cache.read(uint16_t(k), page, 63, keyids[k]);
    tb.cache.read(uint16_t(k), page + 0x5C0, 15, keyids[k], BURST_WRAP);
  }
  tb.drain();

  // two key IDs on one line: the reader other than the last writer gets SLVERR
  uint64_t shared = page_addr(60000) + 0x140;
  uint8_t first = keyids[0], second = keyids[1];
  tb.cache.write(1, shared, 0, first, random_lines(tb, 1));
  tb.drain();
  tb.cache.write(2, shared, 0, second, random_lines(tb, 1));
  tb.drain();
  tb.cache.read(3, shared, 0, first);
  tb.cache.read(4, shared, 0, second);
  tb.drain();
  tb.cache.write(5, shared, 0, first, random_lines(tb, 1), {0x00FFFF00ull});
  tb.drain();
  tb.cache.read(6, shared, 0, second);
  tb.drain();

  // back to back on one line, the order of the W beats decides
  tb.cache.write(7, shared, 0, first, random_lines(tb, 1));
  tb.cache.write(8, shared, 0, second, random_lines(tb, 1));
  tb.drain();
  tb.cache.read(9, shared, 0, first);
  tb.cache.read(10, shared, 0, second);
  tb.drain();
  bench.score.check_log();

  // metadata pushed out to DRAM, then every line read back through it
  sweep_metadata(bench, keyids[2], 100000, 2048);
  read_back(bench, traffic.written);
  finish(bench);

  tb.check(bench.monitor.data_writes() > 0 && bench.monitor.mac_slots() > 0 && bench.monitor.counter_writes() > 0,
           "integrity traffic left no data, MAC or counter write at DRAM");

  // Prefetch reads depend on timing, so they are printed. Each issued prefetch is one counter
  // line read, and the node reads of its walk are not told apart from those of demand walks.
  const PrefetchCounts after = read_prefetch_counts(tb);
  const uint64_t meta_reads = (*reads)[0];
  const uint64_t counter_reads = (*reads)[1];
  tb.check(after.used <= after.issued, "SME_STAT_PF_USED %u exceeds SME_STAT_PF_ISSUED %u", after.used, after.issued);
  const uint32_t issued = after.issued - before.issued;
  tb.note("prefetches issued %u, used %u, metadata reads %llu, counter line reads %llu", issued,
          after.used - before.used, (unsigned long long)meta_reads, (unsigned long long)counter_reads);
  tb.check(meta_reads > 0 && counter_reads > 0, "no metadata read seen at DRAM");
  tb.measure("traffic_prefetch_issued", double(issued));
  tb.measure("traffic_metadata_reads", double(meta_reads));
  tb.measure("traffic_prefetch_share_of_metadata_reads", double(issued) / double(meta_reads));
  tb.measure("traffic_prefetch_share_of_counter_reads", double(issued) / double(counter_reads));
}
