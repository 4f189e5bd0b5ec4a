// A region build that starts while data reads hold every DRAM read slot
#include <algorithm>

#include "Vsme_top.h"
#include "b_common.h"

using namespace sme_tb;
using namespace b_tests;

namespace {

constexpr uint64_t kProtBase = 0x1'0000'0000ull;
constexpr uint64_t kMetaBase = 0x2'0000'0000ull;
constexpr uint64_t kPlain = 0x3'0000'0000ull;

}  // namespace

// Bypass reads fill the read slots at 100 cycles of latency (as many as the tracker holds on
// the min build), then BUILD raises the metadata share. The reads above the data share must finish with their data, and the engine is reset
// in the middle of the build so that the test stays short.
SME_TEST(e_build_data_reads, 1) {
  std::vector<BurstPtr> reads;
  {
    Bench bench(tb);
    tb.set_watchdog(tb.cycle() + 400000);
    tb.dram.config.read_lat_min = 100;
    tb.dram.config.read_lat_max = 100;
    program(bench, 1, MODE_BYPASS, 1);
    for (int n = 0; n < 8; n++) {
      bench.score.preload(kPlain + n * 0x1000, tb.random_line());
      write_lines(tb, 2, kPlain + n * 0x1000 + 0x40, 63, 1);
    }
    tb.drain();
    enable_region(bench, kProtBase, 0, kMetaBase);
    bench.score.key_cmd(KCMD_LOAD_DATA, 0, 0, make_key(55));
    tb.check(bench.score.key_cmd(KCMD_COMMIT_INTERNAL) == KSTAT_OK, "COMMIT_INTERNAL refused");

    // The 32-entry build cannot hold more reads than it has tracker entries
    const int slots = std::min(90, tb.num_trk() - 4);
    for (int n = 0; n < 8; n++) reads.push_back(read_lines(tb, static_cast<uint16_t>(n), kPlain + n * 0x1000, 64, 1));
    tb.run_until([&] { return tb.dram.reads_outstanding() >= slots; }, 2000, "the read slots to fill");

    ApbResult build = tb.apb_write(REG_REGION_CTRL, 3);
    tb.check(!build.slverr, "BUILD refused with the read slots full");
    tb.check((tb.apb_read(REG_STATUS).data & 0x10) != 0, "no build running after BUILD");
    tb.run_until([&] { return std::all_of(reads.begin(), reads.end(), [](const BurstPtr& b) { return b->done; }); },
                 20000, "the data reads to finish under the build");
    for (const BurstPtr& read : reads)
      for (const auto& beat : read->beats)
        tb.check(beat.resp == RESP_OKAY && !beat.poison, "data read at 0x%010llx answered %u during the build",
                 static_cast<unsigned long long>(read->addr), beat.resp);
    tb.assert_reset();
    tb.tick(3);
  }

  // The new model starts at the reset, with DRAM as the build left it
  Bench bench(tb);
  for (auto& [line, data] : tb.dram.image()) bench.model.preload(line, data, tb.dram.poisoned(line));
  tb.release_reset();
  tb.wait_running();
  bench.score.read_reg(REG_STATUS);
  bench.score.read_reg(REG_REGION_CTRL);
  program(bench, 1, MODE_BYPASS, 2);
  for (int n = 0; n < 4; n++) read_lines(tb, static_cast<uint16_t>(n), kPlain + n * 0x1000, 16, 1);
  write_lines(tb, 9, kPlain + 0x8000, 4, 1);
  finish(bench);
}
