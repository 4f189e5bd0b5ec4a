// Region build through SME_REGION_CTRL.BUILD: refusals, status, the DRAM image it leaves
#include "d_gcm_common.h"

using namespace sme_tb;
using namespace d_tests;

namespace {

void expect_pslverr(GcmBench& bench, uint16_t addr, uint32_t data, bool expected, const char* step) {
  ApbResult result = bench.score.write_reg(addr, data);
  bench.tb.check(result.slverr == expected, "%s: write 0x%03x = 0x%x PSLVERR %d, expected %d", step, addr, data,
                 result.slverr, expected);
}

}  // namespace

SME_TEST(d_gcm_build, 1) {
  GcmBench bench(tb);
  tb.set_watchdog(tb.cycle() + 3000000);
  tb.program_key(1, MODE_BYPASS, make_key(1));
  program_region(bench);

  // before the first build
  expect_pslverr(bench, REG_REGION_CTRL, 2, true, "BUILD with ENABLE 0");
  expect_pslverr(bench, REG_REGION_CTRL, 3, true, "BUILD without an internal key");
  bench.score.read_reg(REG_REGION_CTRL);
  bench.score.read_reg(REG_STATUS);
  expect_key_status(bench, KCMD_LOAD_DATA, 0, 0, make_key(5), KSTAT_OK, "LOAD_DATA");
  expect_key_status(bench, KCMD_COMMIT, 5, MODE_GCM, {}, KSTAT_NOT_BUILT, "GCM before the build");
  commit_internal(bench, 2);
  expect_pslverr(bench, REG_REGION_CTRL, 1, false, "ENABLE alone");
  expect_pslverr(bench, REG_REGION_CTRL, 2, true, "BUILD in a write that clears ENABLE");
  bench.score.read_reg(REG_REGION_CTRL);

  // bypass traffic below the region keeps running through the build
  bench.monitor.start_build(3);
  bench.score.read_reg(REG_STATUS);
  for (int n = 0; n < 8; ++n) {
    tb.cache.write(uint16_t(n), kPlainBase + uint64_t(n) * 0x1000, 15, 1, random_lines(tb, 16));
    tb.cache.read(uint16_t(n), kPlainBase + uint64_t(n) * 0x1000, 15, 1);
  }

  // refusals while it runs
  expect_pslverr(bench, REG_REGION_CTRL, 3, true, "BUILD during a build");
  expect_pslverr(bench, REG_REGION_CTRL, 1, true, "ENABLE during a build");
  expect_pslverr(bench, REG_REGION_CTRL, 0, true, "ENABLE cleared during a build");
  expect_pslverr(bench, REG_PROT_SIZE, 1, true, "region size during a build");
  expect_key_status(bench, KCMD_LOAD_DATA, 0, 0, make_key(3), KSTAT_OK, "LOAD_DATA");
  expect_key_status(bench, KCMD_COMMIT_INTERNAL, 0, 0, {}, kInUse, "COMMIT_INTERNAL during a build");
  expect_key_status(bench, KCMD_LOAD_DATA, 0, 0, make_key(5), KSTAT_OK, "LOAD_DATA");
  expect_key_status(bench, KCMD_COMMIT, 5, MODE_GCM, {}, KSTAT_NOT_BUILT, "GCM during the build");
  bench.score.read_reg(REG_REGION_CTRL);
  uint32_t status = bench.score.read_reg(REG_STATUS, false).data;
  tb.check((status & 0x10) && bench.monitor.build_bs() < bench.monitor.build_lines(),
           "build over before its refusals were checked (STATUS 0x%08x, %llu of %llu lines acknowledged)", status,
           (unsigned long long)bench.monitor.build_bs(), (unsigned long long)bench.monitor.build_lines());

  // every counter line and node written once with its B, then the image
  bench.monitor.wait_built();

  // after the build
  expect_pslverr(bench, REG_REGION_CTRL, 3, true, "BUILD with the internal key of the last build");
  commit_gcm(bench, 5, 50);
  expect_pslverr(bench, REG_REGION_CTRL, 3, true, "BUILD with a GCM key ID");
  expect_pslverr(bench, REG_REGION_CTRL, 0, true, "ENABLE cleared with a GCM key ID");
  expect_key_status(bench, KCMD_LOAD_DATA, 0, 0, make_key(4), KSTAT_OK, "LOAD_DATA");
  expect_key_status(bench, KCMD_COMMIT_INTERNAL, 0, 0, {}, kInUse, "COMMIT_INTERNAL with a GCM key ID");

  // a little traffic on the built region: never-written lines, a write, its read
  tb.cache.read(1, page_addr(7), 7, 5);
  tb.cache.write(2, page_addr(9) + 0x200, 3, 5, random_lines(tb, 4));
  tb.drain();
  tb.cache.read(3, page_addr(9) + 0x200, 3, 5);
  tb.drain();

  // ENABLE 0 clears BUILT once no key ID is in GCM mode
  expect_key_status(bench, KCMD_ZEROIZE, 5, 0, {}, KSTAT_OK, "ZEROIZE");
  expect_pslverr(bench, REG_REGION_CTRL, 0, false, "ENABLE cleared");
  bench.score.read_reg(REG_STATUS);
  tb.check((tb.apb_read(REG_STATUS).data & 4) == 0, "BUILT still set after ENABLE was cleared");
  expect_key_status(bench, KCMD_LOAD_DATA, 0, 0, make_key(5), KSTAT_OK, "LOAD_DATA");
  expect_key_status(bench, KCMD_COMMIT, 5, MODE_GCM, {}, KSTAT_NOT_BUILT, "GCM after ENABLE was cleared");

  finish(bench);
  tb.check(bench.monitor.data_writes() == 4, "%llu GCM data writes, expected 4",
           (unsigned long long)bench.monitor.data_writes());
}
