// Tampered lines and slots found by a re-encryption keep failing, whatever the attacker writes next
#include "f_rekey_common.h"

using namespace sme_tb;
using namespace f_tests;

// A flipped data line is found by the re-encryption of its page (REKEY_TAG, no lockdown with
// LOCKDOWN_EN set) and rewritten as zeros with a zero tag. The attacker then complements the
// stored tag, writes other data under it and replays the line's last valid ciphertext and tag;
// every read fails until the line is written again.
SME_SHARED_TEST(f_rekey_flipped, BuiltRekeyBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 6000000);
  const uint8_t key = 50;
  commit_gcm(bench, key, 500 + tb.seed());
  const sme_ref::RegionMap& region = bench.monitor.region();

  uint64_t page_index = 600 + tb.seed();
  uint64_t page = page_addr(page_index);
  fill_lines(tb, page, 16, key);
  tb.drain();
  uint64_t victim = page + 4 * 64, hammered = page + 12 * 64;
  uint64_t mac_line = region.mac_line_addr(victim);
  unsigned slot = region.mac_slot(victim);
  Line valid_data = tb.dram.peek(victim);
  sme_ref::MacSlot valid_slot = bench.model.gcm().slot(victim);

  int bit = int(tb.rand(0, 511));
  tb.dram.flip_bit(victim, bit);
  bench.model.tamper(victim, tb.dram.peek(victim));
  tb.note("flipped bit %d of line 0x%010llx", bit, (unsigned long long)victim);

  // the overflow finds the flipped line
  lockdown_enable(bench, true);
  hammer(tb, hammered, key, 63);
  tb.drain();
  uint32_t rekeys = read_rekeys(bench);
  tb.check(rekeys == 1, "SME_STAT_REKEYS %u after the overflow", rekeys);
  uint32_t status = bench.score.read_reg(REG_STATUS).data;
  tb.check(!(status & 8), "SME_STATUS 0x%08x: REKEY_TAG locked integrity mode down", status);
  bench.score.check_log();
  lockdown_enable(bench, false);

  // zeros with a zero tag in DRAM, under the line's own key ID, and a read fails
  read_lines(tb, {{victim, key}});
  check_page_metadata(bench, key, page_index);
  tb.check(tb.dram.peek(victim) == Line{}, "line 0x%010llx after a failed re-encryption holds %s, expected zeros",
           (unsigned long long)victim, hex_line(tb.dram.peek(victim)).c_str());
  sme_ref::MacSlot stored = sme_ref::get_mac_slot(tb.dram.peek(mac_line), slot);
  tb.check(stored.tag == 0 && stored.keyid == key, "slot of the failed line: tag 0x%014llx key ID %u",
           (unsigned long long)stored.tag, stored.keyid);
  bench.score.check_log();

  // each rewrite is read back from DRAM, sweeping again if the MAC line was still cached
  auto attack_and_read = [&](const char* what) {
    for (int round = 0;; ++round) {
      uint64_t at = tb.cycle();
      read_lines(tb, {{victim, key}});
      if (tb.dram.last_read(mac_line) > at) break;
      tb.check(round < 2, "%s: the MAC line was not read back after three sweeps", what);
      sweep(bench, key);
    }
    bench.score.check_log();
  };

  Line complement{};
  for (int k = 0; k < 7; ++k) complement[8 * slot + k] = 0xFF;
  tb.dram.flip_bits(mac_line, complement);
  attack_and_read("complemented tag");

  Line other = tb.random_line();
  tb.dram.poke(victim, other);
  bench.model.tamper(victim, other);
  sweep(bench, key);
  attack_and_read("other data under the complemented tag");

  sweep(bench, key);
  Line mac = tb.dram.peek(mac_line);
  sme_ref::set_mac_slot(mac, slot, valid_slot);
  tb.dram.poke(mac_line, mac);
  tb.dram.poke(victim, valid_data);
  bench.model.tamper(victim, valid_data);
  attack_and_read("replay of the last valid line and tag");

  // a partial write still fails its read, a full write restores the line
  write_line(tb, 1, victim, key, 0x00000000FFFF0000ull);
  tb.drain();
  write_line(tb, 1, victim, key);
  tb.drain();
  read_lines(tb, {{victim, key}});
  bench.score.check_log();

  check_stats(bench);
  finish(bench);
}

