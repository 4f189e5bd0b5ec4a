// Helpers shared by the e_ tests
#pragma once

#include <vector>

#include "b_common.h"

namespace e_tests {

using sme_tb::Tb;

struct LogEntry {
  unsigned log_class = 0;
  uint64_t addr = 0;
  unsigned keyid = 0;
  uint64_t cycle = 0;
};

// Reads SME_LOG_STATUS straight from the engine: entries waiting and entries lost
struct LogStatus {
  unsigned waiting = 0;
  unsigned lost = 0;
};

inline LogStatus read_log_status(Tb& tb) {
  uint32_t status = tb.apb_read(sme_tb::REG_LOG_STATUS).data;
  return {status & 0x1F, status >> 16};
}

// Reads the head entry and pops it, past the model, so the model keeps its own count of events
inline LogEntry pop_log_entry(Tb& tb) {
  LogEntry entry;
  uint32_t addr_lo = tb.apb_read(sme_tb::REG_LOG_ADDR_LO).data;
  uint32_t addr_hi = tb.apb_read(sme_tb::REG_LOG_ADDR_HI).data;
  uint32_t info = tb.apb_read(sme_tb::REG_LOG_INFO).data;
  tb.check((info >> 31) != 0, "log head read without VALID (LOG_INFO 0x%08x)", info);
  entry.log_class = info & 0xF;
  entry.keyid = (info >> 8) & 0x7F;
  entry.addr = (uint64_t(addr_hi & 0xFF) << 32) | addr_lo;
  entry.cycle = tb.cycle();
  tb.apb_write(sme_tb::REG_LOG_POP, 1);
  return entry;
}

// Pops every waiting entry
inline std::vector<LogEntry> pop_log(Tb& tb) {
  std::vector<LogEntry> entries;
  unsigned waiting = read_log_status(tb).waiting;
  for (unsigned n = 0; n < waiting; n++) entries.push_back(pop_log_entry(tb));
  tb.check(read_log_status(tb).waiting == 0, "error log not empty after popping %u entries", waiting);
  return entries;
}

// Every log event the model has produced, kept or lost, while nothing popped its queue
inline uint64_t model_log_events(const sme_ref::Model& model) {
  return model.regs().log().size() + model.regs().log_lost();
}

}  // namespace e_tests
