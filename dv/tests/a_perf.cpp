// Throughput and latency against the targets of the interface specification
#include <algorithm>

#include "a_common.h"

using namespace sme_tb;
using namespace a_tests;

namespace {

constexpr uint64_t kBase = 0x1000000;

// The targets assume the default tracker; smaller builds print their figures only
bool targets_apply(Tb& tb) {
  if (tb.num_trk() >= 128) return true;
  tb.note("NUM_TRK %d: figures printed, targets not checked", tb.num_trk());
  return false;
}

// Quiet ports and a controller of fixed latency that answers in order
void fixed_dram(Tb& tb, int latency) {
  tb.dram.config.read_lat_min = latency;
  tb.dram.config.read_lat_max = latency;
  tb.dram.config.write_lat_min = 2;
  tb.dram.config.write_lat_max = 2;
  tb.dram.config.reorder = false;
}

// Median of single-line read latencies, AR handshake to R handshake, on an idle engine
double read_latency(Tb& tb, uint8_t keyid, uint64_t base) {
  std::vector<uint64_t> samples;
  for (int n = 0; n < 16; ++n) {
    BurstPtr b = tb.cache.read(uint16_t(n), base + uint64_t(n) * 0x1040, 0, keyid);
    tb.run_until([&] { return b->done; }, 5000, "a single read");
    tb.check(b->beats[0].resp == RESP_OKAY, "latency read failed");
    samples.push_back(b->beats[0].cycle - b->addr_cycle);
    tb.tick(20);
  }
  std::sort(samples.begin(), samples.end());
  return double(samples[samples.size() / 2]);
}

// Lines per clock between the first and last quarter of a stream of 64-line bursts
double stream_rate(Tb& tb, bool write, uint8_t keyid, int bursts, double* dram_reads = nullptr) {
  std::vector<uint64_t> cycles;
  std::vector<std::pair<uint64_t, uint64_t>> occupancy;  // cycle count and sum at each beat
  auto record_r = [&](Burst& b, int index) {
    cycles.push_back(b.beats[index].cycle);
    occupancy.push_back({tb.dram.stats().cycles, tb.dram.stats().read_occupancy});
  };
  auto record_w = [&](Burst& b, int beat) { cycles.push_back(b.w_cycles[beat]); };
  auto old_r = tb.cache.on_r;
  auto old_w = tb.cache.on_w;
  tb.cache.on_r = [&](Burst& b, int index) {
    if (old_r) old_r(b, index);
    if (!write) record_r(b, index);
  };
  tb.cache.on_w = [&](Burst& b, int beat) {
    if (old_w) old_w(b, beat);
    if (write) record_w(b, beat);
  };

  int issued = 0;
  while (issued < bursts) {
    while (issued < bursts && tb.cache.pending() < 24) {
      uint64_t addr = kBase + uint64_t(issued) * 4096;
      if (write)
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

  size_t lo = cycles.size() / 4, hi = cycles.size() * 3 / 4;
  tb.check(cycles.size() == size_t(bursts) * 64, "%zu beats seen of %d", cycles.size(), bursts * 64);
  if (dram_reads && !write)
    *dram_reads = double(occupancy[hi].second - occupancy[lo].second) /
                  double(occupancy[hi].first - occupancy[lo].first);
  return double(hi - lo) / double(cycles[hi] - cycles[lo]);
}

void bypass_figures(Tb& tb, int latency) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  fixed_dram(tb, latency);

  double latency_cycles = read_latency(tb, 1, kBase);
  double dram_reads = 0;
  double read_rate = stream_rate(tb, false, 1, 64, &dram_reads);
  double write_rate = stream_rate(tb, true, 1, 64);
  score.finish();

  std::string suffix = "_lat" + std::to_string(latency);
  tb.measure("bypass_read_latency" + suffix, latency_cycles);
  tb.measure("bypass_read_lines_per_clock" + suffix, read_rate);
  tb.measure("bypass_read_stream_dram_reads_outstanding" + suffix, dram_reads);
  tb.measure("bypass_write_lines_per_clock" + suffix, write_rate);

  // One line per clock; the window allows for a single bubble in a hundred
  if (!targets_apply(tb)) return;
  tb.target_at_least("bypass_read_lines_per_clock" + suffix, read_rate, 0.99);
  tb.target_at_least("bypass_write_lines_per_clock" + suffix, write_rate, 0.99);
}

// A random 2:1 read:write mix of whole lines, the same sequence for both key IDs
struct MixBurst {
  bool write;
  uint64_t addr;
  uint8_t len;
};

std::vector<MixBurst> make_mix(Tb& tb, int count) {
  std::vector<MixBurst> mix;
  for (int n = 0; n < count; ++n) {
    uint8_t len = uint8_t(tb.rand(7, 63));
    uint64_t addr = kBase + tb.rand(0, 1023) * 4096 + tb.rand(0, 63 - len) * 64;
    mix.push_back({tb.rand(0, 2) == 0, addr, len});
  }
  return mix;
}

// Lines per clock from the first request to the last response
double mix_rate(Tb& tb, const std::vector<MixBurst>& mix, uint8_t keyid) {
  tb.drain();
  uint64_t begin = tb.cycle(), lines = 0;
  size_t issued = 0;
  while (issued < mix.size()) {
    while (issued < mix.size() && tb.cache.pending() < 32) {
      const MixBurst& m = mix[issued];
      uint16_t id = uint16_t(issued % 16);
      if (m.write)
        tb.cache.write(id, m.addr, m.len, keyid, random_lines(tb, m.len + 1));
      else
        tb.cache.read(id, m.addr, m.len, keyid);
      lines += m.len + 1u;
      ++issued;
    }
    tb.tick();
  }
  tb.drain();
  return double(lines) / double(tb.cycle() - begin);
}

void xts_mix(Tb& tb, int latency_min, int latency_max, const std::string& name) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));
  tb.dram.config.read_lat_min = latency_min;
  tb.dram.config.read_lat_max = latency_max;
  tb.dram.config.reorder = latency_min != latency_max;

  std::vector<MixBurst> mix = make_mix(tb, 300);
  double bypass = mix_rate(tb, mix, 1);
  double xts = mix_rate(tb, mix, 2);
  score.finish();
  double percent = 100.0 * xts / bypass;
  tb.measure("bypass_mix_lines_per_clock_" + name, bypass);
  tb.measure("xts_mix_lines_per_clock_" + name, xts);
  tb.measure("xts_mix_percent_of_bypass_" + name, percent);
  if (!targets_apply(tb)) return;
  tb.target_at_least("xts_mix_percent_of_bypass_" + name, percent, 95.0);
}

}  // namespace

