// Reads that follow a GCM write to its MAC line while bank M is short of write-back room
#include <algorithm>

#include "d_gcm_common.h"

using namespace sme_tb;
using namespace d_tests;

namespace {

constexpr uint8_t kKey = 3;
constexpr int kGroups = 64;
constexpr uint64_t kPressurePages = 256;
constexpr int kGaps = 21;
constexpr int kLatencies = 3;
constexpr int kShapes = 3;
constexpr int kRounds = kGaps * kLatencies * kShapes;

// B latency ranges of the write-back path, each slower than the default 2 to 10 cycles
constexpr int kWriteLatency[kLatencies][2] = {{40, 80}, {100, 200}, {200, 300}};

struct MacWrite {
  uint64_t cycle = 0;
  Line data{};
  uint64_t strb = 0;
};

struct PendingRead {
  BurstPtr burst;
  int round = 0;
  int gap = 0;
};

class MacReadBehindWrite {
 public:
  explicit MacReadBehindWrite(Tb& test_tb) : tb_(test_tb), bench_(test_tb) {}

  void setup() {
    tb_.set_watchdog(tb_.cycle() + 4000000);
    tb_.set_hang_limit(100000);
    build_region(bench_, tb_.seed());
    commit_gcm(bench_, kKey, 500 + tb_.seed());
    tb_.dram.config.read_lat_min = 60;
    tb_.dram.config.read_lat_max = 100;
    tb_.dram.config.reorder = true;

    // target groups of eight lines that share one MAC line, each on a page of its own
    std::set<uint64_t> pages;
    while (pages.size() < kGroups) pages.insert(tb_.rand(0, 65535));
    for (uint64_t page : pages) groups_.push_back(page_addr(page) + tb_.rand(0, 7) * 512);
    std::shuffle(groups_.begin(), groups_.end(), tb_.rng());

    // pressure lines, one per MAC line of 256 neighbouring pages: four times what bank M holds,
    // but few enough counter lines to stay in bank C
    uint64_t first_page = tb_.rand(131072, 262143 - kPressurePages);
    for (uint64_t mac = 0; mac < kPressurePages * 8; mac++)
      pressure_.push_back(page_addr(first_page) + mac * 512 + tb_.rand(0, 7) * 64);

    // a failing read is described before the scoreboard stops the test
    auto score_beat = tb_.cache.on_r;
    tb_.cache.on_r = [this, score_beat](Burst& burst, int beat) {
      const ReadBeat& seen = burst.beats[static_cast<size_t>(beat)];
      uint64_t line = burst.line_addrs()[static_cast<size_t>(beat)];
      if ((seen.resp != RESP_OKAY || seen.data != plain_[line]) && described_++ < 4) describe(line);
      if (score_beat) score_beat(burst, beat);
    };

    auto monitor_write = tb_.dram.on_write;
    tb_.dram.on_write = [this, monitor_write](uint64_t addr, uint16_t id, const Line& data, uint64_t strb,
                                              bool poison, uint8_t resp) {
      if (bench_.monitor.region().meta_kind(addr) == sme_ref::MetaKind::Mac)
        mac_writes_[addr].push_back({tb_.cycle(), data, strb});
      if (monitor_write) monitor_write(addr, id, data, strb, poison, resp);
    };

    for (uint64_t group : groups_)
      for (unsigned slot = 0; slot < 8; slot++) write(group + slot * 64);
    for (uint64_t line : pressure_) write(line);
    tb_.drain(1000000);
  }

  void run() {
    for (int round = 0; round < kRounds; round++) {
      int gap = round % kGaps;
      int latency = (round / kGaps) % kLatencies;
      int shape = round / (kGaps * kLatencies);
      tb_.dram.config.write_lat_min = kWriteLatency[latency][0];
      tb_.dram.config.write_lat_max = kWriteLatency[latency][1];

      // the group's earlier reads must be answered before its lines change again
      uint64_t group = groups_[static_cast<size_t>(round % kGroups)];
      tb_.run_until([&] { return !group_busy(group); }, 200000, "the reads of a target group");
      collect();

      // dirty MAC lines ahead of the target, so its MAC write needs a victim's write-back room
      int count = static_cast<int>(tb_.rand(2, 8));
      for (int n = 0; n < count; n++) write(pressure_[tb_.rand(0, pressure_.size() - 1)]);
      uint64_t target = group + tb_.rand(0, 7) * 64;
      BurstPtr written = write(target);
      tb_.run_until([&] { return !written->w_cycles.empty(); }, 100000, "the W beat of the target write");
      if (gap > 0) tb_.tick(gap);

      if (tb_.dram.writes_outstanding() >= 4) backed_up_++;
      read_group(group, target, shape, round, gap);
      while (tb_.cache.pending() >= 48) tb_.tick();
      collect();
    }
    tb_.drain(1000000);
    collect();
  }

