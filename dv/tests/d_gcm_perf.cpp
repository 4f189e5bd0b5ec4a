// Integrity-mode throughput and latency against bypass
#include <algorithm>
#include <array>
#include <deque>
#include <map>
#include <memory>
#include <utility>

#include "d_gcm_common.h"
#include "sme_tb_perf.h"
#include "sme_tb_port.h"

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

// Where a stream's cycles go, as seen at the two AXI ports while the meter runs
struct PhaseMeter {
  enum Kind : unsigned { kCounter = 0, kNode = 1, kMac = 2, kKinds = 3 };

  const sme_ref::RegionMap* region = nullptr;
  bool running = false;
  uint64_t dram_reads_out = 0;

  // Host read bursts per ID, oldest first: AR cycle and beats still to come
  struct HostRead {
    uint64_t ar_cycle;
    int beats_left;
    bool first;
  };
  std::map<uint16_t, std::deque<HostRead>> host_reads;

  // Counts of the phase that runs
  uint64_t cycles = 0;
  std::array<uint64_t, kKinds> meta_reads{};
  std::array<uint64_t, kKinds> meta_writes{};
  uint64_t eviction_reads = 0;   // master-port reads of ID class 2
  uint64_t eviction_writes = 0;  // master-port writes of ID class 2
  uint64_t occupancy = 0;
  uint64_t no_r_beat = 0;
  uint64_t no_w_beat = 0;
  uint64_t latency_sum = 0;
  uint64_t latency_max = 0;
  uint64_t latency_count = 0;

  // Waiting tracker entries and bank passes from the RTL monitor, over the phase
  PerfCounts perf_start;
  PerfCounts perf;

  // Prefetch statistics (issued, dropped, first used), which a build without prefetch does not map
  static constexpr uint16_t kPrefetchRegs[3] = {0x0B4, 0x0B8, 0x0BC};
  bool prefetch_mapped = false;
  uint32_t prefetch_start[3] = {};
  uint32_t prefetch[3] = {};

  explicit PhaseMeter(const sme_ref::RegionMap& map) : region(&map) {}

  bool read_prefetch(Tb& tb, uint32_t* values) {
    bool mapped = true;
    for (unsigned k = 0; k < 3; ++k) {
      ApbResult result = tb.apb_read(kPrefetchRegs[k]);
      mapped = mapped && !result.slverr;
      values[k] = result.data;
    }
    return mapped;
  }

  void start(Tb& tb) {
    PhaseMeter fresh(*region);
    fresh.dram_reads_out = dram_reads_out;
    fresh.host_reads = host_reads;
    *this = fresh;
    prefetch_mapped = read_prefetch(tb, prefetch_start);
    perf_start = perf_counts();
    running = true;
  }

  void stop(Tb& tb) {
    perf = perf_counts() - perf_start;
    running = false;
    prefetch_mapped = read_prefetch(tb, prefetch) && prefetch_mapped;
    for (unsigned k = 0; k < 3; ++k) prefetch[k] -= prefetch_start[k];
  }

  int kind_of(uint64_t addr) const {
    switch (region->meta_kind(addr)) {
      case sme_ref::MetaKind::Counter:
        return kCounter;
      case sme_ref::MetaKind::Node:
        return kNode;
      case sme_ref::MetaKind::Mac:
        return kMac;
      default:
        return -1;
    }
  }

