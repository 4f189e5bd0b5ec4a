// Counts of the bound performance monitor, summed over every clock out of reset
#pragma once

#include <cstdint>

namespace sme_tb {

struct PerfCounts {
  uint64_t cycles = 0;
  // Tracker entries, summed over the clocks, by what they wait on
  uint64_t on_dram = 0;
  uint64_t on_counter = 0;
  uint64_t on_slot = 0;
  uint64_t on_order = 0;
  // Requests that entered each metadata bank's pipeline
  uint64_t bankc_passes = 0;
  uint64_t bankm_passes = 0;

  PerfCounts operator-(const PerfCounts& start) const;
};

// Totals since the simulation began
const PerfCounts& perf_counts();

}  // namespace sme_tb
