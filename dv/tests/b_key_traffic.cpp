// Commits and zeroizes under traffic: every line must check against exactly one key
#include <algorithm>
#include <map>

#include "b_common.h"

using namespace sme_tb;
using namespace b_tests;

namespace {

// A random legal burst in a small window, so key IDs share lines
BurstPtr random_burst(Tb& tb, unsigned keyid, uint64_t window, uint64_t window_lines, int max_beats,
                      double write_share = 0.5) {
  uint16_t id = static_cast<uint16_t>(tb.rand(0, 15));
  int beats = static_cast<int>(tb.rand(1, max_beats));
  uint8_t burst = BURST_INCR;
  if (tb.chance(0.2)) {
    static const int wraps[] = {2, 4, 8, 16};
    beats = wraps[tb.rand(0, 3)];
    burst = BURST_WRAP;
  }
  uint64_t addr = window + tb.rand(0, window_lines - 1) * 64;
  if (burst == BURST_INCR) {
    uint64_t room = (0x1000 - (addr & 0xFFF)) / 64;
    beats = static_cast<int>(std::min<uint64_t>(beats, room));
    if (tb.chance(0.2)) addr += tb.rand(1, 63);
  }
  if (tb.chance(write_share)) {
    std::vector<uint64_t> strobes;
    for (int k = 0; k < beats; k++) strobes.push_back(tb.chance(0.15) ? partial_strobes(tb) : kAllStrobes);
    return write_lines(tb, id, addr, beats, keyid, burst, strobes);
  }
  return read_lines(tb, id, addr, beats, keyid, burst);
}

void issue_commit(Tb& tb, unsigned keyid, uint8_t mode, uint64_t seed) {
  tb.keys.issue(KCMD_LOAD_DATA, 0, 0, make_key(2 * seed));
  tb.keys.issue(KCMD_LOAD_TWEAK, 0, 0, make_key(2 * seed + 1));
  tb.keys.issue(KCMD_COMMIT, static_cast<uint8_t>(keyid), mode);
}

}  // namespace

// Key IDs 1 to 6 run mixed traffic over one 16 KiB window; 2 and 5 are recommitted, zeroized
// and switched between modes while their bursts are in flight.
SME_TEST(b_key_commit_traffic, 1, 2, 3, 4) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 3000000);
  noisy_ports(tb, 0.15);
  for (unsigned keyid = 1; keyid <= 6; keyid++) program(bench, keyid, keyid % 3 ? MODE_XTS : MODE_BYPASS, keyid);

  const unsigned targets[] = {2, 5};
  uint64_t next_seed = 100;
  int commands = 0;
  for (int step = 0; commands < 60; step++) {
    if (tb.cache.pending() < 40) random_burst(tb, static_cast<unsigned>(tb.rand(1, 6)), 0x100000, 256, 16);
    if (!tb.keys.busy() && tb.chance(0.01)) {
      unsigned keyid = targets[tb.rand(0, 1)];
      switch (tb.rand(0, 3)) {
        case 0:
          tb.keys.issue(KCMD_ZEROIZE, static_cast<uint8_t>(keyid));
          break;
        case 1:
          issue_commit(tb, keyid, MODE_BYPASS, next_seed++);
          break;
        default:
          issue_commit(tb, keyid, MODE_XTS, next_seed++);
      }
      commands++;
    }
    tb.tick();
  }
  finish(bench, 800000);
}