  void cycle(const Snapshot& snap, const CacheDriver& cache) {
    if (snap.m.ar.fire()) ++dram_reads_out;
    if (snap.m.r.fire() && dram_reads_out > 0) --dram_reads_out;
    if (!running) return;

    ++cycles;
    occupancy += dram_reads_out;
    if (snap.m.ar.fire()) {
      int kind = kind_of(snap.m.ar.addr);
      if (kind >= 0) ++meta_reads[unsigned(kind)];
      if ((snap.m.ar.id >> 7) == 2) ++eviction_reads;
    }
    if (snap.m.aw.fire()) {
      int kind = kind_of(snap.m.aw.addr);
      if (kind >= 0) ++meta_writes[unsigned(kind)];
      if ((snap.m.aw.id >> 7) == 2) ++eviction_writes;
    }

    if (snap.s.ar.fire()) host_reads[snap.s.ar.id].push_back({snap.cycle, int(snap.s.ar.len) + 1, true});
    if (snap.s.r.fire()) {
      auto found = host_reads.find(snap.s.r.id);
      if (found != host_reads.end() && !found->second.empty()) {
        HostRead& read = found->second.front();
        if (read.first) {
          uint64_t latency = snap.cycle - read.ar_cycle;
          latency_sum += latency;
          latency_max = std::max(latency_max, latency);
          ++latency_count;
          read.first = false;
        }
        if (--read.beats_left == 0) found->second.pop_front();
      }
    }
    if (cache.pending_reads() > 0 && !snap.s.r.fire()) ++no_r_beat;
    if (cache.pending_writes() > 0 && !snap.s.w.fire()) ++no_w_beat;
  }

