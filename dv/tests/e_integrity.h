// Integrity-mode bench for the attacker tests: region build, GCM key, log poller and read checks
#pragma once

#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "e_common.h"

namespace e_tests {

using sme_tb::Burst;
using sme_tb::BurstPtr;
using sme_tb::Line;

// 1 GiB region with its carve-out right above it
constexpr uint64_t kProtBase = 0x40000000;
constexpr uint64_t kProtSize = uint64_t{1} << 30;
constexpr uint64_t kMetaBase = 0x80000000;
constexpr unsigned kGcmKey = 5;

inline sme_tb::MetaLayout region_layout() {
  sme_tb::MetaLayout layout;
  layout.prot_base = kProtBase;
  layout.prot_size = kProtSize;
  layout.meta_base = kMetaBase;
  return layout;
}

inline uint64_t data_line(uint64_t page, unsigned line) { return kProtBase + page * 4096 + uint64_t(line) * 64; }

// Enables the region, commits an internal key, builds the region and commits a GCM key ID.
// Every step is checked as the interface specification states it.
inline void build_integrity(b_tests::Bench& bench, uint64_t key_seed) {
  Tb& tb = bench.tb;
  b_tests::enable_region(bench, kProtBase, 0, kMetaBase);

  uint8_t status = bench.score.key_cmd(sme_tb::KCMD_LOAD_DATA, 0, 0, b_tests::make_key(key_seed));
  tb.check(status == sme_tb::KSTAT_OK, "LOAD_DATA of the internal key answered %u", status);
  status = bench.score.key_cmd(sme_tb::KCMD_COMMIT_INTERNAL);
  tb.check(status == sme_tb::KSTAT_OK, "COMMIT_INTERNAL answered %u, expected OK", status);

  // the model has no build register, so the build is checked here against the specification
  sme_tb::ApbResult build = tb.apb_write(sme_tb::REG_REGION_CTRL, 3);
  tb.check(!build.slverr,
           "region build refused: write of ENABLE and BUILD to SME_REGION_CTRL got PSLVERR with ENABLE set, the "
           "internal key committed and no key ID in GCM mode");
  uint32_t state = tb.apb_read(sme_tb::REG_STATUS).data;
  tb.check((state & 0x10) != 0 && !(state & 0x4),
           "region build accepted, but SME_STATUS reads 0x%08x right after it, expected BUILDING set and BUILT clear",
           state);
  uint64_t start = tb.cycle();
  for (;;) {
    state = tb.apb_read(sme_tb::REG_STATUS).data;
    if ((state & 0x4) && !(state & 0x10)) break;
    tb.check(tb.cycle() - start < 1500000, "region build not finished after %llu cycles (SME_STATUS 0x%08x)",
             static_cast<unsigned long long>(tb.cycle() - start), state);
    tb.tick(500);
  }
  tb.note("region built in %llu cycles", static_cast<unsigned long long>(tb.cycle() - start));
  tb.check(bench.model.build_region(), "the model refused the region build the engine ran");

  status = bench.score.key_cmd(sme_tb::KCMD_LOAD_DATA, 0, 0, b_tests::make_key(key_seed + 1));
  tb.check(status == sme_tb::KSTAT_OK, "LOAD_DATA of the GCM key answered %u", status);
  status = bench.score.key_cmd(sme_tb::KCMD_COMMIT, kGcmKey, sme_tb::MODE_GCM);
  tb.check(status == sme_tb::KSTAT_OK, "GCM COMMIT of key ID %u after the build answered %u (%s), expected OK",
           kGcmKey, status, status == sme_tb::KSTAT_NOT_BUILT ? "NOT_BUILT" : "not OK");
  tb.dram.set_layout(region_layout());
}

// Drains and compares the DRAM image with the model outside the carve-out, whose metadata
// lines the model does not keep
inline void finish_plain(b_tests::Bench& bench) {
  Tb& tb = bench.tb;
  tb.drain();
  bench.model.dram_quiet();
  tb.check(bench.model.reads_pending() == 0 && bench.model.writes_pending() == 0,
           "responses still expected after the drain: %s", bench.model.pending_summary().c_str());
  std::set<uint64_t> lines;
  for (auto& kv : bench.model.dram_image()) lines.insert(kv.first);
  for (auto& kv : tb.dram.image()) lines.insert(kv.first);
  for (uint64_t line : lines) {
    if (line >= kMetaBase && line < kMetaBase + kProtSize / 4) continue;
    if (bench.model.dram_unknown(line)) continue;
    sme_ref::Model::DramLine expected = bench.model.dram_line(line);
    tb.check(tb.dram.peek(line) == expected.data && tb.dram.poisoned(line) == expected.poison,
             "DRAM line 0x%010llx:\n  got      %s\n  expected %s", static_cast<unsigned long long>(line),
             sme_tb::hex_line(tb.dram.peek(line)).c_str(), sme_tb::hex_line(expected.data).c_str());
  }
  b_tests::check_log(bench);
}

// Pops the error log in the background, one APB access at a time, whenever the test ticks
class LogPoller {
 public:
  explicit LogPoller(Tb& poller_tb) : tb_(poller_tb) {}