// Mode changes in both directions while a 64-beat burst of the key ID is half done
SME_TEST(b_key_mode_switch, 1, 2, 3) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 3000000);
  noisy_ports(tb, 0.1);
  const unsigned keyid = 9;
  const unsigned other = 10;
  program(bench, keyid, MODE_XTS, 1);
  program(bench, other, MODE_XTS, 2);

  uint64_t seed = 10;
  uint8_t mode = MODE_XTS;
  for (int round = 0; round < 16; round++) {
    // long bursts of the key ID on both channels, other traffic beside them
    uint64_t page = 0x200000 + (round % 4) * 0x1000;
    BurstPtr write = write_lines(tb, 1, page, 64, keyid);
    BurstPtr read = read_lines(tb, 2, page, 64, keyid);
    write_lines(tb, 3, page, 64, keyid);
    for (int n = 0; n < 4; n++) random_burst(tb, other, 0x300000, 64, 8);

    // switch when the read or the write is in the middle
    bool on_write = round % 2 == 0;
    tb.run_until(
        [&] {
          return on_write ? write->w_cycles.size() >= 20 && write->w_cycles.size() < 64
                          : read->beats.size() >= 10 && read->beats.size() < 64;
        },
        200000, "a 64-beat burst to reach its middle");
    mode = mode == MODE_XTS ? MODE_BYPASS : MODE_XTS;
    issue_commit(tb, keyid, mode, seed++);

    // bursts queued behind the command use the new mode
    read_lines(tb, 4, page, 64, keyid);
    write_lines(tb, 5, page + 0x800, 32, keyid);
    read_lines(tb, 6, page, 64, keyid);
    tb.drain(400000);
  }
  finish(bench);
}

// A key update while many reads of the key ID wait on DRAM
SME_TEST(b_key_update_reads_pending, 1, 2) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 2000000);
  tb.dram.config.read_lat_min = 100;
  tb.dram.config.read_lat_max = 100;
  const unsigned keyid = 7;
  const unsigned other = 8;
  program(bench, keyid, MODE_XTS, 1);
  program(bench, other, MODE_XTS, 2);

  for (int round = 0; round < 6; round++) {
    uint64_t base = 0x400000 + round * 0x2000;
    for (int k = 0; k < 8; k++) write_lines(tb, static_cast<uint16_t>(k), base + k * 0x200, 8, keyid);
    write_lines(tb, 9, base + 0x1000, 16, other);
    tb.drain();

    // reads in flight, then the update
    std::vector<BurstPtr> reads;
    for (int k = 0; k < 8; k++) reads.push_back(read_lines(tb, static_cast<uint16_t>(k), base + k * 0x200, 8, keyid));
    reads.push_back(read_lines(tb, 9, base + 0x1000, 16, other));
    tb.run_until([&] { return tb.dram.reads_outstanding() >= 24; }, 20000, "reads to reach DRAM");

    if (round % 3 == 2) {
      tb.keys.issue(KCMD_ZEROIZE, keyid);
    } else {
      issue_commit(tb, keyid, round % 3 == 0 ? MODE_XTS : MODE_BYPASS, 50 + round);
    }

    // a write of the other key ID and new reads of the updated one behind it
    write_lines(tb, 10, base + 0x1000, 4, other);
    for (int k = 0; k < 4; k++) read_lines(tb, static_cast<uint16_t>(k), base + k * 0x200, 8, keyid);
    tb.drain();
    for (auto& read : reads) tb.check(read->done, "a read issued before the update never finished");

    if (round % 3 == 2) program(bench, keyid, MODE_XTS, 60 + round);
  }
  finish(bench);
}

// Zeroize of one key ID while it and others run; afterwards it gets SLVERR until recommitted
SME_TEST(b_key_zeroize_traffic, 1, 2, 3) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 3000000);
  noisy_ports(tb, 0.1);
  for (unsigned keyid = 11; keyid < 15; keyid++) program(bench, keyid, keyid == 14 ? MODE_BYPASS : MODE_XTS, keyid);

  for (int round = 0; round < 8; round++) {
    unsigned victim = 11 + round % 4;
    for (int step = 0; step < 300; step++) {
      if (tb.cache.pending() < 32) random_burst(tb, static_cast<unsigned>(tb.rand(11, 14)), 0x600000, 128, 32);
      if (step == 150) tb.keys.issue(KCMD_ZEROIZE, static_cast<uint8_t>(victim));
      tb.tick();
    }
    tb.run_until([&] { return !tb.keys.busy(); }, 200000, "the zeroize to respond");
    for (int n = 0; n < 8; n++) random_burst(tb, victim, 0x600000, 128, 32);
    tb.drain(400000);
    program(bench, victim, victim == 14 ? MODE_BYPASS : MODE_XTS, 100 + round);
  }
  finish(bench);
}