  // Passes that did nothing, buffer occupancy and lives, and prefetch outcomes by reason
  void print_breakdown(Tb& tb, const std::string& prefix, int pages) const {
    auto count = [&](PerfCounts::Cause cause) { return double(perf.again[cause]); };
    auto per_page = [&](const std::string& name, double value) {
      tb.measure(prefix + name + "_per_page", value / pages);
    };
    auto ratio = [](double num, double den) { return den > 0.0 ? num / den : 0.0; };
    double clocks = perf.cycles ? double(perf.cycles) : 1.0;

    // bank C, by kind
    double tracker_idle = count(PerfCounts::kCounterStale) + count(PerfCounts::kCounterPickStale) +
                          count(PerfCounts::kCounterAgainOther) + count(PerfCounts::kCounterNoWalk) +
                          count(PerfCounts::kCounterNoChain);
    double pf_idle = count(PerfCounts::kPfOnChip) + count(PerfCounts::kPfDropGate) +
                     count(PerfCounts::kPfDropWalk) + count(PerfCounts::kPfDropMshr) +
                     count(PerfCounts::kPfDropPick);
    double install_idle = count(PerfCounts::kInstallRefused);
    double bump_idle = count(PerfCounts::kBumpAgain) + count(PerfCounts::kBumpWait) + count(PerfCounts::kJoinRefused);
    double search_idle =
        count(PerfCounts::kSearchRetry) + count(PerfCounts::kSearchWait) + count(PerfCounts::kSearchRestart);
    double unpin_idle = count(PerfCounts::kUnpinNothing);
    per_page("bankc_idle_tracker", tracker_idle);
    per_page("bankc_idle_prefetch", pf_idle);
    per_page("bankc_idle_install", install_idle);
    per_page("bankc_idle_bump", bump_idle);
    per_page("bankc_idle_search", search_idle);
    per_page("bankc_idle_unpin", unpin_idle);
    per_page("bankc_idle_all", tracker_idle + pf_idle + install_idle + bump_idle + search_idle + unpin_idle);
    per_page("bankc_bump_again", count(PerfCounts::kBumpAgain));
    per_page("bankc_bump_wait", count(PerfCounts::kBumpWait));
    per_page("bankc_bump_join_offer", count(PerfCounts::kBumpJoin));
    per_page("bankc_bump_claim", count(PerfCounts::kBumpClaim));
    per_page("walk_join_refused", count(PerfCounts::kJoinRefused));
    per_page("walk_join_taken", count(PerfCounts::kJoinTaken));
    per_page("bankc_search_retry", count(PerfCounts::kSearchRetry));
    per_page("bankc_search_wait", count(PerfCounts::kSearchWait));
    per_page("bankc_search_restart", count(PerfCounts::kSearchRestart));

    // bank M, by kind
    double m_idle = count(PerfCounts::kSlotReadRetry) + count(PerfCounts::kSlotWriteRetry) +
                    count(PerfCounts::kSlotInstallRefused);
    per_page("bankm_passes_read", count(PerfCounts::kSlotReadPass));
    per_page("bankm_passes_write", count(PerfCounts::kSlotWritePass));
    per_page("bankm_passes_install", count(PerfCounts::kSlotInstallPass));
    per_page("bankm_idle_read", count(PerfCounts::kSlotReadRetry));
    per_page("bankm_idle_write", count(PerfCounts::kSlotWriteRetry));
    per_page("bankm_idle_install", count(PerfCounts::kSlotInstallRefused));
    per_page("bankm_idle_all", m_idle);

    // write-back entries, eviction walks and tracker entries
    tb.measure(prefix + "wb_counter_busy_avg_of_4", count(PerfCounts::kWbCounterBusy) / clocks);
    tb.measure(prefix + "wb_counter_needwalk_avg", count(PerfCounts::kWbCounterNeedWalk) / clocks);
    tb.measure(prefix + "wb_counter_walking_avg", count(PerfCounts::kWbCounterWalking) / clocks);
    tb.measure(prefix + "wb_counter_sent_avg", count(PerfCounts::kWbCounterSent) / clocks);
    tb.measure(prefix + "wb_mac_busy_avg_of_4", count(PerfCounts::kWbMacBusy) / clocks);
    per_page("wb_counter_allocs", count(PerfCounts::kWbCounterAllocs));
    per_page("wb_mac_allocs", count(PerfCounts::kWbMacAllocs));
    tb.measure(prefix + "wb_counter_life_avg",
               ratio(count(PerfCounts::kWbCounterBusy), count(PerfCounts::kWbCounterAllocs)));
    tb.measure(prefix + "wb_mac_life_avg", ratio(count(PerfCounts::kWbMacBusy), count(PerfCounts::kWbMacAllocs)));
    tb.measure(prefix + "eviction_walk_life_avg",
               ratio(count(PerfCounts::kWbCounterWalking), count(PerfCounts::kEvictTakes)));
    tb.measure(prefix + "trk_busy_avg", count(PerfCounts::kTrkBusy) / clocks);
    tb.measure(prefix + "trk_life_avg", ratio(count(PerfCounts::kTrkBusy), count(PerfCounts::kTrkStarts)));
    tb.measure(prefix + "trk_counter_wait_avg", ratio(double(perf.on_counter), count(PerfCounts::kTrkStarts)));
    tb.measure(prefix + "trk_slot_wait_avg", ratio(double(perf.on_slot), count(PerfCounts::kTrkStarts)));

    // prefetch, as the bank decided it
    per_page("pf_issued_seen", count(PerfCounts::kPfIssued));
    per_page("pf_on_chip", count(PerfCounts::kPfOnChip));
    per_page("pf_drop_gate", count(PerfCounts::kPfDropGate));
    per_page("pf_drop_no_walk_slot", count(PerfCounts::kPfDropWalk));
    per_page("pf_drop_no_mshr_room", count(PerfCounts::kPfDropMshr));
    per_page("pf_drop_stale_pick", count(PerfCounts::kPfDropPick));

    // the probes must agree with the statistics registers
    if (prefetch_mapped) {
      double drops = count(PerfCounts::kPfDropGate) + count(PerfCounts::kPfDropWalk) +
                     count(PerfCounts::kPfDropMshr) + count(PerfCounts::kPfDropPick);
      tb.check(count(PerfCounts::kPfIssued) == double(prefetch[0]), "%s: %.0f prefetches issued at the probe, %u in the register",
               prefix.c_str(), count(PerfCounts::kPfIssued), prefetch[0]);
      tb.check(drops == double(prefetch[1]), "%s: %.0f prefetches dropped at the probe, %u in the register",
               prefix.c_str(), drops, prefetch[1]);
    }
  }

