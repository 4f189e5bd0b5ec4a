// Checks every handshake of the harness against the reference model
#pragma once

#include <algorithm>
#include <map>
#include <string>
#include <vector>

#include "sme_ref.h"
#include "sme_tb.h"

namespace sme_tb {

inline sme_ref::AxReq ax_request(const Burst& burst) {
  sme_ref::AxReq req;
  req.id = burst.id;
  req.addr = burst.addr & kAddrMask;
  req.len = burst.len;
  req.size = burst.size;
  req.burst = burst.burst;
  req.lock = burst.lock != 0;
  req.keyid = burst.keyid;
  return req;
}

class Scoreboard {
 public:
  Scoreboard(Tb& tb, sme_ref::Model& model);
  ~Scoreboard();

  // Register access through the engine and the model, PSLVERR and read data compared
  ApbResult write_reg(uint16_t addr, uint32_t data, uint8_t strb = 0xF);
  ApbResult read_reg(uint16_t addr, bool compare = true);

  // Key port command, status compared with the model
  uint8_t key_cmd(uint8_t cmd, uint8_t keyid = 0, uint8_t mode = 0,
                  const sme_ref::Key& key = {});
  void program_key(uint8_t keyid, uint8_t mode, const sme_ref::Key& data_key,
                   const sme_ref::Key& tweak_key = {});

  // Controller behaviour, set in the DRAM model and the reference model together
  void set_read_fault(uint64_t addr, sme_ref::ReadFault fault);
  void set_write_fault(uint64_t addr, bool fault);
  void preload(uint64_t addr, const Line& data, bool poison = false);

  // Drains the engine, checks that nothing is left over and compares the DRAM image
  void finish(uint64_t limit = 400000);
  void check_dram();
  // Pops the whole error log and compares it with the expected entries, in any order
  void check_log();

  // Error log as the engine held it, popped past the model
  using LogEntry = sme_ref::Registers::LogEntry;
  struct LogContents {
    unsigned waiting = 0;
    uint32_t lost = 0;
    std::vector<LogEntry> entries;  // queue order
  };
  // Drains the engine, then pops every waiting entry
  LogContents pop_log();
  // Seen and expected entries, one line each, for a failure message
  static std::string log_listing(const std::vector<LogEntry>& seen, const std::vector<LogEntry>& expected);

  uint64_t beats_checked() const { return beats_; }
  uint64_t bursts_checked() const { return bursts_; }
  uint64_t lines_compared() const { return lines_compared_; }

 private:
  Tb& tb_;
  sme_ref::Model& model_;
  std::map<const KeyCommand*, uint8_t> expected_status_;
  std::set<uint64_t> written_lines_;
  uint64_t beats_ = 0;
  uint64_t bursts_ = 0;
  uint64_t lines_compared_ = 0;
  uint32_t lost_seen_ = 0;
};

}  // namespace sme_tb
