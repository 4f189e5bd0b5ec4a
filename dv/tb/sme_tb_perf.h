// Counts of the bound performance monitor, summed over every clock out of reset
#pragma once

#include <array>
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

  // Requests handed back with again or put on a retry list, by cause
  enum Cause : unsigned {
    kCounterStale,       // bank C hits older than the last decision
    kCounterPickStale,   // bank C MSHR picks older than the last allocation
    kCounterAgainOther,  // bank C rolls that meet or start a fill
    kCounterNoWalk,      // bank C first miss with every demand walk slot busy
    kCounterNoChain,     // bank C first miss with too few MSHRs for its chain
    kCounterRetryAgain,  // bank C retry list answers
    kCounterDrainAgain,  // bank C answers behind an overflow
    kCounterWbAgain,     // bank C write-back list answers
    kSlotReadNoMshr,     // bank M read miss with no MSHR
    kSlotPartNoMshr,     // bank M read of a partly valid line with no MSHR
    kSlotWriteNoWb,      // bank M write with no write-back room
    kSlotRetryAgain,     // bank M retry list answers
    kSlotWbAgain,        // bank M write-back list answers
    kCounterLookups,     // bank C tracker lookups decided
    kPassTracker,        // bank C passes by kind from here on
    kPassUnused,
    kPassInstall,
    kPassBump,
    kPassSearch,
    kPassUnpin,
    // Bank C decisions that did nothing, and prefetch drops by reason
    kPfOnChip,           // prefetch pass that found its line on chip
    kPfDropGate,         // prefetch dropped: gate closed
    kPfDropWalk,         // prefetch dropped: no spare demand walk slot
    kPfDropMshr,         // prefetch dropped: MSHR room (KEEP, chain or the clock after an allocation)
    kPfDropPick,         // prefetch dropped: stale MSHR pick
    kInstallRefused,     // install refused
    kBumpAgain,          // bump looked again after an event
    kBumpWait,           // bump answered wait
    kBumpJoin,           // bump answered with a join offer
    kBumpClaim,          // bump claimed its line and went up a level
    kSearchRetry,        // walk search sent again
    kSearchWait,         // walk search held by a write-back or a failed fetch
    kSearchRestart,      // walk search started over
    kUnpinNothing,       // unpin that found nothing
    kJoinRefused,        // join offers the walker refused
    kJoinTaken,          // join offers the walker took
    kSlotReadPass,       // bank M read passes
    kSlotWritePass,      // bank M write passes
    kSlotInstallPass,    // bank M install passes
    kSlotReadRetry,      // bank M reads put on the retry list
    kSlotWriteRetry,     // bank M writes put on the retry list
    kSlotInstallRefused, // bank M install passes that did not install
    kPfIssued,           // prefetches issued
    // Sums over clocks and counts of starts
    kTrkBusy,
    kTrkStarts,
    kWbCounterBusy,
    kWbCounterWalking,
    kWbCounterNeedWalk,
    kWbCounterSent,
    kWbMacBusy,
    kWbCounterAllocs,
    kWbMacAllocs,
    kEvictTakes,
    kCauses
  };
  std::array<uint64_t, kCauses> again{};

  PerfCounts operator-(const PerfCounts& start) const;
};

// Totals since the simulation began
const PerfCounts& perf_counts();

}  // namespace sme_tb
