// Fault campaign of the bus attacker against integrity mode
#include <algorithm>
#include <random>

#include "e_integrity.h"

using namespace sme_tb;
using namespace b_tests;
using namespace e_tests;

namespace {

// Victims live under level-4 nodes 0 to 31 and the flush lines under nodes 32 to 63, so no
// fault can reach a flush read
constexpr uint64_t kVictimPages = 131072;
constexpr uint64_t kAllPages = 262144;
constexpr int kFlushLines = 4096;
constexpr int kFlushReads = 2048;
constexpr int kBatch = 500;
constexpr int kFaultsPerSeed = 1000;
constexpr int kRetries = 2;

struct Fault {
  int number = 0;
  uint64_t seed = 0;
  Attack kind = Attack::DataFlip;
  uint64_t victim = 0;
  int level = 0;
  int bit = 0;
  uint64_t donor = 0;
  Capture old;
  Injection injection;
  bool overwritten = false;
  bool exercised = false;
  bool failed = false;
  bool logged = false;
  bool leaked = false;
  bool answered = false;
};

class Campaign {
 public:
  Campaign(Tb& campaign_tb, Bench& campaign_bench)
      : tb_(campaign_tb), bench_(campaign_bench), poller_(campaign_tb), layout_(region_layout()) {}

  void setup() {
    build_integrity(bench_, 7000 + tb_.seed());
    score_ = std::make_unique<AttackScore>(tb_);

    // one written line in each of 4096 random pages of the upper half
    std::set<uint64_t> pages;
    while (pages.size() < kFlushLines) pages.insert(tb_.rand(kVictimPages, kAllPages - 1));
    for (uint64_t page : pages) flush_lines_.push_back(data_line(page, static_cast<unsigned>(tb_.rand(0, 63))));
    std::shuffle(flush_lines_.begin(), flush_lines_.end(), tb_.rng());
    for (uint64_t line : flush_lines_) {
      pace(32);
      write_lines(tb_, static_cast<uint16_t>(tb_.rand(0, 15)), line, 1, kGcmKey);
    }
    settle(tb_, poller_, 2000000);
    check_clean(score_->take(), "flush line writes");
    flush_clean();
  }

  void run(int wanted) {
    int number = 0;
    while (counted_ < wanted) {
      std::vector<Fault> batch;
      int size = std::min(kBatch, wanted - counted_);
      for (int n = 0; n < size; n++) batch.push_back(draw(number++));
      run_batch(batch);
      for (const Fault& fault : batch) account(fault);
      tb_.note("%d faults counted, %d detected, %d overwritten before any read", counted_, detected_, overwritten_);
    }
  }

  void finish() {
    // every line the campaign wrote reads back after the repairs and two more flushes
    flush();
    flush();
    std::vector<uint64_t> lines;
    for (auto& [line, text] : score_->plain()) lines.push_back(line);
    read_lines_paced(lines, 48);
    settle(tb_, poller_);
    check_clean(score_->take(), "final read-back");
    tb_.check(poller_.lost() == 0, "error log lost %u entries during the campaign", poller_.lost());

    std::string suffix = "_seed" + std::to_string(tb_.seed());
    int missed = counted_ - detected_;
    tb_.measure("attack_faults" + suffix, counted_);
    tb_.measure("attack_detected" + suffix, detected_);
    tb_.measure("attack_missed" + suffix, missed);
    tb_.measure("attack_detected_percent" + suffix, counted_ ? 100.0 * detected_ / counted_ : 0.0);
    for (int kind = 0; kind < 6; kind++)
      tb_.note("%-12s %5d counted, %5d detected", attack_name(Attack(kind)), per_class_counted_[kind],
               per_class_detected_[kind]);
    tb_.check(score_->leaks() == 0, "%llu reads returned another line's data with OKAY",
              static_cast<unsigned long long>(score_->leaks()));
    tb_.check(uint64_t(missed) * 10000 <= uint64_t(counted_), "%d of %d faults missed, below 99.99 %% detected",
              missed, counted_);
  }