  void poll() {
    if (busy_ || tb_.apb.busy()) return;
    busy_ = true;
    tb_.apb.queue({false, sme_tb::REG_LOG_STATUS, 0, 0, [this](const sme_tb::ApbResult& result) {
                     lost_ = result.data >> 16;
                     waiting_ = result.data & 0x1F;
                     if (waiting_ == 0) {
                       busy_ = false;
                       return;
                     }
                     pop_head();
                   }});
  }

  bool busy() const { return busy_; }
  unsigned lost() const { return lost_; }
  unsigned waiting() const { return waiting_; }
  std::vector<LogEntry> take() {
    std::vector<LogEntry> out;
    out.swap(entries_);
    return out;
  }

 private:
  void pop_head() {
    auto entry = std::make_shared<LogEntry>();
    tb_.apb.queue({false, sme_tb::REG_LOG_ADDR_LO, 0, 0,
                   [entry](const sme_tb::ApbResult& result) { entry->addr = result.data; }});
    tb_.apb.queue({false, sme_tb::REG_LOG_ADDR_HI, 0, 0, [entry](const sme_tb::ApbResult& result) {
                     entry->addr |= uint64_t(result.data & 0xFF) << 32;
                   }});
    tb_.apb.queue({false, sme_tb::REG_LOG_INFO, 0, 0, [this, entry](const sme_tb::ApbResult& result) {
                     tb_.check((result.data >> 31) != 0, "log head without VALID while LOG_STATUS showed entries");
                     entry->log_class = result.data & 0xF;
                     entry->keyid = (result.data >> 8) & 0x7F;
                     entry->cycle = result.cycle;
                   }});
    tb_.apb.queue({true, sme_tb::REG_LOG_POP, 1, 0xF, [this, entry](const sme_tb::ApbResult&) {
                     entries_.push_back(*entry);
                     busy_ = false;
                   }});
  }

  Tb& tb_;
  bool busy_ = false;
  unsigned lost_ = 0;
  unsigned waiting_ = 0;
  std::vector<LogEntry> entries_;
};

// Outcome of one read line under attack
struct LineResult {
  uint64_t line = 0;
  uint8_t resp = 0;
  bool poison = false;
  bool correct = false;  // OKAY with the last plaintext written
  bool refused = false;  // SLVERR without poison, as under lockdown
  uint64_t cycle = 0;
};

// Checks reads of one GCM key ID against the last plaintext the test wrote to each line. A
// failed line must carry SLVERR, poison and zero data. A line with OKAY and other data is
// recorded as a leak rather than stopping the test, so that a campaign can report it with its fault.
class AttackScore {
 public:
  explicit AttackScore(Tb& score_tb) : tb_(score_tb) {
    tb_.cache.on_ar = nullptr;
    tb_.cache.on_aw = nullptr;
    tb_.cache.on_w = [this](Burst& burst, int beat) {
      tb_.check(burst.strb[beat] == sme_tb::kAllStrobes, "attack tests write whole lines only");
      plain_[burst.line_addrs()[beat]] = burst.data[beat];
    };
    tb_.cache.on_r = [this](Burst& burst, int index) { take_beat(burst, index); };
    tb_.cache.on_b = [this](Burst& burst) {
      tb_.check(burst.bresp == sme_tb::RESP_OKAY, "write of line 0x%010llx: B %u, expected OKAY",
                static_cast<unsigned long long>(burst.addr), burst.bresp);
    };
  }

