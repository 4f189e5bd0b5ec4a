// DPI side of the performance monitor
#include "sme_tb_perf.h"

namespace sme_tb {

namespace {
PerfCounts totals;
}

PerfCounts PerfCounts::operator-(const PerfCounts& start) const {
  PerfCounts diff;
  diff.cycles = cycles - start.cycles;
  diff.on_dram = on_dram - start.on_dram;
  diff.on_counter = on_counter - start.on_counter;
  diff.on_slot = on_slot - start.on_slot;
  diff.on_order = on_order - start.on_order;
  diff.bankc_passes = bankc_passes - start.bankc_passes;
  diff.bankm_passes = bankm_passes - start.bankm_passes;
  for (unsigned k = 0; k < kCauses; ++k) diff.again[k] = again[k] - start.again[k];
  return diff;
}

const PerfCounts& perf_counts() { return totals; }

}  // namespace sme_tb

extern "C" void sme_perf_sample(int dram, int counter, int slot, int order, int bankc, int bankm) {
  sme_tb::PerfCounts& t = sme_tb::totals;
  ++t.cycles;
  t.on_dram += uint64_t(dram);
  t.on_counter += uint64_t(counter);
  t.on_slot += uint64_t(slot);
  t.on_order += uint64_t(order);
  t.bankc_passes += uint64_t(bankc);
  t.bankm_passes += uint64_t(bankm);
}

extern "C" void sme_perf_again(int cause, int count) {
  if (cause >= 0 && unsigned(cause) < sme_tb::PerfCounts::kCauses)
    sme_tb::totals.again[unsigned(cause)] += uint64_t(count);
}