  void finish() {
    tb_.note("%d of %d rounds read with four or more DRAM writes waiting for B, %llu MAC slots written back",
             backed_up_, kRounds, static_cast<unsigned long long>(bench_.monitor.mac_slots()));
    tb_.check(backed_up_ * 2 >= kRounds,
              "only %d of %d rounds met slow write-backs, so the MAC writes were not held up", backed_up_, kRounds);
    tb_.check(reads_checked_ == uint64_t(kRounds) * 8, "%llu read lines checked, expected %d",
              static_cast<unsigned long long>(reads_checked_), kRounds * 8);

    // every pressure line read back once the write-backs are quick again
    tb_.dram.config.write_lat_min = 2;
    tb_.dram.config.write_lat_max = 10;
    for (uint64_t line : pressure_) {
      while (tb_.cache.pending() >= 48) tb_.tick();
      tb_.cache.read(uint16_t(tb_.rand(0, 15)), line, 0, kKey);
    }
    d_tests::finish(bench_, 1000000);
  }

 private:
  BurstPtr write(uint64_t line) {
    while (tb_.cache.pending() >= 48) tb_.tick();
    BurstPtr burst = tb_.cache.write(uint16_t(tb_.rand(0, 15)), line, 0, kKey, {tb_.random_line()});
    plain_[line] = burst->data[0];
    history_[line].push_back(burst);
    return burst;
  }

  // Which of the line's writes the stored data line and MAC slot hold. Write n of a line takes
  // major 0 and minor n, because no line here is written often enough to overflow.
  void describe(uint64_t line) {
    const sme_ref::RegionMap& region = bench_.monitor.region();
    uint64_t mac = region.mac_line_addr(line);
    sme_ref::MacSlot slot = sme_ref::get_mac_slot(tb_.dram.peek(mac), region.mac_slot(line));
    sme_ref::Aad aad = sme_ref::gcm_data_aad(line, kKey);
    int data_match = 0;
    int tag_match = 0;
    std::vector<uint64_t> tags;
    const std::vector<BurstPtr>& writes = history_[line];
    for (size_t n = 0; n < writes.size(); n++) {
      Line cipher{};
      sme_ref::Iv iv = sme_ref::gcm_data_iv(region.line_index(line), 0, unsigned(n + 1));
      tags.push_back(sme_ref::gcm_encrypt(make_key(500 + tb_.seed()), iv, aad.data(), aad.size(),
                                          &writes[n]->data[0], &cipher));
      if (tb_.dram.peek(line) == cipher) data_match = int(n + 1);
      if (slot.tag == tags.back()) tag_match = int(n + 1);
      tb_.note("line 0x%010llx write %zu: AW at %llu, W at %llu, B at %llu", static_cast<unsigned long long>(line),
               n + 1, static_cast<unsigned long long>(writes[n]->addr_cycle),
               static_cast<unsigned long long>(writes[n]->w_cycles.empty() ? 0 : writes[n]->w_cycles[0]),
               static_cast<unsigned long long>(writes[n]->b_cycle));
    }
    for (const MacWrite& mac_write : mac_writes_[mac]) {
      uint64_t tag = sme_ref::get_mac_slot(mac_write.data, region.mac_slot(line)).tag;
      int holds = int(std::find(tags.begin(), tags.end(), tag) - tags.begin()) + 1;
      tb_.note("MAC line 0x%010llx written at %llu with strobes 0x%016llx, slot %u holding write %d (0 is none)",
               static_cast<unsigned long long>(mac), static_cast<unsigned long long>(mac_write.cycle),
               static_cast<unsigned long long>(mac_write.strb), region.mac_slot(line),
               holds > int(tags.size()) ? 0 : holds);
    }
    sme_ref::CounterLine counter = sme_ref::unpack_counter(tb_.dram.peek(region.counter_line_addr(line)));
    tb_.note("line 0x%010llx failed at cycle %llu: DRAM data holds write %d of %zu (0 is none), last written at "
             "%llu; MAC line 0x%010llx slot %u holds tag 0x%014llx key ID %u, the tag of write %d, last written at "
             "%llu and read at %llu; DRAM counter line has major %llu minor %u",
             static_cast<unsigned long long>(line), static_cast<unsigned long long>(tb_.cycle()), data_match,
             writes.size(), static_cast<unsigned long long>(tb_.dram.last_write(line)),
             static_cast<unsigned long long>(mac), region.mac_slot(line), static_cast<unsigned long long>(slot.tag),
             slot.keyid, tag_match, static_cast<unsigned long long>(tb_.dram.last_write(mac)),
             static_cast<unsigned long long>(tb_.dram.last_read(mac)), static_cast<unsigned long long>(counter.major),
             counter.minor[region.line_index(line) % 64]);
  }

