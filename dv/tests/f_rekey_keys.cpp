// Re-encryption of pages shared by two GCM key IDs, and key updates during a re-encryption
#include "f_rekey_common.h"

using namespace sme_tb;
using namespace f_tests;

namespace {

uint64_t nonzero_partial(Tb& tb) {
  uint64_t strobes = 0;
  while (strobes == 0) strobes = partial_strobes(tb);
  return strobes;
}

void expect_rekeys(GcmBench& bench, uint32_t expected) {
  uint32_t rekeys = read_rekeys(bench);
  bench.tb.check(rekeys == expected, "SME_STAT_REKEYS %u, expected %u", rekeys, expected);
}

}  // namespace

// Two key IDs on one page. The second overflows a line that the first wrote last, so the line
// takes the new data under the second key ID, and each key ID reads its own lines and gets
// SLVERR on the other's.
SME_SHARED_TEST(f_rekey_two_keys, BuiltRekeyBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 4000000);
  const uint8_t first = 40, second = 41;
  commit_gcm(bench, first, 400 + tb.seed());
  commit_gcm(bench, second, 410 + tb.seed());

  uint64_t page = page_addr(500 + tb.seed());
  std::map<uint64_t, uint8_t> owners;
  for (unsigned i = 0; i < 64; ++i) owners[page + i * 64] = i < 32 ? first : second;
  fill_lines(tb, page, 32, first);
  fill_lines(tb, page + 32 * 64, 32, second, 2);
  unsigned shared_index = unsigned(tb.rand(0, 31));
  uint64_t shared = page + shared_index * 64;

  // the second key ID takes the shared line to minor 62, the first writes it last at 63
  hammer(tb, shared, second, 61);
  tb.drain();
  write_line(tb, 1, shared, first);
  tb.drain();

  // a partial write of the second fails its read on the first's line and changes nothing
  write_line(tb, 2, shared, second, nonzero_partial(tb));
  tb.drain();

  // a full write of the second overflows the line
  write_line(tb, 2, shared, second);
  tb.drain();
  expect_rekeys(bench, 1);
  owners[shared] = second;
  read_lines(tb, owners);

  uint64_t first_line = page + ((shared_index + 1) % 32) * 64;
  uint64_t second_line = page + tb.rand(32, 63) * 64;
  read_lines(tb, {{shared, first}, {first_line, second}, {second_line, first}});
  bench.score.check_log();

  // the first key ID overflows one of its own lines; the shared line stays the second's
  hammer(tb, first_line, first, 64);
  tb.drain();
  expect_rekeys(bench, 2);
  read_lines(tb, owners);
  read_lines(tb, {{shared, first}, {first_line, second}, {second_line, first}});
  bench.score.check_log();

  check_stats(bench);
  finish(bench);
}

// COMMIT of the overflowing key ID issued right after the overflowing W beat, then ZEROIZE of
// the overflowing key ID the same way on a page shared with a second key ID, whose next overflow
// finds the zeroized key ID's lines
SME_SHARED_TEST(f_rekey_key_update, BuiltRekeyBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 4000000);
  const uint8_t key = 60, other = 61;
  commit_gcm(bench, key, 600 + tb.seed());
  commit_gcm(bench, other, 610 + tb.seed());

  // the page is re-encrypted under the key its lines were written with, and then the new key
  // no longer opens them
  uint64_t page = page_addr(700 + tb.seed());
  fill_lines(tb, page, 4, key);
  fill_lines(tb, page + 16 * 64, 8, other, 2);
  uint64_t hammered = page + 2 * 64;
  hammer(tb, hammered, key, 62);
  tb.drain();
  expect_key_status(bench, KCMD_LOAD_DATA, 0, 0, make_key(620 + tb.seed()), KSTAT_OK, "LOAD_DATA of the new key");
  BurstPtr overflow = write_line(tb, 1, hammered, key);
  tb.run_until([&] { return overflow->w_cycles.size() == 1; }, 5000, "the overflowing W beat");
  KeyCommandPtr commit = tb.keys.issue(KCMD_COMMIT, key, MODE_GCM);
  tb.run_until([&] { return commit->done; }, 200000, "the COMMIT during the re-encryption");
  tb.check(commit->status == KSTAT_OK, "COMMIT during the re-encryption answered %u", commit->status);
  tb.drain();
  tb.note("overflowing W beat at %llu, its B at %llu, COMMIT accepted at %llu and answered at %llu",
          (unsigned long long)overflow->w_cycles[0], (unsigned long long)overflow->b_cycle,
          (unsigned long long)commit->accept_cycle, (unsigned long long)commit->rsp_cycle);
  expect_rekeys(bench, 1);

  std::map<uint64_t, uint8_t> other_lines;
  for (unsigned i = 16; i < 24; ++i) other_lines[page + i * 64] = other;
  read_lines(tb, other_lines);
  read_lines(tb, {{hammered, key}, {page + 64, key}});
  write_line(tb, 1, page + 64, key);
  tb.drain();
  read_lines(tb, {{page + 64, key}});
  bench.score.check_log();

  // ZEROIZE of the other key ID right after its overflowing W beat
  uint64_t shared_page = page_addr(720 + tb.seed());
  fill_lines(tb, shared_page, 4, other, 2);
  fill_lines(tb, shared_page + 4 * 64, 60, key);
  uint64_t other_hammered = shared_page + 64;
  hammer(tb, other_hammered, other, 62);
  tb.drain();
  overflow = write_line(tb, 2, other_hammered, other);
  tb.run_until([&] { return overflow->w_cycles.size() == 1; }, 5000, "the overflowing W beat");
  KeyCommandPtr zeroize = tb.keys.issue(KCMD_ZEROIZE, other);
  tb.run_until([&] { return zeroize->done; }, 200000, "the ZEROIZE during the re-encryption");
  tb.check(zeroize->status == KSTAT_OK, "ZEROIZE during the re-encryption answered %u", zeroize->status);
  tb.drain();
  expect_rekeys(bench, 2);

  std::map<uint64_t, uint8_t> key_lines;
  for (unsigned i = 4; i < 64; ++i) key_lines[shared_page + i * 64] = key;
  read_lines(tb, key_lines);
  read_lines(tb, {{shared_page, other}});
  read_lines(tb, {{shared_page, key}});
  bench.score.check_log();

  // the next overflow finds four lines whose key ID is off: REKEY_KEY, no lockdown
  lockdown_enable(bench, true);
  hammer(tb, shared_page + 40 * 64, key, 64);
  tb.drain();
  expect_rekeys(bench, 3);
  bench.score.read_reg(REG_STATUS);
  lockdown_enable(bench, false);
  read_lines(tb, key_lines);
  bench.score.check_log();

  // programmed again, the other key ID fails on those lines until it writes them
  commit_gcm(bench, other, 630 + tb.seed());
  read_lines(tb, {{shared_page, other}, {shared_page + 3 * 64, other}});
  write_line(tb, 2, shared_page, other);
  tb.drain();
  read_lines(tb, {{shared_page, other}});
  bench.score.check_log();

  check_stats(bench);
  finish(bench);
}
