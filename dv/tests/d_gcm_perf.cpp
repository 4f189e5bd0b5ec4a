// Integrity-mode throughput and latency against bypass, measured in one simulation
#include <algorithm>

#include "d_gcm_common.h"

using namespace sme_tb;
using namespace d_tests;

namespace {

constexpr int kLatency = 100;
constexpr int kStreamPages = 32;

void fixed_dram(Tb& tb) {
  tb.dram.config.read_lat_min = kLatency;
  tb.dram.config.read_lat_max = kLatency;
  tb.dram.config.write_lat_min = 2;
  tb.dram.config.write_lat_max = 2;
  tb.dram.config.reorder = false;
}

// Sequential 4 KiB bursts over consecutive pages; a mix reads two pages for every one it writes
enum class Stream { Read, Write, Mix };

bool is_write(Stream stream, int burst) {
  return stream == Stream::Write || (stream == Stream::Mix && burst % 3 == 2);
}

// Lines per clock between the first and last quarter of the beats
double stream_rate(Tb& tb, Stream stream, uint8_t keyid, uint64_t base, int pages) {
  tb.drain();
  std::vector<uint64_t> cycles;
  auto old_r = tb.cache.on_r;
  auto old_w = tb.cache.on_w;
  tb.cache.on_r = [&](Burst& b, int index) {
    if (old_r) old_r(b, index);
    cycles.push_back(b.beats[index].cycle);
  };
  tb.cache.on_w = [&](Burst& b, int beat) {
    if (old_w) old_w(b, beat);
    cycles.push_back(b.w_cycles[beat]);
  };

  int issued = 0;
  while (issued < pages) {
    while (issued < pages && tb.cache.pending() < 24) {
      uint64_t addr = base + uint64_t(issued) * kPageBytes;
      if (is_write(stream, issued))
        tb.cache.write(uint16_t(issued % 16), addr, 63, keyid, random_lines(tb, 64));
      else
        tb.cache.read(uint16_t(issued % 16), addr, 63, keyid);
      ++issued;
    }
    tb.tick();
  }
  tb.drain();
  tb.cache.on_r = old_r;
  tb.cache.on_w = old_w;

  std::sort(cycles.begin(), cycles.end());
  tb.check(cycles.size() == size_t(pages) * 64, "%zu beats seen of %d", cycles.size(), pages * 64);
  size_t lo = cycles.size() / 4, hi = cycles.size() * 3 / 4;
  return double(hi - lo) / double(cycles[hi] - cycles[lo]);
}

// Median of single-line reads, AR handshake to R handshake, on an idle engine
double read_latency(Tb& tb, uint8_t keyid, const std::vector<uint64_t>& lines) {
  std::vector<uint64_t> samples;
  for (size_t n = 0; n < lines.size(); ++n) {
    tb.drain();
    BurstPtr b = tb.cache.read(uint16_t(n), lines[n], 0, keyid);
    tb.run_until([&] { return b->done; }, 5000, "a single read");
    tb.check(b->beats[0].resp == RESP_OKAY, "latency read of 0x%010llx failed", (unsigned long long)lines[n]);
    samples.push_back(b->beats[0].cycle - b->addr_cycle);
  }
  std::sort(samples.begin(), samples.end());
  return double(samples[samples.size() / 2]);
}

}  // namespace

// Sequential 4 KiB streams at 100 cycles of DRAM latency: reads, writes and a 2:1 mix, each with
// cold and warm metadata, against the same streams in bypass; then read latency with a metadata hit
SME_TEST(d_gcm_perf, 1) {
  GcmBench bench(tb);
  tb.set_watchdog(tb.cycle() + 6000000);
  const uint8_t bypass = 1, key = 2;
  tb.program_key(bypass, MODE_BYPASS, make_key(1));
  build_region(bench, tb.seed());
  commit_gcm(bench, key, 20);
  fixed_dram(tb);

  struct Figure {
    std::string name;
    double gcm;
    double bypass;
  };
  std::vector<Figure> figures;
  const Stream kinds[] = {Stream::Read, Stream::Write, Stream::Mix};
  const char* names[] = {"read", "write", "mix"};

  for (int k = 0; k < 3; ++k) {
    uint64_t plain = kPlainBase + uint64_t(k) * 0x100000;
    uint64_t protect = page_addr(1000 + uint64_t(k) * 1000);
    double bypass_rate = stream_rate(tb, kinds[k], bypass, plain, kStreamPages);

    // cold: pages written once long ago, metadata pushed out since
    if (kinds[k] != Stream::Write) stream_rate(tb, Stream::Write, key, protect, kStreamPages);
    sweep_metadata(bench, key, 100000 + uint64_t(k) * 4096, 2048);
    double cold = stream_rate(tb, kinds[k], key, protect, kStreamPages);

    // warm: the same pages again, their metadata now in the cache
    double warm = stream_rate(tb, kinds[k], key, protect, kStreamPages);
    figures.push_back({std::string(names[k]) + "_cold", cold, bypass_rate});
    figures.push_back({std::string(names[k]) + "_warm", warm, bypass_rate});
  }

  // latency of lines just written, so their counter and MAC lines are cached
  std::vector<uint64_t> plain_lines, gcm_lines;
  for (uint64_t n = 0; n < 16; ++n) {
    plain_lines.push_back(kPlainBase + 0x800000 + n * 0x1040);
    gcm_lines.push_back(page_addr(9000 + n) + n * 64);
    tb.cache.write(uint16_t(n), gcm_lines.back(), 0, key, random_lines(tb, 1));
  }
  tb.drain();
  double bypass_latency = read_latency(tb, bypass, plain_lines);
  double gcm_latency = read_latency(tb, key, gcm_lines);
  finish(bench, 1000000);

  // every figure printed before any target is checked
  for (const Figure& figure : figures) {
    tb.measure("bypass_" + figure.name.substr(0, figure.name.find('_')) + "_lines_per_clock_lat100", figure.bypass);
    tb.measure("gcm_" + figure.name + "_lines_per_clock_lat100", figure.gcm);
    tb.measure("gcm_" + figure.name + "_percent_of_bypass_lat100", 100.0 * figure.gcm / figure.bypass);
  }
  tb.measure("bypass_read_latency_lat100", bypass_latency);
  tb.measure("gcm_read_latency_hit_lat100", gcm_latency);
  tb.measure("gcm_added_latency_hit_lat100", gcm_latency - bypass_latency);

  if (tb.num_trk() < 128) {
    tb.note("NUM_TRK %d: figures printed, targets not checked", tb.num_trk());
    return;
  }
  for (const Figure& figure : figures)
    tb.check(figure.gcm >= 0.75 * figure.bypass, "GCM %s stream at %.1f %% of bypass, target 75 %%",
             figure.name.c_str(), 100.0 * figure.gcm / figure.bypass);
  tb.check(gcm_latency - bypass_latency <= 8, "GCM read with a metadata hit adds %.0f cycles over bypass, target 8",
           gcm_latency - bypass_latency);
}