  const std::map<uint64_t, Line>& plain() const { return plain_; }
  bool written(uint64_t line) const { return plain_.count(line) != 0; }
  std::vector<LineResult> take() {
    std::vector<LineResult> out;
    out.swap(results_);
    return out;
  }
  // Lockdown refuses GCM bursts with SLVERR and no poison
  bool allow_refused = false;
  uint64_t leaks() const { return leaks_; }
  uint64_t failed_reads() const { return failed_; }

 private:
  void take_beat(Burst& burst, int index) {
    const sme_tb::ReadBeat& beat = burst.beats[static_cast<size_t>(index)];
    LineResult result;
    result.line = burst.line_addrs()[static_cast<size_t>(index)];
    result.resp = beat.resp;
    result.poison = beat.poison;
    result.cycle = beat.cycle;
    tb_.check(beat.last == (index == burst.beat_count() - 1), "read 0x%010llx beat %d: RLAST %d",
              static_cast<unsigned long long>(burst.addr), index, beat.last);
    if (beat.resp == sme_tb::RESP_SLVERR && !beat.poison && allow_refused) {
      result.refused = true;
      tb_.check(beat.data == Line{}, "refused read of line 0x%010llx with nonzero data",
                static_cast<unsigned long long>(result.line));
    } else if (beat.resp == sme_tb::RESP_SLVERR) {
      failed_++;
      tb_.check(beat.poison && beat.data == Line{},
                "failed read of line 0x%010llx: poison %d, data %s, expected poison and zero data",
                static_cast<unsigned long long>(result.line), beat.poison, sme_tb::hex_line(beat.data).c_str());
    } else {
      tb_.check(beat.resp == sme_tb::RESP_OKAY && !beat.poison, "read of line 0x%010llx: resp %u poison %d",
                static_cast<unsigned long long>(result.line), beat.resp, beat.poison);
      auto found = plain_.find(result.line);
      Line expected = found == plain_.end() ? Line{} : found->second;
      result.correct = beat.data == expected;
      if (!result.correct) {
        leaks_++;
        tb_.note("LEAK line 0x%010llx at cycle %llu returned OKAY with\n  seen     %s\n  expected %s",
                 static_cast<unsigned long long>(result.line), static_cast<unsigned long long>(beat.cycle),
                 sme_tb::hex_line(beat.data).c_str(), sme_tb::hex_line(expected).c_str());
      }
    }
    tb_.count_check();
    results_.push_back(result);
  }

  Tb& tb_;
  std::map<uint64_t, Line> plain_;
  std::vector<LineResult> results_;
  uint64_t leaks_ = 0;
  uint64_t failed_ = 0;
};

// Ticks with the log poller running until the ports have been quiet for 64 cycles
inline void settle(Tb& tb, LogPoller& poller, uint64_t limit = 400000) {
  uint64_t start = tb.cycle();
  uint64_t quiet = 0;
  while (quiet < 64) {
    tb.check(tb.cycle() - start < limit, "engine not drained after %llu cycles",
             static_cast<unsigned long long>(limit));
    poller.poll();
    tb.tick();
    bool idle = !tb.cache.pending() && tb.dram.idle() && !tb.keys.busy();
    quiet = idle ? quiet + 1 : 0;
  }
  // empty the log, including entries logged in the last quiet cycles
  do {
    while (poller.busy() || tb.apb.busy()) tb.tick();
    poller.poll();
    while (poller.busy() || tb.apb.busy()) tb.tick();
  } while (poller.waiting() != 0);
}

}  // namespace e_tests
