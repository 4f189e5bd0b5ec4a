// Register corners that the other register tests leave out
#include "Vsme_top.h"
#include "b_common.h"

using namespace sme_tb;
using namespace b_tests;

// Writes of REGION_CTRL with byte lane 0 off complete without PSLVERR and change nothing,
// whether ENABLE and BUILD are set in the data or not
SME_TEST(b_reg_region_ctrl_strobes, 1) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 400000);
  program(bench, 1, MODE_BYPASS, 1);
  program(bench, 2, MODE_XTS, 2);

  const uint64_t prot = 0x2'0000'0000ull;
  const uint64_t meta = 0x1'C000'0000ull;
  bench.score.write_reg(REG_PROT_BASE_LO, static_cast<uint32_t>(prot));
  bench.score.write_reg(REG_PROT_BASE_HI, static_cast<uint32_t>(prot >> 32));
  bench.score.write_reg(REG_PROT_SIZE, 0);
  bench.score.write_reg(REG_META_BASE_LO, static_cast<uint32_t>(meta));
  bench.score.write_reg(REG_META_BASE_HI, static_cast<uint32_t>(meta >> 32));

  // Disabled: ENABLE stays 0
  for (uint8_t strb : {0x0, 0x2, 0xE}) {
    for (uint32_t data : {0x1u, 0x3u, 0xFFFFFFFFu}) {
      ApbResult result = bench.score.write_reg(REG_REGION_CTRL, data, strb);
      tb.check(!result.slverr, "REGION_CTRL 0x%08x with strobes 0x%x refused while disabled", data, strb);
      uint32_t value = bench.score.read_reg(REG_REGION_CTRL).data;
      tb.check((value & 1) == 0, "REGION_CTRL reads 0x%08x after 0x%08x with strobes 0x%x", value, data, strb);
    }
  }
  write_lines(tb, 1, prot, 2, 2);
  read_lines(tb, 2, prot, 2, 2);
  tb.drain();

  // Enabled: clearing without lane 0 leaves it enabled
  enable_region(bench, prot, 0, meta);
  for (uint8_t strb : {0x0, 0x4, 0xE}) {
    ApbResult result = bench.score.write_reg(REG_REGION_CTRL, 0, strb);
    tb.check(!result.slverr, "REGION_CTRL 0 with strobes 0x%x refused while enabled", strb);
    uint32_t value = bench.score.read_reg(REG_REGION_CTRL).data;
    tb.check((value & 1) == 1, "REGION_CTRL reads 0x%08x after 0 with strobes 0x%x", value, strb);
    bench.score.read_reg(REG_STATUS);
  }

  // The region still refuses what it refused before, and plain memory still works
  write_lines(tb, 3, prot + 0x1000, 2, 2);
  read_lines(tb, 4, prot + 0x1000, 2, 2);
  write_lines(tb, 5, meta, 1, 1);
  read_lines(tb, 6, 0x3'0000'0000ull, 2, 1);
  tb.drain();

  bench.score.write_reg(REG_REGION_CTRL, 0);
  bench.score.read_reg(REG_REGION_CTRL);
  finish(bench);
}

// More failing lines than the 16-bit lost count can hold: LOST stops at 0xFFFF and stays there
// once the log is popped and more lines fail
SME_TEST(b_reg_log_lost_saturates, 1) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 3000000);
  program(bench, 1, MODE_BYPASS, 1);
  program(bench, 2, MODE_XTS, 2);
  bench.score.write_reg(REG_IRQ_ENABLE, 2);

  const uint64_t base = 0x6'0000'0000ull;
  constexpr int kPages = 4;
  for (int page = 0; page < kPages; page++)
    for (int line = 0; line < 64; line++)
      bench.score.set_read_fault(base + page * 4096 + line * 64,
                                 tb.chance(0.5) ? sme_ref::ReadFault::Poison : sme_ref::ReadFault::Error);

  // 1,100 bursts of 64 failing lines, past 65,535 + 16
  constexpr int kBursts = 1100;
  // While lines are in flight the model may count a failure a few clocks apart from the
  // engine, so LOST is only checked to rise and never wrap until the traffic has drained
  int issued = 0;
  uint32_t lost_before = 0;
  while (issued < kBursts) {
    while (issued < kBursts && tb.cache.pending() < 8) {
      read_lines(tb, static_cast<uint16_t>(issued % 16), base + (issued % kPages) * 4096, 64, 1 + issued % 2);
      issued++;
    }
    tb.tick(50);
    if (issued % 100 == 0) {
      uint32_t lost = bench.score.read_reg(REG_LOG_STATUS, false).data >> 16;
      tb.check(lost >= lost_before, "LOST fell from %u to %u after %d bursts", lost_before, lost, issued);
      lost_before = lost;
    }
  }
  tb.drain(400000);
  tb.tick(100);

  uint32_t status = bench.score.read_reg(REG_LOG_STATUS).data;
  tb.check((status >> 16) == 0xFFFF, "LOG_STATUS 0x%08x after %d failing lines, LOST below 0xFFFF", status,
           kBursts * 64);
  tb.check((status & 0x1F) == sme_ref::kLogDepth, "LOG_STATUS 0x%08x, log not full", status);
  bench.score.read_reg(REG_IRQ_STATUS);
  tb.tick(2);
  tb.check(tb.top().irq == 1, "irq low with LOST pending and enabled");

  // Pop the full log (after an overflow only classes and key IDs can be matched), then ten
  // failures on the saturated count: they are kept and LOST does not move
  bench.score.check_log();
  bench.score.write_reg(REG_IRQ_STATUS, 3);
  read_lines(tb, 3, base + 0x2000, 10, 2);
  tb.drain();
  tb.tick(100);
  status = bench.score.read_reg(REG_LOG_STATUS).data;
  tb.check(status == 0xFFFF000Au, "LOG_STATUS 0x%08x after ten failures on a saturated count", status);
  bench.score.read_reg(REG_IRQ_STATUS);

  for (int page = 0; page < kPages; page++)
    for (int line = 0; line < 64; line++)
      bench.score.set_read_fault(base + page * 4096 + line * 64, sme_ref::ReadFault::None);
  read_lines(tb, 1, base, 16, 1);
  bench.score.finish(800000);
  bench.score.check_log();
}