 private:
  // Placement rules: one fault per page, and nothing else under a faulted node
  bool fits(const Fault& fault, const std::vector<Fault>& placed) const {
    if (burned_.count(layout_.mac_line(fault.victim))) return false;
    uint64_t page = layout_.page_of(fault.victim);
    for (const Fault& other : placed) {
      uint64_t other_page = layout_.page_of(other.victim);
      if (other_page == page) return false;
      if (other.kind == Attack::NodeFlip && (page >> (3 * other.level)) == (other_page >> (3 * other.level)))
        return false;
      if (fault.kind == Attack::NodeFlip && (page >> (3 * fault.level)) == (other_page >> (3 * fault.level)))
        return false;
    }
    return true;
  }

  Fault draw(int number) {
    Fault fault;
    fault.number = number;
    fault.seed = tb_.seed() * 1000003 + uint64_t(number);
    fault.kind = Attack(number % 6);
    std::mt19937_64 rng(fault.seed);
    fault.level = 1 + static_cast<int>(rng() % uint64_t(layout_.node_levels()));
    fault.bit = static_cast<int>(rng() % 512);
    fault.victim = data_line(rng() % kVictimPages, static_cast<unsigned>(rng() % 64));
    return fault;
  }

  // Node faults go first, highest level first, because they claim whole subtrees
  void place(std::vector<Fault>& batch) {
    std::stable_sort(batch.begin(), batch.end(), [](const Fault& a, const Fault& b) {
      int rank_a = a.kind == Attack::NodeFlip ? a.level : 0;
      int rank_b = b.kind == Attack::NodeFlip ? b.level : 0;
      return rank_a > rank_b;
    });
    std::vector<Fault> placed;
    for (Fault& fault : batch) {
      std::mt19937_64 rng(fault.seed ^ 0x5EED);
      for (int attempt = 0; !fits(fault, placed); attempt++) {
        tb_.check(attempt < 100000, "no room for fault %d in its batch", fault.number);
        fault.victim = data_line(rng() % kVictimPages, static_cast<unsigned>(rng() % 64));
      }
      if (fault.kind == Attack::Splice) {
        // a written line of the same page when there is one, else a flush line
        uint64_t page_base = data_line(layout_.page_of(fault.victim), 0);
        std::vector<uint64_t> neighbours;
        for (unsigned line = 0; line < 64; line++)
          if (page_base + line * 64 != fault.victim && score_->written(page_base + line * 64))
            neighbours.push_back(page_base + line * 64);
        if (!neighbours.empty() && rng() % 2)
          fault.donor = neighbours[rng() % neighbours.size()];
        else
          fault.donor = flush_lines_[rng() % flush_lines_.size()];
      }
      placed.push_back(fault);
    }
    batch = placed;
  }

  void run_batch(std::vector<Fault>& batch) {
    place(batch);

    // replays take their copy before the victim is written again
    for (Fault& fault : batch)
      if (fault.kind == Attack::Replay) fault.old = tb_.dram.capture(fault.victim);

    // fresh plaintext in every victim, then metadata written back
    for (const Fault& fault : batch) {
      int writes = fault.kind == Attack::Replay ? 2 : 1;
      for (int n = 0; n < writes; n++) {
        pace(32);
        write_lines(tb_, static_cast<uint16_t>(tb_.rand(0, 15)), fault.victim, 1, kGcmKey);
      }
    }
    settle(tb_, poller_);
    check_clean(score_->take(), "victim writes");
    flush_clean();

    for (Fault& fault : batch) fault.injection = inject(fault);
    flush();

    // victim reads, paced so the log never fills
    std::vector<Fault*> pending;
    std::vector<LogEntry> entries;
    for (Fault& fault : batch) pending.push_back(&fault);
    for (int round = 0; round <= kRetries && !pending.empty(); round++) {
      if (round > 0) flush();
      std::vector<uint64_t> lines;
      for (Fault* fault : pending) lines.push_back(fault->victim);
      read_lines_paced(lines, 16);
      settle(tb_, poller_);
      for (const LogEntry& entry : poller_.take()) entries.push_back(entry);
      std::map<uint64_t, LineResult> results;
      for (const LineResult& result : score_->take()) results[result.line] = result;

      std::vector<Fault*> again;
      for (Fault* fault : pending) {
        auto found = results.find(fault->victim);
        tb_.check(found != results.end(), "fault %d: no read result for victim 0x%010llx", fault->number,
                  static_cast<unsigned long long>(fault->victim));
        classify(*fault, found->second);
        if (!fault->failed && !fault->leaked && !fault->exercised && !fault->overwritten) again.push_back(fault);
      }
      pending = again;
    }

    match_log(batch, entries);

    // A damaged MAC line may stay in the cache as a clean copy, since MAC lines carry no tag of their
    // own. No later victim shares it, so the copy is never written back and ages out.
    for (auto fault = batch.rbegin(); fault != batch.rend(); ++fault) {
      tb_.dram.repair(fault->injection);
      if (fault->kind == Attack::MacFlip || fault->kind == Attack::Splice || fault->kind == Attack::Replay)
        burned_.insert(layout_.mac_line(fault->victim));
    }
    flush();
  }