  void print(Tb& tb, const std::string& phase, int pages, bool reads, bool writes) const {
    static const char* kNames[kKinds] = {"counter", "node", "mac"};
    std::string prefix = "gcm_" + phase + "_";
    tb.measure(prefix + "cycles", double(cycles));
    for (unsigned kind = 0; kind < kKinds; ++kind) {
      tb.measure(prefix + "meta_reads_" + kNames[kind] + "_per_page", double(meta_reads[kind]) / pages);
      tb.measure(prefix + "meta_writes_" + kNames[kind] + "_per_page", double(meta_writes[kind]) / pages);
    }
    tb.measure(prefix + "writebacks_per_page",
               double(meta_writes[kCounter] + meta_writes[kNode] + meta_writes[kMac]) / pages);
    tb.measure(prefix + "eviction_walk_reads_per_page", double(eviction_reads) / pages);
    tb.measure(prefix + "eviction_walk_writes_per_page", double(eviction_writes) / pages);
    tb.measure(prefix + "dram_reads_outstanding_avg_of_96", cycles ? double(occupancy) / double(cycles) : 0.0);
    tb.measure(prefix + "bankc_passes_per_page", double(perf.bankc_passes) / pages);
    tb.measure(prefix + "bankm_passes_per_page", double(perf.bankm_passes) / pages);
    double monitor_cycles = perf.cycles ? double(perf.cycles) : 1.0;
    tb.measure(prefix + "entries_on_dram_avg", double(perf.on_dram) / monitor_cycles);
    tb.measure(prefix + "entries_on_counter_avg", double(perf.on_counter) / monitor_cycles);
    tb.measure(prefix + "entries_on_slot_avg", double(perf.on_slot) / monitor_cycles);
    tb.measure(prefix + "entries_on_order_avg", double(perf.on_order) / monitor_cycles);
    static const char* kCauseNames[PerfCounts::kPfOnChip] = {
        "bankc_again_stale",          "bankc_again_pick_stale",  "bankc_again_roll",
        "bankc_retry_no_walk_slot",   "bankc_retry_no_chain",    "bankc_list_again_retry",
        "bankc_list_again_overflow",  "bankc_list_again_wb",     "bankm_retry_read_no_mshr",
        "bankm_retry_partial_no_mshr", "bankm_retry_write_no_wb", "bankm_list_again_retry",
        "bankm_list_again_wb",        "bankc_lookups",           "bankc_passes_tracker",
        "bankc_passes_prefetch",      "bankc_passes_install",    "bankc_passes_bump",
        "bankc_passes_search",        "bankc_passes_unpin"};
    for (unsigned k = 0; k < PerfCounts::kPfOnChip; ++k)
      tb.measure(prefix + kCauseNames[k] + "_per_page", double(perf.again[k]) / pages);
    print_breakdown(tb, prefix, pages);
    if (reads) {
      tb.measure(prefix + "host_read_latency_avg", latency_count ? double(latency_sum) / double(latency_count) : 0.0);
      tb.measure(prefix + "host_read_latency_max", double(latency_max));
      tb.measure(prefix + "no_r_beat_cycles", double(no_r_beat));
    }
    if (writes) tb.measure(prefix + "no_w_beat_cycles", double(no_w_beat));
    static const char* kPrefetchNames[3] = {"prefetch_issued", "prefetch_dropped", "prefetch_first_used"};
    for (unsigned k = 0; k < 3; ++k) {
      if (prefetch_mapped)
        tb.measure(prefix + kPrefetchNames[k] + "_per_page", double(prefetch[k]) / pages);
      else
        tb.note("%s%s_per_page: not available (0x%03X not mapped)", prefix.c_str(), kPrefetchNames[k],
                unsigned(kPrefetchRegs[k]));
    }
  }
};

// Sequential 4 KiB bursts over consecutive pages; a mix reads two pages for every one it writes
enum class Stream { Read, Write, Mix };

bool is_write(Stream stream, int burst, int mix_phase) {
  return stream == Stream::Write || (stream == Stream::Mix && burst % 3 == mix_phase);
}

