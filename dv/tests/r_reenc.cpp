// Page re-encryption with lines of several key IDs, a tampered line and a zeroized owner
#include "d_gcm_common.h"

using namespace sme_tb;
using namespace d_tests;

// Key IDs A and B own lines of one page, C owns two lines and is then zeroized, and one
// line of A is tampered in DRAM. Hammering a line of A overflows the page while reads of
// both owners run. Every line then reads back what the model predicts: A and B their
// data, the tampered line a tag failure, C refused. REKEY_TAG and REKEY_KEY are logged.
SME_SHARED_TEST(r_reenc_owners, BuiltGcmBench, bench, 1) {
  tb.set_watchdog(bench.start_cycle + 3000000);
  // 21 to 23 on the default build, 5 to 7 with 16 key IDs
  const uint8_t key_a = uint8_t(21 % tb.num_keys());
  const uint8_t key_b = uint8_t(22 % tb.num_keys());
  const uint8_t key_c = uint8_t(23 % tb.num_keys());
  commit_gcm(bench, key_a, 210);
  commit_gcm(bench, key_b, 220);
  commit_gcm(bench, key_c, 230);

  uint64_t page = page_addr(91);
  std::map<uint64_t, uint8_t> owner;
  auto write = [&](uint16_t id, uint64_t addr, int beats, uint8_t keyid) {
    tb.cache.write(id, addr, uint8_t(beats - 1), keyid, random_lines(tb, beats));
    for (int k = 0; k < beats; ++k) owner[addr + 64 * k] = keyid;
  };

  write(1, page, 8, key_a);
  write(2, page + 8 * 64, 8, key_b);
  write(3, page + 20 * 64, 1, key_c);
  write(4, page + 50 * 64, 1, key_c);
  write(5, page + 30 * 64, 1, key_a);
  write(6, page + 30 * 64, 1, key_b);
  write(7, page + 40 * 64, 1, key_a);
  tb.drain();

  // A flipped ciphertext bit fails the re-encryption's check
  uint64_t tampered = page + 40 * 64;
  tb.dram.flip_bit(tampered, 77);
  bench.model.tamper(tampered, tb.dram.peek(tampered));

  expect_key_status(bench, KCMD_ZEROIZE, key_c, 0, {}, KSTAT_OK, "ZEROIZE of C");

  // Line 5 was written once, so the 63rd write here overflows
  uint64_t hammered = page + 5 * 64;
  for (int n = 0; n < 70; ++n) {
    tb.cache.write(uint16_t(8 + n % 3), hammered, 0, key_a, random_lines(tb, 1),
                   {n % 7 == 6 ? 0xFFFF0000FFFF0000ull : kAllStrobes});
    if (n % 8 == 3) tb.cache.read(12, page + 8 * 64, 7, key_b);
    if (n % 8 == 7) tb.cache.read(13, page, 7, key_a);
    while (tb.cache.pending() > 8) tb.tick();
  }
  tb.drain();

  // The two REKEY_KEY lines and the REKEY_TAG line between them are logged in line order
  tb.tick(100);
  std::vector<sme_ref::Registers::LogEntry> seen;
  uint32_t waiting = tb.apb_read(REG_LOG_STATUS).data & 0x1F;
  for (uint32_t n = 0; n < waiting; ++n) {
    uint32_t addr_lo = tb.apb_read(REG_LOG_ADDR_LO).data;
    uint32_t addr_hi = tb.apb_read(REG_LOG_ADDR_HI).data;
    uint32_t info = tb.apb_read(REG_LOG_INFO).data;
    sme_ref::Registers::LogEntry entry;
    entry.log_class = sme_ref::LogClass(info & 0xF);
    entry.keyid = (info >> 8) & 0x7F;
    entry.addr = uint64_t(addr_hi & 0xFF) << 32 | addr_lo;
    seen.push_back(entry);
    tb.apb_write(REG_LOG_POP, 1);
  }
  std::string errors = bench.model.compare_log(seen);
  for (auto& entry : seen) bench.model.log_popped(entry);
  tb.check(errors.empty(), "error log after the overflow: %s", errors.c_str());
  std::vector<uint64_t> order;
  for (auto& entry : seen) order.push_back(entry.addr);
  std::vector<uint64_t> lines{page + 20 * 64, tampered, page + 50 * 64};
  tb.check(order == lines, "re-encryption log holds %zu entries, not lines 20, 40 and 50 in that order%s",
           order.size(),
           order.size() == 3 ? strf(" (0x%010llx, 0x%010llx, 0x%010llx)", (unsigned long long)order[0],
                                    (unsigned long long)order[1], (unsigned long long)order[2])
                                   .c_str()
                             : "");

  read_back(bench, owner);
  tb.cache.read(14, page + 60 * 64, 3, key_a);
  tb.drain();

  // The failed line takes new writes again
  tb.cache.write(15, tampered, 0, key_a, random_lines(tb, 1));
  tb.drain();
  tb.cache.read(16, tampered, 0, key_a);
  tb.drain();

  tb.check(bench.model.gcm().overflows() == 1, "model counted %llu overflows, expected 1",
           (unsigned long long)bench.model.gcm().overflows());
  finish(bench);
}
