// XTS lines in DRAM against OpenSSL for every burst shape, and read-modify-write
#include <algorithm>

#include "b_common.h"

using namespace sme_tb;
using namespace b_tests;

namespace {

// Plaintext the test itself wrote with full strobes, checked against EVP_aes_256_xts directly
struct Shadow {
  std::map<uint64_t, Line> plain;

  void record(const Burst& burst) {
    std::vector<uint64_t> lines = burst.line_addrs();
    for (size_t k = 0; k < lines.size(); k++) {
      if (burst.strb[k] == kAllStrobes)
        plain[lines[k]] = burst.data[k];
      else
        plain.erase(lines[k]);
    }
  }

  void check(Tb& tb, const sme_ref::Key& data_key, const sme_ref::Key& tweak_key) const {
    for (auto& [line, text] : plain) {
      Line expected = sme_ref::xts_encrypt(data_key, tweak_key, line, text);
      Line seen = tb.dram.peek(line);
      tb.check(seen == expected, "DRAM line 0x%010llx is not AES-256-XTS of what was written:\n  got      %s\n  expected %s",
               static_cast<unsigned long long>(line), hex_line(seen).c_str(), hex_line(expected).c_str());
    }
  }
};

}  // namespace

// INCR of 1 to 64 beats from aligned and unaligned starts, WRAP 2/4/8/16 from every start line
SME_TEST(b_xts_shapes, 1, 2) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 3000000);
  noisy_ports(tb, 0.15);
  const unsigned keyid = 12;
  program(bench, keyid, MODE_XTS, 12);
  Shadow shadow;

  // INCR, one page per length, written then read back with the same shape
  uint64_t base = 0x10'0000'0000ull;
  for (int beats = 1; beats <= 64; beats++) {
    uint64_t page = base + uint64_t(beats) * 0x1000;
    uint64_t start = page + tb.rand(0, 64 - beats) * 64;
    if (beats % 3 == 1) start += tb.rand(1, 63);
    BurstPtr write = write_lines(tb, static_cast<uint16_t>(beats % 8), start, beats, keyid);
    shadow.record(*write);
    read_lines(tb, static_cast<uint16_t>(8 + beats % 8), start, beats, keyid);
    if (beats % 8 == 0) tb.drain();
  }
  tb.drain();

  // WRAP from every line of its window, read back as WRAP and as INCR
  base = 0x10'1000'0000ull;
  for (int beats : {2, 4, 8, 16}) {
    for (int first = 0; first < beats; first++) {
      uint64_t window = base + uint64_t(beats) * 0x1000 + uint64_t(first) * beats * 64 * 2;
      uint64_t start = window + uint64_t(first) * 64;
      BurstPtr write = write_lines(tb, 1, start, beats, keyid, BURST_WRAP);
      shadow.record(*write);
      read_lines(tb, 2, start, beats, keyid, BURST_WRAP);
      read_lines(tb, 3, window, beats, keyid);
      read_lines(tb, 4, window + uint64_t(tb.rand(0, beats - 1)) * 64, beats, keyid, BURST_WRAP);
    }
    tb.drain();
  }

  // random shapes over one page, many IDs, reads crossing writes
  uint64_t page = 0x10'2000'0000ull;
  for (int n = 0; n < 300; n++) {
    uint16_t id = static_cast<uint16_t>(tb.rand(0, 31));
    int beats;
    uint8_t burst = BURST_INCR;
    uint64_t start;
    if (tb.chance(0.3)) {
      static const int wraps[] = {2, 4, 8, 16};
      beats = wraps[tb.rand(0, 3)];
      burst = BURST_WRAP;
      start = page + tb.rand(0, 63) * 64;
    } else {
      beats = static_cast<int>(tb.rand(1, 64));
      start = page + tb.rand(0, 64 - beats) * 64 + (tb.chance(0.3) ? tb.rand(1, 63) : 0);
    }
    if (tb.chance(0.5)) {
      BurstPtr write = write_lines(tb, id, start, beats, keyid, burst);
      shadow.record(*write);
    } else {
      read_lines(tb, id, start, beats, keyid, burst);
    }
    if (tb.cache.pending() > 48) tb.run_until([&] { return tb.cache.pending() < 24; }, 100000, "traffic");
  }

  finish(bench);
  shadow.check(tb, make_key(24), make_key(25));
}