  Injection inject(const Fault& fault) {
    switch (fault.kind) {
      case Attack::DataFlip:
        return tb_.dram.flip_data(fault.victim, fault.bit, fault.seed);
      case Attack::MacFlip:
        return tb_.dram.flip_mac(fault.victim, fault.bit % 64, fault.seed);
      case Attack::CounterFlip:
        return tb_.dram.flip_counter(fault.victim, fault.bit, fault.seed);
      case Attack::NodeFlip:
        return tb_.dram.flip_node(fault.victim, fault.level, fault.bit, fault.seed);
      case Attack::Splice:
        return tb_.dram.splice_line(fault.victim, fault.donor, fault.seed);
      default:
        return tb_.dram.replay(fault.old, fault.seed);
    }
  }

  // The lines whose stored copy carries the fault
  std::vector<uint64_t> faulted_lines(const Fault& fault) const {
    std::vector<uint64_t> lines;
    for (auto& [addr, line] : fault.injection.before) lines.push_back(addr);
    return lines;
  }

  void classify(Fault& fault, const LineResult& result) {
    uint64_t cycle = fault.injection.cycle;
    for (uint64_t line : faulted_lines(fault))
      if (tb_.dram.last_write(line) >= cycle) fault.overwritten = true;
    if (fault.kind == Attack::DataFlip || fault.kind == Attack::Splice || fault.kind == Attack::Replay)
      fault.exercised = tb_.dram.last_read(fault.victim) >= cycle;
    else
      fault.exercised = tb_.dram.last_read(fault.injection.addr) >= cycle;
    fault.answered = true;
    if (result.resp == RESP_SLVERR) fault.failed = true;
    if (result.resp == RESP_OKAY && !result.correct) fault.leaked = true;
  }

  static bool class_allowed(Attack kind, unsigned log_class) {
    switch (kind) {
      case Attack::CounterFlip:
        return log_class == LOG_CTR_TAG;
      case Attack::NodeFlip:
        return log_class == LOG_NODE_TAG || log_class == LOG_CTR_TAG;
      case Attack::Replay:
        return log_class == LOG_CTR_TAG || log_class == LOG_DATA_TAG;
      default:
        return log_class == LOG_DATA_TAG;
    }
  }

  // A metadata failure may name the data line or the metadata line that failed
  bool entry_fits(const Fault& fault, const LogEntry& entry) const {
    // Metadata lines belong to no key ID, so their entries carry key ID 0
    unsigned expected_keyid = (entry.log_class == LOG_DATA_TAG) ? kGcmKey : 0;
    if (entry.keyid != expected_keyid || !class_allowed(fault.kind, entry.log_class)) return false;
    if (entry.addr == fault.victim || entry.addr == fault.injection.addr) return true;
    if (entry.addr == layout_.mac_line(fault.victim) || entry.addr == layout_.counter_line(fault.victim)) return true;
    for (int level = 1; level <= layout_.node_levels(); level++)
      if (entry.addr == layout_.node_line(fault.victim, level)) return true;
    return false;
  }

