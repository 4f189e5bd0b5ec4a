// Two poisoned MAC lines in one re-encryption
#include <map>
#include <string>
#include <vector>

#include "f_rekey_common.h"

using namespace sme_tb;
using namespace f_tests;

namespace {

struct PoisonRound {
  uint64_t page_index = 0;
  unsigned hammered = 0;
  unsigned first = 0;  // MAC line of the page whose poisoned answer comes first
  unsigned second = 0;
  uint64_t gap = 0;    // cycles between the two answers
  bool blocked = false;  // the page's other MAC lines answer long after the poisoned ones
};

struct Answer {
  uint64_t cycle = 0;
  bool poison = false;
};

// Held until both fetches are out, then answered on the cycles the round asks for
constexpr uint64_t kHoldCycles = 100000;
constexpr uint64_t kBlockCycles = 600;
constexpr int kOutWait = 4000;

}  // namespace

// Two MAC lines of a page come back poisoned to its re-encryption, in either order and with gaps
// from 0 to 48 cycles between the two answers. Every line under either MAC line must be rewritten
// as zeros with a zero tag under key ID 0 and keep failing, even where a re-encryption read
// reaches bank M after the other poisoned fill.
SME_SHARED_TEST(f_rekey_mac_poison_twice, BuiltRekeyBench, bench, 1, 2, 3, 4) {
  tb.set_watchdog(bench.start_cycle + 6000000);
  const uint8_t key = 52;
  commit_gcm(bench, key, 520 + tb.seed());
  const sme_ref::RegionMap& region = bench.monitor.region();

  // round plan
  const uint64_t gaps[] = {0, 1, 2, 3, 5, 8, 12, 20, 32, 48, 0, 4};
  std::vector<PoisonRound> rounds;
  for (unsigned r = 0; r < 12; ++r) {
    PoisonRound round;
    round.page_index = 2000 + 64 * tb.seed() + r;
    round.hammered = unsigned(tb.rand(0, 63));
    unsigned low = unsigned(tb.rand(0, 6));
    unsigned high = unsigned(tb.rand(low + 1, 7));
    round.first = r % 2 ? high : low;
    round.second = r % 2 ? low : high;
    round.gap = gaps[(r + tb.seed()) % 12];
    round.blocked = r % 4 == 3;
    rounds.push_back(round);
  }

  // every line written, the hammered one left at minor 63
  for (const PoisonRound& round : rounds) {
    uint64_t page = page_addr(round.page_index);
    fill_lines(tb, page, 64, key);
    hammer(tb, page + round.hammered * 64, key, 62);
  }
  tb.drain();
  sweep(bench, key);

  std::map<uint64_t, std::vector<Answer>> answers;
  tb.dram.on_read = [&](uint64_t addr, uint16_t id, uint8_t, bool poison) {
    auto found = answers.find(addr);
    if (found == answers.end()) return;
    found->second.push_back({tb.cycle(), poison});
    tb.note("MAC line 0x%010llx answered%s at cycle %llu (ID 0x%03x)", (unsigned long long)addr,
            poison ? " with poison" : "", (unsigned long long)tb.cycle(), id);
  };

  for (size_t r = 0; r < rounds.size(); ++r) {
    const PoisonRound& round = rounds[r];
    uint64_t page = page_addr(round.page_index);
    auto mac_of = [&](unsigned mac_index) { return region.mac_line_addr(page + mac_index * 8 * 64); };
    uint64_t first_mac = mac_of(round.first), second_mac = mac_of(round.second);

    // arm both poisoned fetches
    answers.clear();
    answers[first_mac];
    answers[second_mac];
    for (uint64_t mac : {first_mac, second_mac}) {
      tb.dram.poison_next_read(mac);
      tb.dram.delay_next_read(mac, kHoldCycles);
      bench.model.expect_rekey_mac_poison(mac);
    }
    if (round.blocked)
      for (unsigned m = 0; m < 8; ++m)
        if (m != round.first && m != round.second) tb.dram.delay_next_read(mac_of(m), kBlockCycles);

    tb.note("round %zu: page %llu line %u overflows, MAC lines %u (0x%010llx) and %u (0x%010llx) poisoned, "
            "answers %llu cycles apart%s",
            r, (unsigned long long)round.page_index, round.hammered, round.first, (unsigned long long)first_mac,
            round.second, (unsigned long long)second_mac, (unsigned long long)round.gap,
            round.blocked ? ", other MAC lines held" : "");

    // overflow, then wait until both fetches are out
    uint64_t start = tb.cycle();
    write_line(tb, 1, page + round.hammered * 64, key);
    auto out = [&](uint64_t mac) { return tb.dram.last_read(mac) > start; };
    for (int n = 0; n < kOutWait && !(out(first_mac) && out(second_mac)); ++n) tb.tick();
    bool first_out = out(first_mac), second_out = out(second_mac);
    bool together = first_out && second_out;

    // answer them gap cycles apart, or each as soon as it is out
    uint64_t due = tb.cycle() + 2;
    if (first_out) tb.check(tb.dram.set_read_due(first_mac, due), "fetch of 0x%010llx not waiting",
                            (unsigned long long)first_mac);
    if (second_out) tb.check(tb.dram.set_read_due(second_mac, due + round.gap), "fetch of 0x%010llx not waiting",
                             (unsigned long long)second_mac);
    for (uint64_t mac : {first_mac, second_mac}) {
      if (mac == first_mac ? first_out : second_out) continue;
      tb.run_until([&] { return out(mac); }, 40000,
                   strf("re-encryption fetch of MAC line 0x%010llx", (unsigned long long)mac));
      tb.check(tb.dram.set_read_due(mac, tb.cycle() + 1), "fetch of 0x%010llx not waiting", (unsigned long long)mac);
    }
    tb.drain();

    // both poisoned answers reached the engine, and the page was re-encrypted once
    const std::vector<Answer>& first_seen = answers[first_mac];
    const std::vector<Answer>& second_seen = answers[second_mac];
    tb.check(!first_seen.empty() && first_seen[0].poison && !second_seen.empty() && second_seen[0].poison,
             "round %zu: poisoned answers of MAC lines %u and %u not both seen (%zu and %zu answers)", r,
             round.first, round.second, first_seen.size(), second_seen.size());
    tb.note("round %zu: poisoned answers %lld cycles apart%s, fetches %zu and %zu", r,
            (long long)(second_seen[0].cycle - first_seen[0].cycle), together ? "" : " (not out together)",
            first_seen.size(), second_seen.size());
    uint32_t rekeys = read_rekeys(bench);
    tb.check(rekeys == r + 1, "SME_STAT_REKEYS %u after %zu overflows", rekeys, r + 1);
    bench.score.check_log();

    // every line of the page, the failed ones under key ID 0 included
    std::map<uint64_t, uint8_t> lines;
    for (unsigned i = 0; i < 64; ++i) lines[page + i * 64] = key;
    read_lines(tb, lines);
    bench.score.check_log();
  }
  tb.dram.on_read = nullptr;

  // counter lines and MAC slots in DRAM, after at most three sweeps
  for (int pass = 1;; ++pass) {
    sweep(bench, key);
    std::string mismatch;
    for (const PoisonRound& round : rounds) {
      mismatch = page_metadata_mismatch(bench, round.page_index);
      if (!mismatch.empty()) break;
    }
    if (mismatch.empty()) break;
    tb.check(pass < 3, "after %d metadata sweeps: %s", pass, mismatch.c_str());
  }

  // a full write restores a failed line
  unsigned failed_line = rounds[0].first * 8 + (rounds[0].hammered == rounds[0].first * 8 ? 1 : 0);
  uint64_t restored = page_addr(rounds[0].page_index) + failed_line * 64;
  write_line(tb, 1, restored, key);
  tb.drain();
  read_lines(tb, {{restored, key}});
  bench.score.check_log();

  check_stats(bench);
  finish(bench);
}
