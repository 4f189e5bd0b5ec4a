// Registers: reset values, fields, region checks, lock, error log and interrupt
#include <algorithm>

#include "Vsme_top.h"
#include "b_common.h"

using namespace sme_tb;
using namespace b_tests;

namespace {

const uint16_t kMapped[] = {REG_ID,           REG_CTRL,         REG_STATUS,      REG_PROT_BASE_LO,
                            REG_PROT_BASE_HI, REG_PROT_SIZE,    REG_META_BASE_LO, REG_META_BASE_HI,
                            REG_REGION_CTRL,  REG_LOG_STATUS,   REG_LOG_ADDR_LO, REG_LOG_ADDR_HI,
                            REG_LOG_INFO,     REG_LOG_POP,      REG_IRQ_STATUS,  REG_IRQ_ENABLE};

void read_all(Bench& bench) {
  for (uint16_t addr : kMapped) bench.score.read_reg(addr);
}

// irq is registered, so it follows the model one cycle after the last change
void check_irq(Bench& bench) {
  bench.tb.tick(2);
  bench.tb.check(bench.tb.top().irq == bench.model.irq(), "irq %d, expected %d", bench.tb.top().irq, bench.model.irq());
}

}  // namespace

SME_TEST(b_reg_access, 1) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 800000);
  read_all(bench);

  // every word offset: unmapped ones complete with PSLVERR
  for (uint16_t addr = 0; addr < 0x1000; addr += 4) {
    bench.score.read_reg(addr);
    bool mapped = false;
    for (uint16_t known : kMapped) mapped |= known == addr;
    if (!mapped) bench.score.write_reg(addr, 0xFFFFFFFF);
  }

  // read-only registers ignore writes
  for (uint16_t addr : {REG_ID, REG_STATUS, REG_LOG_STATUS, REG_LOG_ADDR_LO, REG_LOG_ADDR_HI, REG_LOG_INFO}) {
    bench.score.write_reg(addr, 0xFFFFFFFF);
    bench.score.read_reg(addr);
  }

  // RW fields under random data and byte strobes
  const uint16_t writable[] = {REG_PROT_BASE_LO, REG_PROT_BASE_HI, REG_PROT_SIZE, REG_META_BASE_LO,
                               REG_META_BASE_HI, REG_IRQ_ENABLE};
  for (int n = 0; n < 200; n++) {
    uint16_t addr = writable[tb.rand(0, 5)];
    uint32_t data = static_cast<uint32_t>(tb.rng()());
    if (addr == REG_PROT_SIZE) data = (data & ~7u) | static_cast<uint32_t>(tb.rand(0, 4));  // 5 to 7 in b_reg_size_values
    bench.score.write_reg(addr, data, static_cast<uint8_t>(tb.rand(0, 15)));
    bench.score.read_reg(addr);
  }
  read_all(bench);

  // LOCKDOWN_EN is a plain bit; CFG_LOCK sets once
  bench.score.write_reg(REG_CTRL, 2);
  bench.score.read_reg(REG_CTRL);
  bench.score.write_reg(REG_CTRL, 0, 0x0);
  bench.score.read_reg(REG_CTRL);
  bench.score.write_reg(REG_CTRL, 0);
  bench.score.read_reg(REG_CTRL);
  check_irq(bench);
}