// Lines per clock between the first and last quarter of the beats
double stream_rate(Tb& tb, Stream stream, uint8_t keyid, uint64_t base, int pages, PhaseMeter* meter = nullptr,
                   int mix_phase = 2) {
  tb.drain();
  if (meter) meter->start(tb);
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
      if (is_write(stream, issued, mix_phase))
        tb.cache.write(uint16_t(issued % 16), addr, 63, keyid, random_lines(tb, 64));
      else
        tb.cache.read(uint16_t(issued % 16), addr, 63, keyid);
      ++issued;
    }
    tb.tick();
  }
  tb.drain();
  if (meter) meter->stop(tb);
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

// One cold stream and its warm repeat: its kind, its first page and the first page of its sweep,
// as page numbers of the region, and for a mix the bursts n with n mod 3 equal to write_third
// are the writes
struct Phase {
  Stream kind;
  uint64_t stream;
  uint64_t sweep;
  int write_third;
};

// Rates in lines per clock: the GCM stream, the bypass stream while no key ID is in GCM mode (the
// baseline of the targets) and the bypass stream with the GCM key ID committed
struct Figure {
  std::string name;
  double gcm;
  double bypass;
  double bypass_gcm_on;
  Stream kind;
  int write_third;
  bool checked;
};

struct Breakdown {
  std::string name;
  PhaseMeter meter;
  Stream stream;
};

const char* kind_name(Stream kind) {
  return kind == Stream::Read ? "read" : kind == Stream::Write ? "write" : "mix";
}

uint64_t plain_base(Stream kind) { return kPlainBase + uint64_t(kind) * 0x100000; }

// Region built, bypass key ID 1, GCM key ID 2 and the controller at fixed latency. The tests of
// one seed share it, and each sets its watchdog from start_cycle, the cycle before the build.
struct PerfBench {
  Tb& tb;
  uint64_t start_cycle;
  GcmBench bench;
  PhaseMeter meter;
  std::vector<Figure> figures;
  std::vector<Breakdown> breakdowns;

  explicit PerfBench(Tb& bench_tb)
      : tb(bench_tb), start_cycle(bench_tb.cycle()), bench(bench_tb), meter(bench.monitor.region()) {
    tb.set_watchdog(start_cycle + 3000000);
    tb.program_key(1, MODE_BYPASS, make_key(1));
    build_region(bench, tb.seed());
    commit_gcm(bench, 2, 20);
    fixed_dram(tb);
    tb.on_cycle.push_back([this](const Snapshot& snap) { meter.cycle(snap, tb.cache); });
  }

  // Bypass with key ID 2 committed, then cold on pages written once and swept out, then warm. A
  // phase with a prefix sets up the history of a later one, and its targets are not checked.
  void run(const Phase& phase, const std::string& prefix = "") {
    const uint8_t key = 2;
    uint64_t protect = page_addr(phase.stream);
    double bypass_gcm_on =
        stream_rate(tb, phase.kind, 1, plain_base(phase.kind), kStreamPages, nullptr, phase.write_third);

    if (phase.kind != Stream::Write) stream_rate(tb, Stream::Write, key, protect, kStreamPages);
    sweep_metadata(bench, key, phase.sweep, 2048);
    double cold = stream_rate(tb, phase.kind, key, protect, kStreamPages, &meter, phase.write_third);
    PhaseMeter cold_meter = meter;
    double warm = stream_rate(tb, phase.kind, key, protect, kStreamPages, &meter, phase.write_third);

    std::string name = prefix + kind_name(phase.kind);
    breakdowns.push_back({name + "_cold", cold_meter, phase.kind});
    breakdowns.push_back({name + "_warm", meter, phase.kind});
    bool checked = prefix.empty();
    figures.push_back({name + "_cold", cold, 0.0, bypass_gcm_on, phase.kind, phase.write_third, checked});
    figures.push_back({name + "_warm", warm, 0.0, bypass_gcm_on, phase.kind, phase.write_third, checked});
  }