// Commands back to back on three key IDs while every key ID runs long bursts with heavy backpressure
SME_TEST(b_key_storm, 1, 2) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 4000000);
  noisy_ports(tb, 0.3);
  for (unsigned keyid = 2; keyid < 8; keyid++) program(bench, keyid, keyid % 2 ? MODE_BYPASS : MODE_XTS, keyid);

  // count bursts of a key ID accepted right around a command on it
  std::map<unsigned, uint64_t> command_cycle;
  uint64_t close_calls = 0;
  auto previous_accept = tb.keys.on_accept;
  tb.keys.on_accept = [&](KeyCommand& command) {
    previous_accept(command);
    if (command.cmd == KCMD_COMMIT || command.cmd == KCMD_ZEROIZE) command_cycle[command.keyid] = command.accept_cycle;
  };
  auto near = [&](Burst& burst) {
    auto found = command_cycle.find(burst.keyid);
    if (found != command_cycle.end() && burst.addr_cycle <= found->second + 1) close_calls++;
  };
  auto previous_ar = tb.cache.on_ar;
  auto previous_aw = tb.cache.on_aw;
  tb.cache.on_ar = [&](Burst& burst) {
    previous_ar(burst);
    near(burst);
  };
  tb.cache.on_aw = [&](Burst& burst) {
    previous_aw(burst);
    near(burst);
  };

  uint64_t seed = 1000;
  int commands = 0;
  while (commands < 150) {
    if (tb.cache.pending() < 24) random_burst(tb, static_cast<unsigned>(tb.rand(2, 7)), 0x700000, 512, 64, 0.4);
    if (!tb.keys.busy()) {
      unsigned keyid = static_cast<unsigned>(tb.rand(2, 4));
      if (tb.chance(0.2))
        tb.keys.issue(KCMD_ZEROIZE, static_cast<uint8_t>(keyid));
      else
        issue_commit(tb, keyid, tb.chance(0.5) ? MODE_XTS : MODE_BYPASS, seed++);
      commands++;
    }
    tb.tick();
  }
  finish(bench, 1000000);
  tb.note("bursts accepted in the clock of a command on their key ID or the next: %llu",
          static_cast<unsigned long long>(close_calls));
}

// Back-to-back single-line bursts of one key ID on both channels, so AR and AW are valid in the
// clock a command on that key ID is accepted
SME_TEST(b_key_race, 1, 2) {
  Bench bench(tb);
  tb.set_watchdog(tb.cycle() + 3000000);
  const unsigned keyid = 12;
  program(bench, keyid, MODE_XTS, 12);
  program(bench, 13, MODE_XTS, 13);

  uint64_t close_calls = 0;
  uint64_t seed = 2000;
  for (int round = 0; round < 40; round++) {
    uint64_t base = 0x780000 + (round % 4) * 0x1000;
    std::vector<BurstPtr> bursts;
    for (int n = 0; n < 48; n++) {
      bursts.push_back(write_lines(tb, static_cast<uint16_t>(n % 4), base + (n % 16) * 64, 1, keyid));
      bursts.push_back(read_lines(tb, static_cast<uint16_t>(n % 4), base + (n % 16) * 64, 1, n % 8 ? keyid : 13));
    }
    tb.tick(static_cast<int>(tb.rand(5, 40)));
    KeyCommandPtr command;
    if (round % 5 == 4) {
      command = tb.keys.issue(KCMD_ZEROIZE, keyid);
    } else {
      tb.keys.issue(KCMD_LOAD_DATA, 0, 0, make_key(2 * seed));
      tb.keys.issue(KCMD_LOAD_TWEAK, 0, 0, make_key(2 * seed + 1));
      command = tb.keys.issue(KCMD_COMMIT, keyid, round % 3 == 1 ? MODE_BYPASS : MODE_XTS);
      seed++;
    }
    tb.drain(400000);
    tb.check(command->done, "command on key ID %u did not respond", keyid);
    for (auto& burst : bursts)
      if (burst->keyid == keyid && burst->addr_cycle + 1 >= command->accept_cycle &&
          burst->addr_cycle <= command->accept_cycle + 1)
        close_calls++;
  }
  finish(bench);
  tb.note("bursts accepted within one clock of a command on their key ID: %llu",
          static_cast<unsigned long long>(close_calls));
}