  // Target line first: as single lines, as one INCR burst of the group, or as a WRAP burst from it
  void read_group(uint64_t group, uint64_t target, int shape, int round, int gap) {
    if (shape == 0) {
      std::vector<uint64_t> order;
      for (unsigned slot = 0; slot < 8; slot++)
        if (group + slot * 64 != target) order.push_back(group + slot * 64);
      std::shuffle(order.begin(), order.end(), tb_.rng());
      order.insert(order.begin(), target);
      for (uint64_t line : order)
        reads_.push_back({tb_.cache.read(uint16_t(tb_.rand(0, 15)), line, 0, kKey), round, gap});
    } else if (shape == 1) {
      reads_.push_back({tb_.cache.read(uint16_t(tb_.rand(0, 15)), group, 7, kKey), round, gap});
    } else {
      reads_.push_back({tb_.cache.read(uint16_t(tb_.rand(0, 15)), target, 7, kKey, BURST_WRAP), round, gap});
    }
  }

  bool group_busy(uint64_t group) const {
    for (const PendingRead& read : reads_)
      if (!read.burst->done && (read.burst->addr & ~uint64_t{511}) == group) return true;
    return false;
  }

  // Checks the answered reads against the lines as the test wrote them
  void collect() {
    auto answered = std::stable_partition(reads_.begin(), reads_.end(), [](const PendingRead& read) {
      return !read.burst->done;
    });
    for (auto read = answered; read != reads_.end(); ++read) {
      const Burst& burst = *read->burst;
      std::vector<uint64_t> lines = burst.line_addrs();
      for (size_t beat = 0; beat < lines.size(); beat++) {
        const ReadBeat& seen = burst.beats[beat];
        tb_.check(seen.resp == RESP_OKAY && !seen.poison,
                  "round %d gap %d: read of line 0x%010llx behind its group's write answered resp %u poison %d",
                  read->round, read->gap, static_cast<unsigned long long>(lines[beat]), seen.resp, seen.poison);
        tb_.check(seen.data == plain_[lines[beat]],
                  "round %d gap %d: line 0x%010llx read behind its group's write:\n  got      %s\n  expected %s",
                  read->round, read->gap, static_cast<unsigned long long>(lines[beat]), hex_line(seen.data).c_str(),
                  hex_line(plain_[lines[beat]]).c_str());
        reads_checked_++;
      }
    }
    reads_.erase(answered, reads_.end());
  }

  Tb& tb_;
  GcmBench bench_;
  std::vector<uint64_t> groups_;
  std::vector<uint64_t> pressure_;
  std::map<uint64_t, Line> plain_;
  std::map<uint64_t, std::vector<BurstPtr>> history_;
  std::map<uint64_t, std::vector<MacWrite>> mac_writes_;
  int described_ = 0;
  std::vector<PendingRead> reads_;
  uint64_t reads_checked_ = 0;
  int backed_up_ = 0;
};

}  // namespace

// A GCM write and then reads of its line and of the seven lines that share its MAC line, 0 to
// 20 cycles after the write's W beat, while dirty MAC lines and slow B responses keep bank M
// waiting for write-back room. Every read must return the new data with OKAY.
SME_TEST(e_mac_read_behind_write, 1, 2) {
  MacReadBehindWrite test(tb);
  test.setup();
  test.run();
  test.finish();
}