SME_TEST(a_perf_bypass_lat60, 1) { bypass_figures(tb, 60); }

SME_TEST(a_perf_bypass_lat100, 1) { bypass_figures(tb, 100); }

SME_TEST(a_perf_xts_mix_lat60, 1) { xts_mix(tb, 60, 60, "lat60"); }

SME_TEST(a_perf_xts_mix_lat60_100, 1) { xts_mix(tb, 60, 100, "lat60_100"); }

// XTS read latency over bypass at fixed controller latency
SME_TEST(a_perf_xts_latency, 1) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));
  for (int latency : {60, 100}) {
    fixed_dram(tb, latency);
    double bypass = read_latency(tb, 1, kBase);
    double xts = read_latency(tb, 2, kBase + 0x100000);
    std::string suffix = "_lat" + std::to_string(latency);
    tb.measure("bypass_read_latency" + suffix, bypass);
    tb.measure("xts_read_latency" + suffix, xts);
    tb.measure("xts_added_latency" + suffix, xts - bypass);
    if (!targets_apply(tb)) continue;
    tb.target_at_most("xts_added_latency" + suffix, xts - bypass, 18);
  }
  score.finish();
}

// Capacity: single-line reads against a slow controller fill the tracker
SME_TEST(a_inflight, 1) {
  sme_ref::Model model(tb.num_keys());
  Scoreboard score(tb, model);
  tb.program_key(1, MODE_BYPASS, random_key(tb));
  tb.program_key(2, MODE_XTS, random_key(tb), random_key(tb));
  tb.dram.config.read_lat_min = 400;
  tb.dram.config.read_lat_max = 600;

  int in_flight = 0, max_in_flight = 0;
  auto old_r = tb.cache.on_r;
  auto old_ar = tb.cache.on_ar;
  tb.cache.on_ar = [&](Burst& b) {
    old_ar(b);
    in_flight += b.beat_count();
    max_in_flight = std::max(max_in_flight, in_flight);
  };
  tb.cache.on_r = [&](Burst& b, int index) {
    old_r(b, index);
    --in_flight;
  };

  for (int n = 0; n < 600; ++n)
    tb.cache.read(uint16_t(n % 200), kBase + uint64_t(n) * 64 * 7, 0, uint8_t(1 + n % 2));
  score.finish(400000);
  tb.measure("read_lines_in_flight", max_in_flight);
  tb.measure("dram_reads_outstanding", tb.dram.stats().max_reads_out);
  tb.measure("dram_data_reads_outstanding", tb.dram.stats().max_data_reads_out);
  tb.check(max_in_flight >= tb.num_trk(), "at most %d read lines in flight, expected %d",
           max_in_flight, tb.num_trk());
}