// Partial strobes: read-modify-write, same-line collisions, bypass partial writes beside it
SME_TEST(b_xts_rmw, 1, 2, 3, 4) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 3000000);
  noisy_ports(tb, 0.15);
  program(bench, 12, MODE_XTS, 12);
  program(bench, 13, MODE_XTS, 13);
  program(bench, 14, MODE_BYPASS, 14);

  uint64_t base = 0x11'0000'0000ull;
  for (int n = 0; n < 600; n++) {
    unsigned keyid = static_cast<unsigned>(tb.rand(12, 14));
    uint16_t id = static_cast<uint16_t>(tb.rand(0, 7));
    int beats = static_cast<int>(tb.rand(1, 8));
    uint64_t start = base + tb.rand(0, 15) * 64;  // 16 lines, so collisions are common
    if (tb.chance(0.6)) {
      std::vector<uint64_t> strobes;
      for (int k = 0; k < beats; k++) strobes.push_back(tb.chance(0.7) ? partial_strobes(tb) : kAllStrobes);
      write_lines(tb, id, start, beats, keyid, BURST_INCR, strobes);
    } else {
      read_lines(tb, id, start, beats, keyid);
    }
    if (tb.cache.pending() > 32) tb.run_until([&] { return tb.cache.pending() < 16; }, 100000, "traffic");
  }
  tb.drain();

  // unaligned INCR starts with the strobes an AXI master gives the first beat
  for (int n = 0; n < 40; n++) {
    int beats = static_cast<int>(tb.rand(1, 8));
    unsigned offset = static_cast<unsigned>(tb.rand(1, 63));
    uint64_t start = base + 0x800 + tb.rand(0, 7) * 64 + offset;
    std::vector<uint64_t> strobes(beats, kAllStrobes);
    strobes[0] = ~0ull << offset;
    write_lines(tb, static_cast<uint16_t>(n % 4), start, beats, tb.chance(0.5) ? 12 : 14, BURST_INCR, strobes);
    read_lines(tb, static_cast<uint16_t>(4 + n % 4), start, beats, 12);
  }
  tb.drain();

  // WUSER poison travels to DRAM and fails later reads, also the read of a read-modify-write
  uint64_t line = base + 0x1000;
  BurstPtr poisoned = write_lines(tb, 1, line, 2, 12);
  poisoned->poison[1] = 1;
  tb.drain();
  write_lines(tb, 1, line + 64, 1, 12, BURST_INCR, {partial_strobes(tb) & ~1ull});
  read_lines(tb, 2, line, 2, 12);
  read_lines(tb, 3, line, 2, 14);
  tb.drain();
  check_log(bench);
  write_lines(tb, 1, line + 64, 1, 13);
  read_lines(tb, 2, line, 2, 13);

  // bypass: the poisoned partial line goes out with its strobes and poison
  BurstPtr bypass = write_lines(tb, 1, line + 0x100, 1, 14, BURST_INCR, {0xFFFF0000ull});
  bypass->poison[0] = 1;
  tb.drain();
  read_lines(tb, 2, line + 0x100, 1, 14);
  finish(bench);
}

// Read-modify-write whose read fails: write dropped, B SLVERR, logged; DRAM write errors logged
SME_TEST(b_xts_rmw_fail, 1, 2) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 3000000);
  noisy_ports(tb, 0.1);
  program(bench, 12, MODE_XTS, 12);
  program(bench, 14, MODE_BYPASS, 14);

  uint64_t base = 0x12'0000'0000ull;
  for (int round = 0; round < 12; round++) {
    uint64_t page = base + uint64_t(round) * 0x1000;
    write_lines(tb, 1, page, 16, 12);
    tb.drain();

    // faults on a few lines of the page
    std::vector<uint64_t> faulty;
    for (int n = 0; n < 3; n++) {
      uint64_t line = page + tb.rand(0, 15) * 64;
      if (std::find(faulty.begin(), faulty.end(), line) != faulty.end()) continue;
      faulty.push_back(line);
      bench.score.set_read_fault(line, tb.chance(0.5) ? sme_ref::ReadFault::Poison : sme_ref::ReadFault::Error);
    }
    if (round % 3 == 2) bench.score.set_write_fault(page + 0x3C0, true);

    // partial writes over the whole page, full writes and reads beside them
    std::vector<uint64_t> strobes;
    for (int k = 0; k < 16; k++) strobes.push_back(k % 2 ? partial_strobes(tb) : kAllStrobes);
    write_lines(tb, 2, page, 16, 12, BURST_INCR, strobes);
    for (uint64_t line : faulty) {
      write_lines(tb, 3, line, 1, 12, BURST_INCR, {partial_strobes(tb) & ~1ull});
      write_lines(tb, 3, line, 1, 12);
      read_lines(tb, 4, line, 1, 12);
      read_lines(tb, 4, line, 1, 14);
    }
    read_lines(tb, 5, page, 16, 12);
    tb.drain();
    check_log(bench);

    for (uint64_t line : faulty) bench.score.set_read_fault(line, sme_ref::ReadFault::None);
    bench.score.set_write_fault(page + 0x3C0, false);
    read_lines(tb, 6, page, 16, 12);
  }
  finish(bench);
}

