// A key ID held by a command while other key IDs share its AR and AW channels
#include <algorithm>

#include "e_common.h"

using namespace sme_tb;
using namespace b_tests;
using namespace e_tests;

namespace {

struct ChannelQueue {
  std::vector<BurstPtr> before;
  BurstPtr held;
  std::vector<BurstPtr> after;
};

BurstPtr other_burst(Tb& tb, bool write, unsigned keyid, uint64_t window) {
  int beats = static_cast<int>(tb.rand(1, 8));
  uint64_t addr = window + tb.rand(0, 63 - beats + 1) * 64;
  uint16_t id = static_cast<uint16_t>(tb.rand(0x20, 0x27));
  if (write) {
    std::vector<uint64_t> strobes;
    for (int k = 0; k < beats; k++) strobes.push_back(tb.chance(0.2) ? partial_strobes(tb) : kAllStrobes);
    return write_lines(tb, id, addr, beats, keyid, BURST_INCR, strobes);
  }
  return read_lines(tb, id, addr, beats, keyid);
}

// Other key IDs, then one burst of the held key ID, then other key IDs again, all on one channel
ChannelQueue queue_channel(Tb& tb, bool write, unsigned held, uint64_t held_window, const unsigned others[2],
                           const uint64_t other_windows[2]) {
  ChannelQueue queue;
  int before = static_cast<int>(tb.rand(0, 3));
  int after = static_cast<int>(tb.rand(1, 4));
  for (int n = 0; n < before; n++) {
    unsigned pick = static_cast<unsigned>(tb.rand(0, 1));
    queue.before.push_back(other_burst(tb, write, others[pick], other_windows[pick]));
  }
  int beats = static_cast<int>(tb.rand(1, 16));
  uint64_t addr = held_window + tb.rand(0, 64 - beats) * 64;
  queue.held = write ? write_lines(tb, 0x10, addr, beats, held) : read_lines(tb, 0x11, addr, beats, held);
  for (int n = 0; n < after; n++) {
    unsigned pick = static_cast<unsigned>(tb.rand(0, 1));
    queue.after.push_back(other_burst(tb, write, others[pick], other_windows[pick]));
  }
  return queue;
}

// Held key ID K in XTS (odd seeds) or bypass (even seeds). Each round leaves long reads and
// writes of K in DRAM, issues a COMMIT or ZEROIZE of K, and queues on both channels bursts of
// two other key IDs around one more burst of K.
void key_hold(Tb& tb) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 4000000);
  tb.dram.config.read_lat_min = 90;
  tb.dram.config.read_lat_max = 100;
  tb.dram.config.reorder = true;
  tb.dram.config.w_stall = 0.3;
  tb.cache.r_stall = 0.1;
  tb.cache.b_stall = 0.1;
  uint64_t seed = tb.seed();

  const unsigned held = 4 + static_cast<unsigned>(seed % 4);
  const unsigned others[2] = {14, 15};
  uint8_t mode = seed % 2 ? MODE_XTS : MODE_BYPASS;
  program(bench, held, mode, 100 * seed);
  program(bench, others[0], MODE_XTS, 100 * seed + 1);
  program(bench, others[1], MODE_BYPASS, 100 * seed + 2);
  tb.note("held key ID %u starts in mode %u", held, mode);

  // known contents in every window
  const uint64_t base = 0x1800000 + (seed % 4) * 0x40000;
  const uint64_t held_windows[2] = {base, base + 0x1000};
  const uint64_t other_windows[2] = {base + 0x8000, base + 0x9000};
  for (uint64_t window : held_windows)
    for (int n = 0; n < 4; n++) write_lines(tb, static_cast<uint16_t>(n), window + n * 0x400, 16, held);
  for (int k = 0; k < 2; k++) write_lines(tb, 4, other_windows[k], 64, others[k]);
  tb.drain();

  // A quarter of the tracker, so that the writes of K and the other key IDs still find entries
  const int reads_in_dram = tb.num_trk() / 4;

  unsigned waited = 0;
  unsigned other_during = 0;
  uint64_t key_seed = 1000 * seed;
  const int rounds = 16;
  for (int round = 0; round < rounds; round++) {
    // next state of K: same mode with a new key, the other mode, or zeroized
    uint8_t command = KCMD_COMMIT;
    uint8_t next_mode = mode;
    switch (round % 4) {
      case 1:
        next_mode = mode == MODE_XTS ? MODE_BYPASS : MODE_XTS;
        break;
      case 3:
        command = KCMD_ZEROIZE;
        next_mode = MODE_OFF;
        break;
      default:
        break;
    }
    if (command == KCMD_COMMIT) {
      tb.keys.issue(KCMD_LOAD_DATA, 0, 0, make_key(key_seed));
      tb.keys.issue(KCMD_LOAD_TWEAK, 0, 0, make_key(key_seed + 1));
      key_seed += 2;
      tb.run_until([&] { return !tb.keys.busy(); }, 5000, "the key halves to load");
    }

    // long traffic of K in DRAM, so the drain lasts
    uint64_t read_window = held_windows[round % 2];
    uint64_t write_window = held_windows[1 - round % 2];
    for (int n = 0; n < 4; n++) read_lines(tb, static_cast<uint16_t>(n), read_window + n * 0x400, 16, held);
    write_lines(tb, 5, write_window, 16, held);
    write_lines(tb, 6, write_window + 0x800, 16, held);
    tb.run_until([&] { return tb.dram.reads_outstanding() >= reads_in_dram; }, 20000,
                 "reads of the held key ID to reach DRAM");

    KeyCommandPtr cmd = tb.keys.issue(command, static_cast<uint8_t>(held), next_mode);
    tb.tick(static_cast<int>(tb.rand(0, 6)));
    int reads_at_command = tb.dram.reads_outstanding();
    ChannelQueue reads = queue_channel(tb, false, held, read_window, others, other_windows);
    ChannelQueue writes = queue_channel(tb, true, held, write_window, others, other_windows);
    tb.drain(400000);

    tb.check(cmd->done, "round %d: command %u of key ID %u never answered", round, command, held);
    tb.check(cmd->status == KSTAT_OK, "round %d: command %u of key ID %u answered %u, expected OK", round, command,
             held, cmd->status);
    uint64_t accept = cmd->accept_cycle;
    uint64_t rsp = cmd->rsp_cycle;

    for (ChannelQueue* channel : {&reads, &writes}) {
      const char* name = channel == &reads ? "AR" : "AW";
      const Burst& k_burst = *channel->held;

      // A burst of K whose handshake follows the command waits in the slave port's input
      // register and runs under the new state, which the scoreboard checks line by line
      if (k_burst.addr_cycle > accept) waited++;

      // the waiting burst blocks its channel
      for (const BurstPtr& behind : channel->after)
        tb.check(behind->addr_cycle > k_burst.addr_cycle,
                 "round %d %s: burst of key ID %u queued behind held key ID %u accepted at %llu, before it (%llu)",
                 round, name, behind->keyid, held, (unsigned long long)behind->addr_cycle,
                 (unsigned long long)k_burst.addr_cycle);

      // other key IDs accepted while K is held
      for (const BurstPtr& ahead : channel->before)
        if (ahead->addr_cycle > accept && ahead->addr_cycle < rsp) other_during++;
    }
    tb.note("round %d: command %u mode %u accepted %llu, response %llu, %d DRAM reads out; held AR at %llu, AW at %llu",
            round, command, next_mode, (unsigned long long)accept, (unsigned long long)rsp, reads_at_command,
            (unsigned long long)reads.held->addr_cycle, (unsigned long long)writes.held->addr_cycle);

    if (command == KCMD_ZEROIZE) {
      program(bench, held, mode, key_seed);
      key_seed += 2;
    } else {
      mode = next_mode;
    }

    // K read back under its current state
    for (int n = 0; n < 4; n++) read_lines(tb, static_cast<uint16_t>(8 + n), write_window + n * 0x400, 16, held);
    tb.drain(400000);
  }
  finish(bench, 600000);

  tb.check(waited > 0, "no burst of key ID %u ever waited for a command", held);
  tb.check(other_during > 0, "no burst of another key ID was accepted while key ID %u was held", held);
  tb.note("bursts of the held key ID that waited: %u; other key IDs accepted during a hold: %u", waited, other_during);
}

}  // namespace

SME_TEST(e_key_hold, 1, 2, 3, 4, 5, 6) { key_hold(tb); }