  // The baseline: each kind's bypass stream once key ID 2 has left GCM mode, since read slots are
  // kept for metadata only while a key ID is in GCM mode. It comes last, so that the GCM streams
  // see the same history whatever baselines a test needs.
  void measure_baseline() {
    expect_key_status(bench, KCMD_LOAD_DATA, 0, 0, make_key(21), KSTAT_OK, "LOAD_DATA");
    expect_key_status(bench, KCMD_COMMIT, 2, MODE_BYPASS, {}, KSTAT_OK, "COMMIT of key ID 2 to bypass");
    tb.drain();
    std::map<std::pair<int, int>, double> rates;
    for (Figure& figure : figures) {
      int third = figure.kind == Stream::Mix ? figure.write_third : 2;
      auto key = std::make_pair(int(figure.kind), third);
      if (!rates.count(key))
        rates[key] = stream_rate(tb, figure.kind, 1, plain_base(figure.kind), kStreamPages, nullptr, third);
      figure.bypass = rates[key];
    }
  }

  void report() {
    for (const Figure& figure : figures) {
      if (figure.name.find("_cold") != std::string::npos) {
        std::string kind = figure.name.substr(0, figure.name.rfind('_'));
        tb.measure("bypass_" + kind + "_lines_per_clock_lat100", figure.bypass);
        tb.measure("bypass_" + kind + "_gcm_on_lines_per_clock_lat100", figure.bypass_gcm_on);
      }
      tb.measure("gcm_" + figure.name + "_lines_per_clock_lat100", figure.gcm);
      tb.measure("gcm_" + figure.name + "_percent_of_bypass_lat100", 100.0 * figure.gcm / figure.bypass);
      tb.measure("gcm_" + figure.name + "_percent_of_bypass_gcm_on_lat100",
                 100.0 * figure.gcm / figure.bypass_gcm_on);
    }
    for (const Breakdown& breakdown : breakdowns)
      breakdown.meter.print(tb, breakdown.name, kStreamPages, breakdown.stream != Stream::Write,
                            breakdown.stream != Stream::Read);
  }

  void check_targets() {
    if (tb.num_trk() < 128) {
      tb.note("NUM_TRK %d: figures printed, targets not checked", tb.num_trk());
      return;
    }
    for (const Figure& figure : figures)
      if (figure.checked)
        tb.target_at_least("gcm_" + figure.name + "_percent_of_bypass_lat100", 100.0 * figure.gcm / figure.bypass,
                           75.0);
  }
};

// Placements at which the cold figures were lowest, the first three for reads, writes and the mix.
// Each row starts from its own region build. Its last phase is the measured one, and the phases
// before it are the traffic that ran ahead of it when it was found.
struct Row {
  std::vector<Phase> before;
  Phase measured;
};