  void match_log(std::vector<Fault>& batch, const std::vector<LogEntry>& entries) {
    for (const LogEntry& entry : entries) {
      Fault* match = nullptr;
      for (Fault& fault : batch)
        if (entry_fits(fault, entry) && (!match || (match->logged && !fault.logged))) match = &fault;
      tb_.check(match != nullptr, "log entry class %u addr 0x%010llx key ID %u at cycle %llu matches no fault",
                entry.log_class, static_cast<unsigned long long>(entry.addr), entry.keyid,
                static_cast<unsigned long long>(entry.cycle));
      match->logged = true;
    }
  }

  void account(const Fault& fault) {
    if (fault.overwritten && !fault.failed && !fault.leaked) {
      overwritten_++;
      return;
    }
    counted_++;
    per_class_counted_[int(fault.kind)]++;
    bool detected = fault.failed && fault.logged;
    if (detected) {
      detected_++;
      per_class_detected_[int(fault.kind)]++;
      return;
    }
    const char* why = fault.leaked        ? "OKAY with another line's data"
                      : fault.failed      ? "SLVERR without a log entry"
                      : fault.exercised   ? "OKAY with its own data although the faulted line was read"
                                          : "faulted line never read back";
    printf("MISS %s seed=%llu fault=%d fault_seed=%llu class=%s addr=0x%010llx victim=0x%010llx level=%d bit=%d "
           "cycle=%llu: %s\n",
           tb_.test_name().c_str(), static_cast<unsigned long long>(tb_.seed()), fault.number,
           static_cast<unsigned long long>(fault.seed), attack_name(fault.kind),
           static_cast<unsigned long long>(fault.injection.addr), static_cast<unsigned long long>(fault.victim),
           fault.kind == Attack::NodeFlip ? fault.level : 0, fault.injection.bit,
           static_cast<unsigned long long>(fault.injection.cycle), why);
  }

  void pace(size_t limit) {
    while (tb_.cache.pending() >= limit) {
      poller_.poll();
      tb_.tick();
    }
  }

  void read_lines_paced(const std::vector<uint64_t>& lines, size_t limit) {
    for (uint64_t line : lines) {
      pace(limit);
      read_lines(tb_, static_cast<uint16_t>(tb_.rand(0, 15)), line, 1, kGcmKey);
    }
  }

  // Reads of lines no fault can reach: each must return its data
  void check_clean(const std::vector<LineResult>& results, const char* what) {
    for (const LineResult& result : results)
      tb_.check(result.resp == RESP_OKAY && result.correct, "%s: read of line 0x%010llx failed or returned other data",
                what, static_cast<unsigned long long>(result.line));
    for (const LogEntry& entry : poller_.take())
      tb_.check(false, "%s: unexpected log entry class %u addr 0x%010llx key ID %u", what, entry.log_class,
                static_cast<unsigned long long>(entry.addr), entry.keyid);
  }

  // Reads of 2048 flush lines: four times bank M and far more than bank C holds
  uint64_t flush() {
    uint64_t half_cycle = 0;
    for (int n = 0; n < kFlushReads; n++) {
      if (n == kFlushReads / 2) half_cycle = tb_.cycle();
      pace(48);
      uint64_t line = flush_lines_[flush_next_++ % flush_lines_.size()];
      read_lines(tb_, static_cast<uint16_t>(tb_.rand(0, 15)), line, 1, kGcmKey);
    }
    settle(tb_, poller_);
    check_clean(score_->take(), "flush reads");
    return half_cycle;
  }

  // Flushes until the second half of a flush writes no metadata back, so no dirty line is left
  void flush_clean() {
    for (int round = 0; round < 4; round++) {
      std::vector<uint64_t> meta_writes;
      auto previous = tb_.dram.on_write;
      tb_.dram.on_write = [&](uint64_t addr, uint16_t, const Line&, uint64_t, bool, uint8_t) {
        if (addr >= kMetaBase && addr < kMetaBase + kProtSize / 4) meta_writes.push_back(tb_.cycle());
      };
      uint64_t half = flush();
      tb_.dram.on_write = previous;
      size_t late = std::count_if(meta_writes.begin(), meta_writes.end(), [&](uint64_t cycle) { return cycle >= half; });
      if (late == 0) return;
      tb_.note("flush %d still wrote back %zu metadata lines in its second half", round, late);
    }
  }

