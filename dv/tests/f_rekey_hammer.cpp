// Minor overflow of a hammered line, counted at the registers and in DRAM
#include "f_rekey_common.h"

using namespace sme_tb;
using namespace f_tests;

// Three blocks of 64 writes to one line and five more: exactly one re-encryption per block,
// seen in SME_STAT_REKEYS, in the line's counter and in the number of data writes at DRAM
SME_SHARED_TEST(f_rekey_hammer_count, BuiltRekeyBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 4000000);
  const uint8_t key = 21, other = 22;
  commit_gcm(bench, key, 210 + tb.seed());
  commit_gcm(bench, other, 220 + tb.seed());

  uint64_t page_index = 100 + tb.seed();
  uint64_t page = page_addr(page_index);
  unsigned hammered_index = unsigned(tb.rand(0, 63));
  uint64_t hammered = page + hammered_index * 64;

  // neighbours of both key IDs; the rest of the page is never written
  std::map<uint64_t, uint8_t> owners;
  for (unsigned i = 0; i < 64; ++i) owners[page + i * 64] = key;
  uint64_t neighbour_writes = 0;
  for (int n = 0; n < 6; ++n) {
    unsigned index = unsigned(tb.rand(0, 63));
    if (index == hammered_index) continue;
    uint8_t writer = n % 2 ? other : key;
    write_line(tb, 1, page + index * 64, writer);
    owners[page + index * 64] = writer;
    ++neighbour_writes;
  }
  tb.drain();

  // each block ends on the write that overflows; every seventh write is partial
  const int blocks = 3;
  uint64_t hammer_writes = 0;
  for (int block = 1; block <= blocks; ++block) {
    for (int n = 0; n < 64; ++n) {
      uint64_t strobes = n % 7 == 6 ? partial_strobes(tb) : kAllStrobes;
      write_line(tb, uint16_t(2 + n % 4), hammered, key, strobes);
      ++hammer_writes;
      while (tb.cache.pending() > 6) tb.tick();
    }
    tb.drain();

    uint32_t rekeys = read_rekeys(bench);
    tb.check(rekeys == hammer_writes / 64, "SME_STAT_REKEYS %u after %llu writes to one line, expected %llu", rekeys,
             (unsigned long long)hammer_writes, (unsigned long long)(hammer_writes / 64));
    sme_ref::GcmState::Counter counter = bench.model.gcm().counter(hammered);
    tb.check(counter.major == uint64_t(block) && counter.minor == 0, "model counter major %llu minor %u after block %d",
             (unsigned long long)counter.major, counter.minor, block);
    read_lines(tb, owners);
  }

  // five more writes overflow nothing
  hammer(tb, hammered, key, 5);
  hammer_writes += 5;
  tb.drain();
  uint32_t rekeys = read_rekeys(bench);
  tb.check(rekeys == blocks, "SME_STAT_REKEYS %u after %llu writes, expected %d", rekeys,
           (unsigned long long)hammer_writes, blocks);

  // metadata of the page back in DRAM, then the data lines, log and statistics
  check_page_metadata(bench, key, page_index);
  read_lines(tb, owners);
  check_stats(bench);
  uint64_t sweep_writes = uint64_t(bench.sweep_page - kSweepPage);
  finish(bench);

  // every line of the page written once per re-encryption, each under a fresh (key, IV)
  uint64_t expected = neighbour_writes + hammer_writes + uint64_t(blocks) * 63 + sweep_writes;
  tb.check(bench.monitor.data_writes() == expected,
           "%llu GCM data writes at DRAM, expected %llu (%llu neighbours, %llu hammer writes, %d re-encryptions of 63 "
           "lines, %llu sweep writes)",
           (unsigned long long)bench.monitor.data_writes(), (unsigned long long)expected,
           (unsigned long long)neighbour_writes, (unsigned long long)hammer_writes, blocks,
           (unsigned long long)sweep_writes);
  tb.check(bench.monitor.ivs_used() == bench.monitor.data_writes(), "%llu (key, IV) pairs for %llu data writes",
           (unsigned long long)bench.monitor.ivs_used(), (unsigned long long)bench.monitor.data_writes());
}