// 128 lines in flight across bypass and XTS with DRAM latency 60 to 100 and reordering
SME_TEST(b_xts_stress, 1, 2, 3) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 4000000);
  noisy_ports(tb, 0.05);
  program(bench, 4, MODE_XTS, 40);
  program(bench, 5, MODE_XTS, 41);
  program(bench, 6, MODE_BYPASS, 42);

  uint64_t base = 0x13'0000'0000ull;
  uint64_t lines_issued = 0;
  for (int n = 0; n < 1500; n++) {
    unsigned keyid = static_cast<unsigned>(tb.rand(4, 6));
    uint16_t id = static_cast<uint16_t>(tb.rand(0, 63));
    int beats = static_cast<int>(tb.rand(1, 16));
    uint64_t start = base + tb.rand(0, 7) * 0x1000 + tb.rand(0, 64 - beats) * 64;
    if (tb.chance(0.55)) {
      read_lines(tb, id, start, beats, keyid);
    } else {
      std::vector<uint64_t> strobes;
      for (int k = 0; k < beats; k++) strobes.push_back(tb.chance(0.05) ? partial_strobes(tb) : kAllStrobes);
      write_lines(tb, id, start, beats, keyid, BURST_INCR, strobes);
    }
    lines_issued += beats;
    if (tb.cache.pending() > 64) {
      tb.run_until([&] { return tb.cache.pending() < 48; }, 100000, "traffic");
    }
  }
  finish(bench, 800000);
  tb.note("lines issued %llu, DRAM reads in flight at most %d", static_cast<unsigned long long>(lines_issued),
          tb.dram.stats().max_reads_out);
  tb.check(tb.dram.stats().max_data_reads_out <= 88, "data reads in flight %d, above 88",
           tb.dram.stats().max_data_reads_out);
}

// Lines all over the 40-bit space, so every address bit reaches the tweak; one key ID reads another's lines
SME_TEST(b_xts_addresses, 1, 2) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 2000000);
  noisy_ports(tb, 0.1);
  program(bench, 7, MODE_XTS, 50);
  program(bench, 8, MODE_XTS, 51);
  program(bench, 9, MODE_BYPASS, 52);

  std::vector<uint64_t> lines;
  for (int bit = 6; bit < 40; bit++) lines.push_back(1ull << bit);
  lines.push_back(kAddrMask & ~63ull);
  for (int n = 0; n < 200; n++) lines.push_back(tb.rng()() & kAddrMask & ~63ull);

  for (uint64_t line : lines) {
    int beats = static_cast<int>(std::min<uint64_t>(tb.rand(1, 4), (0x1000 - (line & 0xFFF)) / 64));
    write_lines(tb, static_cast<uint16_t>(tb.rand(0, 7)), line, beats, tb.chance(0.8) ? 7 : 8);
    if (tb.cache.pending() > 32) tb.run_until([&] { return tb.cache.pending() < 16; }, 100000, "traffic");
  }
  tb.drain();
  for (uint64_t line : lines) {
    read_lines(tb, static_cast<uint16_t>(tb.rand(8, 15)), line, 1, static_cast<unsigned>(tb.rand(7, 9)));
    if (tb.cache.pending() > 32) tb.run_until([&] { return tb.cache.pending() < 16; }, 100000, "traffic");
  }
  finish(bench);
}