  Tb& tb_;
  Bench& bench_;
  LogPoller poller_;
  MetaLayout layout_;
  std::unique_ptr<AttackScore> score_;
  std::vector<uint64_t> flush_lines_;
  size_t flush_next_ = 0;
  std::set<uint64_t> burned_;
  int counted_ = 0;
  int detected_ = 0;
  int overwritten_ = 0;
  int per_class_counted_[6] = {};
  int per_class_detected_[6] = {};
};

}  // namespace

// 1,000 faults per seed, 20,000 over the twenty seeds. The 1 GiB build alone takes 300,000 cycles,
// so fewer, longer runs would pass the few minutes each simulation should take.
SME_TEST(e_attack_campaign, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15, 16, 17, 18, 19, 20) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 20000000);
  tb.set_hang_limit(100000);
  tb.dram.config.read_lat_min = 60;
  tb.dram.config.read_lat_max = 100;
  tb.dram.config.reorder = true;
  Campaign campaign(tb, bench);
  campaign.setup();
  campaign.run(kFaultsPerSeed);
  campaign.finish();
}

// The attacker's metadata layout against the reference model's, and each attack's effect on the
// image, for every region size. Needs no integrity RTL.
SME_TEST(e_attack_layout, 1) {
  for (unsigned size_sel = 0; size_sel <= 4; size_sel++) {
    MetaLayout layout;
    layout.prot_size = kProtSize << size_sel;
    layout.prot_base = layout.prot_size * 4;
    layout.meta_base = layout.prot_size * 2 + layout.prot_size / 4 * tb.rand(0, 3);
    sme_ref::RegionMap region;
    region.prot_base = layout.prot_base;
    region.prot_size = layout.prot_size;
    region.meta_base = layout.meta_base;

    const int expected_levels[] = {4, 5, 5, 5, 6};
    int levels = layout.node_levels();
    tb.check(levels == static_cast<int>(region.node_levels()) && levels == expected_levels[size_sel],
             "size %u: %d node levels, model %u", size_sel, levels, region.node_levels());
    tb.check(layout.level_nodes(levels) <= 64 && layout.level_nodes(levels - 1) > 64, "size %u: top level of %llu nodes",
             size_sel, static_cast<unsigned long long>(layout.level_nodes(levels)));
    uint64_t used = layout.level_base(levels + 1) - layout.meta_base;
    double overhead = double(used) / double(layout.prot_size);
    tb.check(overhead > 0.142 && overhead < 0.144 && used <= layout.prot_size / 4,
             "size %u: metadata uses %.4f of the region", size_sel, overhead);

    for (int n = 0; n < 2000; n++) {
      uint64_t addr = layout.prot_base + tb.rand(0, layout.prot_size - 1);
      tb.check(layout.mac_line(addr) == region.mac_line_addr(addr) &&
                   layout.mac_slot(addr) == static_cast<int>(region.mac_slot(addr)) &&
                   layout.counter_line(addr) == region.counter_line_addr(addr),
               "size %u addr 0x%010llx: MAC line, slot or counter line differs from the model", size_sel,
               static_cast<unsigned long long>(addr));
      for (int level = 1; level <= levels; level++) {
        uint64_t index = layout.page_of(addr) >> (3 * level);
        tb.check(layout.node_line(addr, level) == region.node_addr(static_cast<unsigned>(level), index),
                 "size %u addr 0x%010llx level %d: node line differs from the model", size_sel,
                 static_cast<unsigned long long>(addr), level);
        tb.check(layout.node_slot(addr, level) == int((layout.page_of(addr) >> (3 * (level - 1))) % 8),
                 "size %u level %d: node slot", size_sel, level);
      }
    }
  }

  // each attack changes exactly what it names, and repair undoes it
  MetaLayout layout = region_layout();
  tb.dram.set_layout(layout);
  std::vector<uint64_t> lines;
  for (int n = 0; n < 64; n++) {
    uint64_t line = data_line(tb.rand(0, 262143), static_cast<unsigned>(tb.rand(0, 63)));
    lines.push_back(line);
    for (uint64_t addr : {line, layout.mac_line(line), layout.counter_line(line), layout.node_line(line, 1),
                          layout.node_line(line, 4)})
      tb.dram.poke(addr, tb.random_line());
  }
  auto image = tb.dram.image();
  auto bits_changed = [&](uint64_t addr) {
    Line before = image.count(addr) ? image[addr] : Line{};
    Line now = tb.dram.peek(addr);
    int count = 0;
    for (int k = 0; k < 64; k++) count += __builtin_popcount(before[k] ^ now[k]);
    return count;
  };
  auto changed_lines = [&] {
    size_t count = 0;
    for (auto& [addr, line] : tb.dram.image())
      if (!image.count(addr) || image[addr] != line) count++;
    return count;
  };
  for (int n = 0; n < 64; n++) {
    uint64_t line = lines[static_cast<size_t>(n)];
    uint64_t donor = lines[static_cast<size_t>((n + 1) % 64)];
    Capture old = tb.dram.capture(line);
    int bit = static_cast<int>(tb.rand(0, 511));
    const Injection* injection = nullptr;
    switch (n % 6) {
      case 0:
        injection = &tb.dram.flip_data(line, bit, uint64_t(n));
        tb.check(bits_changed(line) == 1 && changed_lines() == 1, "data flip changed more than one bit");
        break;
      case 1: {
        injection = &tb.dram.flip_mac(line, bit % 64, uint64_t(n));
        int slot_bit = injection->bit - layout.mac_slot(line) * 64;
        tb.check(bits_changed(layout.mac_line(line)) == 1 && changed_lines() == 1 && slot_bit >= 0 && slot_bit < 64,
                 "MAC flip outside the victim's slot");
        break;
      }
      case 2:
        injection = &tb.dram.flip_counter(line, bit, uint64_t(n));
        tb.check(bits_changed(layout.counter_line(line)) == 1 && changed_lines() == 1, "counter flip");
        break;
      case 3:
        injection = &tb.dram.flip_node(line, n % 2 ? 1 : 4, bit, uint64_t(n));
        tb.check(bits_changed(layout.node_line(line, n % 2 ? 1 : 4)) == 1 && changed_lines() == 1, "node flip");
        break;
      case 4: {
        injection = &tb.dram.splice_line(line, donor, uint64_t(n));
        Line mac = tb.dram.peek(layout.mac_line(line));
        Line donor_mac = tb.dram.peek(layout.mac_line(donor));
        bool slot_copied = std::equal(mac.begin() + layout.mac_slot(line) * 8, mac.begin() + layout.mac_slot(line) * 8 + 8,
                                      donor_mac.begin() + layout.mac_slot(donor) * 8);
        tb.check(tb.dram.peek(line) == tb.dram.peek(donor) && slot_copied && changed_lines() <= 2, "splice");
        break;
      }
      default: {
        for (auto& [addr, value] : old.lines) tb.dram.flip_bit(addr, 0);
        image = tb.dram.image();
        injection = &tb.dram.replay(old, uint64_t(n));
        bool restored = true;
        for (auto& [addr, value] : old.lines) restored &= tb.dram.peek(addr) == value;
        tb.check(restored && changed_lines() == 3, "replay did not restore the three captured lines");
      }
    }
    tb.check(injection->seed == uint64_t(n) && injection->cycle == tb.cycle() && injection->victim == line,
             "injection %d recorded wrongly", n);
    tb.dram.repair(*injection);
    tb.check(changed_lines() == 0, "repair of a %s left the image changed", attack_name(injection->kind));
  }
  tb.check(tb.dram.injections().size() == 64, "%zu injections recorded", tb.dram.injections().size());
}