// Random region settings: ENABLE is accepted exactly when size, alignment and overlap allow it
SME_TEST(b_reg_region, 1, 2) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 2000000);
  program(bench, 1, MODE_BYPASS, 1);
  program(bench, 2, MODE_XTS, 2);

  for (int n = 0; n < 120; n++) {
    unsigned size_sel = static_cast<unsigned>(tb.rand(0, 4));
    uint64_t size = 1ull << (30 + std::min(size_sel, 4u));
    uint64_t prot = tb.chance(0.7) ? tb.rand(0, (1ull << 40) / size - 1) * size : tb.rand(0, 1023) << 30;
    uint64_t meta;
    switch (tb.rand(0, 3)) {
      case 0:
        meta = prot + size;
        break;
      case 1:
        meta = prot >= size / 4 ? prot - size / 4 : prot + size;
        break;
      case 2:
        meta = prot + (tb.rand(0, 3) * size / 4);
        break;
      default:
        meta = tb.rand(0, 4095) << 28;
    }
    meta &= (1ull << 40) - 1;

    bench.score.write_reg(REG_PROT_BASE_LO, static_cast<uint32_t>(prot));
    bench.score.write_reg(REG_PROT_BASE_HI, static_cast<uint32_t>(prot >> 32));
    bench.score.write_reg(REG_PROT_SIZE, size_sel);
    bench.score.write_reg(REG_META_BASE_LO, static_cast<uint32_t>(meta));
    bench.score.write_reg(REG_META_BASE_HI, static_cast<uint32_t>(meta >> 32));
    bench.score.write_reg(REG_REGION_CTRL, 1);
    bench.score.read_reg(REG_REGION_CTRL);
    bench.score.read_reg(REG_STATUS);

    // while enabled the bases and size are refused
    uint16_t frozen = static_cast<uint16_t>(REG_PROT_BASE_LO + 4 * tb.rand(0, 4));
    uint32_t junk = static_cast<uint32_t>(tb.rng()());
    if (frozen == REG_PROT_SIZE) junk = (junk & ~7u) | static_cast<uint32_t>(tb.rand(0, 4));
    bench.score.write_reg(frozen, junk);

    // traffic at the edges of both ranges
    uint64_t edges[] = {prot, prot + size - 64, prot + size, prot - 64, meta, meta + size / 4 - 64, meta + size / 4,
                        0x1000};
    for (uint64_t addr : edges) {
      addr &= (1ull << 40) - 64;
      unsigned keyid = tb.chance(0.5) ? 1 : 2;
      write_lines(tb, 1, addr, 1, keyid);
      read_lines(tb, 2, addr, 1, keyid);
    }
    tb.drain();

    bench.score.write_reg(REG_REGION_CTRL, 0);
    read_all(bench);
  }

  // CFG_LOCK freezes everything from 0x010 to 0x024, ENABLE included
  enable_region(bench, 0x40'0000'0000ull - (1ull << 30), 0, 0x20'0000'0000ull);
  bench.score.write_reg(REG_CTRL, 1);
  for (uint16_t addr = REG_PROT_BASE_LO; addr <= REG_REGION_CTRL; addr += 4) {
    bench.score.write_reg(addr, 0);
    bench.score.write_reg(addr, 0xFFFFFFF3);
  }
  bench.score.write_reg(REG_CTRL, 0);
  bench.score.write_reg(REG_CTRL, 2);
  read_all(bench);
  write_lines(tb, 1, 0x40'0000'0000ull - (1ull << 30), 2, 1);
  read_lines(tb, 2, 0x20'0000'0000ull, 2, 2);
  finish(bench);
}

// ENABLE toggled while bursts stream into the region, the carve-out and plain memory: each burst
// is checked against the state of its own AR or AW
SME_TEST(b_reg_enable_traffic, 1, 2) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 2000000);
  noisy_ports(tb, 0.1);
  program(bench, 1, MODE_BYPASS, 1);
  program(bench, 2, MODE_XTS, 2);
  const uint64_t prot = 0x2'0000'0000ull;
  const uint64_t meta = 0x1'C000'0000ull;
  enable_region(bench, prot, 0, meta);

  const uint64_t targets[] = {prot, prot + (1ull << 30) - 0x1000, meta, 0x3'0000'0000ull};
  for (int round = 0; round < 80; round++) {
    while (tb.cache.pending() < 24) {
      uint64_t page = targets[tb.rand(0, 3)];
      unsigned keyid = static_cast<unsigned>(tb.rand(1, 2));
      int beats = static_cast<int>(tb.rand(1, 4));
      uint64_t start = page + tb.rand(0, 60) * 64;
      if (tb.chance(0.5))
        write_lines(tb, static_cast<uint16_t>(tb.rand(0, 7)), start, beats, keyid);
      else
        read_lines(tb, static_cast<uint16_t>(tb.rand(0, 7)), start, beats, keyid);
    }
    bench.score.write_reg(REG_REGION_CTRL, round % 2);
    tb.tick(static_cast<int>(tb.rand(0, 30)));
  }
  finish(bench);
}

// PROT_SIZE holds any 3-bit value; only ENABLE refuses a size above 4
SME_TEST(b_reg_size_values, 1) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 200000);
  bench.score.write_reg(REG_META_BASE_HI, 0x80);
  for (uint32_t size_sel = 0; size_sel < 8; size_sel++) {
    bench.score.write_reg(REG_PROT_SIZE, size_sel);
    bench.score.read_reg(REG_PROT_SIZE);
    bench.score.write_reg(REG_REGION_CTRL, 1);
    bench.score.read_reg(REG_STATUS);
    bench.score.write_reg(REG_REGION_CTRL, 0);
  }
  bench.score.write_reg(REG_PROT_SIZE, 0xFFFFFFFF, 0x1);
  bench.score.read_reg(REG_PROT_SIZE);
  bench.score.write_reg(REG_REGION_CTRL, 1);
  read_all(bench);
}

