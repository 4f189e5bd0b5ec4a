// Functional coverage of the harness, one counter per bin
#pragma once

#include <cstdint>
#include <functional>
#include <map>
#include <set>
#include <string>
#include <vector>

#include "sme_tb.h"

namespace sme_tb {

struct Snapshot;

// Mode and refusal reason of a burst at its handshake, as the reference model sees them
struct BurstClass {
  uint8_t mode = MODE_OFF;
  uint8_t refusal = 0;  // sme_ref::Refusal
  bool known = false;
};

class FunctionalCoverage {
 public:
  FunctionalCoverage();

  void hit(const std::string& bin);
  void write(const std::string& path) const;

  // Set by a scoreboard while it lives
  std::function<BurstClass(const Burst&)> classify;

  // Harness hooks
  void accept(const Burst& burst);
  void read_beat(const Burst& burst, int beat);
  void write_done(const Burst& burst);
  void sample(const Snapshot& snap);
  void reset_case(Tb& tb);

 private:
  void declare(const std::string& bin) { bins_.emplace(bin, 0); }
  void finish(const Burst& burst);

  std::map<std::string, uint64_t> bins_;
  std::map<uint64_t, BurstClass> classes_;  // by burst serial
  std::set<uint64_t> reads_out_;
  std::set<uint64_t> writes_out_;
  std::map<uint64_t, uint16_t> ids_;
  std::map<uint64_t, uint16_t> open_reads_;  // started and not finished
  std::map<uint8_t, int> keyid_out_;
  std::vector<uint8_t> modes_;
  struct KeyCmd {
    uint8_t cmd;
    uint8_t keyid;
    uint8_t mode;
  };
  std::vector<KeyCmd> key_cmds_;
};

// The collector, or nullptr when the run writes no bins (+bins=FILE)
FunctionalCoverage* functional_coverage();
void enable_functional_coverage(const std::string& path);
// Keeps the counts and writes them to another file, for a forked run
void set_functional_coverage_file(const std::string& path);

}  // namespace sme_tb