// The MAC line of eight lines of the page is out of the cache and comes back poisoned when the
// re-encryption fetches it. The poison is logged once, as META_POISON with key ID 0, and those
// lines are rewritten as zeros with a zero tag under key ID 0 until they are written again.
SME_SHARED_TEST(f_rekey_mac_poison, BuiltRekeyBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 6000000);
  const uint8_t key = 51;
  commit_gcm(bench, key, 510 + tb.seed());
  uint64_t page_index = 1200 + tb.seed();
  uint64_t page = page_addr(page_index);
  rekey_mac_fault(bench, key, page_index, true, false);

  // a full write restores a line
  write_line(tb, 1, page + 17 * 64, key);
  tb.drain();
  read_lines(tb, {{page + 17 * 64, key}});
  bench.score.check_log();

  check_stats(bench);
  finish(bench);
}

// Lines 0 to 23 of a page are written and line 3 is taken to minor 63. Once the page's metadata
// is back in DRAM, the bus attacker sets the reserved bit in the slot of one line of MAC lines 2
// to 7, leaving its tag alone, and the next write of line 3 re-encrypts the page. The fetched slot
// must fail that line with REKEY_TAG (no lockdown with LOCKDOWN_EN set), and the line is rewritten
// as zeros with a zero tag under its own key ID, with the reserved bit clear, until it is written.
SME_SHARED_TEST(f_rekey_slot_reserved, BuiltRekeyBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 6000000);
  const uint8_t key = uint8_t(53 % tb.num_keys());
  commit_gcm(bench, key, 530 + tb.seed());
  const sme_ref::RegionMap& region = bench.monitor.region();

  uint64_t page_index = 1400 + tb.seed();
  uint64_t page = page_addr(page_index);
  uint64_t hammered = page + 3 * 64;
  fill_lines(tb, page, 24, key);
  hammer(tb, hammered, key, 62);
  tb.drain();

  // sweep until the victim's MAC line has been written back
  uint64_t victim = page + tb.rand(16, 23) * 64;
  uint64_t mac_line = region.mac_line_addr(victim);
  unsigned slot_index = region.mac_slot(victim);
  for (int round = 1;; ++round) {
    sweep(bench, key);
    if (sme_ref::get_mac_slot(tb.dram.peek(mac_line), slot_index).keyid == key) break;
    tb.check(round < 3, "MAC line 0x%010llx not written back after three sweeps",
             static_cast<unsigned long long>(mac_line));
  }

  // reserved bit in DRAM and in the model's copy of the line
  Line mac = tb.dram.peek(mac_line);
  sme_ref::MacSlot slot = sme_ref::get_mac_slot(mac, slot_index);
  slot.reserved = true;
  sme_ref::set_mac_slot(mac, slot_index, slot);
  tb.dram.poke(mac_line, mac);
  bench.model.tamper_slot(victim, slot);
  tb.note("reserved bit set in slot %u of MAC line 0x%010llx", slot_index, static_cast<unsigned long long>(mac_line));

  // the overflow fetches the slot
  lockdown_enable(bench, true);
  uint64_t start = tb.cycle();
  write_line(tb, 1, hammered, key);
  tb.drain();
  tb.check(tb.dram.last_read(mac_line) > start, "the MAC line 0x%010llx was not fetched by the re-encryption",
           static_cast<unsigned long long>(mac_line));
  uint32_t rekeys = read_rekeys(bench);
  tb.check(rekeys == 1, "SME_STAT_REKEYS %u after the overflow", rekeys);
  uint32_t status = bench.score.read_reg(REG_STATUS).data;
  tb.check(!(status & 8), "SME_STATUS 0x%08x: REKEY_TAG locked integrity mode down", status);
  bench.score.check_log();
  lockdown_enable(bench, false);

  // every line reads as the model predicts, the failed one with SLVERR
  std::map<uint64_t, uint8_t> lines;
  for (unsigned i = 0; i < 24; ++i) lines[page + i * 64] = key;
  read_lines(tb, lines);
  bench.score.check_log();
  check_page_metadata(bench, key, page_index);
  tb.check(tb.dram.peek(victim) == Line{}, "line 0x%010llx after a failed re-encryption holds %s, expected zeros",
           static_cast<unsigned long long>(victim), hex_line(tb.dram.peek(victim)).c_str());
  sme_ref::MacSlot stored = sme_ref::get_mac_slot(tb.dram.peek(mac_line), slot_index);
  tb.check(stored.tag == 0 && stored.keyid == key && !stored.reserved,
           "slot of the failed line: tag 0x%014llx key ID %u reserved %d", static_cast<unsigned long long>(stored.tag),
           stored.keyid, stored.reserved);

  // a full write restores the line
  write_line(tb, 1, victim, key);
  tb.drain();
  read_lines(tb, {{victim, key}});
  bench.score.check_log();

  check_stats(bench);
  finish(bench);
}