// Error log: entries from controller faults and WLAST errors, pop, overflow and the interrupt
SME_TEST(b_reg_log_irq, 1) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 2000000);
  program(bench, 1, MODE_BYPASS, 1);
  program(bench, 2, MODE_XTS, 2);
  bench.score.write_reg(REG_IRQ_ENABLE, 3);
  check_irq(bench);

  // one entry of each class that this build can produce, one at a time so their order is known
  const uint64_t base = 0x7'0000'0000ull;
  bench.score.set_read_fault(base + 0x000, sme_ref::ReadFault::Poison);
  bench.score.set_read_fault(base + 0x040, sme_ref::ReadFault::Error);
  bench.score.set_read_fault(base + 0x080, sme_ref::ReadFault::Poison);
  bench.score.set_write_fault(base + 0x0C0, true);
  read_lines(tb, 1, base, 1, 1);
  tb.drain();
  check_irq(bench);
  read_lines(tb, 1, base + 0x40, 1, 2);
  tb.drain();
  write_lines(tb, 1, base + 0x80, 1, 2, BURST_INCR, {0xFF});
  tb.drain();
  write_lines(tb, 1, base + 0xC0, 1, 1);
  tb.drain();
  BurstPtr bad = write_lines(tb, 1, base + 0x100, 4, 2);
  bad->wlast = {0, 0, 1, 0};
  tb.drain();
  for (int n = 0; n < 3; n++) read_all(bench);

  // pop two with the strobe rules, clear LOG, see irq follow
  bench.score.write_reg(REG_LOG_POP, 1, 0x2);
  bench.score.write_reg(REG_LOG_POP, 2);
  read_all(bench);
  bench.score.write_reg(REG_LOG_POP, 1);
  read_all(bench);
  bench.score.write_reg(REG_IRQ_STATUS, 1);
  read_all(bench);
  check_irq(bench);

  // overflow: 20 more entries into a queue that holds 3
  for (int n = 0; n < 20; n++) {
    read_lines(tb, 1, base, 1, 1);
    tb.drain();
  }
  read_all(bench);
  check_irq(bench);
  bench.score.write_reg(REG_IRQ_ENABLE, 2);
  bench.score.write_reg(REG_IRQ_STATUS, 2);
  read_all(bench);
  check_irq(bench);
  bench.score.write_reg(REG_IRQ_ENABLE, 1);
  check_irq(bench);

  // drain the queue through the registers
  for (int n = 0; n < 17; n++) {
    bench.score.read_reg(REG_LOG_STATUS);
    bench.score.read_reg(REG_LOG_ADDR_LO);
    bench.score.read_reg(REG_LOG_ADDR_HI);
    bench.score.read_reg(REG_LOG_INFO);
    bench.score.write_reg(REG_LOG_POP, 1);
  }
  read_all(bench);
  bench.score.write_reg(REG_IRQ_STATUS, 3);
  check_irq(bench);

  bench.score.set_read_fault(base + 0x000, sme_ref::ReadFault::None);
  bench.score.set_read_fault(base + 0x040, sme_ref::ReadFault::None);
  bench.score.set_read_fault(base + 0x080, sme_ref::ReadFault::None);
  bench.score.set_write_fault(base + 0x0C0, false);
  read_lines(tb, 1, base, 4, 1);
  finish(bench);
}

namespace {

// A failed read and a second log event, swept over the clock distance between them
void log_collision(Tb& tb, bool protocol_error) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 1000000);
  program(bench, 1, MODE_BYPASS, 1);
  program(bench, 2, MODE_XTS, 2);
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 60;
  tb.dram.config.write_lat_min = 2;
  tb.dram.config.write_lat_max = 2;

  const uint64_t written = 0x7'1000'0000ull;
  const uint64_t poisoned = 0x7'1000'1000ull;
  const uint64_t failing = 0x7'1000'2000ull;
  if (!protocol_error) bench.score.set_write_fault(written, true);
  bench.score.set_read_fault(poisoned, sme_ref::ReadFault::Poison);
  bench.score.set_read_fault(failing, sme_ref::ReadFault::Error);

  for (int delay = 0; delay < 100; delay++) {
    unsigned keyid = delay % 2 ? 2 : 1;
    read_lines(tb, 1, delay % 3 ? poisoned : failing, 1, keyid);
    tb.tick(delay);
    BurstPtr write = write_lines(tb, 2, written, 2, keyid);
    if (protocol_error) write->wlast = {1, 0};
    tb.drain();
    try {
      check_log(bench);
    } catch (const Failure& failure) {
      uint32_t status = tb.apb_read(REG_LOG_STATUS).data;
      tb.fail("read issued %d clocks before the write (write W at cycle %llu), LOG_STATUS 0x%08x: %s", delay,
              static_cast<unsigned long long>(write->w_cycles.empty() ? 0 : write->w_cycles[0]), status, failure.what());
    }
  }
  finish(bench);
}

}  // namespace

// A DRAM write error and a failed read reach the log around the same clock; neither may be lost
SME_TEST(b_reg_log_collision, 1) { log_collision(tb, false); }

// The same with a WLAST error in place of the write error
SME_TEST(b_reg_log_collision_protocol, 1) { log_collision(tb, true); }
