// GCM writes dropped on a poisoned counter line while a read stream lands every clock
#include <algorithm>

#include "d_gcm_common.h"
#include "e_common.h"
#include "e_fill_watch.h"

using namespace sme_tb;
using namespace d_tests;

namespace {

constexpr int kStreamPages = 4;
constexpr int kStreamBursts = 24;
constexpr int kRounds = 6;
// Stream beats that must still come after the dropped write's B
constexpr size_t kBeatsAfter = 64;

}  // namespace

// Each round reads 24 bursts of 64 lines at a fixed 60 cycles of latency, so that a read line
// lands in the tracker on every clock, and starts a GCM write of 4 to 12 lines to a cold page in
// the middle of it. Even rounds read under a bypass key ID, and odd rounds under an XTS key ID,
// whose decryptions hold the read return buffer's write port as well. The page's counter line
// comes back poisoned, so every line of the write is dropped. Its B must be SLVERR and come back
// while the stream still runs, with one META_POISON entry at the counter line, and the page must
// read as zeros and take a new write afterwards.
SME_SHARED_TEST(d_gcm_drop_under_reads, BuiltGcmBench, bench, 1, 2) {
  tb.set_watchdog(bench.start_cycle + 3000000);
  const uint8_t gcm = uint8_t(24 % tb.num_keys());
  const uint8_t bypass = uint8_t(25 % tb.num_keys());
  const uint8_t xts = uint8_t(26 % tb.num_keys());
  commit_gcm(bench, gcm, 240 + tb.seed());
  bench.score.program_key(bypass, MODE_BYPASS, make_key(250 + tb.seed()));
  bench.score.program_key(xts, MODE_XTS, make_key(260 + tb.seed()), make_key(270 + tb.seed()));
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 60;
  const sme_ref::RegionMap& region = bench.monitor.region();
  e_tests::MetaFetchWatch watch(tb, region);

  // plain pages that the stream reads over and over
  for (int page = 0; page < kStreamPages; ++page)
    for (int line = 0; line < 64; ++line)
      bench.score.preload(kPlainBase + uint64_t(page) * kPageBytes + uint64_t(line) * 64, tb.random_line());

  uint64_t first_b_gap = ~0ull, last_b_gap = 0;
  for (int round = 0; round < kRounds; ++round) {
    uint64_t start = tb.cycle();
    uint8_t reader = round % 2 ? xts : bypass;
    std::vector<BurstPtr> stream;
    for (int n = 0; n < kStreamBursts; ++n)
      stream.push_back(
          tb.cache.read(uint16_t(n % 8), kPlainBase + uint64_t(n % kStreamPages) * kPageBytes, 63, reader));
    tb.run_until([&] { return stream[1]->beats.size() >= 8; }, 5000, "the read stream to reach full rate");

    // write to a page nobody has touched since the build
    uint64_t page = page_addr(5000 + 1000 * uint64_t(round) + tb.rand(0, 999));
    uint64_t counter = region.counter_line_addr(page);
    int lines = int(tb.rand(4, 12));
    uint64_t first = page + tb.rand(0, uint64_t(64 - lines)) * 64;
    tb.dram.poison_next_read(counter);
    for (int k = 0; k < lines; ++k)
      bench.model.expect_meta_failure(first + uint64_t(k) * 64, sme_ref::LogClass::MetaPoison, counter);
    BurstPtr write = tb.cache.write(15, first, uint8_t(lines - 1), gcm, random_lines(tb, lines));
    tb.drain();

    // the stimulus must have met: counter fetched during the stream, B before its end
    uint64_t fetched = watch.last_r(counter);
    uint64_t stream_end = stream.back()->beats.back().cycle;
    tb.check(watch.last_ar(counter) > start && fetched > start,
             "round %d: counter line 0x%010llx of page 0x%010llx was not fetched", round,
             static_cast<unsigned long long>(counter), static_cast<unsigned long long>(page));
    tb.check(write->bresp == RESP_SLVERR, "round %d: write of %d lines on a poisoned counter line answered %u", round,
             lines, write->bresp);
    size_t after = 0;
    for (const BurstPtr& read : stream)
      for (const ReadBeat& beat : read->beats)
        if (beat.cycle > write->b_cycle) after++;
    tb.check(after >= kBeatsAfter,
             "round %d: the dropped write's B came at cycle %llu with only %zu stream beats after it "
             "(counter line back at %llu, stream end %llu)",
             round, static_cast<unsigned long long>(write->b_cycle), after,
             static_cast<unsigned long long>(fetched), static_cast<unsigned long long>(stream_end));
    uint64_t gap = write->b_cycle - fetched;
    first_b_gap = std::min(first_b_gap, gap);
    last_b_gap = std::max(last_b_gap, gap);
    tb.note("round %d (%s reads): %d lines dropped, B %llu cycles after the counter line returned, %zu stream "
            "beats after it",
            round, round % 2 ? "XTS" : "bypass", lines, static_cast<unsigned long long>(gap), after);

    // The model logs each dropped line, and the engine logs the failed counter line once, so the
    // round's entries are checked here and then dropped from the model.
    std::vector<e_tests::LogEntry> seen = e_tests::pop_log(tb);
    tb.check(seen.size() == 1 && seen[0].log_class == LOG_META_POISON && seen[0].addr == counter && seen[0].keyid == 0,
             "round %d: %zu log entries for a poisoned counter fill (first class %u addr 0x%010llx), expected one "
             "META_POISON at 0x%010llx",
             round, seen.size(), seen.empty() ? 0u : seen[0].log_class,
             static_cast<unsigned long long>(seen.empty() ? 0 : seen[0].addr),
             static_cast<unsigned long long>(counter));
    for (const sme_ref::Registers::LogEntry& entry : bench.model.log_expected()) {
      tb.check(entry.log_class == sme_ref::LogClass::MetaPoison && entry.addr == counter,
               "round %d: the model expects a log entry of class %s at 0x%010llx", round,
               sme_ref::name(entry.log_class), static_cast<unsigned long long>(entry.addr));
      bench.model.log_popped(entry);
    }

    // nothing was written, and the counter line now comes in clean
    tb.cache.read(3, first, uint8_t(lines - 1), gcm);
    tb.drain();
    tb.cache.write(4, first, 0, gcm, {tb.random_line()});
    tb.cache.read(5, first, uint8_t(lines - 1), gcm);
    tb.drain();
  }
  tb.note("dropped writes' B came %llu to %llu cycles after their counter line",
          static_cast<unsigned long long>(first_b_gap), static_cast<unsigned long long>(last_b_gap));

  bench.score.check_log();
  finish(bench);
}