const std::vector<Row>& placements() {
  static const std::vector<Row> rows = {
      {{{Stream::Write, 200000, 210000, 2}},
       {Stream::Read, 1000, 100000, 2}},
      {{{Stream::Write, 28704, 200000, 2}},
       {Stream::Write, 28672, 163840, 2}},
      {{{Stream::Mix, 118588, 226949, 0},
        {Stream::Mix, 146740, 224621, 1},
        {Stream::Mix, 242276, 204791, 0},
        {Stream::Mix, 153979, 49781, 1},
        {Stream::Mix, 48407, 210737, 0},
        {Stream::Mix, 134193, 124718, 1},
        {Stream::Mix, 165119, 160945, 0}},
       {Stream::Mix, 79534, 37170, 1}},
      {{{Stream::Read, 118588, 226949, 2},
        {Stream::Read, 146740, 224621, 2},
        {Stream::Read, 242276, 204791, 2},
        {Stream::Read, 153979, 49781, 2},
        {Stream::Read, 48407, 210737, 2},
        {Stream::Read, 134193, 124718, 2},
        {Stream::Read, 165119, 160945, 2},
        {Stream::Read, 79534, 37170, 2}},
       {Stream::Read, 23768, 141215, 2}},
      {{{Stream::Read, 53256, 163904, 2},
        {Stream::Read, 57360, 172104, 2}},
       {Stream::Read, 61472, 180312, 2}},
      {{}, {Stream::Read, 84890, 248477, 2}},
      {{{Stream::Write, 4096, 139264, 2},
        {Stream::Write, 12288, 147456, 2}},
       {Stream::Write, 20480, 155648, 2}},
      {{{Stream::Write, 4096, 69632, 2},
        {Stream::Write, 16384, 16416, 2}},
       {Stream::Write, 28672, 163840, 2}},
      {{{Stream::Write, 36896, 200000, 2}},
       {Stream::Mix, 36864, 172032, 0}},
      {{{Stream::Mix, 40960, 40992, 1},
        {Stream::Mix, 49120, 49152, 1},
        {Stream::Mix, 55296, 53248, 1},
        {Stream::Mix, 61440, 200704, 1},
        {Stream::Mix, 65520, 65552, 1}},
       {Stream::Mix, 69632, 69664, 0}},
      {{}, {Stream::Mix, 118588, 226949, 0}},
      {{}, {Stream::Mix, 12288, 73728, 1}},
  };
  return rows;
}

}  // namespace

// Sequential 4 KiB streams at 100 cycles of DRAM latency: reads, writes and a 2:1 mix, each with
// cold and warm metadata, against the same streams in bypass; then read latency with a metadata hit
SME_SHARED_TEST(d_gcm_perf, PerfBench, perf, 1) {
  tb.set_watchdog(perf.start_cycle + 6000000);
  perf.run({Stream::Read, 1000, 100000, 2});
  perf.run({Stream::Write, 2000, 104096, 2});
  perf.run({Stream::Mix, 3000, 108192, 2});

  // latency of lines just written, so their counter and MAC lines are cached
  std::vector<uint64_t> plain_lines, gcm_lines;
  for (uint64_t n = 0; n < 16; ++n) {
    plain_lines.push_back(kPlainBase + 0x800000 + n * 0x1040);
    gcm_lines.push_back(page_addr(9000 + n) + n * 64);
    tb.cache.write(uint16_t(n), gcm_lines.back(), 0, 2, random_lines(tb, 1));
  }
  tb.drain();
  double bypass_latency = read_latency(tb, 1, plain_lines);
  double gcm_latency = read_latency(tb, 2, gcm_lines);
  perf.measure_baseline();
  finish(perf.bench, 1000000);

  // every figure printed before any target is checked
  perf.report();
  tb.measure("bypass_read_latency_lat100", bypass_latency);
  tb.measure("gcm_read_latency_hit_lat100", gcm_latency);
  tb.measure("gcm_added_latency_hit_lat100", gcm_latency - bypass_latency);
  perf.check_targets();
  if (tb.num_trk() >= 128) tb.target_at_most("gcm_added_latency_hit_lat100", gcm_latency - bypass_latency, 8);
}

// Seed n runs row n of the placement table: the cold stream of one kind where its figure was
// lowest, with its warm repeat. make test runs the first three rows, make long every row.
SME_SHARED_TEST(d_gcm_perf_placed, PerfBench, perf, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12) {
  const std::vector<Row>& rows = placements();
  tb.check(tb.seed() >= 1 && tb.seed() <= rows.size(), "seed %llu names no row of the %zu placements",
           (unsigned long long)tb.seed(), rows.size());
  const Row& row = rows[tb.seed() - 1];
  tb.set_watchdog(perf.start_cycle + 3000000 + 1500000 * row.before.size());
  for (size_t n = 0; n < row.before.size(); ++n) perf.run(row.before[n], "before" + std::to_string(n) + "_");
  perf.run(row.measured);
  perf.measure_baseline();
  finish(perf.bench, 1000000);
  perf.report();
  perf.check_targets();
}
